// =============================================================================
// gsv_fs_search.sv : frame sync header search, lock and tracking
// =============================================================================

module gsv_fs_search
  import gsv_pkg::*;
  import gsv_back_pkg::*;
#(
    parameter int P = 16
) (
    input logic                                        i_clk,
    input logic                                        i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // en and miss_max only
    input fs_ctrl_t                                    i_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input sb_t                                         i_sb,
    input logic     [$clog2(P + 2)-1:0]                i_count,
    input logic     [              1:0][1:0][P:0]      i_peak,
    input logic     [              1:0][1:0][P:0][1:0] i_peak_quadrant,
    input logic     [             14:0]                i_len,
    input logic     [              8:0]                i_pilot_n,

    // beat after the lock stage
    output sb_t                      o_sb,
    output logic [$clog2(P + 2)-1:0] o_count,
    output logic                     o_active,
    output logic                     o_lock,
    output logic [$clog2(P + 2)-1:0] o_first,
    output logic [             14:0] o_pos,
    output logic [              8:0] o_phase,
    output logic [              6:0] o_pilot_index,

    // alignment, one cycle ahead of the lock stage registers
    output logic            o_swap,
    output logic            o_anchor,
    output logic [2:0]      o_delay,
    output logic [1:0][1:0] o_quadrant,
    output logic [1:0]      o_reload,

    // status
    output logic o_locked,
    output logic o_found,
    output logic o_lost
);

  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int LEN_W = 15;
  localparam int INDEX_W = 32;
  localparam int N_W = 9;
  localparam int PILOT_W = 7;
  localparam int SLACK = 4;

  typedef enum logic [1:0] {
    FS_SEARCH  = 2'd0,
    FS_CONFIRM = 2'd1,
    FS_LOCKED  = 2'd2
  } fs_state_e;

  typedef struct packed {
    logic            swap;
    logic            anchor;
    logic [2:0]      delay;
    logic [1:0][1:0] quadrant;
  } align_t;

  logic [        1:0][1:0][SLOTS-1:0]      peak;
  logic [        1:0][1:0][SLOTS-1:0][1:0] peak_quadrant;
  sb_t                                     beat_sb;
  logic [COUNT_W-1:0]                      beat_count;
  logic [  LEN_W-1:0]                      sf_len_r;
  logic [    N_W-1:0]                      pilot_n_r;

  assign peak          = i_peak;
  assign peak_quadrant = i_peak_quadrant;
  assign beat_sb       = i_sb;
  assign beat_count    = i_count;
  assign sf_len_r      = i_len;
  assign pilot_n_r     = i_pilot_n;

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

  // A slot past the last one reads nothing, whatever the beat count says, so
  // that no read passes the end of the peak rows
  logic      [        1:0]              expect_inside;

  always_comb begin
    for (int o = 0; o < 2; o++) begin
      expect_index[o] = cand_index_r[o] + INDEX_W'(sf_len_r);
      expect_slot[o] = expect_index[o] - index_r;
      expect_inside[o] = expect_slot[o] < INDEX_W'(SLOTS);
      expect_hit[o]      = (expect_slot[o] < INDEX_W'(beat_count)) && expect_inside[o] &&
                           peak[o][cand_header_r[o]][COUNT_W'(expect_slot[o])];
      expect_quadrant[o] = expect_inside[o] ?
                           peak_quadrant[o][cand_header_r[o]][COUNT_W'(expect_slot[o])] : '0;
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
      locked_hit[o] = locked_in_beat[o] && (locked_slot[o] < LEN_W'(SLOTS)) &&
                      peak_r[o][o[0]^align_r.swap][COUNT_W'(locked_slot[o])];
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

  assign o_sb          = lock_sb_r;
  assign o_count       = lock_count_r;
  assign o_active      = lock_active_r;
  assign o_lock        = lock_r;
  assign o_first       = lock_first_r;
  assign o_pos         = pos;
  assign o_phase       = phase;
  assign o_pilot_index = pilot_index;
  assign o_swap        = align_nxt.swap;
  assign o_anchor      = align_nxt.anchor;
  assign o_delay       = align_nxt.delay;
  assign o_quadrant    = align_nxt.quadrant;
  assign o_reload      = reload;
  assign o_locked      = state_nxt == FS_LOCKED;
  assign o_found       = found_pulse;
  assign o_lost        = lost_pulse;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_delay_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) align_r.delay <= 3'(SLACK));
  a_pos_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lock_active_r |-> pos < sf_len_r);
  a_pilot_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lock_active_r |-> pilot_n_r >= N_W'(MIN_PILOT_N));
  a_lock_from_confirm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lock_nxt |-> state_r == FS_CONFIRM);
  a_lost_unlocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lost_pulse |-> state_nxt != FS_LOCKED);

endmodule
