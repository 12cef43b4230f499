// =============================================================================
// tb_tr_ted.sv : detector S-curve over polarization state and DGD
// =============================================================================

module tb_tr_ted
  import gsv_pkg::*;
#(
    parameter int P = 16
);

  localparam int IN_N = 2 * P + 1;
  localparam int CNT_W = $clog2(2 * P + 2);
  localparam int ANGLE_W = 12;
  localparam int DET_W = 16;
  localparam int WORD_W = 11 + 2 * IN_N * 2 * SMP_W;
  localparam int MAX_BEATS = 8192;
  localparam int MAX_CASES = 128;

  logic clk = 0;
  always #1 clk = ~clk;

  logic                      rst_n;
  logic                      valid;
  logic        [  CNT_W-1:0] count;
  logic                      parity;
  smp_t        [   IN_N-1:0] in_x;
  smp_t        [   IN_N-1:0] in_y;
  logic                      out_valid;
  logic signed [ANGLE_W-1:0] angle;
  logic signed [  DET_W-1:0] det_re;
  logic signed [  DET_W-1:0] det_im;
  logic                      det_valid;

  gsv_tr_ted #(
      .P      (P),
      .ANGLE_W(ANGLE_W),
      .DET_W  (DET_W)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_valid    (valid),
      .i_count    (count),
      .i_parity   (parity),
      .i_x        (in_x),
      .i_y        (in_y),
      .i_gain     (8'd64),
      .o_valid    (out_valid),
      .o_angle    (angle),
      .o_det_re   (det_re),
      .o_det_im   (det_im),
      .o_det_valid(det_valid)
  );

  logic [WORD_W-1:0] stim[MAX_BEATS];
  int lo[MAX_CASES];
  int hi[MAX_CASES];
  int angles[$];
  int errors = 0;
  int checks = 0;
  int cycle = 0;
  int cases = 0;
  int beats = 0;
  int skip = 0;
  string stim_file;
  string expect_file;
  string result_file;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 20000) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  always @(posedge clk) begin
    if (rst_n && out_valid) angles.push_back(int'(angle));
  end

  initial begin
    int fd;
    int result_fd;
    if (!$value$plusargs("stim=%s", stim_file)) $fatal(1, "+stim missing");
    if (!$value$plusargs("expect=%s", expect_file)) $fatal(1, "+expect missing");
    if (!$value$plusargs("result=%s", result_file)) $fatal(1, "+result missing");
    if (!$value$plusargs("cases=%d", cases)) $fatal(1, "+cases missing");
    if (!$value$plusargs("beats=%d", beats)) $fatal(1, "+beats missing");
    if (!$value$plusargs("skip=%d", skip)) $fatal(1, "+skip missing");
    $readmemh(stim_file, stim);
    fd = $fopen(expect_file, "r");
    for (int c = 0; c < cases; c++) begin
      if ($fscanf(fd, "%d %d", lo[c], hi[c]) != 2) $fatal(1, "expect file short at case %0d", c);
    end
    $fclose(fd);

    rst_n  = 0;
    valid  = 0;
    count  = '0;
    parity = 0;
    in_x   = '0;
    in_y   = '0;
    repeat (4) @(negedge clk);
    rst_n = 1;
    for (int b = 0; b < cases * beats; b++) begin
      logic [WORD_W-1:0] word;
      word   = stim[b];
      valid  = 1'b1;
      count  = CNT_W'(word[2*IN_N*2*SMP_W+:10]);
      parity = word[2*IN_N*2*SMP_W+10];
      for (int i = 0; i < IN_N; i++) begin
        in_x[i] = word[2*SMP_W*i+:2*SMP_W];
        in_y[i] = word[2*SMP_W*(IN_N+i)+:2*SMP_W];
      end
      @(negedge clk);
    end
    valid = 0;
    repeat (100) @(negedge clk);

    result_fd = $fopen(result_file, "w");
    checks++;
    if (angles.size() != cases * beats) begin
      errors++;
      $error("%0d detector outputs for %0d beats", angles.size(), cases * beats);
    end else begin
      for (int c = 0; c < cases; c++) begin
        int sum;
        int mean;
        sum = 0;
        for (int b = skip; b < beats; b++) sum += angles[c*beats+b];
        mean = sum / (beats - skip);
        $fwrite(result_fd, "%0d %0d %0d %0d\n", c, mean, lo[c], hi[c]);
        checks++;
        if (mean < lo[c] || mean > hi[c]) begin
          errors++;
          $error("case %0d: mean angle %0d outside %0d .. %0d (2^-12 T/2)", c, mean, lo[c], hi[c]);
        end
      end
    end
    $fclose(result_fd);
    if (errors == 0 && checks > 0) $display("TEST PASSED: %0d checks", checks);
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
