// =============================================================================
// gsv_adapt_error.sv : CMA and RDE errors at the error slots
// =============================================================================

module gsv_adapt_error
  import gsv_pkg::*;
  import gsv_mimo_pkg::*;
  import gsv_adapt_rom_pkg::*;
#(
    parameter  int P         = 128,
    localparam int ERR_SLOTS = err_slots(P),
    localparam int ERR_W     = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input adapt_mode_e [1:0] i_mode,  // per polarization
    /* verilator lint_off UNUSEDSIGNAL */  // the error power scales are read by the caller
    input ring_level_t i_level,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic             i_valid,
    input sym_t [      P:0] i_x,
    input sym_t [      P:0] i_y,
    input logic [SEQ_W-1:0] i_seq,
    input logic [      P:0] i_err,

    output logic                                        o_valid,
    output adapt_mode_e [          1:0]                 o_mode,
    output logic        [    SEQ_W-1:0]                 o_seq,
    output logic        [ERR_SLOTS-1:0]                 o_err_valid,
    output logic signed [ERR_SLOTS-1:0][1:0][ERR_W-1:0] o_err_re,
    output logic signed [ERR_SLOTS-1:0][1:0][ERR_W-1:0] o_err_im,
    output logic signed [ERR_SLOTS-1:0][1:0][ERR_W-1:0] o_diff
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int STRIDE = err_stride(P);
  localparam int STAGES = 7;
  localparam int CMA_RADIUS = 1024;
  localparam int POW_W = 2 * SYM_W;  // |y|^2, unsigned
  localparam int DIFF_W = POW_W + 2;
  localparam int DIFF_SHIFT = 10;
  localparam int PROD_W = SYM_W + ERR_W;
  localparam int PROD_SHIFT = 8;
  localparam logic [POW_W-1:0] CMA_R2 = POW_W'(CMA_RADIUS * CMA_RADIUS);

  typedef logic signed [ERR_W-1:0] err_t;

  function automatic err_t sat_err(input logic signed [DIFF_W-1:0] value);
    if (value > DIFF_W'((1 <<< (ERR_W - 1)) - 1)) return err_t'((1 <<< (ERR_W - 1)) - 1);
    if (value < -DIFF_W'(1 <<< (ERR_W - 1))) return err_t'(-(1 <<< (ERR_W - 1)));
    return value[ERR_W-1:0];
  endfunction

  function automatic err_t sat_prod(input logic signed [PROD_W-1:0] value);
    if (value > PROD_W'((1 <<< (ERR_W - 1)) - 1)) return err_t'((1 <<< (ERR_W - 1)) - 1);
    if (value < -PROD_W'(1 <<< (ERR_W - 1))) return err_t'(-(1 <<< (ERR_W - 1)));
    return value[ERR_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Control pipeline
  // ---------------------------------------------------------------------------
  logic        [   STAGES-1:0]                valid_r;
  logic        [   STAGES-1:0][    SEQ_W-1:0] seq_r;
  adapt_mode_e [   STAGES-1:0][          1:0] mode_r;
  logic        [   STAGES-1:0][ERR_SLOTS-1:0] slot_valid_r;

  logic        [ERR_SLOTS-1:0]                slot_valid;
  sym_t        [ERR_SLOTS-1:0][          1:0] pick;

  always_comb begin
    for (int j = 0; j < ERR_SLOTS; j++) begin
      slot_valid[j] = 1'b0;
      pick[j]       = '0;
      for (int k = 0; k < STRIDE; k++) begin
        if (i_err[j*STRIDE+k]) begin
          slot_valid[j] = i_valid;
          pick[j][0]    = pick[j][0] | i_x[j*STRIDE+k];
          pick[j][1]    = pick[j][1] | i_y[j*STRIDE+k];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r      <= '0;
      slot_valid_r <= '0;
    end else begin
      valid_r[0]      <= i_valid && (slot_valid != '0);
      slot_valid_r[0] <= slot_valid;
      for (int d = 1; d < STAGES; d++) begin
        valid_r[d]      <= valid_r[d-1];
        slot_valid_r[d] <= slot_valid_r[d-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    seq_r[0]  <= i_seq;
    mode_r[0] <= i_mode;
    for (int d = 1; d < STAGES; d++) begin
      seq_r[d]  <= seq_r[d-1];
      mode_r[d] <= mode_r[d-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Fixed ring levels of the programmed ratio
  // ---------------------------------------------------------------------------
  logic [POW_W-1:0] thresh2_r;
  logic [POW_W-1:0] inner2_r;
  logic [POW_W-1:0] outer2_r;
  logic [      1:0] rde;

  always_ff @(posedge i_clk) begin
    thresh2_r <= POW_W'(i_level.thresh2);
    inner2_r  <= POW_W'(i_level.inner2);
    outer2_r  <= POW_W'(i_level.outer2);
  end

  // mode of the beat now at the radius choice
  assign rde[0] = (mode_r[2][0] == ADAPT_RDE);
  assign rde[1] = (mode_r[2][1] == ADAPT_RDE);

  // ---------------------------------------------------------------------------
  // Error per slot and polarization
  // ---------------------------------------------------------------------------
  for (genvar j = 0; j < ERR_SLOTS; j++) begin : g_slot
    for (genvar a = 0; a < 2; a++) begin : g_pol
      sym_t        [       4:0] y_r;
      logic        [ POW_W-1:0] sq_re_r;
      logic        [ POW_W-1:0] sq_im_r;
      logic        [ POW_W-1:0] power_r;
      logic        [ POW_W-1:0] power2_r;
      logic        [ POW_W-1:0] target_r;
      logic signed [DIFF_W-1:0] diff;
      err_t                     scale_r;
      logic signed [PROD_W-1:0] prod_re_r;
      logic signed [PROD_W-1:0] prod_im_r;
      err_t                     err_re_r;
      err_t                     err_im_r;

      // symbol delay beside the radius arithmetic
      always_ff @(posedge i_clk) begin
        y_r[0] <= pick[j][a];
        for (int d = 1; d < 5; d++) y_r[d] <= y_r[d-1];
      end

      // |y|^2
      always_ff @(posedge i_clk) begin
        sq_re_r <= POW_W'($signed(y_r[0].re) * $signed(y_r[0].re));
        sq_im_r <= POW_W'($signed(y_r[0].im) * $signed(y_r[0].im));
      end

      always_ff @(posedge i_clk) power_r <= sq_re_r + sq_im_r;

      // radius choice
      always_ff @(posedge i_clk) begin
        power2_r <= power_r;
        if (!rde[a]) target_r <= CMA_R2;
        else if (power_r > thresh2_r) target_r <= outer2_r;
        else target_r <= inner2_r;
      end

      // R^2 - |y|^2, scaled
      assign diff = $signed({2'b00, target_r}) - $signed({2'b00, power2_r});

      always_ff @(posedge i_clk) scale_r <= sat_err(diff >>> DIFF_SHIFT);

      // y (R^2 - |y|^2)
      always_ff @(posedge i_clk) begin
        prod_re_r <= PROD_W'($signed(y_r[4].re)) * PROD_W'(scale_r);
        prod_im_r <= PROD_W'($signed(y_r[4].im)) * PROD_W'(scale_r);
      end

      always_ff @(posedge i_clk) begin
        err_re_r <= sat_prod(prod_re_r >>> PROD_SHIFT);
        err_im_r <= sat_prod(prod_im_r >>> PROD_SHIFT);
      end

      // radius difference, kept for the error power
      err_t scale_d1_r;
      err_t scale_d2_r;

      always_ff @(posedge i_clk) begin
        scale_d1_r <= scale_r;
        scale_d2_r <= scale_d1_r;
      end

      assign o_err_re[j][a] = err_re_r;
      assign o_err_im[j][a] = err_im_r;
      assign o_diff[j][a]   = scale_d2_r;
    end
  end

  assign o_valid     = valid_r[STAGES-1];
  assign o_seq       = seq_r[STAGES-1];
  assign o_mode      = mode_r[STAGES-1];
  assign o_err_valid = slot_valid_r[STAGES-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_one_slot_each :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (($countones(
      i_err
  ) <= ERR_SLOTS)));

endmodule
