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
    output logic        [              P:0]      o_sf_last
);

  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int LEN_W = 15;
  localparam int INDEX_W = 32;
  localparam int N_W = 9;
  localparam int PILOT_W = 7;
  localparam int SLACK = 4;
  localparam int MULTIPLES = 5;
  localparam int SEGMENTS = (SLOTS + 31) / 32;
  localparam int ORD_W = $clog2(SEGMENTS + 1);

  // Pipeline, in cycles after the input beat
  localparam int CORR_LATENCY = $clog2(HDR_LEN) + 2;
  localparam int LABEL_CYCLE = CORR_LATENCY + 2;
  localparam int ROW_CYCLE = LABEL_CYCLE + 2;
  // Beats from a pilot to the beat holding the next one, across a header at worst
  localparam int PILOT_BEATS = (MAX_PILOT_N + HDR_LEN + P) / (P - 1);
  localparam int ROW_DELAY = PILOT_BEATS + 1;
  localparam int REPAIR_CYCLE = ROW_CYCLE + ROW_DELAY;
  /* verilator lint_off UNUSEDPARAM */  // read by the testbench
  localparam int LATENCY = REPAIR_CYCLE + 2;
  /* verilator lint_on UNUSEDPARAM */
  localparam int TICK_W = 8;

  localparam int DEC_DEPTH = 1 << $clog2(LABEL_CYCLE + 1);
  localparam int SYM_DEPTH = 1 << $clog2(REPAIR_CYCLE + 1);
  localparam int ROW_DEPTH = 1 << $clog2(ROW_DELAY + 1);
  localparam int QUEUE_DEPTH = 1 << $clog2(ROW_DELAY * SEGMENTS + SEGMENTS + 1);

  typedef enum logic [1:0] {
    FS_SEARCH  = 2'd0,
    FS_CONFIRM = 2'd1,
    FS_LOCKED  = 2'd2
  } fs_state_e;

  typedef struct packed {
    logic [LEN_W-1:0]   pos;
    logic               header;
    logic               pilot;
    logic [PILOT_W-1:0] pilot_index;
    logic [N_W-1:0]     phase;
  } label_t;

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

  localparam int DEC_W = 2 * SLOTS * 4;
  localparam int SYM_ROW_W = 2 * SLOTS * 2 * SYM_W;
  localparam int ROW_W = $bits(row_t);

  // ---------------------------------------------------------------------------
  // Cycle count for the delay lines
  // ---------------------------------------------------------------------------
  logic [TICK_W-1:0] tick_r;
  logic              primed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_r   <= '0;
      primed_r <= 1'b0;
    end else begin
      tick_r <= tick_r + TICK_W'(1);
      if (tick_r == TICK_W'(REPAIR_CYCLE)) primed_r <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Header correlators
  // ---------------------------------------------------------------------------
  logic [1:0][      1:0][SLOTS-1:0]      peak;
  logic [1:0][      1:0][SLOTS-1:0][1:0] peak_quadrant;
  logic [1:0][SLOTS-1:0][      1:0]      decision;

  gsv_fs_corr #(
      .P(P)
  ) u_corr_x (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (i_sb.valid),
      .i_count   (i_count),
      .i_sym     (i_x),
      .i_thresh  (i_ctrl.hdr_thresh),
      .o_peak    (peak[0]),
      .o_quadrant(peak_quadrant[0]),
      .o_decision(decision[0])
  );

  gsv_fs_corr #(
      .P(P)
  ) u_corr_y (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (i_sb.valid),
      .i_count   (i_count),
      .i_sym     (i_y),
      .i_thresh  (i_ctrl.hdr_thresh),
      .o_peak    (peak[1]),
      .o_quadrant(peak_quadrant[1]),
      .o_decision(decision[1])
  );

  // ---------------------------------------------------------------------------
  // Delay lines
  // ---------------------------------------------------------------------------
  logic [    DEC_W-1:0] dec_rdata;
  logic [SYM_ROW_W-1:0] sym_rdata;
  logic [    ROW_W-1:0] row_rdata;
  row_t                 row_wdata;

  gsv_ram_1r1w #(
      .DEPTH(DEC_DEPTH),
      .WIDTH(DEC_W)
  ) u_decision_line (
      .i_clk  (i_clk),
      .i_wen  (i_rst_n),
      .i_waddr($clog2(DEC_DEPTH)'(tick_r)),
      .i_wdata({i_step_y, i_step_x, decision}),
      .i_ren  (i_rst_n),
      .i_raddr($clog2(DEC_DEPTH)'(tick_r - TICK_W'(LABEL_CYCLE - 1))),
      .o_rdata(dec_rdata)
  );

  gsv_ram_1r1w #(
      .DEPTH(SYM_DEPTH),
      .WIDTH(SYM_ROW_W)
  ) u_symbol_line (
      .i_clk  (i_clk),
      .i_wen  (i_rst_n),
      .i_waddr($clog2(SYM_DEPTH)'(tick_r)),
      .i_wdata({i_y, i_x}),
      .i_ren  (i_rst_n),
      .i_raddr($clog2(SYM_DEPTH)'(tick_r - TICK_W'(REPAIR_CYCLE - 1))),
      .o_rdata(sym_rdata)
  );

  gsv_ram_1r1w #(
      .DEPTH(ROW_DEPTH),
      .WIDTH(ROW_W)
  ) u_label_line (
      .i_clk  (i_clk),
      .i_wen  (i_rst_n),
      .i_waddr($clog2(ROW_DEPTH)'(tick_r)),
      .i_wdata(row_wdata),
      .i_ren  (i_rst_n),
      .i_raddr($clog2(ROW_DEPTH)'(tick_r - TICK_W'(ROW_DELAY - 1))),
      .o_rdata(row_rdata)
  );

  // ---------------------------------------------------------------------------
  // Sideband to the correlator output
  // ---------------------------------------------------------------------------
  sb_t                sb_d   [CORR_LATENCY];
  logic [COUNT_W-1:0] count_d[CORR_LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < CORR_LATENCY; k++) sb_d[k] <= '0;
    end else begin
      sb_d[0] <= i_sb;
      for (int k = 1; k < CORR_LATENCY; k++) sb_d[k] <= sb_d[k-1];
    end
  end

  always_ff @(posedge i_clk) begin
    count_d[0] <= i_count;
    for (int k = 1; k < CORR_LATENCY; k++) count_d[k] <= count_d[k-1];
  end

  sb_t                beat_sb;
  logic [COUNT_W-1:0] beat_count;

  assign beat_sb    = sb_d[CORR_LATENCY-1];
  assign beat_count = count_d[CORR_LATENCY-1];

  // ---------------------------------------------------------------------------
  // Superframe size
  // ---------------------------------------------------------------------------
  logic [  LEN_W-1:0]          sf_len_r;
  logic [    N_W-1:0]          pilot_n_r;
  logic [MULTIPLES:1][N_W+2:0] multiple_r;

  always_ff @(posedge i_clk) begin
    sf_len_r  <= LEN_W'(HDR_LEN) + LEN_W'(i_bank[beat_sb.set].pilot_n) *
                 LEN_W'(i_bank[beat_sb.set].frame_k);
    pilot_n_r <= i_bank[beat_sb.set].pilot_n;
    for (int k = 1; k <= MULTIPLES; k++) begin
      multiple_r[k] <= (N_W + 3)'(k) * (N_W + 3)'(i_bank[beat_sb.set].pilot_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Superframe position of one slot
  // ---------------------------------------------------------------------------
  function automatic label_t slot_label(
      logic [LEN_W-1:0] pos, logic [N_W-1:0] phase, logic [PILOT_W-1:0] pilot_index,
      logic [COUNT_W-1:0] slot, logic [LEN_W-1:0] len, logic [MULTIPLES:1][N_W+2:0] multiple);
    label_t               label;
    logic   [    LEN_W:0] raw;
    logic                 wrap;
    logic   [    N_W+2:0] offset;
    logic   [PILOT_W-1:0] base;
    logic   [        2:0] step;
    raw  = (LEN_W + 1)'(pos) + (LEN_W + 1)'(slot);
    wrap = raw >= (LEN_W + 1)'(len);
    label.pos    = wrap ? LEN_W'(raw - (LEN_W + 1)'(len)) : LEN_W'(raw);
    label.header = label.pos < LEN_W'(HDR_LEN);
    if (wrap || pos < LEN_W'(HDR_LEN)) begin
      offset = (N_W + 3)'(label.pos - LEN_W'(HDR_LEN));
      base   = '0;
    end else begin
      offset = (N_W + 3)'(phase) + (N_W + 3)'(slot);
      base   = pilot_index;
    end
    step = '0;
    for (int k = 1; k <= MULTIPLES; k++) begin
      if (offset >= multiple[k]) step = 3'(k);
    end
    label.phase       = N_W'(offset - ((step == 0) ? '0 : multiple[step]));
    label.pilot       = !label.header && (label.phase == '0);
    label.pilot_index = base + PILOT_W'(step);
    return label;
  endfunction

  // ---------------------------------------------------------------------------
  // First peak of each output
  // ---------------------------------------------------------------------------
  logic [1:0]              found_any;
  logic [1:0][COUNT_W-1:0] found_slot;
  logic [1:0]              found_header;

  always_comb begin
    for (int o = 0; o < 2; o++) begin
      found_any[o]    = 1'b0;
      found_slot[o]   = '0;
      found_header[o] = 1'b0;
      for (int s = SLOTS - 1; s >= 0; s--) begin
        if (peak[o][0][s] || peak[o][1][s]) begin
          found_any[o]    = 1'b1;
          found_slot[o]   = COUNT_W'(s);
          found_header[o] = !peak[o][0][s];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Search and confirm
  // ---------------------------------------------------------------------------
  fs_state_e                            state_r;
  fs_state_e                            state_nxt;
  logic      [INDEX_W-1:0]              index_r;
  logic      [        1:0]              cand_valid_r;
  logic      [        1:0]              cand_valid_nxt;
  logic      [        1:0][INDEX_W-1:0] cand_index_r;
  logic      [        1:0][INDEX_W-1:0] cand_index_nxt;
  logic      [        1:0]              cand_header_r;
  logic      [        1:0]              cand_header_nxt;
  logic      [        1:0]              confirm_r;
  logic      [        1:0]              confirm_nxt;
  logic      [        1:0][        1:0] confirm_quadrant_r;
  logic      [        1:0][        1:0] confirm_quadrant_nxt;
  logic                                 lock_nxt;
  align_t                               lock_align_nxt;
  logic      [  LEN_W-1:0]              lock_pos_nxt;
  logic      [COUNT_W-1:0]              lock_first_nxt;
  logic                                 lost_now;

  logic      [        1:0][INDEX_W-1:0] expect_index;
  logic      [        1:0][INDEX_W-1:0] expect_slot;
  logic      [        1:0]              expect_hit;
  logic      [        1:0][        1:0] expect_quadrant;

  always_comb begin
    for (int o = 0; o < 2; o++) begin
      expect_index[o] = cand_index_r[o] + INDEX_W'(sf_len_r);
      expect_slot[o] = expect_index[o] - index_r;
      expect_hit[o]      = (expect_slot[o] < INDEX_W'(beat_count)) &&
                           peak[o][cand_header_r[o]][COUNT_W'(expect_slot[o])];
      expect_quadrant[o] = peak_quadrant[o][cand_header_r[o]][COUNT_W'(expect_slot[o])];
    end
  end

  always_comb begin
    logic               search;
    logic [INDEX_W-1:0] index_diff;
    state_nxt            = state_r;
    cand_valid_nxt       = cand_valid_r;
    cand_index_nxt       = cand_index_r;
    cand_header_nxt      = cand_header_r;
    confirm_nxt          = confirm_r;
    confirm_quadrant_nxt = confirm_quadrant_r;
    lock_nxt             = 1'b0;
    lock_align_nxt       = '0;
    lock_pos_nxt         = '0;
    lock_first_nxt       = '0;
    search               = 1'b0;
    index_diff           = '0;

    if (!i_ctrl.en) begin
      state_nxt      = FS_SEARCH;
      cand_valid_nxt = '0;
      confirm_nxt    = '0;
    end else begin
      // The header check runs a cycle behind, so a loss seen there restarts the search here
      if (state_r == FS_LOCKED && lost_now) begin
        state_nxt      = FS_SEARCH;
        cand_valid_nxt = '0;
        search         = 1'b1;
      end
      if (beat_sb.valid) begin
        if (state_r == FS_SEARCH || search) begin
          for (int o = 0; o < 2; o++) begin
            if (found_any[o]) begin
              cand_valid_nxt[o]  = 1'b1;
              cand_index_nxt[o]  = index_r + INDEX_W'(found_slot[o]);
              cand_header_nxt[o] = found_header[o];
            end
          end
          index_diff = cand_index_nxt[0] - cand_index_nxt[1];
          if (&cand_valid_nxt && (cand_header_nxt[0] != cand_header_nxt[1]) &&
              ((index_diff <= INDEX_W'(SLACK)) || (-index_diff <= INDEX_W'(SLACK)))) begin
            state_nxt   = FS_CONFIRM;
            confirm_nxt = '0;
          end
        end else if (state_r == FS_CONFIRM) begin
          for (int o = 0; o < 2; o++) begin
            if (expect_hit[o]) begin
              confirm_nxt[o]          = 1'b1;
              confirm_quadrant_nxt[o] = expect_quadrant[o];
            end
          end
          if (&confirm_nxt) begin
            // Lock on the beat that holds the later header end
            state_nxt = FS_LOCKED;
            lock_nxt = 1'b1;
            lock_align_nxt.anchor = expect_index[1] > expect_index[0];
            lock_align_nxt.delay    = lock_align_nxt.anchor ?
                                      3'(expect_index[1] - expect_index[0]) :
                                      3'(expect_index[0] - expect_index[1]);
            lock_align_nxt.swap = cand_header_r[0];
            lock_align_nxt.quadrant = confirm_quadrant_nxt;
            if (expect_slot[lock_align_nxt.anchor] > INDEX_W'(HDR_LEN - 1)) begin
              lock_first_nxt = COUNT_W'(expect_slot[lock_align_nxt.anchor] - INDEX_W'(HDR_LEN - 1));
              lock_pos_nxt = sf_len_r + LEN_W'(HDR_LEN - 1) -
                             LEN_W'(expect_slot[lock_align_nxt.anchor]);
            end else begin
              lock_pos_nxt = LEN_W'(HDR_LEN - 1) - LEN_W'(expect_slot[lock_align_nxt.anchor]);
            end
          end else if (((expect_slot[0] < INDEX_W'(beat_count)) || confirm_nxt[0]) &&
                       ((expect_slot[1] < INDEX_W'(beat_count)) || confirm_nxt[1]) &&
                       !(expect_slot[0][INDEX_W-1] ^ expect_slot[1][INDEX_W-1])) begin
            state_nxt      = FS_SEARCH;
            cand_valid_nxt = '0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r            <= FS_SEARCH;
      index_r            <= '0;
      cand_valid_r       <= '0;
      cand_index_r       <= '0;
      cand_header_r      <= '0;
      confirm_r          <= '0;
      confirm_quadrant_r <= '0;
    end else begin
      state_r            <= state_nxt;
      cand_valid_r       <= cand_valid_nxt;
      cand_index_r       <= cand_index_nxt;
      cand_header_r      <= cand_header_nxt;
      confirm_r          <= confirm_nxt;
      confirm_quadrant_r <= confirm_quadrant_nxt;
      if (beat_sb.valid) index_r <= index_r + INDEX_W'(beat_count);
    end
  end

  // ---------------------------------------------------------------------------
  // Lock stage registers
  // ---------------------------------------------------------------------------
  sb_t                                       lock_sb_r;
  logic   [COUNT_W-1:0]                      lock_count_r;
  logic                                      lock_active_r;
  logic                                      lock_r;
  align_t                                    lock_align_r;
  logic   [  LEN_W-1:0]                      lock_pos_r;
  logic   [COUNT_W-1:0]                      lock_first_r;
  logic   [        1:0][1:0][SLOTS-1:0]      peak_r;
  logic   [        1:0][1:0][SLOTS-1:0][1:0] peak_quadrant_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_sb_r     <= '0;
      lock_active_r <= 1'b0;
      lock_r        <= 1'b0;
      peak_r        <= '0;
    end else begin
      lock_sb_r     <= beat_sb;
      lock_active_r <= beat_sb.valid && (state_nxt == FS_LOCKED);
      lock_r        <= lock_nxt;
      peak_r        <= peak;
    end
  end

  always_ff @(posedge i_clk) begin
    lock_count_r    <= beat_count;
    lock_align_r    <= lock_align_nxt;
    lock_pos_r      <= lock_pos_nxt;
    lock_first_r    <= lock_first_nxt;
    peak_quadrant_r <= peak_quadrant;
  end

  // ---------------------------------------------------------------------------
  // Beat position
  // ---------------------------------------------------------------------------
  logic [  LEN_W-1:0] pos;
  logic [    N_W-1:0] phase;
  logic [PILOT_W-1:0] pilot_index;

  gsv_fs_pos #(
      .P(P)
  ) u_pos (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (lock_r),
      .i_load_pos(lock_pos_r),
      .i_advance (lock_active_r),
      .i_count   (lock_count_r),
      .i_len     (sf_len_r),
      .i_pilot_n (pilot_n_r),
      .o_pos     (pos),
      .o_phase   (phase),
      .o_index   (pilot_index)
  );

  // ---------------------------------------------------------------------------
  // Header tracking while locked
  // ---------------------------------------------------------------------------
  align_t                        align_r;
  align_t                        align_nxt;
  logic   [      3:0]            miss_r;
  logic   [      3:0]            miss_nxt;
  logic   [      3:0]            miss_limit;
  logic   [LEN_W-1:0]            header_end;
  logic   [      1:0][LEN_W-1:0] locked_slot;
  logic   [      1:0]            locked_in_beat;
  logic   [      1:0]            locked_hit;
  logic                          found_pulse;
  logic                          lost_pulse;
  logic   [      1:0]            reload;

  assign miss_limit = (i_ctrl.miss_max == '0) ? 4'd1 : i_ctrl.miss_max;

  always_comb begin
    header_end = (pos <= LEN_W'(HDR_LEN - 1)) ? LEN_W'(HDR_LEN - 1) - pos :
                 sf_len_r + LEN_W'(HDR_LEN - 1) - pos;
    for (int o = 0; o < 2; o++) begin
      locked_slot[o] = (o == int'(align_r.anchor)) ? header_end :
                       header_end - LEN_W'(align_r.delay);
      locked_in_beat[o] = (locked_slot[o] < LEN_W'(lock_count_r)) &&
                          !((o != int'(align_r.anchor)) && (header_end < LEN_W'(align_r.delay)));
      locked_hit[o] = locked_in_beat[o] && peak_r[o][o[0]^align_r.swap][COUNT_W'(locked_slot[o])];
    end
  end

  always_comb begin
    align_nxt   = align_r;
    miss_nxt    = miss_r;
    found_pulse = 1'b0;
    lost_pulse  = 1'b0;
    lost_now    = 1'b0;
    reload      = '0;
    if (lock_r) begin
      align_nxt   = lock_align_r;
      miss_nxt    = '0;
      found_pulse = 1'b1;
      reload      = 2'b11;
    end else if (lock_active_r && locked_in_beat[align_r.anchor]) begin
      if (locked_hit[align_r.anchor]) begin
        miss_nxt    = '0;
        found_pulse = 1'b1;
        for (int o = 0; o < 2; o++) begin
          if (locked_hit[o]) begin
            align_nxt.quadrant[o] = peak_quadrant_r[o][o[0]^align_r.swap][COUNT_W'(locked_slot[o])];
            reload[o[0]^align_r.swap] = 1'b1;
          end
        end
      end else if (miss_r + 4'd1 >= miss_limit) begin
        lost_pulse = 1'b1;
        lost_now   = 1'b1;
      end else begin
        miss_nxt = miss_r + 4'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      align_r <= '0;
      miss_r  <= '0;
    end else begin
      align_r <= align_nxt;
      miss_r  <= miss_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Plan of each beat
  // ---------------------------------------------------------------------------
  plan_t plan_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plan_r <= '0;
    end else begin
      plan_r.sb          <= lock_sb_r;
      plan_r.count       <= lock_count_r;
      plan_r.active      <= lock_active_r && i_ctrl.en;
      plan_r.pos         <= pos;
      plan_r.phase       <= phase;
      plan_r.pilot_index <= pilot_index;
      plan_r.first       <= lock_r ? lock_first_r : '0;
      plan_r.align       <= align_nxt;
      plan_r.lock        <= lock_r;
      plan_r.reload      <= reload;
      for (int o = 0; o < 2; o++) begin
        plan_r.reload_quadrant[o] <= align_nxt.quadrant[o[0]^align_nxt.swap];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot labels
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
      beat_r.sb              <= plan_r.sb;
      beat_r.count           <= plan_r.count;
      beat_r.swap            <= plan_r.align.swap;
      beat_r.anchor          <= plan_r.align.anchor;
      beat_r.delay           <= plan_r.align.delay;
      beat_r.lock            <= plan_r.lock;
      beat_r.reload          <= plan_r.sb.valid ? plan_r.reload : '0;
      beat_r.reload_quadrant <= plan_r.reload_quadrant;
      for (int s = 0; s < SLOTS; s++) begin
        /* verilator lint_off UNUSEDSIGNAL */  // kind needs the flags only
        label_t label;
        /* verilator lint_on UNUSEDSIGNAL */
        logic   live;
        label = slot_label(plan_r.pos, plan_r.phase, plan_r.pilot_index, COUNT_W'(s), sf_len_r,
                           multiple_r);
        live  = plan_r.sb.valid && plan_r.active && (COUNT_W'(s) >= plan_r.first) &&
                (COUNT_W'(s) < plan_r.count);
        if (!live) kind_r[s] <= KIND_NONE;
        else if (label.header) kind_r[s] <= KIND_HEADER;
        else if (label.pilot) kind_r[s] <= KIND_PILOT;
        else kind_r[s] <= KIND_DATA;
        pilot_r[s] <= live && label.pilot && !label.header;
        last_r[s]  <= live && !label.header && !label.pilot && (label.pos == sf_len_r - LEN_W'(1));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      /* verilator lint_off UNUSEDSIGNAL */  // references need the flags and indices only
      label_t label;
      /* verilator lint_on UNUSEDSIGNAL */
      label = slot_label(plan_r.pos, plan_r.phase, plan_r.pilot_index, COUNT_W'(s), sf_len_r,
                         multiple_r);
      for (int o = 0; o < 2; o++) begin
        if (label.header) begin
          ref_r[o][s] <= (o == 0) ? HEADER_X[label.pos[5:0]] : HEADER_Y[label.pos[5:0]];
        end else if (label.pilot) begin
          ref_r[o][s] <= (o == 0) ? PILOT_X[label.pilot_index[5:0]] :
                                    PILOT_Y[label.pilot_index[5:0]];
        end else begin
          ref_r[o][s] <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Aligned decisions and step flags
  // ---------------------------------------------------------------------------
  logic [1:0][      SLOTS-1:0][1:0] dec_in;
  logic [1:0][      SLOTS-1:0][1:0] step_in;
  logic [1:0][SLACK+SLOTS-1:0][3:0] dec_window;
  logic [1:0][      SLOTS-1:0][1:0] dec_align_r;
  logic [1:0][      SLOTS-1:0][1:0] step_align_r;

  assign {step_in, dec_in} = dec_rdata;

  for (genvar i = 0; i < 2; i++) begin : g_dec_window
    logic [SLOTS-1:0][3:0] packed_in;

    always_comb begin
      for (int s = 0; s < SLOTS; s++) packed_in[s] = {step_in[i][s], dec_in[i][s]};
    end

    gsv_slot_window #(
        .P(P),
        .H(SLACK),
        .W(4)
    ) u_window (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_valid (plan_r.sb.valid),
        .i_count (plan_r.count),
        .i_data  (packed_in),
        .o_window(dec_window[i])
    );
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int o = 0; o < 2; o++) begin
        int         source;
        int         lag;
        logic [3:0] entry;
        logic       live;
        source = o ^ int'(plan_r.align.swap);
        lag = (source == int'(plan_r.align.anchor)) ? 0 : int'(plan_r.align.delay);
        entry = dec_window[source][SLACK+s-lag];
        live   = plan_r.sb.valid && plan_r.active && (COUNT_W'(s) >= plan_r.first) &&
                 (COUNT_W'(s) < plan_r.count);
        dec_align_r[o][s]  <= entry[1:0];
        step_align_r[o][s] <= live ? entry[3:2] : 2'd0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pilot errors
  // ---------------------------------------------------------------------------
  logic                                pilot_valid;
  logic [   ORD_W-1:0]                 pilot_count;
  logic [SEGMENTS-1:0][      1:0][1:0] pilot_error;
  logic [SEGMENTS-1:0][      1:0][1:0] pilot_net;
  logic [   SLOTS-1:0][ORD_W-1:0]      pilot_order;
  logic [         1:0][      7:0]      flagged;

  gsv_fs_pilot #(
      .P(P)
  ) u_pilot (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (beat_r.sb.valid),
      .i_restart (beat_r.lock),
      .i_pilot   (pilot_r),
      .i_ref     (ref_r),
      .i_decision(dec_align_r),
      .i_step    (step_align_r),
      .o_valid   (pilot_valid),
      .o_count   (pilot_count),
      .o_error   (pilot_error),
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
  row_t                             row;
  sym_t [1:0][      SLOTS-1:0]      sym_in;
  sym_t [1:0][SLACK+SLOTS-1:0]      sym_window;
  logic [1:0][      SLOTS-1:0][1:0] quadrant;
  logic [1:0][            1:0]      applied;
  logic                             slip;
  logic                             pair_error;
  logic [1:0][      ORD_W-1:0]      unmatched;

  assign row    = primed_r ? row_t'(row_rdata) : '0;
  assign sym_in = sym_rdata;

  gsv_fs_repair #(
      .P    (P),
      .DEPTH(QUEUE_DEPTH)
  ) u_repair (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_repair_en      (i_ctrl.repair_en),
      .i_push_count     (pilot_valid ? pilot_count : '0),
      .i_push_error     (pilot_error),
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
      .o_pair_error     (pair_error),
      .o_unmatched      (unmatched)
  );

  for (genvar i = 0; i < 2; i++) begin : g_sym_window
    gsv_slot_window #(
        .P(P),
        .H(SLACK),
        .W(2 * SYM_W)
    ) u_window (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_valid (row.beat.sb.valid),
        .i_count (row.beat.count),
        .i_data  (sym_in[i]),
        .o_window(sym_window[i])
    );
  end

  // ---------------------------------------------------------------------------
  // Aligned symbols and applied quadrants
  // ---------------------------------------------------------------------------
  sb_t                                      turn_sb_r;
  logic       [COUNT_W-1:0]                 turn_count_r;
  sym_t       [        1:0][SLOTS-1:0]      turn_sym_r;
  logic       [        1:0][SLOTS-1:0][1:0] turn_quadrant_r;
  slot_kind_e [  SLOTS-1:0]                 turn_kind_r;
  logic       [        1:0][SLOTS-1:0][1:0] turn_ref_r;
  logic       [  SLOTS-1:0]                 turn_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_sb_r   <= '0;
      turn_kind_r <= {SLOTS{KIND_NONE}};
      turn_last_r <= '0;
    end else begin
      turn_sb_r   <= row.beat.sb;
      turn_kind_r <= row.kind;
      turn_last_r <= row.last;
    end
  end

  always_ff @(posedge i_clk) begin
    turn_count_r    <= row.beat.count;
    turn_quadrant_r <= quadrant;
    turn_ref_r      <= row.ref_index;
    for (int s = 0; s < SLOTS; s++) begin
      for (int o = 0; o < 2; o++) begin
        int source;
        int lag;
        source = o ^ int'(row.beat.swap);
        lag    = (source == int'(row.beat.anchor)) ? 0 : int'(row.beat.delay);
        turn_sym_r[o][s] <= sym_window[source][SLACK+s-lag];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Corrected symbols
  // ---------------------------------------------------------------------------
  function automatic logic [SYM_W-1:0] negate(logic [SYM_W-1:0] value);
    return (value == {1'b1, {(SYM_W - 1) {1'b0}}}) ? {1'b0, {(SYM_W - 1) {1'b1}}} : -value;
  endfunction

  function automatic sym_t derotate(sym_t z, logic [1:0] turn);
    sym_t out;
    unique case (turn)
      2'd0: out = z;
      2'd1: begin
        out.re = z.im;
        out.im = negate(z.re);
      end
      2'd2: begin
        out.re = negate(z.re);
        out.im = negate(z.im);
      end
      default: begin
        out.re = negate(z.im);
        out.im = z.re;
      end
    endcase
    return out;
  endfunction

  sb_t                                      out_sb_r;
  logic       [COUNT_W-1:0]                 out_count_r;
  sym_t       [        1:0][SLOTS-1:0]      out_sym_r;
  slot_kind_e [  SLOTS-1:0]                 out_kind_r;
  logic       [        1:0][SLOTS-1:0][1:0] out_ref_r;
  logic       [  SLOTS-1:0]                 out_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_sb_r   <= '0;
      out_kind_r <= {SLOTS{KIND_NONE}};
      out_last_r <= '0;
    end else begin
      out_sb_r   <= turn_sb_r;
      out_kind_r <= turn_kind_r;
      out_last_r <= turn_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    out_count_r <= turn_count_r;
    out_ref_r   <= turn_ref_r;
    for (int s = 0; s < SLOTS; s++) begin
      for (int o = 0; o < 2; o++) begin
        out_sym_r[o][s] <= derotate(turn_sym_r[o][s], turn_quadrant_r[o][s]);
      end
    end
  end

  assign o_sb      = out_sb_r;
  assign o_count   = out_count_r;
  assign o_x       = out_sym_r[0];
  assign o_y       = out_sym_r[1];
  assign o_kind    = out_kind_r;
  assign o_ref_x   = out_ref_r[0];
  assign o_ref_y   = out_ref_r[1];
  assign o_sf_last = out_last_r;

  // ---------------------------------------------------------------------------
  // Status and counters
  // ---------------------------------------------------------------------------
  logic [31:0] step_count_r;
  logic [15:0] unmatched_count_r;
  logic [15:0] pair_error_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_status           <= '0;
      step_count_r       <= '0;
      unmatched_count_r  <= '0;
      pair_error_count_r <= '0;
    end else begin
      o_status.locked     <= state_nxt == FS_LOCKED;
      o_status.swap       <= align_nxt.swap;
      o_status.quadrant_x <= applied[0];
      o_status.quadrant_y <= applied[1];
      o_status.hdr_found  <= found_pulse;
      o_status.slip       <= slip;
      o_status.hdr_lost   <= lost_pulse;
      if (pilot_valid) step_count_r <= step_count_r + 32'(flagged[0]) + 32'(flagged[1]);
      unmatched_count_r  <= unmatched_count_r + 16'(unmatched[0]) + 16'(unmatched[1]);
      pair_error_count_r <= pair_error_count_r + 16'(pair_error);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_corr_latency :
  assert property (@(posedge i_clk) u_corr_x.TREE_LATENCY + 2 == CORR_LATENCY);
  a_ram_latency :
  assert property (@(posedge i_clk) u_symbol_line.LATENCY == 1 && u_label_line.LATENCY == 1);
  a_delay_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) align_r.delay <= 3'(SLACK));
  a_pos_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lock_active_r |-> pos < sf_len_r);
  a_pilot_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lock_active_r |-> pilot_n_r >= N_W'(MIN_PILOT_N));
  a_one_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_sf_last));
  a_pulses_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_status.hdr_lost |-> !o_status.locked);
  a_lock_from_confirm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lock_nxt |-> state_r == FS_CONFIRM);
  a_labels_primed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !primed_r |-> row.beat.sb == '0);
  a_repair_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slip && !i_ctrl.repair_en |-> |row.beat.reload);

endmodule
