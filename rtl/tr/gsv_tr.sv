// =============================================================================
// gsv_tr.sv : timing recovery
// =============================================================================

module gsv_tr
  import gsv_pkg::*;
  import gsv_tr_pkg::*;
#(
    parameter int P = 16
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  sb_t                                i_sb,
    input  smp_t        [        2*P-1:0]      i_x,
    input  smp_t        [        2*P-1:0]      i_y,
    /* verilator lint_off UNUSEDSIGNAL */  // no shadowed parameter is used here
    input  param_bank_t                        i_bank,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tr_ctrl_t                           i_ctrl,
    output tr_status_t                         o_status,
    output sb_t                                o_sb,
    output logic        [$clog2(P+2)-1:0]      o_count,
    output smp_t        [            P:0][1:0] o_x,
    output smp_t        [            P:0][1:0] o_y
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int IN_N = 2 * P;
  localparam int OUT_N = 2 * P + 1;
  localparam int WIN_N = 2 * P + 4;
  localparam int CNT_W = $clog2(2 * P + 2);
  localparam int MU_W = 10;
  localparam int ANGLE_W = 12;
  localparam int DET_W = 16;
  localparam int NCO_LAT = 3;
  localparam int FARROW_LEAD = 2;
  localparam int FARROW_LAT = 7;
  localparam int META_LAT = NCO_LAT + FARROW_LAT;
  localparam int TED_WIN = (P >= 128) ? 1 : 128 / P;
  localparam int TED_DET_LAT = 14 + $clog2(2 * P + 1);
  localparam int DET_AGE = META_LAT + TED_DET_LAT;
  localparam int CORR_LAT = 3;

  typedef struct packed {
    smp_t x;
    smp_t y;
    logic mark;
    logic set;
  } word_t;

  localparam int WORD_W = $bits(word_t);

  // ---------------------------------------------------------------------------
  // Input beat held until the next one brings its lookahead
  // ---------------------------------------------------------------------------
  smp_t [IN_N-1:0] cur_x_r;
  smp_t [IN_N-1:0] cur_y_r;
  smp_t [     1:0] hist_x_r;
  smp_t [     1:0] hist_y_r;
  logic            cur_full_r;
  logic            cur_blk_r;
  logic            cur_set_r;
  logic            prev_set_r;
  logic            advance;

  assign advance = i_sb.valid && cur_full_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_full_r <= 1'b0;
      cur_blk_r  <= 1'b0;
      cur_set_r  <= 1'b0;
      prev_set_r <= 1'b0;
    end else if (i_sb.valid) begin
      cur_full_r <= 1'b1;
      cur_blk_r  <= i_sb.blk_start;
      cur_set_r  <= i_sb.set;
      prev_set_r <= cur_full_r ? cur_set_r : i_sb.set;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sb.valid) begin
      cur_x_r <= i_x;
      cur_y_r <= i_y;
    end
  end

  // Reset so that the first beat after reset interpolates from zeros, not X
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_x_r <= '0;
      hist_y_r <= '0;
    end else if (i_sb.valid && cur_full_r) begin
      hist_x_r <= cur_x_r[IN_N-1-:2];
      hist_y_r <= cur_y_r[IN_N-1-:2];
    end
  end

  // Window entry i holds sample i - 2 of the current beat
  smp_t [WIN_N-1:0] win_x_r;
  smp_t [WIN_N-1:0] win_y_r;

  always_ff @(posedge i_clk) begin
    if (advance) begin
      win_x_r <= {i_x[1:0], cur_x_r, hist_x_r};
      win_y_r <= {i_y[1:0], cur_y_r, hist_y_r};
    end
  end

  // ---------------------------------------------------------------------------
  // Phase, basepoints and mu
  // ---------------------------------------------------------------------------
  logic                                nco_valid;
  logic        [  CNT_W-1:0]           nco_count;
  logic                                nco_parity;
  logic                                nco_late;
  logic        [  OUT_N-1:0][     1:0] nco_base;
  logic        [  OUT_N-1:0][MU_W-1:0] nco_mu;
  logic signed [DELTA_W-1:0]           loop_delta;
  logic                                loop_corr_valid;
  logic signed [DELTA_W+2:0]           loop_corr;

  gsv_tr_nco #(
      .P   (P),
      .MU_W(MU_W)
  ) u_nco (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_advance   (advance),
      .i_delta     (loop_delta),
      .i_corr_valid(loop_corr_valid),
      .i_corr      (loop_corr),
      .o_valid     (nco_valid),
      .o_count     (nco_count),
      .o_parity    (nco_parity),
      .o_late      (nco_late),
      .o_base      (nco_base),
      .o_mu        (nco_mu)
  );

  // ---------------------------------------------------------------------------
  // Interpolator
  // ---------------------------------------------------------------------------
  smp_t [OUT_N-1:0] int_x;
  smp_t [OUT_N-1:0] int_y;

  gsv_tr_farrow #(
      .P   (P),
      .MU_W(MU_W)
  ) u_farrow (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(nco_valid),
      .i_win_x(win_x_r),
      .i_win_y(win_y_r),
      .i_base (nco_base),
      .i_mu   (nco_mu),
      .o_x    (int_x),
      .o_y    (int_y)
  );

  // ---------------------------------------------------------------------------
  // Beat information alongside the interpolator
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic blk;
    logic set;
    logic prev_set;
  } tag_t;

  typedef struct packed {
    logic [CNT_W-1:0] count;
    logic             parity;
    logic             late;
  } beat_t;

  logic  [  META_LAT-1:0] valid_pipe_r;
  tag_t  [  META_LAT-1:0] tag_pipe_r;
  beat_t [FARROW_LAT-1:0] beat_pipe_r;
  logic                   int_valid;
  tag_t                   int_tag;
  beat_t                  int_beat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_pipe_r <= '0;
    else valid_pipe_r <= {valid_pipe_r[META_LAT-2:0], advance};
  end

  always_ff @(posedge i_clk) begin
    tag_pipe_r[0] <= '{blk: cur_blk_r, set: cur_set_r, prev_set: prev_set_r};
    for (int s = 1; s < META_LAT; s++) tag_pipe_r[s] <= tag_pipe_r[s-1];
    beat_pipe_r[0] <= '{count: nco_count, parity: nco_parity, late: nco_late};
    for (int s = 1; s < FARROW_LAT; s++) beat_pipe_r[s] <= beat_pipe_r[s-1];
  end

  assign int_valid = valid_pipe_r[META_LAT-1];
  assign int_tag   = tag_pipe_r[META_LAT-1];
  assign int_beat  = beat_pipe_r[FARROW_LAT-1];

  // Output sample 0 lies in the previous input beat when the phase is late
  word_t [OUT_N-1:0] int_word;

  always_comb begin
    for (int m = 0; m < OUT_N; m++) begin
      int_word[m].x    = int_x[m];
      int_word[m].y    = int_y[m];
      int_word[m].set  = int_tag.set;
      int_word[m].mark = 1'b0;
    end
    int_word[0].set  = int_beat.late ? int_tag.prev_set : int_tag.set;
    int_word[0].mark = int_tag.blk && !int_beat.late;
    int_word[1].mark = int_tag.blk && int_beat.late;
  end

  // ---------------------------------------------------------------------------
  // Detector and loop
  // ---------------------------------------------------------------------------
  logic                      ted_valid;
  logic signed [ANGLE_W-1:0] ted_angle;
  logic                      det_valid;
  logic signed [  DET_W-1:0] det_re;
  logic signed [  DET_W-1:0] det_im;
  logic signed [  DET_W-1:0] trace_re;
  logic signed [  DET_W-1:0] trace_im;
  logic                      freq_done;
  logic                      locked;

  gsv_tr_ted #(
      .P      (P),
      .ANGLE_W(ANGLE_W),
      .DET_W  (DET_W)
  ) u_ted (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (int_valid),
      .i_count    (int_beat.count),
      .i_parity   (int_beat.parity),
      .i_x        (int_x),
      .i_y        (int_y),
      .i_gain     (i_ctrl.ted_gain),
      .o_valid    (ted_valid),
      .o_angle    (ted_angle),
      .o_det_re   (det_re),
      .o_det_im   (det_im),
      .o_trace_re (trace_re),
      .o_trace_im (trace_im),
      .o_det_valid(det_valid)
  );

  gsv_tr_loop #(
      .P       (P),
      .ANGLE_W (ANGLE_W),
      .DET_W   (DET_W),
      .WIN     (TED_WIN),
      .DET_AGE (DET_AGE),
      .CORR_LAT(CORR_LAT)
  ) u_loop (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ctrl      (i_ctrl),
      .i_beat      (advance),
      .i_err_valid (ted_valid),
      .i_err       (ted_angle),
      .i_det_valid (det_valid),
      .i_det_re    (det_re),
      .i_det_im    (det_im),
      .i_trace_re  (trace_re),
      .i_trace_im  (trace_im),
      .o_delta     (loop_delta),
      .o_corr_valid(loop_corr_valid),
      .o_corr      (loop_corr),
      .o_freq_done (freq_done),
      .o_locked    (locked)
  );

  // ---------------------------------------------------------------------------
  // Set tag of the detector window
  // ---------------------------------------------------------------------------
  // The sequencer starts the frequency measurement only once the detector
  // window holds samples of the committed set alone. The tag of the output
  // beat arrives earlier than that, by about half the detector latency.
  logic [TED_DET_LAT-1:0] det_valid_pipe_r;
  logic [TED_DET_LAT-1:0] det_set_pipe_r;
  logic [    TED_WIN-1:0] win_set_r;
  logic [    TED_WIN-1:0] win_full_r;
  logic                   det_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) det_valid_pipe_r <= '0;
    else det_valid_pipe_r <= {det_valid_pipe_r[TED_DET_LAT-2:0], int_valid};
  end

  always_ff @(posedge i_clk) begin
    det_set_pipe_r <= {det_set_pipe_r[TED_DET_LAT-2:0], int_tag.set};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_full_r <= '0;
      det_out_r  <= 1'b0;
    end else begin
      det_out_r <= det_valid;
      if (det_valid) begin
        win_full_r[0] <= 1'b1;
        for (int b = 1; b < TED_WIN; b++) win_full_r[b] <= win_full_r[b-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (det_valid) begin
      win_set_r[0] <= det_set_pipe_r[TED_DET_LAT-1];
      for (int b = 1; b < TED_WIN; b++) win_set_r[b] <= win_set_r[b-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Elastic stage
  // ---------------------------------------------------------------------------
  logic                     el_valid;
  logic  [COUNT_W-1:0]      el_count;
  word_t [  SLOTS-1:0][1:0] el_data;
  logic  [        2:0]      el_fill;
  logic                     el_held;
  logic                     el_err;

  gsv_tr_elastic #(
      .P(P),
      .W(WORD_W)
  ) u_elastic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(int_valid),
      .i_count(int_beat.count),
      .i_data (int_word),
      .o_valid(el_valid),
      .o_count(el_count),
      .o_data (el_data),
      .o_fill (el_fill),
      .o_held (el_held),
      .o_err  (el_err)
  );

  // ---------------------------------------------------------------------------
  // Set tag after the elastic stage
  // ---------------------------------------------------------------------------
  // A block starts at the first symbol whose on-time sample is at or after its
  // first sample. The beat that starts at or after that symbol takes the new
  // tag and blk_start, so a boundary inside a beat moves to the next beat.
  logic mark_here;
  logic mark_later;
  logic mark_set;
  logic last_set;
  logic pending_r;
  logic pending_set_r;
  logic seen_r;
  logic tag_r;
  logic blk_start;
  logic beat_set;

  always_comb begin
    mark_here  = el_data[0][0].mark;
    mark_later = 1'b0;
    mark_set   = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (s < int'(el_count)) begin
        if (s > 0 && el_data[s][0].mark) mark_later = 1'b1;
        if (el_data[s][1].mark) mark_later = 1'b1;
        mark_set = mark_set | (el_data[s][0].mark & el_data[s][0].set)
                            | (el_data[s][1].mark & el_data[s][1].set);
      end
    end
    last_set  = el_data[0][0].set;
    blk_start = mark_here || pending_r;
    beat_set  = mark_here ? mark_set : pending_r ? pending_set_r : seen_r ? tag_r : last_set;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r     <= 1'b0;
      pending_set_r <= 1'b0;
      seen_r        <= 1'b0;
      tag_r         <= 1'b0;
    end else if (el_valid) begin
      pending_r     <= mark_later;
      pending_set_r <= mark_set;
      tag_r         <= beat_set;
      if (blk_start) seen_r <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Output beat
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sb    <= '0;
      o_count <= '0;
    end else begin
      o_sb.valid     <= el_valid;
      o_sb.blk_start <= el_valid && blk_start;
      o_sb.set       <= el_valid ? beat_set : o_sb.set;
      o_count        <= el_count;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int h = 0; h < 2; h++) begin
        o_x[s][h] <= el_data[s][h].x;
        o_y[s][h] <= el_data[s][h].y;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_status <= '0;
    end else begin
      o_status.freq_done   <= freq_done;
      o_status.locked      <= locked;
      o_status.delta       <= loop_delta;
      o_status.fill        <= 8'(el_fill);
      o_status.elastic_err <= el_err;
      o_status.det_valid   <= det_out_r && win_full_r[TED_WIN-1];
      o_status.det_set     <= win_set_r[TED_WIN-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_parity_matches_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int_valid |-> int_beat.parity == el_held);
  a_no_elastic_err :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !el_err);
  a_one_mark_per_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) el_valid |-> !(mark_here && pending_r));
  a_farrow_latency :
  assert property (@(posedge i_clk) u_farrow.LATENCY == FARROW_LAT && u_farrow.LEAD == FARROW_LEAD);
  a_ted_latency :
  assert property (@(posedge i_clk) u_ted.DET_LATENCY == TED_DET_LAT && u_ted.WIN == TED_WIN);
  a_nco_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    u_nco.LATENCY == NCO_LAT && nco_valid == valid_pipe_r[NCO_LAT-1]);
  a_det_tag_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    det_valid == det_valid_pipe_r[TED_DET_LAT-1]);
  a_start_with_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sb.blk_start |-> o_sb.valid);
  a_tag_moves_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (el_valid && seen_r && !blk_start) |-> beat_set == tag_r);
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sb.valid |-> (o_count >= COUNT_W'(P - 1) && o_count <= COUNT_W'(P + 1)));

endmodule
