// =============================================================================
// tb_gsv_mon.sv : monitors against the NumPy model
// =============================================================================

module tb_gsv_mon
  import gsv_pkg::*;
  import gsv_back_pkg::*;
#(
    parameter int P = 16
);

  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int MAX_CYCLES = 65536;
  localparam int HEAD_W = 128;
  localparam int STIM_W = HEAD_W + 56 * SLOTS;
  localparam int EXP_W = 423;

  logic clk = 0;
  always #2 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                                  rst_n;
  sb_t                                   sb;
  logic        [       COUNT_W-1:0]      count;
  sym_t        [         SLOTS-1:0]      x;
  sym_t        [         SLOTS-1:0]      y;
  slot_kind_e  [         SLOTS-1:0]      kind;
  logic        [         SLOTS-1:0][1:0] ref_x;
  logic        [         SLOTS-1:0][1:0] ref_y;
  logic        [      RADIUS_W-1:0]      radius_out;
  sb_t                                   mimo_sb;
  sym_t        [         SLOTS-1:0]      mimo_x;
  sym_t        [         SLOTS-1:0]      mimo_y;
  sb_t                                   cpe_sb;
  sym_t        [         SLOTS-1:0]      cpe_x;
  sym_t        [         SLOTS-1:0]      cpe_y;
  logic                                  slip_repair;
  logic                                  step_event;
  logic                                  slip_detect;
  logic                                  slip_unrepaired;
  logic        [      RADIUS_W-1:0]      radius_in;
  param_bank_t                           bank;
  logic        [         NCO_W-1:0]      nco_freq;
  logic        [MON_TAP_ADDR_W-1:0]      tap_raddr;
  tap_t                                  tap_rdata;
  logic                                  sing;
  logic                                  hdr_lost;
  logic                                  drop;
  mon_ctrl_t                             ctrl;
  mon_status_t                           status;
  logic                                  snap_req;
  logic        [   SNAP_ADDR_W-1:0]      snap_addr;
  logic                                  snap_ack;
  logic                                  snap_err;
  logic        [              31:0]      snap_rdata;

  gsv_mon #(
      .P(P)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_sb             (sb),
      .i_count          (count),
      .i_x              (x),
      .i_y              (y),
      .i_kind           (kind),
      .i_ref_x          (ref_x),
      .i_ref_y          (ref_y),
      .i_radius_in      (radius_in),
      .i_radius_out     (radius_out),
      .i_bank           (bank),
      .i_mimo_sb        (mimo_sb),
      .i_mimo_count     (COUNT_W'(P)),
      .i_mimo_x         (mimo_x),
      .i_mimo_y         (mimo_y),
      .i_cpe_sb         (cpe_sb),
      .i_cpe_count      (COUNT_W'(P)),
      .i_cpe_x          (cpe_x),
      .i_cpe_y          (cpe_y),
      .i_step_event     (step_event),
      .i_slip_detect    (slip_detect),
      .i_slip_repair    (slip_repair),
      .i_slip_unrepaired(slip_unrepaired),
      .i_sing           (sing),
      .i_hdr_lost       (hdr_lost),
      .i_drop           (drop),
      .i_nco_freq       (nco_freq),
      .o_tap_raddr      (tap_raddr),
      .i_tap_rdata      (tap_rdata),
      .i_ctrl           (ctrl),
      .o_status         (status),
      .i_snap_req       (snap_req),
      .i_snap_addr      (snap_addr),
      .o_snap_ack       (snap_ack),
      .o_snap_err       (snap_err),
      .o_snap_rdata     (snap_rdata)
  );

  // ---------------------------------------------------------------------------
  // MIMO tap bank, one set from the model for the whole run
  // ---------------------------------------------------------------------------
  tap_t tap_bank[4][MAX_TAPS];

  always_ff @(posedge clk) begin
    if (tap_raddr[4:0] < 5'(MAX_TAPS)) tap_rdata <= tap_bank[tap_raddr[6:5]][tap_raddr[4:0]];
    else tap_rdata <= '0;
  end

  // ---------------------------------------------------------------------------
  // Snapshot sources, the same formula as the generator
  // ---------------------------------------------------------------------------
  function automatic logic [11:0] source_value(int unsigned cycle, int unsigned slot,
                                               int unsigned field, int unsigned point);
    int unsigned value;
    value = cycle * 32'd2654435761 + slot * 32'd40503 + field * 32'd9973 + point * 32'd7919;
    return value[18:7];
  endfunction

  task automatic drive_sources(input int cycle);
    mimo_sb = '0;
    cpe_sb = '0;
    mimo_sb.valid = (cycle % 7) != 3;
    cpe_sb.valid = (cycle % 5) != 0;
    for (int s = 0; s < SLOTS; s++) begin
      mimo_x[s].re = source_value(cycle, s, 0, 0);
      mimo_x[s].im = source_value(cycle, s, 1, 0);
      mimo_y[s].re = source_value(cycle, s, 2, 0);
      mimo_y[s].im = source_value(cycle, s, 3, 0);
      cpe_x[s].re  = source_value(cycle, s, 0, 1);
      cpe_x[s].im  = source_value(cycle, s, 1, 1);
      cpe_y[s].re  = source_value(cycle, s, 2, 1);
      cpe_y[s].im  = source_value(cycle, s, 3, 1);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Files from the model
  // ---------------------------------------------------------------------------
  string dir;
  int stim_fd;
  int expect_fd;
  int cycles;
  int windows;
  int recip_checks;
  int est_khz;
  int est_disp;
  int est_dgd;
  int est_residual;
  int errors = 0;
  int checks = 0;
  int done_seen = 0;

  logic [STIM_W-1:0] slot_bits;

  task automatic apply(input logic [STIM_W-1:0] row, input int cycle);
    rst_n = row[0];
    sb = '0;
    sb.valid = row[1];
    sb.blk_start = row[68];
    count = row[2+:COUNT_W];
    slip_repair = row[10];
    sing = row[11];
    hdr_lost = row[12];
    drop = row[13];
    ctrl = '0;
    ctrl.latch = row[14];
    ctrl.snap_arm = row[15];
    ctrl.snap_point = row[16];
    ctrl.snap_decim = row[24:17];
    snap_req = row[25];
    snap_addr = row[39:26];
    radius_out = row[51:40];
    radius_in = row[63:52];
    bank = '0;
    bank[0].qpsk = row[64];
    bank[1].qpsk = row[64];
    step_event = row[65];
    slip_detect = row[66];
    slip_unrepaired = row[67];
    nco_freq = row[69+:NCO_W];
    bank[0].disp = row[101+:DISP_W];
    bank[1].disp = row[101+:DISP_W];
    // Slots are peeled off by shifts, because variable part-selects of wide words
    // were mis-evaluated by one simulator
    slot_bits = row >> HEAD_W;
    for (int s = 0; s < SLOTS; s++) begin
      x[s].re   = slot_bits[11:0];
      x[s].im   = slot_bits[23:12];
      y[s].re   = slot_bits[35:24];
      y[s].im   = slot_bits[47:36];
      kind[s]   = slot_kind_e'(slot_bits[49:48]);
      ref_x[s]  = slot_bits[51:50];
      ref_y[s]  = slot_bits[53:52];
      slot_bits = slot_bits >> 56;
    end
    drive_sources(cycle);
  endtask

  task automatic compare(input string what, input int cycle, input logic [63:0] got,
                         input logic [63:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      if (errors < 30) $error("cycle %0d: %s is %0h, model %0h", cycle, what, got, want);
    end
  endtask

  task automatic near(input string what, input int cycle, input int got, input int want,
                      input int tolerance);
    checks++;
    if (got > want + tolerance || got < want - tolerance) begin
      errors++;
      $error("cycle %0d: %s is %0d, model %0d", cycle, what, got, want);
    end
  endtask

  task automatic check_outputs(input int cycle, input logic [EXP_W-1:0] want);
    compare("ber_errors", cycle, 64'(status.ber_errors), 64'(want[0+:32]));
    compare("ber_bits", cycle, 64'(status.ber_bits), 64'(want[32+:32]));
    compare("evm_sum", cycle, 64'(status.evm_sum), 64'(want[64+:32]));
    compare("evm_count", cycle, 64'(status.evm_count), 64'(want[96+:32]));
    compare("slips", cycle, 64'(status.slips), 64'(want[128+:16]));
    compare("sing", cycle, 64'(status.sing), 64'(want[160+:16]));
    compare("hdr_loss", cycle, 64'(status.hdr_loss), 64'(want[192+:16]));
    compare("drops", cycle, 64'(status.drops), 64'(want[224+:32]));
    compare("steps", cycle, 64'(status.steps), 64'(want[256+:16]));
    compare("slip_detect", cycle, 64'(status.slip_detect), 64'(want[288+:16]));
    compare("slip_unrepaired", cycle, 64'(status.slip_unrepaired), 64'(want[320+:16]));
    compare("noise_var", cycle, 64'(status.noise_var), 64'(want[352+:16]));
    compare("snap_busy", cycle, 64'(status.snap_busy), 64'(want[368]));
    compare("snap_done", cycle, 64'(status.snap_done), 64'(want[369]));
    compare("snap_ack", cycle, 64'(snap_ack), 64'(want[370]));
    if (status.snap_done) done_seen++;
    if (want[370]) compare("snap_err", cycle, 64'(snap_err), 64'(want[371]));
    if (want[370] && want[372]) compare("snap_rdata", cycle, 64'(snap_rdata), 64'(want[373+:32]));
    if (want[422] && status.inv_var == '0) begin
      errors++;
      if (errors < 30) $error("cycle %0d: inv_var is 0 after the first noise window", cycle);
    end
    if (want[405]) begin
      compare("inv_var", cycle, 64'(status.inv_var), 64'(want[406+:16]));
      if (status.inv_var == '0) $error("cycle %0d: zero reciprocal", cycle);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    int fd;
    if (!$value$plusargs("DIR=%s", dir)) $fatal(1, "+DIR missing");
    fd = $fopen({dir, "/counts.txt"}, "r");
    if (fd == 0) $fatal(1, "no counts file in %s", dir);
    if ($fscanf(
            fd,
            "%d %d %d %d %d %d %d",
            cycles,
            windows,
            recip_checks,
            est_khz,
            est_disp,
            est_dgd,
            est_residual
        ) != 7)
      $fatal(1, "bad counts");
    $fclose(fd);
    fd = $fopen({dir, "/taps.txt"}, "r");
    if (fd == 0) $fatal(1, "no taps file in %s", dir);
    for (int f = 0; f < 4; f++) begin
      for (int i = 0; i < MAX_TAPS; i++) begin
        int re;
        int im;
        if ($fscanf(fd, "%d %d\n", re, im) != 2) $fatal(1, "short taps file");
        tap_bank[f][i].re = TAP_W'(re);
        tap_bank[f][i].im = TAP_W'(im);
      end
    end
    $fclose(fd);
    if (cycles > MAX_CYCLES) $fatal(1, "too many cycles");
    stim_fd   = $fopen({dir, "/stim.hex"}, "r");
    expect_fd = $fopen({dir, "/expect.hex"}, "r");
    if (stim_fd == 0 || expect_fd == 0) $fatal(1, "no stimulus or expected file in %s", dir);

    // Rows are read one per cycle, because a whole file of P = 128 rows does
    // not fit in memory
    apply('0, 0);
    for (int c = 0; c < cycles; c++) begin
      logic [STIM_W-1:0] row;
      logic [ EXP_W-1:0] want;
      if ($fscanf(stim_fd, "%h\n", row) != 1) $fatal(1, "stimulus ends at row %0d", c);
      if ($fscanf(expect_fd, "%h\n", want) != 1) $fatal(1, "expected file ends at row %0d", c);
      @(negedge clk);
      if (c >= 3) check_outputs(c, want);
      apply(row, c);
    end
    $fclose(stim_fd);
    $fclose(expect_fd);
    // estimates published at the last block starts of the run
    compare("freq_khz", cycles, 64'(status.freq_khz), 64'(est_khz));
    // the analysis itself is held to the model in its own test, so 0.3 ps and
    // 3 ps/nm here
    compare("taps_valid", cycles, 64'(status.taps_valid), 64'(1));
    near("dgd", cycles, int'(status.dgd), est_dgd, 30);
    near("residual", cycles, int'(status.residual), est_residual, 3);
    compare("disp", cycles, 64'(status.disp), 64'(est_disp + int'(status.residual)));
    $display("%0d noise windows, %0d reciprocal checks, %0d captures done", windows, recip_checks,
             done_seen);
    if (errors == 0 && checks > 0) $display("TEST PASSED: %0d checks", checks);
    else $error("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

  initial begin
    repeat (MAX_CYCLES + 100) @(posedge clk);
    $fatal(1, "watchdog");
  end

endmodule
