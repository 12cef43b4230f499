// =============================================================================
// gsv_fs.sv : frame sync, ambiguity removal, slip repair and slot labels
// =============================================================================

module gsv_fs
  import gsv_pkg::*;
  import gsv_back_pkg::*;
  import gsv_fs_tables_pkg::*;
#(
    parameter int P = 16
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  sb_t                                  i_sb,
    input  logic        [$clog2(P + 2)-1:0]      i_count,
    input  sym_t        [              P:0]      i_x,
    input  sym_t        [              P:0]      i_y,
    input  logic        [              P:0][1:0] i_step_x,
    input  logic        [              P:0][1:0] i_step_y,
    input  param_bank_t                          i_bank,
    input  fs_ctrl_t                             i_ctrl,
    output fs_status_t                           o_status,
    output sb_t                                  o_sb,
    output logic        [$clog2(P + 2)-1:0]      o_count,
    output sym_t        [              P:0]      o_x,
    output sym_t        [              P:0]      o_y,
    output slot_kind_e  [              P:0]      o_kind,
    output logic        [              P:0][1:0] o_ref_x,
    output logic        [              P:0][1:0] o_ref_y,
    output logic        [              P:0]      o_sf_last,

    // monitor events
    output logic o_step_event,
    output logic o_slip_detect,
    output logic o_slip_repair,
    output logic o_slip_unrepaired
);

  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int LEN_W = 15;
  localparam int N_W = 9;
  localparam int PILOT_W = 7;
  localparam int MULTIPLES = 5;
  localparam int SEGMENTS = (SLOTS + 31) / 32;
  localparam int ORD_W = $clog2(SEGMENTS + 1);

  // Pipeline, in cycles after the input beat
  localparam int CORR_LATENCY = $clog2(HDR_LEN) + 2;
  localparam int PLAN_CYCLE = CORR_LATENCY + 2;
  localparam int LABEL_DELAY = 2;
  localparam int LABEL_CYCLE = PLAN_CYCLE + LABEL_DELAY;
  localparam int ROW_CYCLE = LABEL_CYCLE + 2;
  // Beats from a pilot to the beat holding the second one after it, across a header at worst
  localparam int PILOT_BEATS = (2 * MAX_PILOT_N + HDR_LEN + P) / (P - 1);
  localparam int ROW_DELAY = PILOT_BEATS + 1;
  localparam int REPAIR_CYCLE = ROW_CYCLE + ROW_DELAY;
  /* verilator lint_off UNUSEDPARAM */  // read by the testbench
  localparam int LATENCY = REPAIR_CYCLE + 2;
  /* verilator lint_on UNUSEDPARAM */

  // Boundary distances in steps of 32 codes
  localparam int SOFT_W = 6;
  localparam int SOFT_SHIFT = 5;
  localparam int LINE_W = 4 + 2 * SOFT_W;

  localparam int DEC_DEPTH = 1 << $clog2(LABEL_CYCLE + 1);
  localparam int SYM_DEPTH = 1 << $clog2(REPAIR_CYCLE + 1);
  localparam int ROW_DEPTH = 1 << $clog2(ROW_DELAY + 1);
  localparam int QUEUE_DEPTH = 1 << $clog2(ROW_DELAY * SEGMENTS + SEGMENTS + 1);

  typedef struct packed {
    logic            swap;
    logic            anchor;
    logic [2:0]      delay;
    logic [1:0][1:0] quadrant;
  } align_t;

  typedef struct packed {
    sb_t                sb;
    logic [COUNT_W-1:0] count;
    logic               active;
    logic [LEN_W-1:0]   pos;
    logic [N_W-1:0]     phase;
    logic [PILOT_W-1:0] pilot_index;
    logic [COUNT_W-1:0] first;
    align_t             align;
    logic               lock;
    logic [1:0]         reload;
    logic [1:0][1:0]    reload_quadrant;
  } plan_t;

  typedef struct packed {
    sb_t                sb;
    logic [COUNT_W-1:0] count;
    logic               swap;
    logic               anchor;
    logic [2:0]         delay;
    logic               lock;
    logic [1:0]         reload;
    logic [1:0][1:0]    reload_quadrant;
  } beat_t;

  typedef struct packed {
    beat_t                       beat;
    logic [ORD_W-1:0]            pilots;
    slot_kind_e [SLOTS-1:0]      kind;
    logic [1:0][SLOTS-1:0][1:0]  ref_index;
    logic [SLOTS-1:0]            last;
    logic [SLOTS-1:0][ORD_W-1:0] order;
  } row_t;

  localparam int DEC_W = 2 * SLOTS * LINE_W;
  localparam int SYM_ROW_W = 2 * SLOTS * 2 * SYM_W;
  localparam int ROW_W = $bits(row_t);

  // ---------------------------------------------------------------------------
  // Header correlators and boundary distances
  // ---------------------------------------------------------------------------
  logic [        1:0][      1:0][SLOTS-1:0]             peak;
  logic [        1:0][      1:0][SLOTS-1:0][       1:0] peak_quadrant;
  logic [        1:0][SLOTS-1:0][      1:0]             decision;
  logic [        1:0][SLOTS-1:0][      1:0][SOFT_W-1:0] distance;
  sb_t                                                  beat_sb;
  logic [COUNT_W-1:0]                                   beat_count;

  gsv_fs_front #(
      .P         (P),
      .SOFT_W    (SOFT_W),
      .SOFT_SHIFT(SOFT_SHIFT)
  ) u_front (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_sb           (i_sb),
      .i_count        (i_count),
      .i_x            (i_x),
      .i_y            (i_y),
      .i_thresh       (i_ctrl.hdr_thresh),
      .o_peak         (peak),
      .o_peak_quadrant(peak_quadrant),
      .o_decision     (decision),
      .o_distance     (distance),
      .o_sb           (beat_sb),
      .o_count        (beat_count)
  );

  // ---------------------------------------------------------------------------
  // Delay lines
  // ---------------------------------------------------------------------------
  logic [    DEC_W-1:0] dec_rdata;
  logic [SYM_ROW_W-1:0] sym_rdata;
  logic [    ROW_W-1:0] row_rdata;
  row_t                 row_wdata;
  logic                 primed;

  gsv_fs_lines #(
      .DEC_W    (DEC_W),
      .DEC_DEPTH(DEC_DEPTH),
      .DEC_DELAY(LABEL_CYCLE),
      .SYM_ROW_W(SYM_ROW_W),
      .SYM_DEPTH(SYM_DEPTH),
      .SYM_DELAY(REPAIR_CYCLE),
      .ROW_W    (ROW_W),
      .ROW_DEPTH(ROW_DEPTH),
      .ROW_DELAY(ROW_DELAY)
  ) u_lines (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_dec   ({distance, i_step_y, i_step_x, decision}),
      .i_sym   ({i_y, i_x}),
      .i_row   (row_wdata),
      .o_dec   (dec_rdata),
      .o_sym   (sym_rdata),
      .o_row   (row_rdata),
      .o_primed(primed)
  );

  // ---------------------------------------------------------------------------
  // Superframe size
  // ---------------------------------------------------------------------------
  logic [  LEN_W-1:0]          sf_len_r;
  logic [    N_W-1:0]          pilot_n_r;
  logic [MULTIPLES:1][N_W+2:0] multiple_r;

  logic [  LEN_W-1:0]          sf_last_r;

  always_ff @(posedge i_clk) begin
    sf_len_r  <= LEN_W'(HDR_LEN) + LEN_W'(i_bank[beat_sb.set].pilot_n) *
                 LEN_W'(i_bank[beat_sb.set].frame_k);
    sf_last_r <= sf_len_r - LEN_W'(1);
    pilot_n_r <= i_bank[beat_sb.set].pilot_n;
    for (int k = 1; k <= MULTIPLES; k++) begin
      multiple_r[k] <= (N_W + 3)'(k) * (N_W + 3)'(i_bank[beat_sb.set].pilot_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Search, lock and header tracking
  // ---------------------------------------------------------------------------
  sb_t                  lock_sb;
  logic   [COUNT_W-1:0] lock_count;
  logic                 lock_active;
  logic                 lock;
  logic   [COUNT_W-1:0] lock_first;
  logic   [  LEN_W-1:0] beat_pos;
  logic   [    N_W-1:0] phase;
  logic   [PILOT_W-1:0] pilot_index;
  align_t               align_nxt;
  logic   [        1:0] reload;
  logic                 locked_nxt;
  logic                 found_pulse;
  logic                 lost_pulse;

  gsv_fs_search #(
      .P(P)
  ) u_search (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ctrl         (i_ctrl),
      .i_sb           (beat_sb),
      .i_count        (beat_count),
      .i_peak         (peak),
      .i_peak_quadrant(peak_quadrant),
      .i_len          (sf_len_r),
      .i_pilot_n      (pilot_n_r),
      .o_sb           (lock_sb),
      .o_count        (lock_count),
      .o_active       (lock_active),
      .o_lock         (lock),
      .o_first        (lock_first),
      .o_pos          (beat_pos),
      .o_phase        (phase),
      .o_pilot_index  (pilot_index),
      .o_swap         (align_nxt.swap),
      .o_anchor       (align_nxt.anchor),
      .o_delay        (align_nxt.delay),
      .o_quadrant     (align_nxt.quadrant),
      .o_reload       (reload),
      .o_locked       (locked_nxt),
      .o_found        (found_pulse),
      .o_lost         (lost_pulse)
  );

  // ---------------------------------------------------------------------------
  // Plan of each beat
  // ---------------------------------------------------------------------------
  plan_t                 plan_r;
  logic signed [LEN_W:0] plan_back_r;
  logic                  plan_head_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plan_r <= '0;
    end else begin
      plan_r.sb          <= lock_sb;
      plan_r.count       <= lock_count;
      plan_r.active      <= lock_active && i_ctrl.en;
      plan_r.pos         <= beat_pos;
      plan_r.phase       <= phase;
      plan_r.pilot_index <= pilot_index;
      plan_r.first       <= lock ? lock_first : '0;
      plan_r.align       <= align_nxt;
      plan_r.lock        <= lock;
      plan_r.reload      <= reload;
      for (int o = 0; o < 2; o++) begin
        plan_r.reload_quadrant[o] <= align_nxt.quadrant[o[0]^align_nxt.swap];
      end
    end
  end

  // Position relative to the superframe end, so the wrap test is a sign
  always_ff @(posedge i_clk) begin
    plan_back_r <= (LEN_W + 1)'(beat_pos) - (LEN_W + 1)'(sf_len_r);
    plan_head_r <= beat_pos < LEN_W'(HDR_LEN);
  end

  // The plan follows the label pipeline
  beat_t [LABEL_DELAY-1:0] plan_d;
  beat_t                   plan;
  logic  [    PILOT_W-1:0] index_d;
  logic                    head_d;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plan_d <= '0;
    end else begin
      plan_d[0] <= '{
          sb: plan_r.sb,
          count: plan_r.count,
          swap: plan_r.align.swap,
          anchor: plan_r.align.anchor,
          delay: plan_r.align.delay,
          lock: plan_r.lock,
          reload: plan_r.sb.valid ? plan_r.reload : '0,
          reload_quadrant: plan_r.reload_quadrant
      };
      for (int k = 1; k < LABEL_DELAY; k++) plan_d[k] <= plan_d[k-1];
    end
  end

  always_ff @(posedge i_clk) begin
    index_d <= plan_r.pilot_index;
    head_d  <= plan_head_r;
  end

  assign plan = plan_d[LABEL_DELAY-1];

  // ---------------------------------------------------------------------------
  // Slot labels, stage 1: position in the superframe
  // ---------------------------------------------------------------------------
  logic [SLOTS-1:0][LEN_W-1:0] pos_r;
  logic [SLOTS-1:0]            wrap_r;
  logic [SLOTS-1:0][  N_W+2:0] near_r;
  logic [SLOTS-1:0]            live_r;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      logic [LEN_W-1:0] pos;
      /* verilator lint_off UNUSEDSIGNAL */  // the carry of the sum is never set
      logic [LEN_W:0] raw;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [LEN_W:0] back;
      logic [COUNT_W-1:0] slot;
      slot = COUNT_W'(s);
      pos  = plan_r.pos;
      raw  = (LEN_W + 1)'(pos) + (LEN_W + 1)'(slot);
      back = plan_back_r + (LEN_W + 1)'(slot);
      wrap_r[s] <= !back[LEN_W];
      pos_r[s] <= back[LEN_W] ? LEN_W'(raw) : LEN_W'(back);
      near_r[s] <= (N_W + 3)'(plan_r.phase) + (N_W + 3)'(slot);
      live_r[s] <= plan_r.sb.valid && plan_r.active && (slot >= plan_r.first) &&
                   (slot < plan_r.count);
    end
  end

  // ---------------------------------------------------------------------------
  // Slot labels, stage 2: offset from the last pilot boundary
  // ---------------------------------------------------------------------------
  logic [SLOTS-1:0][    N_W+2:0]              offset_r;
  logic [SLOTS-1:0][MULTIPLES:0][PILOT_W-1:0] index_r;
  logic [SLOTS-1:0]                           header_r;
  logic [SLOTS-1:0]                           end_r;
  logic [SLOTS-1:0][        5:0]              header_pos_r;
  logic [SLOTS-1:0]                           live2_r;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      logic [N_W+2:0] offset;
      logic [PILOT_W-1:0] base;
      if (wrap_r[s] || head_d) begin
        offset = (N_W + 3)'(pos_r[s] - LEN_W'(HDR_LEN));
        base   = '0;
      end else begin
        offset = near_r[s];
        base   = index_d;
      end
      offset_r[s] <= offset;
      for (int k = 0; k <= MULTIPLES; k++) index_r[s][k] <= base + PILOT_W'(k);
      header_r[s]     <= pos_r[s] < LEN_W'(HDR_LEN);
      end_r[s]        <= pos_r[s] == sf_last_r;
      header_pos_r[s] <= pos_r[s][5:0];
      live2_r[s]      <= live_r[s];
    end
  end

  // ---------------------------------------------------------------------------
  // Slot labels, stage 3: pilot test, kind and references
  // ---------------------------------------------------------------------------
  slot_kind_e [SLOTS-1:0]                 kind_r;
  logic       [SLOTS-1:0]                 pilot_r;
  logic       [      1:0][SLOTS-1:0][1:0] ref_r;
  logic       [SLOTS-1:0]                 last_r;
  beat_t                                  beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kind_r  <= {SLOTS{KIND_NONE}};
      pilot_r <= '0;
      last_r  <= '0;
      beat_r  <= '0;
    end else begin
      beat_r <= plan;
      for (int s = 0; s < SLOTS; s++) begin
        logic pilot;
        logic live;
        live  = live2_r[s];
        pilot = !header_r[s] && on_pilot(offset_r[s], multiple_r);
        if (!live) kind_r[s] <= KIND_NONE;
        else if (header_r[s]) kind_r[s] <= KIND_HEADER;
        else if (pilot) kind_r[s] <= KIND_PILOT;
        else kind_r[s] <= KIND_DATA;
        pilot_r[s] <= live && pilot;
        last_r[s]  <= live && !header_r[s] && !pilot && end_r[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      /* verilator lint_off UNUSEDSIGNAL */  // the pilot tables hold 64 entries
      logic [PILOT_W-1:0] index;
      /* verilator lint_on UNUSEDSIGNAL */
      index = index_r[s][pilot_step(offset_r[s], multiple_r)];
      for (int o = 0; o < 2; o++) begin
        if (header_r[s]) begin
          ref_r[o][s] <= (o == 0) ? HEADER_X[header_pos_r[s]] : HEADER_Y[header_pos_r[s]];
        end else if (on_pilot(offset_r[s], multiple_r)) begin
          ref_r[o][s] <= (o == 0) ? PILOT_X[index[5:0]] : PILOT_Y[index[5:0]];
        end else begin
          ref_r[o][s] <= '0;
        end
      end
    end
  end

  // Pilots crossed since the base, by parallel compares
  function automatic logic [2:0] pilot_step(logic [N_W+2:0] offset,
                                            logic [MULTIPLES:1][N_W+2:0] multiple);
    logic [2:0] step;
    step = '0;
    for (int k = 1; k <= MULTIPLES; k++) begin
      if (offset >= multiple[k]) step = 3'(k);
    end
    return step;
  endfunction

  function automatic logic on_pilot(logic [N_W+2:0] offset, logic [MULTIPLES:1][N_W+2:0] multiple);
    logic hit;
    hit = offset == '0;
    for (int k = 1; k <= MULTIPLES; k++) hit |= offset == multiple[k];
    return hit;
  endfunction

  // ---------------------------------------------------------------------------
  // Aligned decisions and step flags
  // ---------------------------------------------------------------------------
  logic [1:0][SLOTS-1:0][       1:0]             dec_in;
  logic [1:0][SLOTS-1:0][       1:0]             step_in;
  logic [1:0][SLOTS-1:0][       1:0][SOFT_W-1:0] distance_in;
  logic [1:0][SLOTS-1:0][LINE_W-1:0]             dec_packed;
  logic [1:0][SLOTS-1:0][LINE_W-1:0]             dec_aligned;
  logic [1:0][SLOTS-1:0][       1:0]             dec_align;
  logic [1:0][SLOTS-1:0][       1:0][SOFT_W-1:0] distance_align;
  logic [1:0][SLOTS-1:0][       1:0]             step_align;

  assign {distance_in, step_in, dec_in} = dec_rdata;

  always_comb begin
    for (int o = 0; o < 2; o++) begin
      for (int s = 0; s < SLOTS; s++)
      dec_packed[o][s] = {distance_in[o][s], step_in[o][s], dec_in[o][s]};
    end
  end

  gsv_fs_align #(
      .P(P),
      .W(LINE_W)
  ) u_dec_align (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (plan.sb.valid),
      .i_count (plan.count),
      .i_data  (dec_packed),
      .i_swap  (plan.swap),
      .i_anchor(plan.anchor),
      .i_delay (plan.delay),
      .o_data  (dec_aligned)
  );

  // Steps count only on labelled slots
  always_comb begin
    for (int o = 0; o < 2; o++) begin
      for (int s = 0; s < SLOTS; s++) begin
        dec_align[o][s] = dec_aligned[o][s][1:0];
        step_align[o][s] = (kind_r[s] != KIND_NONE) ? dec_aligned[o][s][3:2] : 2'd0;
        distance_align[o][s] = dec_aligned[o][s][LINE_W-1:4];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pilot errors
  // ---------------------------------------------------------------------------
  logic                                            pilot_valid;
  logic [   ORD_W-1:0]                             pilot_count;
  logic [SEGMENTS-1:0][      1:0][1:0]             pilot_error;
  logic [SEGMENTS-1:0][      1:0][1:0][SOFT_W-1:0] pilot_distance;
  logic [SEGMENTS-1:0][      1:0][1:0]             pilot_net;
  logic [   SLOTS-1:0][ORD_W-1:0]                  pilot_order;
  logic [         1:0][      7:0]                  flagged;

  gsv_fs_pilot #(
      .P     (P),
      .SOFT_W(SOFT_W)
  ) u_pilot (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (beat_r.sb.valid),
      .i_restart (beat_r.lock),
      .i_pilot   (pilot_r),
      .i_ref     (ref_r),
      .i_decision(dec_align),
      .i_distance(distance_align),
      .i_step    (step_align),
      .o_valid   (pilot_valid),
      .o_count   (pilot_count),
      .o_error   (pilot_error),
      .o_distance(pilot_distance),
      .o_net     (pilot_net),
      .o_order   (pilot_order),
      .o_flagged (flagged)
  );

  // ---------------------------------------------------------------------------
  // Row into the label line
  // ---------------------------------------------------------------------------
  slot_kind_e [SLOTS-1:0]                 kind_row_r;
  logic       [      1:0][SLOTS-1:0][1:0] ref_row_r;
  logic       [SLOTS-1:0]                 last_row_r;
  beat_t                                  beat_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kind_row_r <= {SLOTS{KIND_NONE}};
      last_row_r <= '0;
      beat_row_r <= '0;
    end else begin
      kind_row_r <= kind_r;
      last_row_r <= last_r;
      beat_row_r <= beat_r;
    end
  end

  always_ff @(posedge i_clk) begin
    ref_row_r <= ref_r;
  end

  always_comb begin
    row_wdata.beat      = beat_row_r;
    row_wdata.pilots    = pilot_count;
    row_wdata.kind      = kind_row_r;
    row_wdata.ref_index = ref_row_r;
    row_wdata.last      = last_row_r;
    row_wdata.order     = pilot_order;
  end

  // ---------------------------------------------------------------------------
  // Repair stage
  // ---------------------------------------------------------------------------
  row_t                       row;
  sym_t [1:0][SLOTS-1:0]      sym_in;
  logic [1:0][SLOTS-1:0][1:0] quadrant;
  logic [1:0][      1:0]      applied;
  logic                       slip;
  logic                       detect;
  logic [1:0][ORD_W-1:0]      unmatched;

  assign row    = primed ? row_t'(row_rdata) : '0;
  assign sym_in = sym_rdata;

  gsv_fs_repair #(
      .P     (P),
      .DEPTH (QUEUE_DEPTH),
      .SOFT_W(SOFT_W)
  ) u_repair (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_repair_en      (i_ctrl.repair_en),
      .i_push_count     (pilot_valid ? pilot_count : '0),
      .i_push_error     (pilot_error),
      .i_push_distance  (pilot_distance),
      .i_push_net       (pilot_net),
      .i_valid          (row.beat.sb.valid),
      .i_pop_count      (row.pilots),
      .i_order          (row.order),
      .i_lock           (row.beat.lock),
      .i_reload         (row.beat.reload),
      .i_reload_quadrant(row.beat.reload_quadrant),
      .o_quadrant       (quadrant),
      .o_applied        (applied),
      .o_slip           (slip),
      .o_detect         (detect),
      .o_unmatched      (unmatched)
  );

  // ---------------------------------------------------------------------------
  // Aligned and corrected symbols
  // ---------------------------------------------------------------------------
  gsv_fs_apply #(
      .P(P)
  ) u_apply (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_sb      (row.beat.sb),
      .i_count   (row.beat.count),
      .i_swap    (row.beat.swap),
      .i_anchor  (row.beat.anchor),
      .i_delay   (row.beat.delay),
      .i_sym     (sym_in),
      .i_quadrant(quadrant),
      .i_kind    (row.kind),
      .i_ref     (row.ref_index),
      .i_last    (row.last),
      .o_sb      (o_sb),
      .o_count   (o_count),
      .o_x       (o_x),
      .o_y       (o_y),
      .o_kind    (o_kind),
      .o_ref_x   (o_ref_x),
      .o_ref_y   (o_ref_y),
      .o_sf_last (o_sf_last)
  );

  // ---------------------------------------------------------------------------
  // Status and monitor events
  // ---------------------------------------------------------------------------
  logic step_event_r;
  logic slip_detect_r;
  logic slip_repair_r;
  logic slip_unrepaired_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_status          <= '0;
      step_event_r      <= 1'b0;
      slip_detect_r     <= 1'b0;
      slip_repair_r     <= 1'b0;
      slip_unrepaired_r <= 1'b0;
    end else begin
      o_status.locked     <= locked_nxt;
      o_status.swap       <= align_nxt.swap;
      o_status.quadrant_x <= applied[0];
      o_status.quadrant_y <= applied[1];
      o_status.hdr_found  <= found_pulse;
      o_status.slip       <= slip;
      o_status.hdr_lost   <= lost_pulse;
      step_event_r        <= pilot_valid && (flagged != '0);
      slip_detect_r       <= detect;
      slip_repair_r       <= slip;
      slip_unrepaired_r   <= unmatched != '0;
    end
  end

  assign o_step_event      = step_event_r;
  assign o_slip_detect     = slip_detect_r;
  assign o_slip_repair     = slip_repair_r;
  assign o_slip_unrepaired = slip_unrepaired_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_front_latency :
  assert property (@(posedge i_clk) u_front.LATENCY == CORR_LATENCY);
  a_pulses_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_status.hdr_lost |-> !o_status.locked);
  a_labels_primed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !primed |-> row.beat.sb == '0);
  a_repair_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slip && !i_ctrl.repair_en |-> |row.beat.reload);
  a_slip_repaired_detected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slip && !(|row.beat.reload) |-> detect);

endmodule
