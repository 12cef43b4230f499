// =============================================================================
// tb_commit_props.sv : random commits against the tag delay line harness
// =============================================================================

module tb_commit_props
  import gsv_pkg::*;
  import gsv_cdc_pkg::*;
  import gsv_ctrl_pkg::*;
#(
    parameter int P = 128,
    parameter int L = 12,
    parameter int M = L / 2
);

  localparam int CYCLES = 40000;
  localparam int WATCHDOG = CYCLES + 1000;

  logic                                 clk = 1'b0;
  logic                                 rst_n;
  logic                                 soft_rst;
  param_set_t                           stage;
  logic                                 disp_sel;
  logic                                 sw_commit;
  logic                                 seq_commit;
  logic                                 ramp_en;
  logic        [  RAMP_STEP_W-1:0]      ramp_step;
  logic        [RAMP_BLOCKS_W-1:0]      ramp_blocks;
  logic                                 scan_done;
  logic        [  SCAN_ADDR_W-1:0]      scan_peak;
  logic signed [             15:0]      scan_step;
  logic                                 gen_done;
  logic                                 beat_valid;
  logic                                 cdc_drop;
  logic        [            L-1:0][1:0] stage_kind;
  logic                                 take;
  logic                                 commit_done;
  logic                                 in_set;

  always #5 clk = ~clk;

  gsv_ctrl_commit_formal #(
      .P(P),
      .L(L),
      .M(M)
  ) u_harness (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_soft_rst   (soft_rst),
      .i_stage      (stage),
      .i_disp_sel   (disp_sel),
      .i_sw_commit  (sw_commit),
      .i_seq_commit (seq_commit),
      .i_ramp_en    (ramp_en),
      .i_ramp_step  (ramp_step),
      .i_ramp_blocks(ramp_blocks),
      .i_scan_done  (scan_done),
      .i_scan_peak  (scan_peak),
      .i_scan_step  (scan_step),
      .i_gen_done   (gen_done),
      .i_beat_valid (beat_valid),
      .i_cdc_drop   (cdc_drop),
      .i_stage_kind (stage_kind),
      .o_take       (take),
      .o_commit_done(commit_done),
      .o_in_set     (in_set)
  );

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  int cycles = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------
  int takes = 0;
  int dones = 0;
  int steps = 0;

  always @(posedge clk) begin
    if (rst_n && take) takes <= takes + 1;
    if (rst_n && commit_done) dones <= dones + 1;
    if (rst_n && take && u_harness.u_dut.step_r) steps <= steps + 1;
  end

  // ---------------------------------------------------------------------------
  // Generator model
  // ---------------------------------------------------------------------------
  // Generation takes a random number of cycles, and done is raised only while
  // the commit path shows it busy.
  int gen_left = 0;

  always @(posedge clk) begin
    if (!rst_n || !u_harness.dp_rst_n_r) begin
      gen_left <= 0;
    end else if (u_harness.gen_start) begin
      gen_left <= $urandom_range(1, 3 * L);
    end else if (gen_left > 0) begin
      gen_left <= gen_left - 1;
    end
  end

  assign gen_done = u_harness.gen_busy && gen_left == 1;

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic param_set_t random_set();
    param_set_t set;
    for (int b = 0; b < $bits(param_set_t); b += 32) set = (set << 32) | $bits(set)'($urandom());
    return set;
  endfunction

  initial begin
    rst_n       = 1'b0;
    soft_rst    = 1'b0;
    stage       = random_set();
    disp_sel    = 1'b0;
    sw_commit   = 1'b0;
    seq_commit  = 1'b0;
    ramp_en     = 1'b0;
    ramp_step   = 16'd20;
    ramp_blocks = 8'd1;
    scan_done   = 1'b0;
    scan_peak   = '0;
    scan_step   = 16'sd274;
    beat_valid  = 1'b0;
    cdc_drop    = 1'b0;
    for (int k = 0; k < L; k++) stage_kind[k] = ($urandom_range(0, 3) == 0) ? 2'd2 : 2'd0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      stage       <= ($urandom_range(0, 7) == 0) ? random_set() : stage;
      disp_sel    <= $urandom_range(0, 1);
      sw_commit   <= ($urandom_range(0, 99) < 3);
      seq_commit  <= ($urandom_range(0, 99) < 2);
      ramp_en     <= (cycle % 3000 < 2000);
      ramp_step   <= ($urandom_range(0, 999) == 0) ? 16'($urandom_range(0, 30000)) : ramp_step;
      ramp_blocks <= ($urandom_range(0, 999) == 0) ? 8'($urandom_range(0, 3)) : ramp_blocks;
      scan_done   <= ($urandom_range(0, 499) == 0);
      scan_peak   <= SCAN_ADDR_W'($urandom());
      beat_valid  <= ($urandom_range(0, 9) != 0);
      cdc_drop    <= (cycle % 5000 < 1200);
      soft_rst    <= ($urandom_range(0, 999) < 3);
      rst_n       <= (cycle % 10000 < 9997);
      @(posedge clk);
    end

    $display("%0d takes, %0d of them ramp steps, %0d commits completed", takes, steps, dones);
    if (takes > 0 && dones > 0 && steps > 0 && u_harness.failures == 0)
      $display("TEST PASSED: %0d checks", takes + dones);
    else $error("%0d property failures, or no commit taken or completed", u_harness.failures);
    $finish;
  end

endmodule
