// =============================================================================
// gsv_cpe_joint.sv : joint stage 1 sum of both polarizations
// =============================================================================

module gsv_cpe_joint
  import gsv_carrier_pkg::*;
#(
    parameter int P     = 16,
    parameter int SUM_W = 24
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_valid,
    input  logic                   i_joint,
    input  logic [ P:0][SUM_W-1:0] i_x_re,
    input  logic [ P:0][SUM_W-1:0] i_x_im,
    input  logic [ P:0][SUM_W-1:0] i_y_re,
    input  logic [ P:0][SUM_W-1:0] i_y_im,
    output logic [ P:0][SUM_W-1:0] o_x_re,
    output logic [ P:0][SUM_W-1:0] o_x_im,
    output logic [ P:0][SUM_W-1:0] o_y_re,
    output logic [ P:0][SUM_W-1:0] o_y_im,
    output logic [15:0]            o_offset
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // The sums are cut to 16 bits for the rotation, and the joint sum is
  // returned at half scale so that it fits SUM_W.
  localparam int SLOTS = P + 1;
  localparam int CUT = SUM_W - 16;
  localparam int ROT_LAT = ROTATE_LAT;
  localparam int ANGLE_W = 16;
  localparam int CROSS_W = 26;
  localparam int LEAK = 4;
  /* verilator lint_off UNUSEDPARAM */  // documented latency
  localparam int LATENCY = JOINT_LAT;
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Cut sums and the offset in use
  // ---------------------------------------------------------------------------
  logic signed [  SLOTS-1:0][15:0] x_cut_r;
  logic signed [  SLOTS-1:0][15:0] y_cut_r;
  logic        [ANGLE_W-1:0]       offset_r;
  logic        [ANGLE_W-1:0]       offset_cut_r;
  logic                            joint_r;
  logic                            valid_cut_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      x_cut_r[i] <= 16'(i_x_re[i] >> CUT);
      y_cut_r[i] <= 16'(i_y_re[i] >> CUT);
    end
  end

  logic signed [SLOTS-1:0][15:0] x_cut_im_r;
  logic signed [SLOTS-1:0][15:0] y_cut_im_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      x_cut_im_r[i] <= 16'(i_x_im[i] >> CUT);
      y_cut_im_r[i] <= 16'(i_y_im[i] >> CUT);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offset_cut_r <= '0;
      joint_r      <= 1'b0;
      valid_cut_r  <= 1'b0;
    end else begin
      offset_cut_r <= i_joint ? offset_r : '0;
      joint_r      <= i_joint;
      valid_cut_r  <= i_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Y sum turned onto X by the offset
  // ---------------------------------------------------------------------------
  logic signed [SLOTS-1:0][16:0] y_turn_re;
  logic signed [SLOTS-1:0][16:0] y_turn_im;
  logic signed [SLOTS-1:0][15:0] x_turn_re;
  logic signed [SLOTS-1:0][15:0] x_turn_im;

  for (genvar i = 0; i < SLOTS; i++) begin : g_turn
    logic signed [0:0][16:0] turn_re;
    logic signed [0:0][16:0] turn_im;

    gsv_carrier_rotate #(
        .NUM    (1),
        .IN_W   (16),
        .OUT_W  (17),
        .PHASE_W(ANGLE_W),
        .INVERSE(1'b1)
    ) u_rotate (
        .i_clk  (i_clk),
        .i_phase(offset_cut_r),
        .i_re   (y_cut_r[i]),
        .i_im   (y_cut_im_r[i]),
        .o_re   (turn_re),
        .o_im   (turn_im)
    );

    assign y_turn_re[i] = turn_re[0];
    assign y_turn_im[i] = turn_im[0];
  end

  gsv_carrier_delay #(
      .W(SLOTS * 32),
      .N(ROT_LAT)
  ) u_delay_x (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data ({x_cut_r, x_cut_im_r}),
      .o_data ({x_turn_re, x_turn_im})
  );

  // ---------------------------------------------------------------------------
  // Outputs, own sums or the joint sum
  // ---------------------------------------------------------------------------
  logic [  SLOTS-1:0][SUM_W-1:0] x_re_own;
  logic [  SLOTS-1:0][SUM_W-1:0] x_im_own;
  logic [  SLOTS-1:0][SUM_W-1:0] y_re_own;
  logic [  SLOTS-1:0][SUM_W-1:0] y_im_own;
  logic                          joint_out;
  logic [ANGLE_W-1:0]            offset_out;

  gsv_carrier_delay #(
      .W(4 * SLOTS * SUM_W),
      .N(1 + ROT_LAT)
  ) u_delay_own (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data ({i_x_re, i_x_im, i_y_re, i_y_im}),
      .o_data ({x_re_own, x_im_own, y_re_own, y_im_own})
  );

  gsv_carrier_delay #(
      .W    (1 + ANGLE_W),
      .N    (ROT_LAT),
      .RESET(1'b1)
  ) u_delay_joint (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data ({joint_r, offset_cut_r}),
      .o_data ({joint_out, offset_out})
  );

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      logic signed [17:0] joint_re;
      logic signed [17:0] joint_im;
      joint_re = 18'($signed(x_turn_re[i])) + 18'($signed(y_turn_re[i]));
      joint_im = 18'($signed(x_turn_im[i])) + 18'($signed(y_turn_im[i]));
      if (joint_out) begin
        o_x_re[i] <= SUM_W'(joint_re) <<< (CUT - 1);
        o_x_im[i] <= SUM_W'(joint_im) <<< (CUT - 1);
        o_y_re[i] <= SUM_W'(joint_re) <<< (CUT - 1);
        o_y_im[i] <= SUM_W'(joint_im) <<< (CUT - 1);
      end else begin
        o_x_re[i] <= x_re_own[i];
        o_x_im[i] <= x_im_own[i];
        o_y_re[i] <= y_re_own[i];
        o_y_im[i] <= y_im_own[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_offset <= '0;
    else o_offset <= offset_out;
  end

  // ---------------------------------------------------------------------------
  // Offset tracking from slot 0 of every beat, 4 (phi_x - phi_y)
  // ---------------------------------------------------------------------------
  // The cross product is averaged with a leak of 2^-LEAK per beat. The average
  // is read one beat late, which the slow leak tolerates.
  logic signed [       31:0] cross_re_r;
  logic signed [       31:0] cross_im_r;
  logic signed [       31:0] cross_rr_r;
  logic signed [       31:0] cross_ii_r;
  logic signed [       31:0] cross_ir_r;
  logic signed [       31:0] cross_ri_r;
  logic                      valid_cross_r;
  logic                      valid_sum_r;
  logic signed [CROSS_W-1:0] step_re_r;
  logic signed [CROSS_W-1:0] step_im_r;
  logic                      valid_step_r;
  logic signed [CROSS_W-1:0] average_re_r;
  logic signed [CROSS_W-1:0] average_im_r;

  always_ff @(posedge i_clk) begin
    cross_rr_r <= $signed(x_cut_r[0]) * $signed(y_cut_r[0]);
    cross_ii_r <= $signed(x_cut_im_r[0]) * $signed(y_cut_im_r[0]);
    cross_ir_r <= $signed(x_cut_im_r[0]) * $signed(y_cut_r[0]);
    cross_ri_r <= $signed(x_cut_r[0]) * $signed(y_cut_im_r[0]);
    cross_re_r <= (cross_rr_r >>> 1) + (cross_ii_r >>> 1);
    cross_im_r <= (cross_ir_r >>> 1) - (cross_ri_r >>> 1);
    step_re_r  <= CROSS_W'(((cross_re_r >>> 7) - 32'(average_re_r)) >>> LEAK);
    step_im_r  <= CROSS_W'(((cross_im_r >>> 7) - 32'(average_im_r)) >>> LEAK);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_cross_r <= 1'b0;
      valid_sum_r   <= 1'b0;
      valid_step_r  <= 1'b0;
      average_re_r  <= '0;
      average_im_r  <= '0;
    end else begin
      valid_cross_r <= valid_cut_r;
      valid_sum_r   <= valid_cross_r;
      valid_step_r  <= valid_sum_r;
      if (valid_step_r) begin
        average_re_r <= average_re_r + step_re_r;
        average_im_r <= average_im_r + step_im_r;
      end
    end
  end

  logic               angle_valid;
  logic [ANGLE_W-1:0] angle;
  /* verilator lint_off UNUSEDSIGNAL */  // the magnitude is not needed
  logic [        7:0] angle_mag;
  /* verilator lint_on UNUSEDSIGNAL */

  gsv_cordic #(
      .IN_W   (CROSS_W),
      .ANGLE_W(ANGLE_W),
      .MAG_W  (8)
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(1'b1),
      .i_re   (average_re_r),
      .i_im   (average_im_r),
      .o_valid(angle_valid),
      .o_angle(angle),
      .o_mag  (angle_mag)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) offset_r <= '0;
    else if (angle_valid) offset_r <= angle;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_offset_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_offset));
  a_offset_zero_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !joint_r |-> offset_cut_r == '0);

endmodule
