// =============================================================================
// tb_gsv_arith.sv : adder tree, prefix networks and split adds against sums
// =============================================================================

module tb_gsv_arith #(
    parameter int N = 17
);

  localparam int IN_W = 10;
  localparam int OUT_W = IN_W + $clog2(N);
  localparam int WRAP_W = IN_W - 2;
  localparam int PRE_W = 3;
  localparam int SPLIT_W = 36;
  localparam int VECTORS = 5000;

  logic clk = 0;
  always #1 clk = ~clk;

  logic [      N-1:0][   IN_W-1:0] tree_in;
  logic [  OUT_W-1:0]              tree_sum;
  logic [ WRAP_W-1:0]              wrap_sum;
  logic [      N-1:0][  PRE_W-1:0] pre_in;
  logic [      N-1:0][  PRE_W-1:0] pre_out;
  logic [      N-1:0][SPLIT_W-1:0] split_in;
  logic [      N-1:0][SPLIT_W-1:0] split_out;
  logic [SPLIT_W-1:0]              add_a;
  logic [SPLIT_W-1:0]              add_b;
  logic [SPLIT_W-1:0]              add_sum;
  logic [SPLIT_W-1:0]              add_difference;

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

  gsv_prefix_split #(
      .N(N),
      .W(SPLIT_W)
  ) u_split (
      .i_clk   (clk),
      .i_in    (split_in),
      .o_prefix(split_out)
  );

  gsv_add_split #(
      .W       (SPLIT_W),
      .SUBTRACT(1'b0)
  ) u_add (
      .i_clk(clk),
      .i_a  (add_a),
      .i_b  (add_b),
      .o_sum(add_sum)
  );

  gsv_add_split #(
      .W       (SPLIT_W),
      .SUBTRACT(1'b1)
  ) u_subtract (
      .i_clk(clk),
      .i_a  (add_a),
      .i_b  (add_b),
      .o_sum(add_difference)
  );

  int errors = 0;
  int checks = 0;
  int cycle = 0;
  longint tree_q[$];
  logic [N-1:0][PRE_W-1:0] pre_q[$];
  logic [N-1:0][SPLIT_W-1:0] split_q[$];
  logic [1:0][SPLIT_W-1:0] add_q[$];

  // ---------------------------------------------------------------------------
  // Stimulus and expected sums
  // ---------------------------------------------------------------------------
  initial begin
    for (int v = 0; v < VECTORS; v++) begin
      longint sum;
      logic [PRE_W-1:0] run;
      logic [N-1:0][PRE_W-1:0] expect_prefix;
      logic [SPLIT_W-1:0] split_run;
      logic [N-1:0][SPLIT_W-1:0] expect_split;
      sum = 0;
      run = '0;
      split_run = '0;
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

        // Every third vector carries out of each low half
        split_in[i] = SPLIT_W'({$urandom, $urandom});
        if (v % 3 == 1) split_in[i][SPLIT_W/2-1:0] = '1;
        split_run += split_in[i];
        expect_split[i] = split_run;
      end
      add_a = SPLIT_W'({$urandom, $urandom});
      add_b = (v % 3 == 1) ? ~add_a : SPLIT_W'({$urandom, $urandom});
      tree_q.push_back(sum);
      pre_q.push_back(expect_prefix);
      split_q.push_back(expect_split);
      add_q.push_back({SPLIT_W'(add_a - add_b), SPLIT_W'(add_a + add_b)});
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
    if (cycle >= u_split.LATENCY && split_q.size() > 0 && cycle - u_split.LATENCY < VECTORS) begin
      logic [N-1:0][SPLIT_W-1:0] want;
      want = split_q.pop_front();
      checks++;
      if (split_out !== want) begin
        errors++;
        $error("split prefix %h expected %h", split_out, want);
      end
    end
    if (cycle >= u_add.LATENCY && add_q.size() > 0 && cycle - u_add.LATENCY < VECTORS) begin
      logic [1:0][SPLIT_W-1:0] want;
      want = add_q.pop_front();
      checks++;
      if (add_sum !== want[0] || add_difference !== want[1]) begin
        errors++;
        $error("split sum %h and difference %h expected %h and %h", add_sum, add_difference,
               want[0], want[1]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  initial begin
    repeat (VECTORS + 20) @(posedge clk);
    if (tree_q.size() != 0 || pre_q.size() != 0 || split_q.size() != 0 || add_q.size() != 0) begin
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
