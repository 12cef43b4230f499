// =============================================================================
// tb_gsv_arith.sv : adder tree and prefix network against sums
// =============================================================================

module tb_gsv_arith #(
    parameter int N = 17
);

  localparam int IN_W = 10;
  localparam int OUT_W = IN_W + $clog2(N);
  localparam int WRAP_W = IN_W - 2;
  localparam int PRE_W = 3;
  localparam int VECTORS = 5000;

  logic clk = 0;
  always #1 clk = ~clk;

  logic [     N-1:0][ IN_W-1:0] tree_in;
  logic [ OUT_W-1:0]            tree_sum;
  logic [WRAP_W-1:0]            wrap_sum;
  logic [     N-1:0][PRE_W-1:0] pre_in;
  logic [     N-1:0][PRE_W-1:0] pre_out;

  gsv_adder_tree #(
      .N    (N),
      .IN_W (IN_W),
      .OUT_W(OUT_W)
  ) u_tree (
      .i_clk(clk),
      .i_in (tree_in),
      .o_sum(tree_sum)
  );

  gsv_adder_tree #(
      .N    (N),
      .IN_W (IN_W),
      .OUT_W(WRAP_W)
  ) u_wrap (
      .i_clk(clk),
      .i_in (tree_in),
      .o_sum(wrap_sum)
  );

  gsv_prefix #(
      .N(N),
      .W(PRE_W)
  ) u_prefix (
      .i_clk   (clk),
      .i_in    (pre_in),
      .o_prefix(pre_out)
  );

  int errors = 0;
  int checks = 0;
  int cycle = 0;
  longint tree_q[$];
  logic [N-1:0][PRE_W-1:0] pre_q[$];

  // ---------------------------------------------------------------------------
  // Stimulus and expected sums
  // ---------------------------------------------------------------------------
  initial begin
    for (int v = 0; v < VECTORS; v++) begin
      longint sum;
      logic [PRE_W-1:0] run;
      logic [N-1:0][PRE_W-1:0] expect_prefix;
      sum = 0;
      run = '0;
      for (int i = 0; i < N; i++) begin
        case (v % 3)
          0: tree_in[i] = IN_W'($urandom);
          1: tree_in[i] = {1'b0, {(IN_W - 1) {1'b1}}};
          default: tree_in[i] = {1'b1, {(IN_W - 1) {1'b0}}};
        endcase
        pre_in[i] = PRE_W'($urandom);
        sum += longint'($signed(tree_in[i]));
        run += pre_in[i];
        expect_prefix[i] = run;
      end
      tree_q.push_back(sum);
      pre_q.push_back(expect_prefix);
      @(negedge clk);
    end
  end

  // ---------------------------------------------------------------------------
  // Check after each cell's own latency
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= u_tree.LATENCY && tree_q.size() > 0 && cycle - u_tree.LATENCY < VECTORS) begin
      longint want;
      want = tree_q.pop_front();
      checks++;
      if ($signed(tree_sum) != want) begin
        errors++;
        $error("tree sum %0d expected %0d", $signed(tree_sum), want);
      end
      if (wrap_sum != WRAP_W'(want)) begin
        errors++;
        $error("wrapped sum %h expected %h", wrap_sum, WRAP_W'(want));
      end
    end
    if (cycle >= u_prefix.LATENCY && pre_q.size() > 0 && cycle - u_prefix.LATENCY < VECTORS) begin
      logic [N-1:0][PRE_W-1:0] want;
      want = pre_q.pop_front();
      checks++;
      if (pre_out !== want) begin
        errors++;
        $error("prefix %h expected %h", pre_out, want);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  initial begin
    repeat (VECTORS + 20) @(posedge clk);
    if (tree_q.size() != 0 || pre_q.size() != 0) begin
      errors++;
      $error("results missing");
    end
    if (errors == 0 && checks > 0) $display("TEST PASSED: %0d checks", checks);
    else $error("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

  initial begin
    repeat (10 * VECTORS) @(posedge clk);
    $fatal(1, "watchdog");
  end

endmodule
