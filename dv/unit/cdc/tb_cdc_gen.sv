// =============================================================================
// tb_cdc_gen.sv : coefficient generation time and bank contents
// =============================================================================

module tb_cdc_gen;

  import gsv_pkg::*;
  import gsv_cdc_fft_pkg::*;

  parameter int P = 16;

  localparam int FFT_W = 4 * P;
  localparam int FFT_T = NFFT / FFT_W;
  localparam int ROW_W = $clog2(FFT_T);
  localparam int ALLOWANCE = 8 * FFT_T;  // 8 blocks per bank
  localparam int WATCHDOG = 4 * ALLOWANCE + 200;

  logic                     clk;
  logic                     hard_rst_n;
  logic                     rst_n;
  logic                     gen_start;
  logic                     gen_bank;
  logic signed [DISP_W-1:0] gen_disp;
  logic        [      15:0] gen_scale;
  logic                     gen_busy;
  logic                     gen_done;
  logic        [       1:0] bank_ready;
  logic                     read_en;
  logic                     read_bank;
  logic        [ ROW_W-1:0] read_row;
  cplx_t       [ FFT_W-1:0] coef;

  gsv_cdc_coef #(
      .P(P)
  ) u_dut (
      .i_clk       (clk),
      .i_hard_rst_n(hard_rst_n),
      .i_rst_n     (rst_n),
      .i_gen_start (gen_start),
      .i_gen_bank  (gen_bank),
      .i_gen_disp  (gen_disp),
      .i_gen_scale (gen_scale),
      .o_gen_busy  (gen_busy),
      .o_gen_done  (gen_done),
      .o_bank_ready(bank_ready),
      .i_read_en   (read_en),
      .i_read_live (1'b0),
      .i_read_bank (read_bank),
      .i_read_row  (read_row),
      .o_coef      (coef)
  );

  // ---------------------------------------------------------------------------
  // Clock and watchdog
  // ---------------------------------------------------------------------------
  initial clk = 1'b0;
  always #1 clk = !clk;

  int cycle;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // ---------------------------------------------------------------------------
  // Generation, timed from gen_start to gen_done
  // ---------------------------------------------------------------------------
  string out_name;
  int    out_file;
  int    checks;
  int    errors;
  int    latency;

  task automatic generate_bank(input logic bank, input int disp, input int scale);
    int cycles;
    gen_start <= 1'b1;
    gen_bank  <= bank;
    gen_disp  <= DISP_W'(disp);
    gen_scale <= 16'(scale);
    @(posedge clk);
    gen_start <= 1'b0;
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
      if (!gen_busy && !gen_done) begin
        $error("busy dropped %0d cycles after gen_start, before done", cycles);
        errors++;
        break;
      end
    end while (!gen_done);
    @(posedge clk);
    checks++;
    $display("generation: bank %0d in %0d cycles, allowance %0d cycles (8 blocks of %0d)", bank,
             cycles, ALLOWANCE, FFT_T);
    if (cycles > ALLOWANCE) begin
      $error("generation took %0d cycles, allowance %0d", cycles, ALLOWANCE);
      errors++;
    end
    if (latency >= 0 && cycles != latency) begin
      $error("generation took %0d cycles, latency table %0d", cycles, latency);
      errors++;
    end
    if (!bank_ready[bank] || gen_busy) begin
      $error("bank %0d not ready after gen_done", bank);
      errors++;
    end
  endtask

  // One row per cycle, data one cycle after the row address
  task automatic dump_bank(input logic bank);
    for (int r = 0; r <= FFT_T; r++) begin
      read_en   <= r < FFT_T;
      read_bank <= bank;
      read_row  <= ROW_W'(r);
      @(posedge clk);
      if (r > 0) begin
        if ($isunknown(coef)) begin
          $error("unknown coefficient in bank %0d row %0d", bank, r - 1);
          errors++;
        end
        $fwrite(out_file, "%0d %0d", bank, r - 1);
        for (int l = 0; l < FFT_W; l++) begin
          $fwrite(out_file, " %0d %0d", int'(coef[l].re), int'(coef[l].im));
        end
        $fwrite(out_file, "\n");
      end
    end
    read_en <= 1'b0;
  endtask

  initial begin
    int disp0;
    int disp1;
    int scale;
    cycle = 0;
    checks = 0;
    errors = 0;
    if (!$value$plusargs("out=%s", out_name)) $fatal(1, "no +out file");
    if (!$value$plusargs("disp0=%d", disp0)) $fatal(1, "no +disp0");
    if (!$value$plusargs("disp1=%d", disp1)) $fatal(1, "no +disp1");
    if (!$value$plusargs("scale=%d", scale)) $fatal(1, "no +scale");
    if (!$value$plusargs("latency=%d", latency)) latency = -1;
    out_file = $fopen(out_name, "w");
    if (out_file == 0) $fatal(1, "cannot open %s", out_name);

    hard_rst_n = 1'b0;
    rst_n      = 1'b0;
    gen_start  = 1'b0;
    gen_bank   = 1'b0;
    gen_disp   = '0;
    gen_scale  = '0;
    read_en    = 1'b0;
    read_bank  = 1'b0;
    read_row   = '0;
    repeat (4) @(posedge clk);
    hard_rst_n <= 1'b1;
    rst_n      <= 1'b1;
    repeat (3) @(posedge clk);

    if (bank_ready !== 2'b00) begin
      $error("banks ready after the hard reset");
      errors++;
    end
    generate_bank(1'b0, disp0, scale);
    generate_bank(1'b1, disp1, scale);
    if (bank_ready !== 2'b11) begin
      $error("ready flags %b after both generations", bank_ready);
      errors++;
    end
    dump_bank(1'b0);
    dump_bank(1'b1);

    $fclose(out_file);
    if (errors == 0 && checks == 2) $display("TEST PASSED: %0d checks", checks);
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
