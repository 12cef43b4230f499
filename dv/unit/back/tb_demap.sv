// =============================================================================
// tb_demap.sv : demapper bit-exact testbench
// =============================================================================

module tb_demap
  import gsv_pkg::*;
  import gsv_back_pkg::*;
#(
    parameter int P = 16
);

  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int LATENCY = 10;
  localparam int MAX_CYCLES = 200000;

  logic                                        clk = 1'b0;
  logic                                        rst_n;
  sb_t                                         sb;
  logic        [  COUNT_W-1:0]                 count;
  sym_t        [    SLOTS-1:0]                 x;
  sym_t        [    SLOTS-1:0]                 y;
  slot_kind_e  [    SLOTS-1:0]                 kind;
  logic        [    SLOTS-1:0]                 sf_last;
  logic        [ RADIUS_W-1:0]                 radius_in;
  logic        [ RADIUS_W-1:0]                 radius_out;
  logic        [INV_VAR_W-1:0]                 inv_var;
  param_bank_t                                 bank;
  sb_t                                         out_sb;
  logic        [  COUNT_W-1:0]                 out_count;
  logic        [    SLOTS-1:0][LLR_SLOT_W-1:0] out_llr;
  logic        [    SLOTS-1:0]                 out_data;
  logic        [    SLOTS-1:0]                 out_sf_last;

  always #5 clk = ~clk;

  gsv_demap #(
      .P(P)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_sb        (sb),
      .i_count     (count),
      .i_x         (x),
      .i_y         (y),
      .i_kind      (kind),
      .i_sf_last   (sf_last),
      .i_radius_in (radius_in),
      .i_radius_out(radius_out),
      .i_thresh    ('0),
      .i_inv_var   (inv_var),
      .i_bank      (bank),
      .o_sb        (out_sb),
      .o_count     (out_count),
      .o_llr       (out_llr),
      .o_data      (out_data),
      .o_sf_last   (out_sf_last)
  );

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  int cycles = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > MAX_CYCLES) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  // ---------------------------------------------------------------------------
  // Stimulus and check
  // ---------------------------------------------------------------------------
  string                             dir;
  int                                stim_fd;
  int                                expect_fd;
  int                                beats;
  int                                checks = 0;
  int                                errors = 0;
  int                                exp_valid  [$];
  int                                exp_count  [$];
  logic  [SLOTS-1:0]                 exp_data   [$];
  logic  [SLOTS-1:0]                 exp_sf_last[$];
  logic  [SLOTS-1:0][LLR_SLOT_W-1:0] exp_llr    [$];

  task automatic read_expect();
    int valid, cnt, data, last;
    logic [LLR_SLOT_W-1:0] word;
    logic [SLOTS-1:0] data_v, last_v;
    logic [SLOTS-1:0][LLR_SLOT_W-1:0] llr_v;
    while ($fscanf(
        expect_fd, "%d %d", valid, cnt
    ) == 2) begin
      for (int s = 0; s < SLOTS; s++) begin
        void'($fscanf(expect_fd, "%d %d %h", data, last, word));
        data_v[s] = data[0];
        last_v[s] = last[0];
        llr_v[s]  = word;
      end
      exp_valid.push_back(valid);
      exp_count.push_back(cnt);
      exp_data.push_back(data_v);
      exp_sf_last.push_back(last_v);
      exp_llr.push_back(llr_v);
    end
  endtask

  task automatic drive_line(output bit done);
    int v[10];
    int f[ 6];
    done = 1'b0;
    for (int k = 0; k < 10; k++) begin
      if ($fscanf(stim_fd, "%d", v[k]) != 1) begin
        done = 1'b1;
        return;
      end
    end
    sb.valid          <= v[0][0];
    sb.set            <= v[1][0];
    sb.blk_start      <= 1'b0;
    count             <= COUNT_W'(v[2]);
    radius_in         <= RADIUS_W'(v[3]);
    radius_out        <= RADIUS_W'(v[4]);
    inv_var           <= INV_VAR_W'(v[5]);
    bank[0].qpsk      <= v[6][0];
    bank[0].llr_shift <= 3'(v[7]);
    bank[1].qpsk      <= v[8][0];
    bank[1].llr_shift <= 3'(v[9]);
    for (int s = 0; s < SLOTS; s++) begin
      for (int k = 0; k < 6; k++) void'($fscanf(stim_fd, "%d", f[k]));
      x[s].re    <= SYM_W'(f[0]);
      x[s].im    <= SYM_W'(f[1]);
      y[s].re    <= SYM_W'(f[2]);
      y[s].im    <= SYM_W'(f[3]);
      kind[s]    <= slot_kind_e'(f[4][1:0]);
      sf_last[s] <= f[5][0];
    end
  endtask

  task automatic check_beat(int index);
    if (out_sb.valid !== exp_valid[index][0] || out_count !== COUNT_W'(exp_count[index])) begin
      $error("beat %0d: sideband valid %b count %0d, expected %0d %0d", index, out_sb.valid,
             out_count, exp_valid[index], exp_count[index]);
      errors++;
    end
    if (out_data !== exp_data[index] || out_sf_last !== exp_sf_last[index]) begin
      $error("beat %0d: data %h sf_last %h, expected %h %h", index, out_data, out_sf_last,
             exp_data[index], exp_sf_last[index]);
      errors++;
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (out_llr[s] !== exp_llr[index][s]) begin
        $error("beat %0d slot %0d: llr %h, expected %h", index, s, out_llr[s], exp_llr[index][s]);
        errors++;
      end else if (exp_data[index][s]) begin
        checks++;
      end
    end
  endtask

  initial begin
    bit done;
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "no +dir");
    stim_fd   = $fopen({dir, "/stim.txt"}, "r");
    expect_fd = $fopen({dir, "/expect.txt"}, "r");
    if (stim_fd == 0 || expect_fd == 0) $fatal(1, "cannot open files in %s", dir);
    read_expect();
    beats      = exp_valid.size();

    rst_n      = 1'b0;
    sb         = '0;
    count      = '0;
    x          = '0;
    y          = '0;
    kind       = {SLOTS{KIND_NONE}};
    sf_last    = '0;
    radius_in  = '0;
    radius_out = '0;
    inv_var    = '0;
    bank       = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int e = 0; e < beats + LATENCY + 1; e++) begin
      @(posedge clk);
      if (e >= LATENCY + 1) check_beat(e - LATENCY - 1);
      if (e < beats) begin
        drive_line(done);
        if (done) $fatal(1, "stimulus ended at beat %0d", e);
      end else begin
        sb.valid <= 1'b0;
      end
    end

    if (errors == 0 && checks > 0) $display("TEST PASSED: %0d checks", checks);
    else $error("TEST FAILED: %0d errors, %0d checks", errors, checks);
    $finish;
  end

endmodule
