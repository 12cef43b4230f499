// =============================================================================
// tb_cdc_fft.sv : transform core against NumPy blocks
// =============================================================================

module tb_cdc_fft;

  import gsv_pkg::*;
  import gsv_cdc_fft_pkg::*;

  parameter int P = 16;
  parameter bit INVERSE = 1'b0;
  parameter int BLOCKS = 4;

  localparam int FFT_W = 4 * P;
  localparam int FFT_T = NFFT / FFT_W;
  localparam int LATENCY = fft_latency(P);
  localparam int WATCHDOG = (BLOCKS + 4) * FFT_T + LATENCY + 100;

  logic              clk;
  logic              rst_n;
  logic              start;
  cplx_t [FFT_W-1:0] data_in;
  logic              out_start;
  logic              out_tag;
  cplx_t [FFT_W-1:0] data_out;

  gsv_cdc_fft #(
      .P      (P),
      .INVERSE(INVERSE),
      .TAG_W  (1)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_start(start),
      .i_tag  (1'b1),
      .i_data (data_in),
      .o_start(out_start),
      .o_tag  (out_tag),
      .o_data (data_out)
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
  // Stimulus and capture
  // ---------------------------------------------------------------------------
  string in_name;
  string out_name;
  int    in_file;
  int    out_file;
  int    checks;
  int    errors;
  int    out_cycle;
  int    out_blocks;

  initial begin
    cycle = 0;
    checks = 0;
    errors = 0;
    out_cycle = -1;
    out_blocks = 0;
    if (!$value$plusargs("in=%s", in_name)) $fatal(1, "no +in file");
    if (!$value$plusargs("out=%s", out_name)) $fatal(1, "no +out file");
    in_file  = $fopen(in_name, "r");
    out_file = $fopen(out_name, "w");
    if (in_file == 0 || out_file == 0) $fatal(1, "cannot open the data files");

    rst_n   = 1'b0;
    start   = 1'b0;
    data_in = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    for (int b = 0; b < BLOCKS + 2; b++) begin
      for (int t = 0; t < FFT_T; t++) begin
        start <= (t == 0);
        for (int l = 0; l < FFT_W; l++) begin
          int re;
          int im;
          if (b < BLOCKS) begin
            if ($fscanf(in_file, "%d %d", re, im) != 2) $fatal(1, "short input file");
          end else begin
            re = 0;
            im = 0;
          end
          data_in[l].re <= DATA_W'(re);
          data_in[l].im <= DATA_W'(im);
        end
        @(posedge clk);
      end
    end
    start <= 1'b0;
    repeat (LATENCY + 4) @(posedge clk);

    if (out_blocks < BLOCKS) begin
      $error("only %0d of %0d blocks left the core", out_blocks, BLOCKS);
      errors++;
    end
    $fclose(out_file);
    if (errors == 0 && checks > 0) $display("TEST PASSED: %0d checks", checks);
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (out_start) begin
        out_cycle = 0;
        checks++;
        if (out_tag !== 1'b1) begin
          $error("tag lost at cycle %0d", cycle);
          errors++;
        end
      end
      if (out_cycle >= 0 && out_blocks < BLOCKS) begin
        if ($isunknown(data_out)) begin
          $error("unknown output at cycle %0d", cycle);
          errors++;
        end
        for (int l = 0; l < FFT_W; l++) begin
          $fwrite(out_file, "%0d %0d\n", int'(data_out[l].re), int'(data_out[l].im));
        end
        out_cycle++;
        if (out_cycle == FFT_T) begin
          out_cycle = -1;
          out_blocks++;
        end
      end
    end
  end

endmodule
