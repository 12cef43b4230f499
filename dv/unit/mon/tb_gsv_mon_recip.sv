// =============================================================================
// tb_gsv_mon_recip.sv : reciprocal engine against integer division
// =============================================================================

module tb_gsv_mon_recip;

  localparam int VALUES = 3000;
  localparam int MAX_WAIT = 200;

  logic clk = 0;
  always #2 clk = ~clk;

  logic        rst_n;
  logic        start;
  logic [23:0] value;
  logic        busy;
  logic        done;
  logic [15:0] recip;

  gsv_mon_recip u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_start(start),
      .i_value(value),
      .o_busy (busy),
      .o_done (done),
      .o_recip(recip)
  );

  int errors = 0;
  int checks = 0;
  int longest = 0;

  function automatic logic [15:0] expected(logic [23:0] n0);
    longint unsigned v;
    if (n0 <= 24'd256) return 16'hFFFF;
    v = ((64'd1 << 25) + 64'(n0)) / (64'd2 * 64'(n0));
    return (v > 65535) ? 16'hFFFF : 16'(v);
  endfunction

  task automatic run_one(input logic [23:0] n0);
    int wait_cycles;
    @(negedge clk);
    start = 1'b1;
    value = n0;
    @(negedge clk);
    start = 1'b0;
    value = 24'hx;
    wait_cycles = 0;
    while (!done && wait_cycles < MAX_WAIT) begin
      @(negedge clk);
      wait_cycles++;
    end
    if (wait_cycles > longest) longest = wait_cycles;
    checks++;
    if (!done) begin
      errors++;
      $error("no result for %0d", n0);
    end else if (recip !== expected(n0)) begin
      errors++;
      $error("1/%0d gives %0d, expected %0d", n0, recip, expected(n0));
    end
  endtask

  initial begin
    rst_n = 0;
    start = 0;
    value = '0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    for (int e = 0; e < 24; e++) begin
      run_one(24'(1 << e));
      run_one(24'((1 << e) + 1));
      run_one(24'((1 << e) - 1));
    end
    run_one(24'd0);
    run_one(24'd257);
    run_one(24'd255);
    run_one(24'hFFFFFF);
    for (int i = 0; i < VALUES; i++) begin
      case (i % 3)
        0: run_one(24'($urandom));
        1: run_one(24'($urandom_range(257, 200000)));
        default: run_one(24'($urandom) >> $urandom_range(0, 23));
      endcase
    end
    $display("longest computation %0d cycles", longest);
    if (errors == 0 && checks > 0) $display("TEST PASSED: %0d checks", checks);
    else $error("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

  initial begin
    repeat ((VALUES + 100) * (MAX_WAIT + 4)) @(posedge clk);
    $fatal(1, "watchdog");
  end

endmodule
