// =============================================================================
// gsv_out_pack.sv : data slot compaction and beat packing
// =============================================================================

module gsv_out_pack #(
    parameter int P     = 16,
    parameter int PAY_W = 36
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_take,
    input  logic [              P:0]            i_data,
    input  logic [              P:0]            i_sf_last,
    input  logic [              P:0][PAY_W-1:0] i_payload,
    input  logic                                i_qpsk,
    output logic                                o_valid,
    output logic [              P:0][PAY_W-1:0] o_payload,
    output logic [              P:0]            o_mask,
    output logic                                o_disc,
    output logic                                o_qpsk,
    output logic                                o_last,
    output logic [$clog2(P + 2)-1:0]            o_split
);

  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int STAGES = $clog2(SLOTS);
  localparam int PREFIX_LATENCY = $clog2(SLOTS);

  typedef struct packed {
    logic             last;
    logic [PAY_W-1:0] payload;
  } elem_t;

  typedef struct packed {
    logic               valid;
    logic [COUNT_W-1:0] holes;
    elem_t              elem;
  } move_t;

  typedef struct packed {
    logic               take;
    logic               qpsk;
    logic               full;
    logic               flush;
    logic [COUNT_W-1:0] fill;
  } beat_t;

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  logic                           take_r;
  logic                           qpsk_r;
  logic  [SLOTS-1:0]              data_r;
  elem_t [SLOTS-1:0]              elem_r;
  logic  [SLOTS-1:0][COUNT_W-1:0] hole_in;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_r <= 1'b0;
      data_r <= '0;
    end else begin
      take_r <= i_take;
      data_r <= i_take ? i_data : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    qpsk_r <= i_qpsk;
    for (int s = 0; s < SLOTS; s++) begin
      elem_r[s].last    <= i_take && i_data[s] && i_sf_last[s];
      elem_r[s].payload <= (i_take && i_data[s]) ? i_payload[s] : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Holes before each slot
  // ---------------------------------------------------------------------------
  logic [SLOTS-1:0][COUNT_W-1:0] holes;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) hole_in[s] = COUNT_W'(!data_r[s]);
  end

  gsv_prefix #(
      .N(SLOTS),
      .W(COUNT_W)
  ) u_prefix (
      .i_clk   (i_clk),
      .i_in    (hole_in),
      .o_prefix(holes)
  );

  logic  [SLOTS-1:0] data_d[PREFIX_LATENCY];
  elem_t [SLOTS-1:0] elem_d[PREFIX_LATENCY];
  logic              take_d[PREFIX_LATENCY];
  logic              qpsk_d[PREFIX_LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < PREFIX_LATENCY; k++) begin
        take_d[k] <= 1'b0;
        data_d[k] <= '0;
      end
    end else begin
      take_d[0] <= take_r;
      data_d[0] <= data_r;
      for (int k = 1; k < PREFIX_LATENCY; k++) begin
        take_d[k] <= take_d[k-1];
        data_d[k] <= data_d[k-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    elem_d[0] <= elem_r;
    qpsk_d[0] <= qpsk_r;
    for (int k = 1; k < PREFIX_LATENCY; k++) begin
      elem_d[k] <= elem_d[k-1];
      qpsk_d[k] <= qpsk_d[k-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Fill of the staging beat
  // ---------------------------------------------------------------------------
  // The fill is known as soon as the data count is, so the one-cycle loop is
  // a narrow add here and the rotation below runs on a pipelined copy.
  //
  // A taken beat of the other mode flushes the staging beat and starts the
  // next one, so that no packed beat mixes modes. When that beat brings SLOTS
  // symbols the staging beat is full, and it leaves alone with the next beat.
  logic  [COUNT_W-1:0] fill_r;
  logic                fill_qpsk_r;
  logic  [COUNT_W-1:0] count_now;
  logic  [  COUNT_W:0] fill_sum;
  logic  [COUNT_W-1:0] fill_after;
  logic                mode_change;
  beat_t               beat_now;

  assign count_now   = COUNT_W'(SLOTS) - holes[SLOTS-1];
  assign fill_sum    = (COUNT_W + 1)'(fill_r) + (COUNT_W + 1)'(count_now);
  assign mode_change = qpsk_d[PREFIX_LATENCY-1] != fill_qpsk_r;

  always_comb begin
    beat_now.take  = take_d[PREFIX_LATENCY-1];
    beat_now.qpsk  = qpsk_d[PREFIX_LATENCY-1];
    beat_now.fill  = fill_r;
    beat_now.flush = beat_now.take && (fill_r != '0) && (mode_change || fill_r == COUNT_W'(SLOTS));
    beat_now.full  = beat_now.take && !beat_now.flush && (fill_sum >= (COUNT_W + 1)'(SLOTS));
    if (!beat_now.take) fill_after = '0;
    else if (beat_now.flush) fill_after = count_now;
    else if (beat_now.full) fill_after = COUNT_W'(fill_sum - (COUNT_W + 1)'(SLOTS));
    else fill_after = COUNT_W'(fill_sum);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fill_r <= '0;
    else fill_r <= fill_after;
  end

  always_ff @(posedge i_clk) begin
    if (beat_now.take) fill_qpsk_r <= beat_now.qpsk;
  end

  // ---------------------------------------------------------------------------
  // Compaction
  // ---------------------------------------------------------------------------
  // Stage k moves a symbol down by 2^k when bit k of its hole count is set.
  // Taking the bits from the lowest up never lands two symbols on one slot.
  move_t [SLOTS-1:0] move_r[  STAGES+1];
  beat_t             beat_r[2*STAGES+1];

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      move_r[0][s].valid = data_d[PREFIX_LATENCY-1][s];
      move_r[0][s].holes = holes[s];
      move_r[0][s].elem  = elem_d[PREFIX_LATENCY-1][s];
    end
    beat_r[0] = beat_now;
  end

  for (genvar k = 0; k < STAGES; k++) begin : g_compact
    localparam int STEP = 1 << k;
    always_ff @(posedge i_clk) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (s + STEP < SLOTS && move_r[k][s+STEP].valid && move_r[k][s+STEP].holes[k]) begin
          move_r[k+1][s] <= move_r[k][s+STEP];
        end else if (move_r[k][s].valid && !move_r[k][s].holes[k]) begin
          move_r[k+1][s] <= move_r[k][s];
        end else begin
          move_r[k+1][s] <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rotation by the fill
  // ---------------------------------------------------------------------------
  elem_t [SLOTS-1:0] rot_r[STAGES+1];

  always_comb begin
    for (int s = 0; s < SLOTS; s++) rot_r[0][s] = move_r[STAGES][s].elem;
  end

  for (genvar k = 0; k < STAGES; k++) begin : g_rotate
    localparam int STEP = 1 << k;
    always_ff @(posedge i_clk) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (beat_r[STAGES+k].fill[k] && !beat_r[STAGES+k].flush) begin
          rot_r[k+1][s] <= rot_r[k][(s-STEP+SLOTS)%SLOTS];
        end else begin
          rot_r[k+1][s] <= rot_r[k][s];
        end
      end
    end
  end

  for (genvar k = 0; k < 2 * STAGES; k++) begin : g_beat
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) beat_r[k+1] <= '0;
      else beat_r[k+1] <= beat_r[k];
    end
  end

  // ---------------------------------------------------------------------------
  // Merge into the staging beat
  // ---------------------------------------------------------------------------
  beat_t               beat_m;
  logic                append;
  elem_t [  SLOTS-1:0] stage_r;
  elem_t [  SLOTS-1:0] stage_nxt;
  elem_t [  SLOTS-1:0] merged;
  logic  [  SLOTS-1:0] low;
  logic                gap_r;
  logic                emit;
  logic                emit_r;
  elem_t [  SLOTS-1:0] emit_elem_r;
  logic  [  SLOTS-1:0] emit_mask_r;
  logic  [COUNT_W-1:0] emit_count_r;
  logic                emit_disc_r;
  logic                emit_qpsk_r;
  logic                stage_qpsk_r;

  // A flushed staging beat leaves alone, otherwise the new symbols are appended
  assign beat_m = beat_r[2*STAGES];
  assign append = beat_m.take && !beat_m.flush;
  assign emit   = append ? beat_m.full : (beat_m.fill != '0);

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      low[s]    = COUNT_W'(s) < beat_m.fill;
      merged[s] = low[s] ? stage_r[s] : rot_r[STAGES][s];
      if (!beat_m.take) stage_nxt[s] = '0;
      else if (beat_m.flush) stage_nxt[s] = rot_r[STAGES][s];
      else if (beat_m.full) stage_nxt[s] = low[s] ? rot_r[STAGES][s] : '0;
      else stage_nxt[s] = merged[s];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
      gap_r   <= 1'b1;
      emit_r  <= 1'b0;
    end else begin
      stage_r <= stage_nxt;
      emit_r  <= emit;
      if (!beat_m.take) gap_r <= 1'b1;
      else if (emit) gap_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_m.take) stage_qpsk_r <= beat_m.qpsk;
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      emit_elem_r  <= append ? merged : stage_r;
      emit_mask_r  <= append ? '1 : low;
      emit_count_r <= append ? COUNT_W'(SLOTS) : beat_m.fill;
      emit_disc_r  <= gap_r;
      emit_qpsk_r  <= append ? beat_m.qpsk : stage_qpsk_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Superframe end
  // ---------------------------------------------------------------------------
  logic  [  SLOTS-1:0] last_bits;
  logic  [COUNT_W-1:0] last_index;
  logic                out_valid_r;
  elem_t [  SLOTS-1:0] out_elem_r;
  logic  [  SLOTS-1:0] out_mask_r;
  logic                out_disc_r;
  logic                out_qpsk_r;
  logic                out_last_r;
  logic  [COUNT_W-1:0] out_split_r;

  always_comb begin
    last_index = '0;
    for (int s = 0; s < SLOTS; s++) begin
      last_bits[s] = emit_elem_r[s].last && emit_mask_r[s];
      if (last_bits[s]) last_index = last_index | COUNT_W'(s);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_valid_r <= 1'b0;
    else out_valid_r <= emit_r;
  end

  always_ff @(posedge i_clk) begin
    out_elem_r  <= emit_elem_r;
    out_mask_r  <= emit_mask_r;
    out_disc_r  <= emit_disc_r;
    out_qpsk_r  <= emit_qpsk_r;
    out_last_r  <= |last_bits;
    out_split_r <= (|last_bits) ? last_index + COUNT_W'(1) : emit_count_r;
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) o_payload[s] = out_elem_r[s].payload;
  end

  assign o_valid = out_valid_r;
  assign o_mask  = out_mask_r;
  assign o_disc  = out_disc_r;
  assign o_qpsk  = out_qpsk_r;
  assign o_last  = out_last_r;
  assign o_split = out_split_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  function automatic logic [SLOTS-1:0] move_valid(move_t [SLOTS-1:0] moves);
    for (int s = 0; s < SLOTS; s++) move_valid[s] = moves[s].valid;
  endfunction

  a_prefix_latency :
  assert property (@(posedge i_clk) u_prefix.LATENCY == PREFIX_LATENCY);
  a_one_end_per_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit_r |-> $onehot0(last_bits));
  a_compacted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_r[STAGES].take |-> ((move_valid(
      move_r[STAGES]
  ) & (move_valid(
      move_r[STAGES]
  ) + 1'b1)) == '0));
  a_fill_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r <= COUNT_W'(SLOTS));
  a_full_stage_after_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r == COUNT_W'(SLOTS) |-> $past(
      beat_now.flush
  ));
  a_one_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      emit && append && beat_m.fill != '0 |-> beat_m.qpsk == stage_qpsk_r);

endmodule
