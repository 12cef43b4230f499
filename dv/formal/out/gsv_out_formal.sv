// =============================================================================
// gsv_out_formal.sv : marked-pair harness for the output port
// =============================================================================

module gsv_out_formal
  import gsv_pkg::*;
  import gsv_back_pkg::*;
#(
    parameter int P = 2
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_dp_rst_n,
    input  logic                   i_valid,
    input  logic [            P:0] i_data,
    input  logic [            P:0] i_sf_last,
    input  logic                   i_qpsk,
    input  logic                   i_locked,
    input  logic                   i_en,
    input  logic [            3:0] i_depth,
    input  logic                   i_tready,
    input  logic                   i_pick_en,
    input  logic [$clog2(P+2)-1:0] i_pick,
    output logic                   o_accept,
    output logic                   o_resolved,
    output logic                   o_tvalid,
    output logic                   o_drop
);

  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int TUSER_W = SLOTS + 2 + COUNT_W;
  localparam int FIFO_DEPTH = 16;
  localparam int WRITE_LATENCY = 3;

  // ---------------------------------------------------------------------------
  // Marked symbols
  // ---------------------------------------------------------------------------
  // Two successive written symbols A and B are marked, A at a slot chosen by
  // i_pick and B at the next data slot, in this beat or a later taken one. All
  // other payload is zero, and as the packer never looks at the payload, order,
  // loss and duplication of the marked pair stand for those of any pair.
  logic                                  take;
  logic      [SLOTS-1:0]                 above;
  logic      [SLOTS-1:0]                 first_data;
  logic      [SLOTS-1:0]                 is_a;
  logic      [SLOTS-1:0]                 is_b;
  logic                                  pick_a;
  logic                                  a_set_r;
  logic                                  b_set_r;
  logic      [SLOTS-1:0][LLR_SLOT_W-1:0] llr;
  sb_t                                   sb;
  out_ctrl_t                             ctrl;

  assign take   = i_valid && i_locked && i_en && i_dp_rst_n;
  assign pick_a = take && !a_set_r && i_pick_en && int'(i_pick) < SLOTS && i_data[i_pick];

  always_comb begin
    above      = '0;
    first_data = '0;
    is_a       = '0;
    is_b       = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (pick_a && s == int'(i_pick)) is_a[s] = 1'b1;
    end
    for (int s = 1; s < SLOTS; s++) above[s] = above[s-1] || is_a[s-1];
    for (int s = 0; s < SLOTS; s++) begin
      first_data[s] = i_data[s] && (s == 0 || (i_data & ((SLOTS'(1) << s) - 1'b1)) == '0);
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (pick_a) begin
        is_b[s] = i_data[s] && above[s] && ((i_data & above & ((SLOTS'(1) << s) - 1'b1)) == '0);
      end else if (take && a_set_r && !b_set_r) begin
        is_b[s] = first_data[s];
      end
    end
    for (int s = 0; s < SLOTS; s++) llr[s] = LLR_SLOT_W'({is_b[s], is_a[s]});
  end

  assign sb   = '{valid: i_valid, blk_start: 1'b0, set: 1'b0};
  assign ctrl = '{en: i_en, fifo_depth: i_depth};

  // ---------------------------------------------------------------------------
  // Output port
  // ---------------------------------------------------------------------------
  logic                        tvalid;
  logic                        drop;
  logic [LLR_SLOT_W*SLOTS-1:0] tdata;
  logic [         TUSER_W-1:0] tuser;
  logic                        tlast;

  gsv_out #(
      .P(P)
  ) u_dut (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_dp_rst_n(i_dp_rst_n),
      .i_sb      (sb),
      .i_count   (COUNT_W'(P)),
      .i_llr     (llr),
      .i_data    (i_data),
      .i_sf_last (i_sf_last),
      .i_qpsk    (i_qpsk),
      .i_locked  (i_locked),
      .i_ctrl    (ctrl),
      .o_drop    (drop),
      .o_tvalid  (tvalid),
      .i_tready  (i_tready),
      .o_tdata   (tdata),
      .o_tuser   (tuser),
      .o_tlast   (tlast)
  );

  assign o_tvalid = tvalid;
  assign o_drop   = drop;

  // ---------------------------------------------------------------------------
  // Marks on the way to the FIFO
  // ---------------------------------------------------------------------------
  logic [1:0] packed_has;
  logic [1:0] in_fifo_r;
  logic [1:0] drop_hit_r;
  logic [1:0] excused_r;
  logic [1:0] set_now;
  logic       lost_ok;

  always_comb begin
    packed_has = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (u_dut.packed_entry.mask[s]) packed_has = packed_has | u_dut.packed_entry.payload[s][1:0];
    end
  end

  assign set_now = {b_set_r, a_set_r};
  assign lost_ok = drop_hit_r == '0 || drop;

  // ---------------------------------------------------------------------------
  // Accepted beat
  // ---------------------------------------------------------------------------
  logic                    accept;
  logic [  SLOTS-1:0]      mask;
  logic                    disc;
  logic [  SLOTS-1:0][1:0] out_mark;
  logic [COUNT_W-1:0]      last_slot;
  logic [COUNT_W-1:0]      pos_a;
  logic [COUNT_W-1:0]      pos_b;
  logic                    hit_a;
  logic                    hit_b;
  logic                    seen_a_r;
  logic                    seen_b_r;
  logic                    started_r;
  logic                    mask_ok;
  logic                    pad_ok;
  logic                    once_ok;
  logic                    pair_ok;
  logic                    resolved;

  assign accept = tvalid && i_tready;
  assign mask   = tuser[SLOTS-1:0];
  assign disc   = tuser[SLOTS];

  always_comb begin
    hit_a     = 1'b0;
    hit_b     = 1'b0;
    pos_a     = '0;
    pos_b     = '0;
    last_slot = '0;
    pad_ok    = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      out_mark[s] = tdata[LLR_SLOT_W*s+:2];
      if (mask[s]) last_slot = COUNT_W'(s);
      if (!mask[s] && tdata[LLR_SLOT_W*s+:LLR_SLOT_W] != '0) pad_ok = 1'b0;
      if (mask[s] && out_mark[s][0]) begin
        hit_a = 1'b1;
        pos_a = COUNT_W'(s);
      end
      if (mask[s] && out_mark[s][1]) begin
        hit_b = 1'b1;
        pos_b = COUNT_W'(s);
      end
    end
  end

  assign mask_ok = mask != '0 && (mask & (mask + 1'b1)) == '0;
  assign once_ok = !(hit_a && (seen_a_r || !a_set_r)) && !(hit_b && (seen_b_r || !b_set_r));

  // B must follow A directly, in the same beat or at slot 0 of the next beat.
  // A missing A or B needs an excuse and a disc flag on the beat after it.
  always_comb begin
    pair_ok = 1'b1;
    if (hit_a && hit_b && pos_b != pos_a + 1'b1) pair_ok = 1'b0;
    if (hit_a && !hit_b && pos_a != last_slot) pair_ok = 1'b0;
    if (hit_b && !hit_a && seen_a_r && pos_b != '0) pair_ok = 1'b0;
    if (hit_b && !hit_a && !seen_a_r && !(excused_r[0] && disc)) pair_ok = 1'b0;
    if (!hit_b && seen_a_r && !seen_b_r && !(excused_r[1] && disc)) pair_ok = 1'b0;
  end

  assign resolved = accept && b_set_r && (hit_b || (seen_a_r && !seen_b_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || resolved) begin
      a_set_r    <= 1'b0;
      b_set_r    <= 1'b0;
      seen_a_r   <= 1'b0;
      seen_b_r   <= 1'b0;
      in_fifo_r  <= '0;
      drop_hit_r <= '0;
      excused_r  <= '0;
    end else begin
      if (pick_a) a_set_r <= 1'b1;
      if (is_b != '0) b_set_r <= 1'b1;
      if (accept && hit_a) seen_a_r <= 1'b1;
      if (accept && hit_b) seen_b_r <= 1'b1;
      for (int m = 0; m < 2; m++) begin
        if (set_now[m] && u_dut.write && packed_has[m]) in_fifo_r[m] <= 1'b1;
        drop_hit_r[m] <= set_now[m] && u_dut.packed_valid && packed_has[m] &&
            u_dut.write_allowed && !u_dut.write;
        if (set_now[m] && !in_fifo_r[m] && (!i_en || !i_dp_rst_n)) excused_r[m] <= 1'b1;
        if (drop_hit_r[m] && drop) excused_r[m] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) started_r <= 1'b0;
    else if (accept) started_r <= 1'b1;
  end

  assign o_accept   = accept;
  assign o_resolved = resolved;

  // ---------------------------------------------------------------------------
  // Handshake history and drain
  // ---------------------------------------------------------------------------
  logic                        held_r;
  logic [LLR_SLOT_W*SLOTS-1:0] tdata_r;
  logic [         TUSER_W-1:0] tuser_r;
  logic                        tlast_r;
  logic                        stable_ok;
  logic [                 5:0] quiet_r;
  logic [                 5:0] drain_limit;

  assign stable_ok = !held_r || (tvalid && tdata == tdata_r && tuser == tuser_r && tlast == tlast_r);
  assign drain_limit = 6'((i_depth == '0) ? FIFO_DEPTH : int'(i_depth)) + 6'(WRITE_LATENCY);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r  <= 1'b0;
      quiet_r <= '0;
    end else begin
      held_r <= tvalid && !i_tready;
      if (!i_tready || u_dut.write) quiet_r <= '0;
      else if (quiet_r != '1) quiet_r <= quiet_r + 1'b1;
    end
    tdata_r <= tdata;
    tuser_r <= tuser;
    tlast_r <= tlast;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  logic past_valid_r = 1'b0;
  logic [3:0] depth_r;

  always_ff @(posedge i_clk) begin
    past_valid_r <= 1'b1;
    depth_r      <= i_depth;
  end

  always @(*) begin
    if (!past_valid_r) assume (!i_rst_n);
    if (past_valid_r) assume (i_depth == depth_r);
  end

  // Stream order is checked by bounded search, the handshake group is proved
  // outright, so the two are split into separate tasks.
  always @(posedge i_clk) begin
    if (past_valid_r && i_rst_n) begin
`ifndef NO_STREAM
      if (accept) assert (mask_ok);
      if (accept) assert (pad_ok);
      if (accept) assert (once_ok);
      if (accept) assert (pair_ok);
      if (accept && !started_r) assert (disc);
      cover (resolved && hit_b && !hit_a);
      cover (resolved && !hit_b && excused_r[1]);
      cover (accept && hit_b && !hit_a && !seen_a_r);
`endif
`ifndef NO_HANDSHAKE
      assert (stable_ok);
      assert (lost_ok);
      if (quiet_r >= drain_limit) assert (!tvalid);
`endif
    end
  end
`else
  int failures = 0;

  a_hold_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stable_ok)
  else begin
    failures++;
    $error("a_hold_stable");
  end
  a_mask_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> mask_ok)
  else begin
    failures++;
    $error("a_mask_packed");
  end
  a_pad_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> pad_ok)
  else begin
    failures++;
    $error("a_pad_zero");
  end
  a_mark_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> once_ok)
  else begin
    failures++;
    $error("a_mark_once");
  end
  a_pair_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> pair_ok)
  else begin
    failures++;
    $error("a_pair_in_order");
  end
  a_first_disc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept && !started_r |-> disc)
  else begin
    failures++;
    $error("a_first_disc");
  end
  a_drop_reported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lost_ok)
  else begin
    failures++;
    $error("a_drop_reported");
  end
  a_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) quiet_r >= drain_limit |-> !tvalid)
  else begin
    failures++;
    $error("a_drain");
  end
`endif

endmodule
