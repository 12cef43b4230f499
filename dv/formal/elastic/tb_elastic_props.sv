// =============================================================================
// tb_elastic_props.sv : random traffic through the elastic stage harness
// =============================================================================

module tb_elastic_props #(
    parameter int P = 16,
    parameter int W = 8
);

  localparam int CNT_W = $clog2(2 * P + 2);
  localparam int CYCLES = 20000;
  localparam int WATCHDOG = CYCLES + 1000;

  logic             clk = 1'b0;
  logic             rst_n;
  logic             valid;
  logic [CNT_W-1:0] count;

  always #5 clk = ~clk;

  gsv_tr_elastic_formal #(
      .P(P),
      .W(W)
  ) u_harness (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(valid),
      .i_count(count)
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
  int beats = 0;
  int short_beats = 0;
  int long_beats = 0;

  always @(posedge clk) begin
    if (rst_n && u_harness.o_valid) begin
      beats <= beats + 1;
      if (int'(u_harness.o_count) == P - 1) short_beats <= short_beats + 1;
      if (int'(u_harness.o_count) == P + 1) long_beats <= long_beats + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Phases lean towards short or long input beats, so that the fill runs to
  // both ends, and a reset falls every 3,000 cycles.
  task automatic drive(input int short_pct, input int long_pct);
    int pick;
    pick = $urandom_range(0, 99);
    valid <= ($urandom_range(0, 9) != 0);
    if (pick < short_pct) count <= CNT_W'(2 * P - 1);
    else if (pick < short_pct + long_pct) count <= CNT_W'(2 * P + 1);
    else count <= CNT_W'(2 * P);
  endtask

  initial begin
    rst_n = 1'b0;
    valid = 1'b0;
    count = CNT_W'(2 * P);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      case ((cycle / 400) % 4)
        0: drive(10, 10);
        1: drive(60, 5);
        2: drive(5, 60);
        default: drive(45, 45);
      endcase
      rst_n <= (cycle % 3000 < 2997);
      @(posedge clk);
    end

    $display("%0d beats out, %0d of P - 1 and %0d of P + 1 symbols", beats, short_beats,
             long_beats);
    if (beats > 0 && short_beats > 0 && long_beats > 0 && u_harness.failures == 0)
      $display("TEST PASSED: %0d beats checked", beats);
    else $error("%0d property failures, or no short or long beat", u_harness.failures);
    $finish;
  end

endmodule
