// =============================================================================
// tb_out_props.sv : random traffic through the output port harness
// =============================================================================

module tb_out_props #(
    parameter int P = 16
);

  localparam int SLOTS = P + 1;
  localparam int CYCLES = 20000;
  localparam int WATCHDOG = CYCLES + 1000;

  logic                   clk = 1'b0;
  logic                   rst_n;
  logic                   dp_rst_n;
  logic                   valid;
  logic [      SLOTS-1:0] data;
  logic [      SLOTS-1:0] sf_last;
  logic                   qpsk;
  logic                   locked;
  logic                   en;
  logic [            3:0] depth;
  logic                   tready;
  logic                   pick_en;
  logic [$clog2(P+2)-1:0] pick;
  logic                   accept;
  logic                   resolved;
  logic                   tvalid;
  logic                   drop;

  always #5 clk = ~clk;

  gsv_out_formal #(
      .P(P)
  ) u_harness (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_dp_rst_n(dp_rst_n),
      .i_valid   (valid),
      .i_data    (data),
      .i_sf_last (sf_last),
      .i_qpsk    (qpsk),
      .i_locked  (locked),
      .i_en      (en),
      .i_depth   (depth),
      .i_tready  (tready),
      .i_pick_en (pick_en),
      .i_pick    (pick),
      .o_accept  (accept),
      .o_resolved(resolved),
      .o_tvalid  (tvalid),
      .o_drop    (drop)
  );

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  int cycles = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------
  int accepted = 0;
  int pairs = 0;
  int drops = 0;

  always @(posedge clk) begin
    if (rst_n && accept) accepted <= accepted + 1;
    if (rst_n && resolved) pairs <= pairs + 1;
    if (rst_n && drop) drops <= drops + 1;
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Phases vary the TREADY duty so that the FIFO both fills to drops and
  // drains, and resets, enable and lock drops are sprinkled through.
  function automatic logic [SLOTS-1:0] random_data();
    logic [SLOTS-1:0] bits;
    for (int s = 0; s < SLOTS; s++) bits[s] = ($urandom_range(0, 9) != 0);
    if ($urandom_range(0, 7) == 0) bits = '1;
    return bits;
  endfunction

  // A superframe holds at least 320 data symbols, so at most one end is
  // marked per beat, on its last data slot.
  int since_end = 0;

  task automatic drive(input int ready_pct, input int event_pct);
    logic [SLOTS-1:0] bits;
    logic [SLOTS-1:0] ends;
    bits = random_data();
    ends = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (bits[s]) since_end++;
      if (bits[s] && since_end >= 320 && (bits >> (s + 1)) == '0) begin
        ends[s]   = 1'b1;
        since_end = 0;
      end
    end
    valid    <= ($urandom_range(0, 19) != 0);
    data     <= bits;
    sf_last  <= ends;
    qpsk     <= $urandom_range(0, 1);
    tready   <= ($urandom_range(0, 99) < ready_pct);
    pick_en  <= 1'b1;
    pick     <= $bits(pick)'($urandom_range(0, SLOTS - 1));
    locked   <= ($urandom_range(0, 999) >= event_pct);
    en       <= ($urandom_range(0, 999) >= event_pct);
    dp_rst_n <= ($urandom_range(0, 1999) >= event_pct);
  endtask

  initial begin
    int phase;
    rst_n    = 1'b0;
    dp_rst_n = 1'b1;
    valid    = 1'b0;
    data     = '0;
    sf_last  = '0;
    qpsk     = 1'b0;
    locked   = 1'b0;
    en       = 1'b0;
    depth    = 4'($urandom_range(0, 15));
    tready   = 1'b0;
    pick_en  = 1'b0;
    pick     = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      phase = (cycle / 500) % 5;
      case (phase)
        0: drive(100, 0);
        1: drive(30, 2);
        2: drive(90, 5);
        3: drive(5, 0);
        default: drive(70, 10);
      endcase
      if (cycle % 4000 >= 3997) begin
        rst_n <= 1'b0;
        depth <= 4'($urandom_range(0, 15));
      end else begin
        rst_n <= 1'b1;
      end
      @(posedge clk);
    end

    $display("%0d beats accepted, %0d marked pairs resolved, %0d drops", accepted, pairs, drops);
    if (accepted > 0 && pairs > 0 && u_harness.failures == 0)
      $display("TEST PASSED: %0d checks", accepted + pairs);
    else $error("%0d property failures, or no beat or pair checked", u_harness.failures);
    $finish;
  end

endmodule
