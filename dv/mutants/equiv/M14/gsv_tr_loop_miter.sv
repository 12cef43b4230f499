// =============================================================================
// gsv_tr_loop_miter.sv : timing loop, original against mutant
// =============================================================================

module gsv_tr_loop_miter
  import gsv_pkg::*;
  import gsv_tr_pkg::*;
#(
    parameter int P = 16,
    parameter int ANGLE_W = 12,
    parameter int DET_W = 16
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input tr_ctrl_t                  i_ctrl,
    input logic                      i_err_valid,
    input logic signed [ANGLE_W-1:0] i_err,
    input logic                      i_det_valid,
    input logic signed [  DET_W-1:0] i_det_re,
    input logic signed [  DET_W-1:0] i_det_im
);

  // ---------------------------------------------------------------------------
  // Both copies on the same inputs
  // ---------------------------------------------------------------------------
  logic signed [DELTA_W-1:0] gold_delta;
  logic                      gold_corr_valid;
  logic signed [DELTA_W+2:0] gold_corr;
  logic                      gold_freq_done;
  logic                      gold_locked;
  logic signed [DELTA_W-1:0] gate_delta;
  logic                      gate_corr_valid;
  logic signed [DELTA_W+2:0] gate_corr;
  logic                      gate_freq_done;
  logic                      gate_locked;

  gsv_tr_loop #(
      .P      (P),
      .ANGLE_W(ANGLE_W),
      .DET_W  (DET_W)
  ) u_gold (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ctrl      (i_ctrl),
      .i_err_valid (i_err_valid),
      .i_err       (i_err),
      .i_det_valid (i_det_valid),
      .i_det_re    (i_det_re),
      .i_det_im    (i_det_im),
      .o_delta     (gold_delta),
      .o_corr_valid(gold_corr_valid),
      .o_corr      (gold_corr),
      .o_freq_done (gold_freq_done),
      .o_locked    (gold_locked)
  );

  gsv_tr_loop_mutant #(
      .P      (P),
      .ANGLE_W(ANGLE_W),
      .DET_W  (DET_W)
  ) u_gate (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ctrl      (i_ctrl),
      .i_err_valid (i_err_valid),
      .i_err       (i_err),
      .i_det_valid (i_det_valid),
      .i_det_re    (i_det_re),
      .i_det_im    (i_det_im),
      .o_delta     (gate_delta),
      .o_corr_valid(gate_corr_valid),
      .o_corr      (gate_corr),
      .o_freq_done (gate_freq_done),
      .o_locked    (gate_locked)
  );

  // ---------------------------------------------------------------------------
  // Reset first, then equal outputs
  // ---------------------------------------------------------------------------
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (started_r) begin
      a_delta : assert (gold_delta == gate_delta);
      a_corr_valid : assert (gold_corr_valid == gate_corr_valid);
      a_corr : assert (gold_corr == gate_corr);
      a_freq_done : assert (gold_freq_done == gate_freq_done);
      a_locked : assert (gold_locked == gate_locked);
    end
  end

endmodule
