// =============================================================================
// tb_out.sv : output port packing, FIFO and handshake testbench
// =============================================================================

module tb_out
  import gsv_pkg::*;
  import gsv_back_pkg::*;
#(
    parameter int P = 16
);

  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int TUSER_W = SLOTS + 2 + COUNT_W;
  localparam int PAY_W = 6 * LLR_W;
  localparam int MAX_CYCLES = 20000;
  localparam int DRAIN = 300;

  logic                                             clk = 1'b0;
  logic                                             rst_n;
  logic                                             dp_rst_n;
  sb_t                                              sb;
  logic      [           SLOTS-1:0][LLR_SLOT_W-1:0] llr;
  logic      [           SLOTS-1:0]                 data;
  logic      [           SLOTS-1:0]                 sf_last;
  logic                                             qpsk;
  logic                                             locked;
  out_ctrl_t                                        ctrl;
  logic                                             drop;
  logic                                             tvalid;
  logic                                             tready;
  logic      [LLR_SLOT_W*SLOTS-1:0]                 tdata;
  logic      [         TUSER_W-1:0]                 tuser;
  logic                                             tlast;

  always #5 clk = ~clk;

  gsv_out #(
      .P(P)
  ) u_dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_dp_rst_n(dp_rst_n),
      .i_sb      (sb),
      .i_count   (COUNT_W'(P)),
      .i_llr     (llr),
      .i_data    (data),
      .i_sf_last (sf_last),
      .i_qpsk    (qpsk),
      .i_locked  (locked),
      .i_ctrl    (ctrl),
      .o_drop    (drop),
      .o_tvalid  (tvalid),
      .i_tready  (tready),
      .o_tdata   (tdata),
      .o_tuser   (tuser),
      .o_tlast   (tlast)
  );

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  int cycles = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > MAX_CYCLES) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  // ---------------------------------------------------------------------------
  // Expected beats
  // ---------------------------------------------------------------------------
  typedef struct {
    bit     disc;
    bit     qpsk;
    bit     last;
    int     split;
    int     count;
    bit     lose;
    longint tags[$];
  } beat_t;

  beat_t expected         [$];
  string dir;
  int    stim_fd;
  int    expect_fd;
  bit    no_drop;
  int    checks = 0;
  int    errors = 0;
  int    next_index = 0;
  int    drops_seen = 0;
  int    drops_used = 0;
  int    lose_skipped = 0;
  int    received = 0;
  bit    skipped = 1'b0;

  task automatic read_expect();
    beat_t beat;
    int disc, q, last, split, count, lose;
    longint tag;
    while ($fscanf(
        expect_fd, "%d %d %d %d %d %d", disc, q, last, split, count, lose
    ) == 6) begin
      beat.disc  = disc[0];
      beat.qpsk  = q[0];
      beat.last  = last[0];
      beat.split = split;
      beat.count = count;
      beat.lose  = lose[0];
      beat.tags.delete();
      for (int s = 0; s < count; s++) begin
        void'($fscanf(expect_fd, "%h", tag));
        beat.tags.push_back(tag);
      end
      expected.push_back(beat);
    end
  endtask

  function automatic bit beat_matches(beat_t beat);
    logic [SLOTS-1:0] mask;
    mask = tuser[SLOTS-1:0];
    if (mask != SLOTS'((65'(1) << beat.count) - 1)) return 1'b0;
    for (int s = 0; s < beat.count; s++) begin
      if (tdata[LLR_SLOT_W*s+:LLR_SLOT_W] != LLR_SLOT_W'(beat.tags[s])) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic check_beat();
    logic  [COUNT_W-1:0] split;
    logic                disc;
    logic                mode;
    beat_t               beat;
    split = tuser[TUSER_W-1-:COUNT_W];
    mode  = tuser[SLOTS+1];
    disc  = tuser[SLOTS];
    received++;
    while (next_index < expected.size() && !beat_matches(
        expected[next_index]
    )) begin
      if (expected[next_index].lose) begin
        skipped = 1'b1;
        lose_skipped++;
        next_index++;
      end else if (drops_seen > drops_used) begin
        skipped = 1'b1;
        drops_used++;
        next_index++;
      end else begin
        break;
      end
    end
    if (next_index >= expected.size() || !beat_matches(expected[next_index])) begin
      $error("beat %0d: no expected beat matches (next %0d, first tag %h, mask %h)", received,
             next_index, tdata[35:0], tuser[SLOTS-1:0]);
      errors++;
      return;
    end
    beat = expected[next_index];
    next_index++;
    for (int s = beat.count; s < SLOTS; s++) begin
      if (tdata[LLR_SLOT_W*s+:LLR_SLOT_W] != '0) begin
        $error("beat %0d: unused slot %0d not zero", received, s);
        errors++;
      end
    end
    if (tlast !== beat.last || split !== COUNT_W'(beat.split) || mode !== beat.qpsk) begin
      $error("beat %0d: last %b split %0d qpsk %b, expected %b %0d %b", received, tlast, split,
             mode, beat.last, beat.split, beat.qpsk);
      errors++;
    end
    if (disc !== (beat.disc || skipped)) begin
      $error("beat %0d: disc %b, expected %b", received, disc, beat.disc || skipped);
      errors++;
    end
    skipped = 1'b0;
    checks += beat.count;
  endtask

  // ---------------------------------------------------------------------------
  // Mode and origin of every symbol
  // ---------------------------------------------------------------------------
  // Each taken data symbol is recorded with the mode of its demapper beat.
  // Every symbol sent must be one of them, sent once, in a beat flagged with
  // its own mode. With +llr the payload holds LLR fields, and b2 must be zero
  // in a QPSK beat and nonzero in a ring 8QAM beat.
  bit source_qpsk [longint];
  bit source_sent [longint];
  bit llr_payload;
  bit lossless;

  task automatic check_sources();
    logic [PAY_W-1:0] payload;
    bit               mode;
    bit               b2_zero;
    mode = tuser[SLOTS+1];
    for (int s = 0; s < SLOTS; s++) begin
      if (!tuser[s]) continue;
      payload = tdata[LLR_SLOT_W*s+:PAY_W];
      b2_zero = payload[3*LLR_W-1-:LLR_W] == '0 && payload[6*LLR_W-1-:LLR_W] == '0;
      if (!source_qpsk.exists(payload)) begin
        $error("beat %0d slot %0d: symbol %h was never taken", received, s, payload);
        errors++;
      end else if (source_sent.exists(payload)) begin
        $error("beat %0d slot %0d: symbol %h sent twice", received, s, payload);
        errors++;
      end else if (source_qpsk[payload] != mode) begin
        $error("beat %0d slot %0d: symbol %h of qpsk %b in a beat flagged qpsk %b", received, s,
               payload, source_qpsk[payload], mode);
        errors++;
      end else if (llr_payload && b2_zero != mode) begin
        $error("beat %0d slot %0d: b2 fields of %h in a beat flagged qpsk %b", received, s,
               payload, mode);
        errors++;
      end
      source_sent[payload] = 1'b1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      if (drop) begin
        drops_seen++;
        if (no_drop) begin
          $error("beat dropped in a run that must not drop");
          errors++;
        end
      end
      if (tvalid && tready) begin
        check_sources();
        check_beat();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Protocol
  // ---------------------------------------------------------------------------
  a_tvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid);
  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
      tdata
  ) && $stable(
      tuser
  ) && $stable(
      tlast
  ));

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic drive_line(output bit done);
    int v[8];
    logic [SLOTS-1:0] dmask, lmask;
    logic [LLR_SLOT_W-1:0] word;
    done = 1'b0;
    for (int k = 0; k < 8; k++) begin
      if ($fscanf(stim_fd, "%d", v[k]) != 1) begin
        done = 1'b1;
        return;
      end
    end
    void'($fscanf(stim_fd, "%h %h", dmask, lmask));
    for (int s = 0; s < SLOTS; s++) begin
      void'($fscanf(stim_fd, "%h", word));
      llr[s] <= word;
      if (v[0] && v[1] && v[2] && v[3] && v[4] && dmask[s]) begin
        source_qpsk[longint'(word[PAY_W-1:0])] = v[7][0];
      end
    end
    rst_n           <= v[0][0];
    dp_rst_n        <= v[1][0];
    sb.valid        <= v[2][0];
    locked          <= v[3][0];
    ctrl.en         <= v[4][0];
    ctrl.fifo_depth <= 4'(v[5]);
    tready          <= v[6][0];
    qpsk            <= v[7][0];
    data            <= dmask & {SLOTS{v[2][0]}};
    sf_last         <= lmask;
  endtask

  initial begin
    bit done;
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "no +dir");
    no_drop     = $test$plusargs("nodrop");
    llr_payload = $test$plusargs("llr");
    lossless    = $test$plusargs("lossless");
    stim_fd     = $fopen({dir, "/stim.txt"}, "r");
    expect_fd   = $fopen({dir, "/expect.txt"}, "r");
    if (stim_fd == 0 || expect_fd == 0) $fatal(1, "cannot open files in %s", dir);
    read_expect();

    rst_n    = 1'b0;
    dp_rst_n = 1'b0;
    sb       = '0;
    llr      = '0;
    data     = '0;
    sf_last  = '0;
    qpsk     = 1'b0;
    locked   = 1'b0;
    ctrl     = '0;
    tready   = 1'b0;

    forever begin
      @(posedge clk);
      drive_line(done);
      if (done) break;
    end
    sb.valid <= 1'b0;
    data     <= '0;
    tready   <= 1'b1;
    repeat (DRAIN) @(posedge clk);

    while (next_index < expected.size() &&
           (expected[next_index].lose || drops_seen > drops_used)) begin
      if (!expected[next_index].lose) drops_used++;
      else lose_skipped++;
      next_index++;
    end
    if (next_index != expected.size()) begin
      $error("%0d expected beats never arrived", expected.size() - next_index);
      errors++;
    end
    // A dropped beat may also sit in a window that a reset cuts, so it can be
    // counted among the skipped beats of either kind.
    if (drops_used > drops_seen || drops_seen - drops_used > lose_skipped) begin
      $error("%0d drops reported, %0d plus up to %0d beats missing", drops_seen, drops_used,
             lose_skipped);
      errors++;
    end
    if (lossless && source_sent.num() != source_qpsk.num()) begin
      $error("%0d of %0d taken symbols never sent", source_qpsk.num() - source_sent.num(),
             source_qpsk.num());
      errors++;
    end
    $display("%0d beats received, %0d drops, %0d of %0d taken symbols sent", received, drops_seen,
             source_sent.num(), source_qpsk.num());
    if (errors == 0 && checks > 0) $display("TEST PASSED: %0d checks", checks);
    else $error("TEST FAILED: %0d errors, %0d checks", errors, checks);
    $finish;
  end

endmodule
