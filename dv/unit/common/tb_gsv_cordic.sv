// =============================================================================
// tb_gsv_cordic.sv : CORDIC angle and magnitude against real arithmetic
// =============================================================================

module tb_gsv_cordic #(
    parameter int IN_W    = 12,
    parameter int ANGLE_W = 16,
    parameter int MAG_W   = 14
);

  localparam int VECTORS = 20000;
  localparam real PI = 3.14159265358979;
  localparam real GAIN = 1.64676025812107;
  localparam real ANGLE_TOL = 2.0;  // LSB
  localparam real MAG_TOL = 2.0;  // LSB
  localparam int FRAC = (ANGLE_W - IN_W + 4 > 2) ? ANGLE_W - IN_W + 4 : 2;
  localparam real SLOPE = (ANGLE_W - 1) * (2.0 ** -FRAC);  // rad x |z|

  logic clk = 0;
  always #1 clk = ~clk;

  logic               rst_n;
  logic               valid;
  logic [   IN_W-1:0] re;
  logic [   IN_W-1:0] im;
  logic               out_valid;
  logic [ANGLE_W-1:0] angle;
  logic [  MAG_W-1:0] mag;

  gsv_cordic #(
      .IN_W   (IN_W),
      .ANGLE_W(ANGLE_W),
      .MAG_W  (MAG_W)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(valid),
      .i_re   (re),
      .i_im   (im),
      .o_valid(out_valid),
      .o_angle(angle),
      .o_mag  (mag)
  );

  int errors = 0;
  int checks = 0;
  int sent = 0;
  real angle_q[$];
  real mag_q[$];
  real tol_q[$];
  int in_q[$];
  int latency_seen = -1;
  int cycle = 0;
  int first_cycle = -1;

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  initial begin
    rst_n = 0;
    valid = 0;
    re = '0;
    im = '0;
    repeat (4) @(negedge clk);
    rst_n = 1;
    repeat (VECTORS) begin
      int a;
      int b;
      case ($urandom_range(
          3
      ))
        0: begin
          a = -(1 << (IN_W - 1)) + int'($urandom_range((1 << IN_W) - 1));
          b = -(1 << (IN_W - 1)) + int'($urandom_range((1 << IN_W) - 1));
        end
        1: begin
          a = $urandom_range(1) ? (1 << (IN_W - 1)) - 1 : -(1 << (IN_W - 1));
          b = -(1 << (IN_W - 1)) + int'($urandom_range((1 << IN_W) - 1));
        end
        2: begin
          a = -(1 << (IN_W - 1)) + int'($urandom_range((1 << IN_W) - 1));
          b = $urandom_range(1) ? (1 << (IN_W - 1)) - 1 : -(1 << (IN_W - 1));
        end
        default: begin
          a = int'($urandom_range(40)) - 20;
          b = int'($urandom_range(40)) - 20;
          if (a == 0 && b == 0) a = 1;
        end
      endcase
      valid = $urandom_range(4) != 0;
      re = IN_W'(a);
      im = IN_W'(b);
      if (valid) begin
        real phase;
        phase = $atan2(real'(b), real'(a)) / (2.0 * PI);
        angle_q.push_back(phase * (2.0 ** ANGLE_W));
        in_q.push_back(a);
        in_q.push_back(b);
        tol_q.push_back(ANGLE_TOL + (2.0 ** ANGLE_W) / (2.0 * PI) * SLOPE / $sqrt(
                        real'(a) * a + real'(b) * b));
        mag_q.push_back(GAIN * $sqrt(real'(a) * a + real'(b) * b) * (2.0 ** (MAG_W - IN_W - 1)));
        if (first_cycle < 0) first_cycle = cycle;
        sent++;
      end
      @(negedge clk);
    end
    valid = 0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Check, angle modulo one turn
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      real want_angle;
      real want_mag;
      real diff;
      real tol;
      int  in_re;
      int  in_im;
      if (latency_seen < 0) latency_seen = cycle - first_cycle;
      want_angle = angle_q.pop_front();
      want_mag = mag_q.pop_front();
      tol = tol_q.pop_front();
      in_re = in_q.pop_front();
      in_im = in_q.pop_front();
      diff = real'($signed(angle)) - want_angle;
      while (diff > (2.0 ** (ANGLE_W - 1))) diff -= 2.0 ** ANGLE_W;
      while (diff < -(2.0 ** (ANGLE_W - 1))) diff += 2.0 ** ANGLE_W;
      checks++;
      if (diff > tol || diff < -tol) begin
        errors++;
        $error("(%0d, %0d): angle %0d expected %f", in_re, in_im, $signed(angle), want_angle);
      end
      if (real'(mag) - want_mag > MAG_TOL || want_mag - real'(mag) > MAG_TOL) begin
        errors++;
        $error("(%0d, %0d): magnitude %0d expected %f", in_re, in_im, mag, want_mag);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  initial begin
    wait (sent == VECTORS || cycle > 10 * VECTORS);
    repeat (ANGLE_W + 10) @(posedge clk);
    if (angle_q.size() != 0) begin
      errors++;
      $error("%0d results missing", angle_q.size());
    end
    if (latency_seen != u_dut.LATENCY) begin
      errors++;
      $error("latency %0d, cell states %0d", latency_seen, u_dut.LATENCY);
    end
    if (errors == 0 && checks > 0) $display("TEST PASSED: %0d checks", checks);
    else $error("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

  initial begin
    repeat (20 * VECTORS) @(posedge clk);
    $fatal(1, "watchdog");
  end

endmodule
