// =============================================================================
// gsv_cpe_unwrap.sv : quadrant unwrapping as a parallel prefix
// =============================================================================

module gsv_cpe_unwrap
  import gsv_pkg::*;
#(
    parameter int P = 16
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_valid,
    input  logic [$clog2(P + 2)-1:0]       i_count,
    input  logic [              P:0][15:0] i_angle,
    output logic                           o_valid,
    output logic [$clog2(P + 2)-1:0]       o_count,
    output logic [              P:0][15:0] o_phase,
    output logic [              P:0][ 1:0] o_step
);

  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int PREFIX_LAT = $clog2(SLOTS);
  /* verilator lint_off UNUSEDPARAM */  // documented latency
  localparam int LATENCY = 1 + PREFIX_LAT + 2;
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Quadrant increments
  // ---------------------------------------------------------------------------
  // The angle is 4 psi in turns, so round((psi[k-1] - psi[k]) / (pi/2)) is the
  // nearest integer to the angle difference. Half a turn rounds up.
  logic [    SLOTS:0][15:0] window;
  logic [  SLOTS-1:0][ 1:0] step_r;
  logic [  SLOTS-1:0][15:0] angle_r;
  logic                     valid_step_r;
  logic [COUNT_W-1:0]       count_step_r;

  gsv_slot_window #(
      .P(P),
      .H(1),
      .W(16)
  ) u_window (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_valid),
      .i_count (i_count),
      .i_data  (i_angle),
      .o_window(window)
  );

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      logic signed [16:0] diff;
      diff = 17'($signed(window[i])) - 17'($signed(window[i+1]));
      if (!i_valid || COUNT_W'(i) >= i_count) step_r[i] <= 2'd0;
      else if (diff >= 17'sd32768) step_r[i] <= 2'd1;
      else if (diff < -17'sd32768) step_r[i] <= 2'd3;
      else step_r[i] <= 2'd0;
      angle_r[i] <= window[i+1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_step_r <= 1'b0;
      count_step_r <= '0;
    end else begin
      valid_step_r <= i_valid;
      count_step_r <= i_count;
    end
  end

  // ---------------------------------------------------------------------------
  // Prefix of the increments, registered in levels
  // ---------------------------------------------------------------------------
  logic [  SLOTS-1:0][ 1:0] quadrant_prefix;
  logic [  SLOTS-1:0][ 1:0] step_prefix;
  logic [  SLOTS-1:0][15:0] angle_prefix;
  logic                     valid_prefix;
  logic [COUNT_W-1:0]       count_prefix;

  gsv_prefix #(
      .N(SLOTS),
      .W(2)
  ) u_prefix (
      .i_clk   (i_clk),
      .i_in    (step_r),
      .o_prefix(quadrant_prefix)
  );

  gsv_carrier_delay #(
      .W(SLOTS * 18),
      .N(PREFIX_LAT)
  ) u_delay_angle (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data ({step_r, angle_r}),
      .o_data ({step_prefix, angle_prefix})
  );

  gsv_carrier_delay #(
      .W    (1 + COUNT_W),
      .N    (PREFIX_LAT),
      .RESET(1'b1)
  ) u_delay_valid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data ({valid_step_r, count_step_r}),
      .o_data ({valid_prefix, count_prefix})
  );

  // ---------------------------------------------------------------------------
  // Quadrant count, the only state carried across beats
  // ---------------------------------------------------------------------------
  logic [  SLOTS-1:0][ 1:0] quadrant_r;
  logic [  SLOTS-1:0][ 1:0] step_quadrant_r;
  logic [  SLOTS-1:0][15:0] angle_quadrant_r;
  logic [        1:0]       carry_r;
  logic                     valid_quadrant_r;
  logic [COUNT_W-1:0]       count_quadrant_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < SLOTS; i++) quadrant_r[i] <= carry_r + quadrant_prefix[i];
    step_quadrant_r  <= step_prefix;
    angle_quadrant_r <= angle_prefix;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      carry_r          <= '0;
      valid_quadrant_r <= 1'b0;
      count_quadrant_r <= '0;
    end else begin
      if (valid_prefix) carry_r <= carry_r + quadrant_prefix[SLOTS-1];
      valid_quadrant_r <= valid_prefix;
      count_quadrant_r <= count_prefix;
    end
  end

  // ---------------------------------------------------------------------------
  // Unwrapped phase, (q + angle) / 4 turns
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      o_phase[i] <= {quadrant_r[i], 14'd0} + 16'($signed(angle_quadrant_r[i]) >>> 2);
    end
    o_step <= step_quadrant_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
      o_count <= '0;
    end else begin
      o_valid <= valid_quadrant_r;
      o_count <= count_quadrant_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_step_masked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_step_r |-> step_r[SLOTS-1] == 2'd0 || count_step_r == COUNT_W'(SLOTS));
  a_step_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_step_r |-> step_r[0] != 2'd2);

endmodule
