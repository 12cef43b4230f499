// =============================================================================
// tb_gsv_slot_window.sv : slot window against a symbol stream
// =============================================================================

module tb_gsv_slot_window #(
    parameter int P = 16,
    parameter int H = 9
);

  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int W = 16;
  localparam int BEATS = 4000;

  logic clk = 0;
  always #2 clk = ~clk;

  logic                      rst_n;
  logic                      valid;
  logic [COUNT_W-1:0]        count;
  logic [  SLOTS-1:0][W-1:0] data;
  logic [H+SLOTS-1:0][W-1:0] window;

  gsv_slot_window #(
      .P(P),
      .H(H),
      .W(W)
  ) u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_valid (valid),
      .i_count (count),
      .i_data  (data),
      .o_window(window)
  );

  int errors = 0;
  int checks = 0;
  logic [W-1:0] stream[$];
  int next_symbol = 1;

  // ---------------------------------------------------------------------------
  // Stimulus, checked before each clock edge
  // ---------------------------------------------------------------------------
  initial begin
    rst_n = 0;
    valid = 0;
    count = COUNT_W'(P);
    data  = '0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    for (int h = 0; h < H; h++) stream.push_back('0);
    for (int b = 0; b < BEATS; b++) begin
      int n;
      valid = $urandom_range(5) != 0;
      n = P - 1 + int'($urandom_range(2));
      count = COUNT_W'(n);
      for (int s = 0; s < SLOTS; s++) data[s] = W'($urandom);
      if (valid) begin
        for (int s = 0; s < n; s++) data[s] = W'(next_symbol + s);
      end
      #1;
      for (int h = 0; h < H; h++) begin
        checks++;
        if (window[h] !== stream[stream.size()-H+h]) begin
          errors++;
          $error("beat %0d history %0d is %h expected %h", b, h, window[h],
                 stream[stream.size()-H+h]);
        end
      end
      for (int s = 0; s < SLOTS; s++) begin
        checks++;
        if (window[H+s] !== data[s]) begin
          errors++;
          $error("beat %0d slot %0d is %h expected %h", b, s, window[H+s], data[s]);
        end
      end
      if (valid) begin
        for (int s = 0; s < n; s++) stream.push_back(W'(next_symbol + s));
        next_symbol += n;
      end
      if (b == BEATS / 2) begin
        rst_n = 0;
        @(negedge clk);
        rst_n = 1;
        valid = 0;
        for (int h = 0; h < H; h++) stream.push_back('0);
      end
      @(negedge clk);
    end
    if (errors == 0 && checks > 0) $display("TEST PASSED: %0d checks", checks);
    else $error("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

  initial begin
    repeat (4 * BEATS) @(posedge clk);
    $fatal(1, "watchdog");
  end

endmodule
