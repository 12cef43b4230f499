// =============================================================================
// gsv_adapt_grad_taps.sv : gradient of one filter over a tap group
// =============================================================================

module gsv_adapt_grad_taps
  import gsv_pkg::*;
  import gsv_mimo_pkg::*;
#(
    parameter  int P         = 128,
    parameter  int TAPS      = 8,
    localparam int ERR_SLOTS = err_slots(P),
    localparam int ERR_W     = 16,
    localparam int ACC_W     = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic        [ERR_SLOTS-1:0]            i_slot_valid,
    input logic signed [ERR_SLOTS-1:0][ERR_W-1:0] i_err_re,
    input logic signed [ERR_SLOTS-1:0][ERR_W-1:0] i_err_im,
    input smp_t        [ERR_SLOTS-1:0][ TAPS-1:0] i_sample,

    input  logic                              i_clear,
    input  logic                              i_restart,
    input  logic                              i_take,
    output logic signed [TAPS-1:0][ACC_W-1:0] o_acc_re,
    output logic signed [TAPS-1:0][ACC_W-1:0] o_acc_im
);

  localparam int PROD_W = ERR_W + SMP_W;
  localparam int CPLX_W = PROD_W + 1;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [CPLX_W-1:0] cplx_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  function automatic acc_t sat_add(input acc_t sum_a, input acc_t sum_b);
    logic signed [ACC_W:0] total;
    total = (ACC_W + 1)'(sum_a) + (ACC_W + 1)'(sum_b);
    if (total[ACC_W] != total[ACC_W-1]) return {total[ACC_W], {(ACC_W - 1) {!total[ACC_W]}}};
    return total[ACC_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // e conj(s) per slot and tap
  // ---------------------------------------------------------------------------
  prod_t [ERR_SLOTS-1:0][TAPS-1:0] rr_r;
  prod_t [ERR_SLOTS-1:0][TAPS-1:0] ii_r;
  prod_t [ERR_SLOTS-1:0][TAPS-1:0] ir_r;
  prod_t [ERR_SLOTS-1:0][TAPS-1:0] ri_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < ERR_SLOTS; j++) begin
      for (int i = 0; i < TAPS; i++) begin
        if (i_slot_valid[j]) begin
          rr_r[j][i] <= prod_t'($signed(i_err_re[j])) * prod_t'(i_sample[j][i].re);
          ii_r[j][i] <= prod_t'($signed(i_err_im[j])) * prod_t'(i_sample[j][i].im);
          ir_r[j][i] <= prod_t'($signed(i_err_im[j])) * prod_t'(i_sample[j][i].re);
          ri_r[j][i] <= prod_t'($signed(i_err_re[j])) * prod_t'(i_sample[j][i].im);
        end else begin
          rr_r[j][i] <= '0;
          ii_r[j][i] <= '0;
          ir_r[j][i] <= '0;
          ri_r[j][i] <= '0;
        end
      end
    end
  end

  logic [TAPS-1:0][ERR_SLOTS-1:0][CPLX_W-1:0] term_re_r;
  logic [TAPS-1:0][ERR_SLOTS-1:0][CPLX_W-1:0] term_im_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < ERR_SLOTS; j++) begin
      for (int i = 0; i < TAPS; i++) begin
        term_re_r[i][j] <= cplx_t'(rr_r[j][i]) + cplx_t'(ii_r[j][i]);
        term_im_r[i][j] <= cplx_t'(ir_r[j][i]) - cplx_t'(ri_r[j][i]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sum over the error slots of a beat
  // ---------------------------------------------------------------------------
  acc_t [TAPS-1:0] grad_re;
  acc_t [TAPS-1:0] grad_im;

  for (genvar i = 0; i < TAPS; i++) begin : g_tap
    if (ERR_SLOTS == 1) begin : g_single
      assign grad_re[i] = ACC_W'($signed(term_re_r[i][0]));
      assign grad_im[i] = ACC_W'($signed(term_im_r[i][0]));
    end else begin : g_tree
      gsv_adder_tree #(
          .N    (ERR_SLOTS),
          .IN_W (CPLX_W),
          .OUT_W(ACC_W)
      ) u_tree_re (
          .i_clk(i_clk),
          .i_in (term_re_r[i]),
          .o_sum(grad_re[i])
      );

      gsv_adder_tree #(
          .N    (ERR_SLOTS),
          .IN_W (CPLX_W),
          .OUT_W(ACC_W)
      ) u_tree_im (
          .i_clk(i_clk),
          .i_in (term_im_r[i]),
          .o_sum(grad_im[i])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Block accumulators, saturating
  // ---------------------------------------------------------------------------
  // A restart closes the block in the cycle it is read, and a beat arriving
  // in that cycle opens the next block.
  acc_t [TAPS-1:0] acc_re_r;
  acc_t [TAPS-1:0] acc_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      acc_re_r <= '0;
      acc_im_r <= '0;
    end else begin
      for (int i = 0; i < TAPS; i++) begin
        if (i_restart) begin
          acc_re_r[i] <= i_take ? grad_re[i] : '0;
          acc_im_r[i] <= i_take ? grad_im[i] : '0;
        end else if (i_take) begin
          acc_re_r[i] <= sat_add(acc_re_r[i], grad_re[i]);
          acc_im_r[i] <= sat_add(acc_im_r[i], grad_im[i]);
        end
      end
    end
  end

  assign o_acc_re = acc_re_r;
  assign o_acc_im = acc_im_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear |=> (acc_re_r == '0 && acc_im_r == '0));

  a_idle_slot_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_slot_valid[0] |=> rr_r[0] == '0 && ii_r[0] == '0 && ir_r[0] == '0 && ri_r[0] == '0);

endmodule
