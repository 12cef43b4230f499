// =============================================================================
// gsv_adapt_grad.sv : gradient products and block accumulators
// =============================================================================

module gsv_adapt_grad
  import gsv_pkg::*;
  import gsv_mimo_pkg::*;
#(
    parameter  int P         = 128,
    localparam int ERR_SLOTS = err_slots(P),
    localparam int WIN_SYM   = (MAX_TAPS + 1) / 2,
    localparam int ERR_W     = 16,
    localparam int ACC_W     = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                                                         i_valid,
    input logic        [ERR_SLOTS-1:0]                                  i_slot_valid,
    input logic signed [ERR_SLOTS-1:0][        1:0][         ERR_W-1:0] i_err_re,
    input logic signed [ERR_SLOTS-1:0][        1:0][         ERR_W-1:0] i_err_im,
    input logic        [ERR_SLOTS-1:0][WIN_SYM-1:0][4*$bits(smp_t)-1:0] i_window,

    input  logic                                       i_clear,
    input  logic                                       i_restart,
    input  logic                                       i_enable,
    output logic                                       o_beat,
    output logic signed [3:0][MAX_TAPS-1:0][ACC_W-1:0] o_acc_re,
    output logic signed [3:0][MAX_TAPS-1:0][ACC_W-1:0] o_acc_im
);

  localparam int PROD_W = ERR_W + SMP_W;
  localparam int CPLX_W = PROD_W + 1;
  localparam int TREE_LATENCY = $clog2(ERR_SLOTS);
  localparam int LATENCY = 3 + TREE_LATENCY;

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
  // Input registers
  // ---------------------------------------------------------------------------
  // Each error word feeds 124 multipliers. It is registered here with the
  // window and slot flags of its beat, so the products start at a register
  // and not at the end of the error selection in the caller.
  logic        [ERR_SLOTS-1:0]                                  slot_valid_r;
  logic signed [ERR_SLOTS-1:0][        1:0][         ERR_W-1:0] err_re_r;
  logic signed [ERR_SLOTS-1:0][        1:0][         ERR_W-1:0] err_im_r;
  logic        [ERR_SLOTS-1:0][WIN_SYM-1:0][4*$bits(smp_t)-1:0] window_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) slot_valid_r <= '0;
    else slot_valid_r <= i_slot_valid;
  end

  always_ff @(posedge i_clk) begin
    err_re_r <= i_err_re;
    err_im_r <= i_err_im;
    window_r <= i_window;
  end

  // ---------------------------------------------------------------------------
  // Samples per tap: tap i reads flat sample 31 - i of the window
  // ---------------------------------------------------------------------------
  smp_t [ERR_SLOTS-1:0][1:0][MAX_TAPS-1:0] tap_sample;

  for (genvar j = 0; j < ERR_SLOTS; j++) begin : g_pick
    for (genvar i = 0; i < MAX_TAPS; i++) begin : g_tap
      localparam int FLAT = 2 * WIN_SYM - 1 - i;
      localparam int SYM = FLAT / 2;
      localparam int HALF = FLAT % 2;
      assign tap_sample[j][0][i] = window_r[j][SYM][HALF*$bits(smp_t)+:$bits(smp_t)];
      assign tap_sample[j][1][i] = window_r[j][SYM][(2+HALF)*$bits(smp_t)+:$bits(smp_t)];
    end
  end

  // ---------------------------------------------------------------------------
  // e_a conj(s_b), filter 2a + b
  // ---------------------------------------------------------------------------
  prod_t [ERR_SLOTS-1:0][3:0][MAX_TAPS-1:0] rr_r;
  prod_t [ERR_SLOTS-1:0][3:0][MAX_TAPS-1:0] ii_r;
  prod_t [ERR_SLOTS-1:0][3:0][MAX_TAPS-1:0] ir_r;
  prod_t [ERR_SLOTS-1:0][3:0][MAX_TAPS-1:0] ri_r;
  logic  [  LATENCY-1:0]                    valid_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < ERR_SLOTS; j++) begin
      for (int a = 0; a < 2; a++) begin
        for (int b = 0; b < 2; b++) begin
          for (int i = 0; i < MAX_TAPS; i++) begin
            if (slot_valid_r[j]) begin
              rr_r[j][2*a+b][i] <= prod_t'($signed(
                  err_re_r[j][a]
              )) * prod_t'(tap_sample[j][b][i].re);
              ii_r[j][2*a+b][i] <= prod_t'($signed(
                  err_im_r[j][a]
              )) * prod_t'(tap_sample[j][b][i].im);
              ir_r[j][2*a+b][i] <= prod_t'($signed(
                  err_im_r[j][a]
              )) * prod_t'(tap_sample[j][b][i].re);
              ri_r[j][2*a+b][i] <= prod_t'($signed(
                  err_re_r[j][a]
              )) * prod_t'(tap_sample[j][b][i].im);
            end else begin
              rr_r[j][2*a+b][i] <= '0;
              ii_r[j][2*a+b][i] <= '0;
              ir_r[j][2*a+b][i] <= '0;
              ri_r[j][2*a+b][i] <= '0;
            end
          end
        end
      end
    end
  end

  logic [3:0][MAX_TAPS-1:0][ERR_SLOTS-1:0][CPLX_W-1:0] term_re_r;
  logic [3:0][MAX_TAPS-1:0][ERR_SLOTS-1:0][CPLX_W-1:0] term_im_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < ERR_SLOTS; j++) begin
      for (int f = 0; f < 4; f++) begin
        for (int i = 0; i < MAX_TAPS; i++) begin
          term_re_r[f][i][j] <= cplx_t'(rr_r[j][f][i]) + cplx_t'(ii_r[j][f][i]);
          term_im_r[f][i][j] <= cplx_t'(ir_r[j][f][i]) - cplx_t'(ri_r[j][f][i]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[LATENCY-2:0], i_valid && (i_slot_valid != '0)};
  end

  // ---------------------------------------------------------------------------
  // Sum over the error slots of a beat
  // ---------------------------------------------------------------------------
  acc_t [3:0][MAX_TAPS-1:0] grad_re;
  acc_t [3:0][MAX_TAPS-1:0] grad_im;

  for (genvar f = 0; f < 4; f++) begin : g_filter
    for (genvar i = 0; i < MAX_TAPS; i++) begin : g_tap
      if (ERR_SLOTS == 1) begin : g_single
        assign grad_re[f][i] = ACC_W'($signed(term_re_r[f][i][0]));
        assign grad_im[f][i] = ACC_W'($signed(term_im_r[f][i][0]));
      end else begin : g_tree
        gsv_adder_tree #(
            .N    (ERR_SLOTS),
            .IN_W (CPLX_W),
            .OUT_W(ACC_W)
        ) u_tree_re (
            .i_clk(i_clk),
            .i_in (term_re_r[f][i]),
            .o_sum(grad_re[f][i])
        );

        gsv_adder_tree #(
            .N    (ERR_SLOTS),
            .IN_W (CPLX_W),
            .OUT_W(ACC_W)
        ) u_tree_im (
            .i_clk(i_clk),
            .i_in (term_im_r[f][i]),
            .o_sum(grad_im[f][i])
        );
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Block accumulators, saturating
  // ---------------------------------------------------------------------------
  // A restart closes the block in the cycle it is read, and a beat arriving
  // in that cycle opens the next block.
  acc_t [3:0][MAX_TAPS-1:0] acc_re_r;
  acc_t [3:0][MAX_TAPS-1:0] acc_im_r;
  logic                     beat_r;
  logic                     take;

  assign take = valid_r[LATENCY-1] && i_enable;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      acc_re_r <= '0;
      acc_im_r <= '0;
      beat_r   <= 1'b0;
    end else begin
      beat_r <= valid_r[LATENCY-1] && i_enable;
      for (int f = 0; f < 4; f++) begin
        for (int i = 0; i < MAX_TAPS; i++) begin
          if (i_restart) begin
            acc_re_r[f][i] <= take ? grad_re[f][i] : '0;
            acc_im_r[f][i] <= take ? grad_im[f][i] : '0;
          end else if (take) begin
            acc_re_r[f][i] <= sat_add(acc_re_r[f][i], grad_re[f][i]);
            acc_im_r[f][i] <= sat_add(acc_im_r[f][i], grad_im[f][i]);
          end
        end
      end
    end
  end

  assign o_beat   = beat_r;
  assign o_acc_re = acc_re_r;
  assign o_acc_im = acc_im_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear |=> (acc_re_r == '0 && acc_im_r == '0 && !o_beat));

  a_beat_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_beat |-> $past(i_enable));

endmodule
