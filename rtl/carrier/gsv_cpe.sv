// =============================================================================
// gsv_cpe.sv : carrier-phase estimator
// =============================================================================

module gsv_cpe
  import gsv_pkg::*;
  import gsv_carrier_pkg::*;
#(
    parameter  int P         = 128,
    localparam int ERR_SLOTS = gsv_mimo_pkg::err_slots(P)
) (
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    input  sb_t                                                i_sb,
    input  logic        [$clog2(P + 2)-1:0]                    i_count,
    input  sym_t        [              P:0]                    i_x,
    input  sym_t        [              P:0]                    i_y,
    input  logic        [        SEQ_W-1:0]                    i_seq,
    input  logic        [              P:0]                    i_err,
    input  logic        [              P:0][      PHASE_W-1:0] i_phase,
    input  param_bank_t                                        i_bank,
    input  cpe_ctrl_t                                          i_ctrl,
    output cpe_status_t                                        o_status,
    output sb_t                                                o_sb,
    output logic        [$clog2(P + 2)-1:0]                    o_count,
    output sym_t        [              P:0]                    o_x,
    output sym_t        [              P:0]                    o_y,
    output logic        [              P:0][              1:0] o_step_x,
    output logic        [              P:0][              1:0] o_step_y,
    output logic        [    ERR_SLOTS-1:0]                    o_dd_valid,
    output logic        [        SEQ_W-1:0]                    o_dd_seq,
    output logic        [    ERR_SLOTS-1:0][$clog2(P + 2)-1:0] o_dd_slot,
    output sym_t        [    ERR_SLOTS-1:0]                    o_dd_err_x,
    output sym_t        [    ERR_SLOTS-1:0]                    o_dd_err_y
);

  // ---------------------------------------------------------------------------
  // Sizes and latencies
  // ---------------------------------------------------------------------------
  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int CORDIC_LAT = 17;
  localparam int PREFIX_LAT = $clog2(SLOTS);
  localparam int SUM_LAT = 1 + PREFIX_LAT + 3;
  localparam int WINDOW_LAT = SUM_LAT + JOINT_LAT + CORDIC_LAT + 1;
  localparam int WINDOW2_LAT = SUM_LAT + CORDIC_LAT;
  localparam int UNWRAP_LAT = 1 + PREFIX_LAT + 2;
  localparam int CLASS_LAT = CORDIC_LAT + 1;
  localparam int POL_LAT = CORDIC_LAT + 3 + SINCOS_LAT + WINDOW_LAT + UNWRAP_LAT + ROTATE_LAT + 1
      + WINDOW2_LAT + 1;
  localparam int LAG = MAX_WIN;
  localparam int ROT_LAT = ROTATE_LAT;
  /* verilator lint_off UNUSEDPARAM */  // documented latency
  localparam int LATENCY = 1 + POL_LAT + 1 + ROT_LAT;
  localparam int DD_LATENCY = LATENCY + 1 + PREFIX_LAT + 2 + ROT_LAT;
  /* verilator lint_on UNUSEDPARAM */

  // 2^14 x 1.646760, threshold to CORDIC scale
  localparam logic [15:0] CORDIC_GAIN = 16'd26980;

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic               qpsk;
    logic               joint;
    logic [6:0]         cpe_win;
    logic [6:0]         cpe_win2;
    logic [3:0]         weight_in;
    logic [3:0]         weight_out;
    logic [RATIO_W-1:0] ring_ratio;
    logic [RATIO_W-1:0] ring_min;
  } param_t;

  sb_t                               sb_r;
  logic   [COUNT_W-1:0]              count_r;
  sym_t   [  SLOTS-1:0]              x_r;
  sym_t   [  SLOTS-1:0]              y_r;
  logic   [  SEQ_W-1:0]              seq_r;
  logic   [  SLOTS-1:0]              err_r;
  logic   [  SLOTS-1:0][PHASE_W-1:0] phase_r;
  param_t                            param_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sb_r    <= '0;
      count_r <= '0;
      param_r <= '0;
    end else begin
      sb_r <= i_sb;
      count_r <= i_count;
      param_r <= '{
          qpsk: i_bank[i_sb.set].qpsk,
          joint: i_bank[i_sb.set].cpe_joint,
          cpe_win: i_bank[i_sb.set].cpe_win,
          cpe_win2: i_bank[i_sb.set].cpe_win2,
          weight_in: i_bank[i_sb.set].weight_in,
          weight_out: i_bank[i_sb.set].weight_out,
          ring_ratio: i_bank[i_sb.set].ring_ratio,
          ring_min: i_bank[i_sb.set].ring_min
      };
    end
  end

  always_ff @(posedge i_clk) begin
    x_r     <= i_x;
    y_r     <= i_y;
    seq_r   <= i_seq;
    err_r   <= i_err;
    phase_r <= i_phase;
  end

  // ---------------------------------------------------------------------------
  // Threshold in CORDIC scale
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // fraction of the scaled threshold
  logic [RADIUS_W+15:0] thresh_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [    SYM_W+1:0] thresh_r;

  assign thresh_product = o_status.thresh * CORDIC_GAIN;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) thresh_r <= '0;
    else thresh_r <= thresh_product[RADIUS_W+15:14];
  end

  // ---------------------------------------------------------------------------
  // Phase estimate per polarization
  // ---------------------------------------------------------------------------
  logic [ 1:0][  SLOTS-1:0][12:0] mag;
  logic [ 1:0][  SLOTS-1:0]       outer;
  logic [ 1:0]                    pol_valid;
  logic [ 1:0][COUNT_W-1:0]       pol_count;
  logic [ 1:0][  SLOTS-1:0][15:0] pol_phase;
  logic [ 1:0][  SLOTS-1:0][ 1:0] pol_step;
  logic [ 1:0]                    sum_valid;
  logic [ 1:0][  SLOTS-1:0][23:0] sum_re;
  logic [ 1:0][  SLOTS-1:0][23:0] sum_im;
  logic [ 1:0][  SLOTS-1:0][23:0] joint_re;
  logic [ 1:0][  SLOTS-1:0][23:0] joint_im;
  logic [15:0]                    joint_offset;
  logic                           joint_sum;

  for (genvar pol = 0; pol < 2; pol++) begin : g_pol
    gsv_cpe_pol #(
        .P(P)
    ) u_pol (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_valid     (sb_r.valid),
        .i_count     (count_r),
        .i_sym       (pol == 0 ? x_r : y_r),
        .i_thresh    (thresh_r),
        .i_qpsk      (param_r.qpsk),
        .i_weight_in (param_r.weight_in),
        .i_weight_out(param_r.weight_out),
        .i_length    (param_r.cpe_win),
        .i_length2   (param_r.cpe_win2),
        .o_sum_valid (sum_valid[pol]),
        .o_sum_re    (sum_re[pol]),
        .o_sum_im    (sum_im[pol]),
        .i_sum_re    (joint_re[pol]),
        .i_sum_im    (joint_im[pol]),
        .i_offset    (pol == 0 ? 16'd0 : joint_offset),
        .o_mag       (mag[pol]),
        .o_outer     (outer[pol]),
        .o_valid     (pol_valid[pol]),
        .o_count     (pol_count[pol]),
        .o_phase     (pol_phase[pol]),
        .o_step      (pol_step[pol])
    );
  end

  // ---------------------------------------------------------------------------
  // Joint option, one stage 1 sum for both polarizations
  // ---------------------------------------------------------------------------
  gsv_carrier_delay #(
      .W    (1),
      .N    (CORDIC_LAT + 3 + SINCOS_LAT + SUM_LAT),
      .RESET(1'b1)
  ) u_delay_joint (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (param_r.joint),
      .o_data (joint_sum)
  );

  gsv_cpe_joint #(
      .P    (P),
      .SUM_W(24)
  ) u_joint (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (sum_valid[0]),
      .i_joint (joint_sum),
      .i_x_re  (sum_re[0]),
      .i_x_im  (sum_im[0]),
      .i_y_re  (sum_re[1]),
      .i_y_im  (sum_im[1]),
      .o_x_re  (joint_re[0]),
      .o_x_im  (joint_im[0]),
      .o_y_re  (joint_re[1]),
      .o_y_im  (joint_im[1]),
      .o_offset(joint_offset)
  );

  // ---------------------------------------------------------------------------
  // Ring tracker
  // ---------------------------------------------------------------------------
  logic               valid_mag;
  logic               blk_mag;
  logic [COUNT_W-1:0] count_mag;
  logic               qpsk_mag;
  logic [RATIO_W-1:0] ratio_mag;
  logic [RATIO_W-1:0] ratio_min_mag;

  gsv_carrier_delay #(
      .W    (3 + COUNT_W + 2 * RATIO_W),
      .N    (CORDIC_LAT),
      .RESET(1'b1)
  ) u_delay_mag (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_data({
        sb_r.valid, sb_r.blk_start, param_r.qpsk, count_r, param_r.ring_ratio, param_r.ring_min
      }),
      .o_data({valid_mag, blk_mag, qpsk_mag, count_mag, ratio_mag, ratio_min_mag})
  );

  gsv_cpe_tracker #(
      .P(P)
  ) u_tracker (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (valid_mag),
      .i_blk_start (blk_mag),
      .i_count     (count_mag),
      .i_mag_x     (mag[0]),
      .i_mag_y     (mag[1]),
      .i_qpsk      (qpsk_mag),
      .i_ring_ratio(ratio_mag),
      .i_ring_min  (ratio_min_mag),
      .i_ctrl      (i_ctrl),
      .o_status    (o_status)
  );

  // ---------------------------------------------------------------------------
  // Beat fields to the realignment
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [COUNT_W-1:0]            count;
    logic [SEQ_W-1:0]              seq;
    logic [SLOTS-1:0]              err;
    sym_t [SLOTS-1:0]              x;
    sym_t [SLOTS-1:0]              y;
    logic [SLOTS-1:0][PHASE_W-1:0] phase;
  } beat_t;

  typedef struct packed {
    logic [15:0] phase_x;
    logic [1:0]  step_x;
    logic [15:0] phase_y;
    logic [1:0]  step_y;
  } slot_t;

  beat_t                        beat_in;
  beat_t                        beat_pol;
  logic  [      1:0][SLOTS-1:0] outer_pol;
  slot_t [SLOTS-1:0]            lag_slot;

  assign beat_in = '{count: count_r, seq: seq_r, err: err_r, x: x_r, y: y_r, phase: phase_r};

  gsv_carrier_delay #(
      .W($bits(beat_t)),
      .N(POL_LAT)
  ) u_delay_beat (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (beat_in),
      .o_data (beat_pol)
  );

  // The ring class stays inside the unit. It goes with its beat to the DD
  // errors, and the back end classifies from the exported threshold itself.
  gsv_carrier_delay #(
      .W(2 * SLOTS),
      .N(POL_LAT - CLASS_LAT)
  ) u_delay_outer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (outer),
      .o_data (outer_pol)
  );

  // The sideband runs in reset flops beside the beat RAM, so that the set tag
  // is defined and drains on invalid beats from the first cycle after reset.
  sb_t sb_pol;

  gsv_carrier_delay #(
      .W    ($bits(sb_t)),
      .N    (POL_LAT),
      .RESET(1'b1)
  ) u_delay_sb (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (sb_r),
      .o_data (sb_pol)
  );

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      lag_slot[i] = '{pol_phase[0][i], pol_step[0][i], pol_phase[1][i], pol_step[1][i]};
    end
  end

  // ---------------------------------------------------------------------------
  // Phases and steps back onto their beats
  // ---------------------------------------------------------------------------
  logic                         align_valid;
  beat_t                        align_beat;
  logic  [      1:0][SLOTS-1:0] align_outer;
  slot_t [SLOTS-1:0]            align_slot;
  logic                         align_blk_start;
  logic                         align_set;

  gsv_cpe_align #(
      .P     (P),
      .LAG   (LAG),
      .W     ($bits(slot_t)),
      .BEAT_W($bits(beat_t) + 2 * SLOTS),
      .TAG_W (2)
  ) u_align (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(pol_valid[0]),
      .i_count(pol_count[0]),
      .i_beat ({beat_pol, outer_pol}),
      .i_tag  ({sb_pol.blk_start, sb_pol.set}),
      .i_lag  (lag_slot),
      .o_valid(align_valid),
      .o_beat ({align_beat, align_outer}),
      .o_tag  ({align_blk_start, align_set}),
      .o_slot (align_slot)
  );


  // ---------------------------------------------------------------------------
  // Corrected symbols
  // ---------------------------------------------------------------------------
  logic [SLOTS-1:0][15:0] cpe_phase_x;
  logic [SLOTS-1:0][15:0] cpe_phase_y;
  logic                   en_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) en_r <= 1'b0;
    else en_r <= i_ctrl.en;
  end

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      cpe_phase_x[i] = en_r ? align_slot[i].phase_x : '0;
      cpe_phase_y[i] = en_r ? align_slot[i].phase_y : '0;
    end
  end

  for (genvar i = 0; i < SLOTS; i++) begin : g_correct
    logic signed [0:0][SYM_W-1:0] x_re;
    logic signed [0:0][SYM_W-1:0] x_im;
    logic signed [0:0][SYM_W-1:0] y_re;
    logic signed [0:0][SYM_W-1:0] y_im;

    gsv_carrier_rotate #(
        .NUM    (1),
        .IN_W   (SYM_W),
        .OUT_W  (SYM_W),
        .PHASE_W(16)
    ) u_rotate_x (
        .i_clk  (i_clk),
        .i_phase(cpe_phase_x[i]),
        .i_re   (align_beat.x[i].re),
        .i_im   (align_beat.x[i].im),
        .o_re   (x_re),
        .o_im   (x_im)
    );

    gsv_carrier_rotate #(
        .NUM    (1),
        .IN_W   (SYM_W),
        .OUT_W  (SYM_W),
        .PHASE_W(16)
    ) u_rotate_y (
        .i_clk  (i_clk),
        .i_phase(cpe_phase_y[i]),
        .i_re   (align_beat.y[i].re),
        .i_im   (align_beat.y[i].im),
        .o_re   (y_re),
        .o_im   (y_im)
    );

    assign o_x[i].re = x_re[0];
    assign o_x[i].im = x_im[0];
    assign o_y[i].re = y_re[0];
    assign o_y[i].im = y_im[0];
  end

  // ---------------------------------------------------------------------------
  // Beat fields aligned with the rotation
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [COUNT_W-1:0]     count;
    logic [SEQ_W-1:0]       seq;
    logic [SLOTS-1:0]       err;
    logic [SLOTS-1:0]       outer_x;
    logic [SLOTS-1:0]       outer_y;
    logic [SLOTS-1:0][1:0]  step_x;
    logic [SLOTS-1:0][1:0]  step_y;
    logic [SLOTS-1:0][15:0] total_x;
    logic [SLOTS-1:0][15:0] total_y;
  } out_t;

  out_t out_align;
  out_t out_rot;
  sb_t  sb_align;
  sb_t  sb_rot;

  always_comb begin
    sb_align.valid     = align_valid;
    sb_align.blk_start = align_valid && align_blk_start;
    sb_align.set       = align_set;
    out_align.count    = align_beat.count;
    out_align.seq      = align_beat.seq;
    out_align.err      = align_beat.err;
    out_align.outer_x  = align_outer[0];
    out_align.outer_y  = align_outer[1];
    for (int i = 0; i < SLOTS; i++) begin
      out_align.step_x[i]  = en_r ? align_slot[i].step_x : 2'd0;
      out_align.step_y[i]  = en_r ? align_slot[i].step_y : 2'd0;
      out_align.total_x[i] = cpe_phase_x[i] + align_beat.phase[i];
      out_align.total_y[i] = cpe_phase_y[i] + align_beat.phase[i];
    end
  end

  gsv_carrier_delay #(
      .W($bits(out_t)),
      .N(ROT_LAT)
  ) u_delay_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (out_align),
      .o_data (out_rot)
  );

  gsv_carrier_delay #(
      .W    ($bits(sb_t)),
      .N    (ROT_LAT),
      .RESET(1'b1)
  ) u_delay_out_sb (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (sb_align),
      .o_data (sb_rot)
  );

  assign o_sb     = sb_rot;
  assign o_count  = out_rot.count;
  assign o_step_x = out_rot.step_x;
  assign o_step_y = out_rot.step_y;

  // ---------------------------------------------------------------------------
  // Decision-directed errors
  // ---------------------------------------------------------------------------
  logic               qpsk_out_r;
  logic [RATIO_W-1:0] ratio_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) qpsk_out_r <= 1'b0;
    else qpsk_out_r <= i_bank[sb_rot.set].qpsk;
  end

  always_ff @(posedge i_clk) begin
    ratio_out_r <= i_bank[sb_rot.set].ring_ratio;
  end

  gsv_cpe_dd #(
      .P(P)
  ) u_dd (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (sb_rot.valid && en_r),
      .i_seq       (out_rot.seq),
      .i_err       (out_rot.err),
      .i_x         (o_x),
      .i_y         (o_y),
      .i_outer_x   (out_rot.outer_x),
      .i_outer_y   (out_rot.outer_y),
      .i_phase_x   (out_rot.total_x),
      .i_phase_y   (out_rot.total_y),
      .i_ring_ratio(ratio_out_r),
      .i_qpsk      (qpsk_out_r),
      .o_valid     (o_dd_valid),
      .o_seq       (o_dd_seq),
      .o_slot      (o_dd_slot),
      .o_err_x     (o_dd_err_x),
      .o_err_y     (o_dd_err_y)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_sum_lockstep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sum_valid[0] == sum_valid[1]);
  a_pol_lockstep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pol_valid[0] == pol_valid[1] && (!pol_valid[0] || pol_count[0] == pol_count[1]));
  a_pol_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pol_valid[0] == sb_pol.valid);
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sb.valid |-> (i_count >= COUNT_W'(P - 1) && i_count <= COUNT_W'(P + 1)));
  a_sb_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_sb));
  a_align_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      align_valid |-> align_beat.count >= COUNT_W'(P - 1));

endmodule
