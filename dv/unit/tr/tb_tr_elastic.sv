// =============================================================================
// tb_tr_elastic.sv : elastic stage with sequence-tagged samples
// =============================================================================

module tb_tr_elastic #(
    parameter int P = 16
);

  localparam int W = 24;
  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int IN_N = 2 * P + 1;
  localparam int CNT_W = $clog2(2 * P + 2);
  localparam int WATCHDOG = 200000;

  logic clk = 0;
  always #1 clk = ~clk;

  logic                             rst_n;
  logic                             in_valid;
  logic [  CNT_W-1:0]               in_count;
  logic [   IN_N-1:0][W-1:0]        in_data;
  logic                             out_valid;
  logic [COUNT_W-1:0]               out_count;
  logic [  SLOTS-1:0][  1:0][W-1:0] out_data;
  logic [        2:0]               fill;
  logic                             held;
  logic                             err;

  gsv_tr_elastic #(
      .P(P),
      .W(W)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .i_count(in_count),
      .i_data (in_data),
      .o_valid(out_valid),
      .o_count(out_count),
      .o_data (out_data),
      .o_fill (fill),
      .o_held (held),
      .o_err  (err)
  );

  int errors = 0;
  int checks = 0;
  int cycle = 0;
  int in_seq = 0;
  int out_seq = 0;
  int written = 0;
  int read = 0;
  int expect_err = 0;
  int resync = 0;
  int back_to_back = 0;
  int last_out = 0;
  int count_seen[3] = '{0, 0, 0};

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // ---------------------------------------------------------------------------
  // Output check, every sample carries the next sequence number
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      checks++;
      if (out_count < COUNT_W'(P - 1) || out_count > COUNT_W'(P + 1)) begin
        errors++;
        $error("count %0d out of range", out_count);
      end else begin
        count_seen[int'(out_count)-(P-1)]++;
      end
      if ((int'(out_count) == P - 1 && last_out == P + 1) ||
          (int'(out_count) == P + 1 && last_out == P - 1))
        back_to_back++;
      last_out = int'(out_count);
      for (int s = 0; s < SLOTS; s++) begin
        for (int h = 0; h < 2; h++) begin
          if (2 * s + h < 2 * int'(out_count)) begin
            checks++;
            if (out_data[s][h] != W'(out_seq)) begin
              errors++;
              $error("slot %0d sample %0d: got %0d, expected %0d", s, h, out_data[s][h], out_seq);
            end
            out_seq++;
            read++;
          end
        end
      end
    end
    if (rst_n && err) begin
      checks++;
      if (expect_err == 0) begin
        errors++;
        $error("unexpected elastic error");
      end else begin
        expect_err--;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic drive(int count, bit valid);
    in_valid = valid;
    in_count = CNT_W'(count);
    for (int i = 0; i < IN_N; i++) in_data[i] = W'(in_seq + i);
    @(posedge clk);
    #0;
    if (valid && count >= 2 * P - 1 && count <= 2 * P + 1) begin
      in_seq += count;
      written += count;
    end
    @(negedge clk);
  endtask

  initial begin
    int count;
    rst_n    = 0;
    in_valid = 0;
    in_count = '0;
    in_data  = '0;
    repeat (4) @(negedge clk);
    rst_n = 1;

    // Random legal counts, back to back extremes and gaps
    for (int beat = 0; beat < 20000; beat++) begin
      case ($urandom_range(
          9
      ))
        0, 1: count = 2 * P - 1;
        2, 3: count = 2 * P + 1;
        default: count = 2 * P;
      endcase
      drive(count, $urandom_range(15) != 0);
    end
    for (int beat = 0; beat < 200; beat++) drive((beat % 2 == 0) ? 2 * P - 1 : 2 * P + 1, 1'b1);
    drive(2 * P, 1'b0);
    @(negedge clk);

    // Illegal count, the stage recentres and resumes from the next beat
    if (in_seq - out_seq != int'(fill)) begin
      errors++;
      $error("before recentre: %0d pending, fill %0d", in_seq - out_seq, fill);
    end
    expect_err = 1;
    drive(2 * P + 2, 1'b1);
    in_valid = 0;
    @(negedge clk);
    out_seq = in_seq;
    for (int beat = 0; beat < 500; beat++) drive(2 * P - 1 + $urandom_range(2), 1'b1);

    // Reset in mid-traffic
    rst_n = 0;
    drive(2 * P, 1'b1);
    drive(2 * P, 1'b1);
    rst_n = 1;
    in_valid = 0;
    @(negedge clk);
    out_seq = in_seq;
    for (int beat = 0; beat < 2000; beat++)
    drive(2 * P - 1 + $urandom_range(2), $urandom_range(7) != 0);
    drive(2 * P, 1'b0);
    repeat (3) @(negedge clk);

    // Nothing left behind beyond the buffered samples
    checks++;
    if (in_seq - out_seq != int'(fill)) begin
      errors++;
      $error("end: %0d samples pending, fill %0d", in_seq - out_seq, fill);
    end
    checks++;
    if (count_seen[0] == 0 || count_seen[2] == 0 || back_to_back == 0) begin
      errors++;
      $error("counts seen %0d %0d %0d, back to back %0d", count_seen[0], count_seen[1],
             count_seen[2], back_to_back);
    end
    checks++;
    if (expect_err != 0) begin
      errors++;
      $error("elastic error not raised on an illegal count");
    end
    $display("counts P-1 %0d, P %0d, P+1 %0d, P-1/P+1 back to back %0d", count_seen[0],
             count_seen[1], count_seen[2], back_to_back);
    if (errors == 0 && checks > 0) $display("TEST PASSED: %0d checks", checks);
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
