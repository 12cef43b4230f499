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

  localparam int TREE_LATENCY = $clog2(ERR_SLOTS);
  localparam int LATENCY = 3 + TREE_LATENCY;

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
  // e_a conj(s_b) into filter 2a + b, in groups of taps
  // ---------------------------------------------------------------------------
  // The products of one filter are split over groups of at most eight taps, so
  // that each group can be laid out alone.
  localparam int GROUP_TAPS = 8;
  localparam int TAP_GROUPS = (MAX_TAPS + GROUP_TAPS - 1) / GROUP_TAPS;

  logic [LATENCY-1:0] valid_r;
  logic               beat_r;
  logic               take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[LATENCY-2:0], i_valid && (i_slot_valid != '0)};
  end

  assign take = valid_r[LATENCY-1] && i_enable;

  for (genvar f = 0; f < 4; f++) begin : g_filter
    localparam int ERR_POL = f / 2;
    localparam int SMP_POL = f % 2;

    logic signed [ERR_SLOTS-1:0][ERR_W-1:0] err_re;
    logic signed [ERR_SLOTS-1:0][ERR_W-1:0] err_im;

    for (genvar j = 0; j < ERR_SLOTS; j++) begin : g_slot
      assign err_re[j] = err_re_r[j][ERR_POL];
      assign err_im[j] = err_im_r[j][ERR_POL];
    end

    for (genvar g = 0; g < TAP_GROUPS; g++) begin : g_group
      localparam int FIRST = g * GROUP_TAPS;
      localparam int TAPS = (MAX_TAPS - FIRST < GROUP_TAPS) ? MAX_TAPS - FIRST : GROUP_TAPS;

      smp_t [ERR_SLOTS-1:0][TAPS-1:0] sample;

      for (genvar j = 0; j < ERR_SLOTS; j++) begin : g_slot
        assign sample[j] = tap_sample[j][SMP_POL][FIRST+:TAPS];
      end

      gsv_adapt_grad_taps #(
          .P   (P),
          .TAPS(TAPS)
      ) u_taps (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_slot_valid(slot_valid_r),
          .i_err_re    (err_re),
          .i_err_im    (err_im),
          .i_sample    (sample),
          .i_clear     (i_clear),
          .i_restart   (i_restart),
          .i_take      (take),
          .o_acc_re    (o_acc_re[f][FIRST+:TAPS]),
          .o_acc_im    (o_acc_im[f][FIRST+:TAPS])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Beat of the block accumulators
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      beat_r <= 1'b0;
    end else begin
      beat_r <= valid_r[LATENCY-1] && i_enable;
    end
  end

  assign o_beat = beat_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear |=> (o_acc_re == '0 && o_acc_im == '0 && !o_beat));

  a_beat_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_beat |-> $past(i_enable));

endmodule
