// =============================================================================
// tb_top.sv : top-level testbench of gsv_top
// =============================================================================

module tb_top #(
    parameter int P = 16
);

  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int USER_W = SLOTS + 2 + COUNT_W;
  localparam int FFT_T = 4096 / (4 * P);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam logic [17:0] REG_ID = 18'h00000;
  localparam logic [17:0] REG_CTRL = 18'h00010;
  localparam logic [17:0] REG_PSET_CMD = 18'h00014;
  localparam logic [17:0] REG_PSET_STATUS = 18'h00018;
  localparam logic [17:0] REG_SCAN_DISP = 18'h0001C;
  localparam logic [17:0] REG_IRQ_STATUS = 18'h00020;
  localparam logic [17:0] REG_IRQ_ENABLE = 18'h00024;
  localparam logic [17:0] REG_SEQ_CTRL = 18'h00030;
  localparam logic [17:0] REG_SEQ_STATUS = 18'h00034;
  localparam logic [17:0] REG_SEQ_TIMEOUT0 = 18'h00038;
  localparam logic [17:0] REG_SEQ_ACQ = 18'h00040;
  localparam logic [17:0] REG_LOS_CFG = 18'h00050;
  localparam logic [17:0] REG_CD_RAMP = 18'h00058;
  localparam logic [17:0] REG_PS_MODE = 18'h00100;
  localparam logic [17:0] REG_PS_DISP = 18'h00104;
  localparam logic [17:0] REG_PS_RING = 18'h00120;
  localparam logic [17:0] REG_PS_FRAME = 18'h00124;
  localparam logic [17:0] REG_ACTIVE = 18'h00200;
  localparam logic [17:0] REG_TR_CTRL = 18'h00308;
  localparam logic [17:0] REG_ADAPT_CTRL = 18'h0030C;
  localparam logic [17:0] REG_FOE_CTRL = 18'h00310;
  localparam logic [17:0] REG_CPE_CTRL = 18'h00314;
  localparam logic [17:0] REG_FS_CTRL = 18'h00318;
  localparam logic [17:0] REG_OUT_CTRL = 18'h0031C;
  localparam logic [17:0] REG_MON_CTRL = 18'h00320;
  localparam logic [17:0] REG_TR_STATUS = 18'h00410;
  localparam logic [17:0] REG_ADAPT_STATUS = 18'h00418;
  localparam logic [17:0] REG_FOE_FREQ = 18'h0041C;
  localparam logic [17:0] REG_CPE_STATUS = 18'h00420;
  localparam logic [17:0] REG_FS_STATUS = 18'h00428;
  localparam logic [17:0] REG_MON_NOISE = 18'h00510;
  localparam logic [17:0] REG_MON_EVENTS = 18'h00514;
  localparam logic [17:0] REG_MON_HDR = 18'h00518;
  localparam logic [17:0] REG_MON_DROPS = 18'h0051C;
  localparam logic [17:0] REG_MON_SNAP = 18'h00520;
  localparam logic [17:0] REG_MON_SNR = 18'h00530;
  localparam logic [17:0] REG_MON_DGD = 18'h00534;
  localparam logic [17:0] WIN_SCAN = 18'h00800;
  localparam logic [17:0] WIN_SNAP = 18'h10000;

  localparam int IRQ_COMMIT_DONE = 0;
  localparam int IRQ_SEQ_LOCKED = 1;
  localparam int IRQ_SEQ_RETRY = 2;
  localparam int IRQ_LOS_ENTER = 3;
  localparam int IRQ_LOS_EXIT = 4;
  localparam int IRQ_SLIP = 6;
  localparam int IRQ_HDR_LOST = 7;
  localparam int IRQ_SING = 8;
  localparam int IRQ_COLLAPSE = 9;
  localparam int IRQ_DROP = 10;
  localparam int IRQ_SNAP_DONE = 11;
  localparam int IRQ_ADC_GAP = 13;
  localparam int IRQ_STAGE_MET = 14;

  localparam int PSET_PENDING = 0;
  localparam int PSET_GEN_BUSY = 2;
  localparam int PSET_IN_FLIGHT = 4;
  localparam int PSET_TAG = 5;
  localparam int PSET_TAIL_TAG = 6;
  localparam int PSET_RAMP = 7;

  localparam int STATE_IDLE = 0;
  localparam int STATE_SCAN = 1;
  localparam int STATE_TIMING = 2;
  localparam int STATE_CMA = 3;
  localparam int STATE_FREQ = 4;
  localparam int STATE_PHASE = 5;
  localparam int STATE_FRAME = 6;
  localparam int STATE_DD = 7;
  localparam int STATE_LOCKED = 8;
  localparam int STATE_LOS = 9;

  localparam logic [31:0] SEQ_EN = 32'h1;
  localparam logic [31:0] SEQ_HOLD = 32'h2;
  localparam logic [31:0] SEQ_SKIP_SCAN = 32'h4;
  localparam logic [31:0] SEQ_FORCE = 32'h8;

  // ADAPT_CTRL with CENTER_EN, SING_EN, SING_SHIFT 4 and ACC_BEATS 8, its reset value
  localparam logic [31:0] ADAPT_BASE = 32'h00084018;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  logic                     adc_valid;
  logic [     2*P-1:0][7:0] adc_xi;
  logic [     2*P-1:0][7:0] adc_xq;
  logic [     2*P-1:0][7:0] adc_yi;
  logic [     2*P-1:0][7:0] adc_yq;
  logic                     psel;
  logic                     penable;
  logic                     pwrite;
  logic [        17:0]      paddr;
  logic [        31:0]      pwdata;
  logic [         3:0]      pstrb;
  logic [         2:0]      pprot;
  logic [        31:0]      prdata;
  logic                     pready;
  logic                     pslverr;
  logic                     tvalid;
  logic                     tready;
  logic [40*SLOTS-1:0]      tdata;
  logic [  USER_W-1:0]      tuser;
  logic                     tlast;
  logic                     irq;

  gsv_top #(
      .P(P)
  ) dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_adc_valid(adc_valid),
      .i_adc_xi   (adc_xi),
      .i_adc_xq   (adc_xq),
      .i_adc_yi   (adc_yi),
      .i_adc_yq   (adc_yq),
      .i_psel     (psel),
      .i_penable  (penable),
      .i_pwrite   (pwrite),
      .i_paddr    (paddr),
      .i_pwdata   (pwdata),
      .i_pstrb    (pstrb),
      .i_pprot    (pprot),
      .o_prdata   (prdata),
      .o_pready   (pready),
      .o_pslverr  (pslverr),
      .o_tvalid   (tvalid),
      .i_tready   (tready),
      .o_tdata    (tdata),
      .o_tuser    (tuser),
      .o_tlast    (tlast),
      .o_irq      (irq)
  );

  tb_adc_bfm #(
      .P(P)
  ) adc (
      .i_clk  (clk),
      .o_valid(adc_valid),
      .o_xi   (adc_xi),
      .o_xq   (adc_xq),
      .o_yi   (adc_yi),
      .o_yq   (adc_yq)
  );

  tb_apb_bfm apb (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .o_pstrb  (pstrb),
      .o_pprot  (pprot),
      .i_prdata (prdata),
      .i_pready (pready),
      .i_pslverr(pslverr)
  );

  tb_axis_sink #(
      .P(P)
  ) sink (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_tvalid(tvalid),
      .o_tready(tready),
      .i_tdata (tdata),
      .i_tuser (tuser),
      .i_tlast (tlast)
  );

  tb_watchdog watchdog (.i_clk(clk));


  // ---------------------------------------------------------------------------
  // Parameter set on every inter-unit stream
  // ---------------------------------------------------------------------------
  localparam int STREAMS = 9;
  string stream_names[STREAMS] = '{
      "front-end input",
      "front end",
      "dispersion compensator",
      "timing recovery",
      "MIMO filter",
      "frequency estimator",
      "carrier-phase estimator",
      "frame sync",
      "demapper"
  };

  longint set_flips  [STREAMS];
  longint set_blocks [STREAMS];
  longint set_errors;

  tb_set_check #(
      .NAME("front-end input")
  ) set_in (
      .i_clk      (clk),
      .i_rst_n    (dut.dp_rst_n),
      .i_valid    (1'b1),
      .i_blk_start(dut.in_blk_start),
      .i_set      (dut.in_set)
  );
  tb_set_check #(
      .NAME("front end")
  ) set_fe (
      .i_clk      (clk),
      .i_rst_n    (dut.dp_rst_n),
      .i_valid    (dut.fe_sb.valid),
      .i_blk_start(dut.fe_sb.blk_start),
      .i_set      (dut.fe_sb.set)
  );
  tb_set_check #(
      .NAME("dispersion compensator")
  ) set_cdc (
      .i_clk      (clk),
      .i_rst_n    (dut.dp_rst_n),
      .i_valid    (dut.cdc_sb.valid),
      .i_blk_start(dut.cdc_sb.blk_start),
      .i_set      (dut.cdc_sb.set)
  );
  tb_set_check #(
      .NAME("timing recovery")
  ) set_tr (
      .i_clk      (clk),
      .i_rst_n    (dut.dp_rst_n),
      .i_valid    (dut.tr_sb.valid),
      .i_blk_start(dut.tr_sb.blk_start),
      .i_set      (dut.tr_sb.set)
  );
  tb_set_check #(
      .NAME("MIMO filter")
  ) set_mimo (
      .i_clk      (clk),
      .i_rst_n    (dut.dp_rst_n),
      .i_valid    (dut.mimo_sb.valid),
      .i_blk_start(dut.mimo_sb.blk_start),
      .i_set      (dut.mimo_sb.set)
  );
  tb_set_check #(
      .NAME("frequency estimator")
  ) set_foe (
      .i_clk      (clk),
      .i_rst_n    (dut.dp_rst_n),
      .i_valid    (dut.foe_sb.valid),
      .i_blk_start(dut.foe_sb.blk_start),
      .i_set      (dut.foe_sb.set)
  );
  tb_set_check #(
      .NAME("carrier-phase estimator")
  ) set_cpe (
      .i_clk      (clk),
      .i_rst_n    (dut.dp_rst_n),
      .i_valid    (dut.cpe_sb.valid),
      .i_blk_start(dut.cpe_sb.blk_start),
      .i_set      (dut.cpe_sb.set)
  );
  tb_set_check #(
      .NAME("frame sync")
  ) set_fs (
      .i_clk      (clk),
      .i_rst_n    (dut.dp_rst_n),
      .i_valid    (dut.fs_sb.valid),
      .i_blk_start(dut.fs_sb.blk_start),
      .i_set      (dut.fs_sb.set)
  );
  tb_set_check #(
      .NAME("demapper")
  ) set_dm (
      .i_clk      (clk),
      .i_rst_n    (dut.dp_rst_n),
      .i_valid    (dut.dm_sb.valid),
      .i_blk_start(dut.dm_sb.blk_start),
      .i_set      (dut.dm_sb.set)
  );

  always_comb begin
    set_flips[0] = set_in.flips;
    set_flips[1] = set_fe.flips;
    set_flips[2] = set_cdc.flips;
    set_flips[3] = set_tr.flips;
    set_flips[4] = set_mimo.flips;
    set_flips[5] = set_foe.flips;
    set_flips[6] = set_cpe.flips;
    set_flips[7] = set_fs.flips;
    set_flips[8] = set_dm.flips;
    set_blocks[0] = set_in.blocks;
    set_blocks[1] = set_fe.blocks;
    set_blocks[2] = set_cdc.blocks;
    set_blocks[3] = set_tr.blocks;
    set_blocks[4] = set_mimo.blocks;
    set_blocks[5] = set_foe.blocks;
    set_blocks[6] = set_cpe.blocks;
    set_blocks[7] = set_fs.blocks;
    set_blocks[8] = set_dm.blocks;
    set_errors = set_in.errors + set_fe.errors + set_cdc.errors + set_tr.errors + set_mimo.errors
        + set_foe.errors + set_cpe.errors + set_fs.errors + set_dm.errors;
  end

  // ---------------------------------------------------------------------------
  // ADC beat of every set change at the front-end input
  // ---------------------------------------------------------------------------
  longint set_beats        [$];
  longint set_cycles       [$];
  bit     set_in_gap       [$];
  logic   input_set = 1'b0;

  // Sampled at the falling edge, when the lanes hold beat beats_sent - 1. A
  // block that starts in an ADC gap takes the set from the next beat sent,
  // because the file pauses in the gap.
  always @(negedge clk) begin
    if (dut.dp_rst_n === 1'b1 && dut.in_blk_start === 1'b1) begin
      if (dut.in_set !== input_set) begin
        set_beats.push_back(adc_valid === 1'b1 ? adc.beats_sent - 1 : adc.beats_sent);
        set_cycles.push_back(sink.cycle - 1);
        set_in_gap.push_back(adc_valid !== 1'b1);
      end
      input_set = dut.in_set;
    end
  end

  // Cycle of every rise of o_irq, for tests that enable one source alone
  longint irq_rises[$];
  logic irq_before = 1'b0;

  always @(negedge clk) begin
    if (rst_n === 1'b1 && irq === 1'b1 && irq_before !== 1'b1) irq_rises.push_back(sink.cycle - 1);
    irq_before = irq;
  end

  // ---------------------------------------------------------------------------
  // Beat sizes after timing recovery
  // ---------------------------------------------------------------------------
  bit     count_beats = 1'b0;
  longint short_beats = 0;
  longint long_beats = 0;
  longint short_long_pairs = 0;
  int     last_count = P;

  // cycles of the pairs, and every P - 1 or P + 1 beat logged with its cycle
  int     beat_fd = 0;
  longint pair_cycles          [$];

  always @(posedge clk) begin
    if (count_beats && dut.tr_sb.valid === 1'b1) begin
      int count;
      count = int'(dut.tr_count);
      if (count == P - 1) short_beats++;
      if (count == P + 1) long_beats++;
      if ((count == P - 1 && last_count == P + 1) || (count == P + 1 && last_count == P - 1)) begin
        short_long_pairs++;
        pair_cycles.push_back(sink.cycle);
      end
      if (beat_fd != 0 && count != P) $fwrite(beat_fd, "%0d %0d\n", sink.cycle, count);
      last_count = count;
    end
  end
  // ---------------------------------------------------------------------------
  // Checks and helpers
  // ---------------------------------------------------------------------------
  int    checks = 0;
  int    failures = 0;
  string case_dir = "build/dv/case";

  // link settings, overridden by plusargs
  int    disp = 0;
  int    pilot_n = 64;
  int    frame_k = 32;
  int    qpsk = 0;
  int    ring_ratio = 128;     // 6 fraction bits
  int    llr_shift = 2;
  int    run_frames = 40;
  int    acq_limit = (1 << 18) / P;
  longint lock_cycle = 0;
  bit    dump = 1'b0;
  bit    probe = 1'b0;
  int    cma_blocks = 0;  // 0 takes the value for the mode
  longint noise_cycle = -1;
  int    limit_scale = 1;
  longint reset_cycle = 0;
  int    los_blocks = 12;
  int    commit_delta = 120;
  longint fade_from = 0;
  longint fade_to = 0;
  int    switch_blocks = 160;
  longint run_until = 0;
  longint commit_at = 0;
  longint rotation_from = 0;
  longint rotation_to = 0;
  bit    skip_scan = 1'b0;
  bit    first_lock = 1'b1;
  string gap_lengths = "1,2,3,4,5,6,7,8,16";
  string gap_file = "";
  int    noise_rms = 0;
  int    restart_blocks = 300;
  int    freq_writes = 40;
  bit    seq_trace = 1'b0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      $error("%s", what);
    end
  endtask

  task automatic wr(input logic [17:0] addr, input logic [31:0] data);
    logic err;
    apb.apb_write(addr, data, err);
    check(!err, $sformatf("write %05h = %08h ended with PSLVERR", addr, data));
  endtask

  task automatic rd(input logic [17:0] addr, output logic [31:0] data);
    logic err;
    apb.apb_read(addr, data, err);
    check(!err, $sformatf("read %05h ended with PSLVERR", addr));
  endtask

  task automatic wait_blocks(input int blocks);
    repeat (blocks * FFT_T) @(posedge clk);
  endtask

  // Poll a field until it equals value; fail after limit blocks.
  task automatic poll(input logic [17:0] addr, input logic [31:0] mask, input logic [31:0] value,
                      input int limit_blocks, input string what, output bit met);
    logic [31:0] data;
    longint start = sink.cycle;
    met = 1'b0;
    while (sink.cycle - start < longint'(limit_blocks) * FFT_T) begin
      rd(addr, data);
      if ((data & mask) == value) begin
        met = 1'b1;
        break;
      end
      repeat (FFT_T / 2) @(posedge clk);
    end
    check(met, $sformatf("%s not reached within %0d blocks", what, limit_blocks));
  endtask

  task automatic hard_reset(input int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask


  // Beats between the two cycles are left out of the comparison by the driver.
  task automatic skip_window(input longint from_cycle, input longint to_cycle);
    int fd;
    fd = $fopen({case_dir, "/windows.txt"}, "a");
    $fwrite(fd, "%0d %0d\n", from_cycle, to_cycle);
    $fclose(fd);
  endtask

  // A measured figure for the driver to print.
  task automatic figure(input string line);
    int fd;
    fd = $fopen({case_dir, "/figures.txt"}, "a");
    $fwrite(fd, "%s\n", line);
    $fclose(fd);
    $display("figure: %s", line);
  endtask

  // IRQ_STATUS bit, its enable and its write-one-to-clear, seen on o_irq.
  task automatic check_irq(input int source, input string name);
    logic [31:0] status;
    rd(REG_IRQ_STATUS, status);
    check(status[source], $sformatf("%s not raised", name));
    if (!status[source]) return;
    wr(REG_IRQ_ENABLE, 32'h0);
    @(posedge clk);
    check(irq == 1'b0, $sformatf("o_irq high with %s masked", name));
    wr(REG_IRQ_ENABLE, 32'h1 << source);
    @(posedge clk);
    check(irq == 1'b1, $sformatf("o_irq low with %s enabled", name));
    wr(REG_IRQ_STATUS, ~(32'h1 << source) & 32'h7FFF & ~status);
    rd(REG_IRQ_STATUS, status);
    check(status[source], $sformatf("%s cleared by a write to other bits", name));
    wr(REG_IRQ_STATUS, 32'h1 << source);
    rd(REG_IRQ_STATUS, status);
    check(!status[source], $sformatf("%s not cleared by a write of 1", name));
    @(posedge clk);
    check(irq == 1'b0, $sformatf("o_irq high after %s was cleared", name));
    wr(REG_IRQ_ENABLE, 32'h0);
  endtask
  // ---------------------------------------------------------------------------
  // Link programming and acquisition
  // ---------------------------------------------------------------------------
  task automatic program_link_staged(input int staged_disp);
    bit met;
    wr(REG_IRQ_ENABLE, 32'h7FFF);
    wr(REG_PS_MODE, (llr_shift << 8) | qpsk);
    wr(REG_PS_DISP, staged_disp);
    wr(REG_PS_RING, (32'h50 << 8) | ring_ratio);
    wr(REG_PS_FRAME, (frame_k << 16) | pilot_n);
    wr(REG_CTRL, 32'h2);
    wr(REG_PSET_CMD, 32'h1);
    poll(REG_PSET_STATUS, 32'h1F, 32'h0, 40, "commit of the link settings", met);
    sink.frame_symbols = frame_k * (pilot_n - 1);
    sink.expect_qpsk   = qpsk[0];
  endtask

  // LOS detector off during bring-up
  task automatic bring_up();
    wr(REG_LOS_CFG, 32'h0);
    program_link_staged(disp);
  endtask

  // SEQ_STATUS.STAGE_MET belongs to the stage shown beside it and clears on
  // entry, so it is polled instead of the interrupt status, whose event can
  // come before the force write has finished (DD often meets at once).
  task automatic wait_stage(input int state, input int limit_blocks, output bit met);
    logic [31:0] status;
    longint start = sink.cycle;
    met = 1'b0;
    while (sink.cycle - start < longint'(limit_blocks) * FFT_T) begin
      rd(REG_SEQ_STATUS, status);
      if (status[3:0] != 4'(state)) break;
      if (status[5]) begin
        met = 1'b1;
        break;
      end
      if (dump) trace_stage(status);
      repeat (FFT_T / 4) @(posedge clk);
    end
    $display("stage %0d: %0s after %0d cycles", state, met ? "met" : "not met", sink.cycle - start);
    check(met, $sformatf(
          "stage %0d not met within %0d blocks, state %0d", state, limit_blocks, status[3:0]));
  endtask

  task automatic trace_stage(input logic [31:0] status);
    logic [31:0] tr, adapt, freq, cpe;
    rd(REG_TR_STATUS, tr);
    rd(REG_ADAPT_STATUS, adapt);
    rd(REG_FOE_FREQ, freq);
    rd(REG_CPE_STATUS, cpe);
    $display("trace cycle %0d state %0d blocks %0d: tr %08h error power %04h freq %08h cpe %08h",
             sink.cycle, status[3:0], status[31:16], tr, adapt[31:16], freq, cpe);
  endtask

  task automatic force_stage(input int state);
    logic [31:0] status;
    wr(REG_IRQ_STATUS, 32'h1 << IRQ_STAGE_MET);
    wr(REG_SEQ_CTRL, SEQ_FORCE | SEQ_EN | SEQ_HOLD | SEQ_SKIP_SCAN | (32'(state) << 4));
    for (int k = 0; k < 8; k++) begin
      rd(REG_SEQ_STATUS, status);
      if (status[3:0] == 4'(state)) break;
    end
    check(status[3:0] == 4'(state), $sformatf("force to state %0d not taken", state));
  endtask

  // Sequencer held, every stage forced on its STAGE_MET. HOLD also stops the
  // sequencer timeouts, so each stage has its own limit here.
  task automatic acquire_forced(output bit locked);
    bit met;
    longint start = sink.cycle;
    int limit[STATE_TIMING:STATE_DD];
    limit[STATE_TIMING] = 40;
    limit[STATE_CMA]    = cma_blocks + 128;
    limit[STATE_FREQ]   = 32;
    limit[STATE_PHASE]  = 32;
    limit[STATE_FRAME]  = 64 + 2 * (64 + frame_k * pilot_n) / 1024;
    limit[STATE_DD]     = 80;
    foreach (limit[state]) limit[state] *= limit_scale;
    locked = 1'b0;

    // acquisition settings
    wr(REG_ADAPT_CTRL, ADAPT_BASE);
    wr(REG_SEQ_ACQ, (32'd4 << 8) | 32'(cma_blocks));
    wr(REG_IRQ_STATUS, 32'h1 << IRQ_STAGE_MET);
    wr(REG_SEQ_CTRL, SEQ_EN | SEQ_HOLD | SEQ_SKIP_SCAN);
    repeat (4) @(posedge clk);

    // timing to DD
    for (int state = STATE_TIMING; state <= STATE_DD; state++) begin
      wait_stage(state, limit[state], met);
      if (state == STATE_TIMING || state == STATE_FRAME || !met)
        dump_status($sformatf("stage %0d", state));
      if (state == STATE_CMA && probe) snapshot(0, 1024);
      if (!met) begin
        if (dump && state >= STATE_FRAME) snapshot(1, 1024);
        return;
      end
      force_stage(state + 1);
    end

    // LOCKED raises the output enable
    lock_cycle = sink.cycle;
    $display("forced acquisition: %0d cycles", lock_cycle - start);
    wait_noise(met);
    locked = met;
  endtask

  // The demapper sends zero LLRs until the first noise window has closed. The
  // cycle of the first non-zero INV_VAR goes to the driver script, which
  // starts the comparison after it.
  bit first_noise = 1'b1;

  task automatic wait_noise(output bit met);
    logic [31:0] data;
    int fd;
    longint start = sink.cycle;
    longint limit = longint'(1024 / (2 * frame_k) + 3) * (64 + frame_k * pilot_n) / P + 4 * FFT_T;
    met = 1'b0;
    while (sink.cycle - start < limit) begin
      wr(REG_MON_CTRL, 32'h1);
      rd(REG_MON_NOISE, data);
      if (data[31:16] != 0) begin
        met = 1'b1;
        break;
      end
      repeat (FFT_T) @(posedge clk);
    end
    noise_cycle = sink.cycle;
    $display("noise: INV_VAR %04h NOISE_VAR %04h at cycle %0d, %0d cycles after LOCKED",
             data[31:16], data[15:0], noise_cycle, noise_cycle - start);
    check(met, $sformatf("MON_NOISE.INV_VAR still zero %0d cycles after LOCKED", limit));
    if (first_noise) begin
      fd = $fopen({case_dir, "/noise_cycle.txt"}, "w");
      $fwrite(fd, "%0d\n", met ? noise_cycle : -1);
      $fclose(fd);
      first_noise = 1'b0;
    end
  endtask

  // Link settings alone, committed; every other register keeps its reset value.
  task automatic program_link_settings();
    wr(REG_PS_MODE, (llr_shift << 8) | qpsk);
    wr(REG_PS_RING, (32'h50 << 8) | ring_ratio);
    wr(REG_PS_FRAME, (frame_k << 16) | pilot_n);
    wr(REG_PSET_CMD, 32'h1);
    sink.frame_symbols = frame_k * (pilot_n - 1);
    sink.expect_qpsk   = qpsk[0];
  endtask

  // SEQ_STATUS is read back to back, so LOCKED is seen at most one transfer late
  // (with SEQ_TRACE, at most one block of trace reads later).
  task automatic wait_locked(input longint start, input string what, output bit locked);
    logic [31:0] status;
    int state = -1;
    string history = "";
    longint last_read = sink.cycle;
    longint previous_read = sink.cycle;
    longint next_trace = sink.cycle;
    locked = 1'b0;
    while (sink.cycle - start <= acq_limit) begin
      rd(REG_SEQ_STATUS, status);
      previous_read = last_read;
      last_read     = sink.cycle;
      if (int'(status[3:0]) != state) begin
        state   = int'(status[3:0]);
        history = {history, $sformatf(" %0d@%0d", state, sink.cycle - start)};
      end
      if (status[3:0] == STATE_LOCKED) begin
        locked = 1'b1;
        break;
      end
      if (seq_trace && sink.cycle >= next_trace) begin
        trace_acquisition(start, status);
        next_trace = sink.cycle + FFT_T;
      end
    end
    lock_cycle = sink.cycle;
    if (locked && first_lock) begin
      int fd;
      fd = $fopen({case_dir, "/lock_cycle.txt"}, "w");
      $fwrite(fd, "%0d\n", lock_cycle);
      $fclose(fd);
      first_lock = 1'b0;
    end
    if (locked) begin
      int fd;
      fd = $fopen({case_dir, "/locks.txt"}, "a");
      $fwrite(fd, "%0d %0d\n", previous_read, lock_cycle);
      $fclose(fd);
    end
    if (seq_trace) trace_acquisition(start, status);
    $display("sequencer states (state@cycle):%s, retries %0d", history, status[15:8]);
    figure($sformatf(
           "acquisition from %s: %0s after %0d cycles, %0d symbols per polarization, budget %0d",
           what,
           locked ? "LOCKED" : "not locked",
           lock_cycle - start,
           (lock_cycle - start) * P,
           acq_limit * P
           ));
    check(locked, $sformatf(
          "sequencer not LOCKED within %0d symbols from %s, state %0d, retries %0d",
          acq_limit * P,
          what,
          status[3:0],
          status[15:8]
          ));
    if (!locked) dump_status("acquisition");
  endtask

  // Acquisition trace
  logic [31:0] traced_adapt = '1;
  logic [31:0] traced_snr = '0;
  logic [31:0] traced_irq = '0;
  int          trace_reads = 0;

  // Error power and UNEVEN of the adaptation, read once a block, and MON_SNR
  // and the SING status every eight blocks. A line is printed when a value
  // changes, with the cycle counted from the start of the acquisition.
  task automatic trace_acquisition(input longint start, input logic [31:0] status);
    logic [31:0] adapt;
    logic [31:0] snr = traced_snr;
    logic [31:0] irq_status = traced_irq;
    rd(REG_ADAPT_STATUS, adapt);
    if (trace_reads++ % 8 == 0) begin
      rd(REG_MON_SNR, snr);
      rd(REG_IRQ_STATUS, irq_status);
    end
    if ({adapt[31:16], adapt[5]} != {traced_adapt[31:16], traced_adapt[5]} || snr != traced_snr ||
        irq_status[IRQ_SING] != traced_irq[IRQ_SING])
      $display(
          "trace cycle %0d state %0d retries %0d blocks %0d: error power %0d uneven %0d snr %0.2f dB sing %0d",
          sink.cycle - start,
          status[3:0],
          status[15:8],
          status[31:16],
          adapt[31:16],
          adapt[5],
          real'(signed'(snr)) / 256.0,
          irq_status[IRQ_SING]
      );
    traced_adapt = adapt;
    traced_snr   = snr;
    traced_irq   = irq_status;
  endtask

  // The sequencer runs with EN alone from the reset values, and the scan finds the dispersion.
  // POKE=ADDR:DATA (hex) writes one more register ahead of EN, for experiments
  // that vary one setting. No listed test uses it, and the write is printed.
  task automatic poke_register();
    string        text;
    logic  [31:0] addr;
    logic  [31:0] data;
    if (!$value$plusargs("POKE=%s", text)) return;
    if ($sscanf(text, "%h:%h", addr, data) != 2) begin
      check(1'b0, $sformatf("POKE=%s not parsed", text));
      return;
    end
    $display("experiment: register %05h written with %08h ahead of EN", addr[17:0], data);
    wr(addr[17:0], data);
  endtask

  // With SKIP_SCAN the link dispersion is committed with the link settings,
  // and the sequencer starts at TIMING on it.
  task automatic start_link(output bit locked);
    bit met;
    if (skip_scan) wr(REG_PS_DISP, disp);
    program_link_settings();
    if (skip_scan)
      poll(REG_PSET_STATUS, 32'h1F, 32'h0, 40 * P / 16, "commit of the link settings", met);
    poke_register();
    wr(REG_SEQ_CTRL, skip_scan ? SEQ_EN | SEQ_SKIP_SCAN : SEQ_EN);
    wait_locked(reset_cycle, "reset", locked);
    if (locked) wait_noise(locked);
  endtask

  // After a reset or LOS the sequencer starts again by itself; the beats up to
  // the new lock, and up to the new noise window after a reset, are left out.
  task automatic relock(input longint from_cycle, input longint start, input string what,
                        input bit new_noise, output bit locked);
    wait_locked(start, what, locked);
    if (locked && new_noise) wait_noise(locked);
    skip_window(from_cycle, sink.cycle);
  endtask

  task automatic run_traffic(input int frames);
    longint start_frames = sink.frames_checked;
    longint start = sink.cycle;
    longint limit = longint'(frames + 4) * (64 + frame_k * pilot_n) / P * 2 + 2000;
    while (sink.frames_checked - start_frames < frames && sink.cycle - start < limit)
      @(posedge clk);
    check(sink.frames_checked - start_frames >= frames, $sformatf(
          "only %0d of %0d superframes delivered", sink.frames_checked - start_frames, frames));
  endtask

  task automatic read_monitors(output logic [31:0] events, output logic [31:0] hdr,
                               output logic [31:0] drops);
    wr(REG_MON_CTRL, 32'h1);
    rd(REG_MON_EVENTS, events);
    rd(REG_MON_HDR, hdr);
    rd(REG_MON_DROPS, drops);
    $display("monitors: slips %0d singularities %0d header losses %0d drops %0d", events[15:0],
             events[31:16], hdr[15:0], drops);
  endtask

  task automatic dump_status(input string where);
    logic [31:0] data;
    string line;
    logic [17:0] addr[11] = '{
        18'h400,
        18'h404,
        18'h408,
        18'h410,
        18'h414,
        18'h418,
        18'h41C,
        18'h420,
        18'h424,
        18'h428,
        18'h034
    };
    line = $sformatf("status %s:", where);
    foreach (addr[k]) begin
      rd(addr[k], data);
      line = {line, $sformatf(" %03h=%08h", addr[k], data)};
    end
    $display("%s", line);
  endtask

  // Snapshot of the MIMO (point 0) or CPE (point 1) output into a text file.
  int snapshots = 0;

  task automatic snapshot(input int point, input int words);
    int refused;
    logic [31:0] data;
    logic err;
    int fd;
    bit met;
    wr(REG_MON_CTRL, (point << 2) | 32'h2);
    poll(REG_MON_SNAP, 32'h1, 32'h0, 400, "snapshot capture", met);
    fd = $fopen({case_dir, $sformatf("/snapshot_%0d_%0d.txt", snapshots, point)}, "w");
    refused = 0;
    for (int w = 0; w < words; w++) begin
      apb.apb_read(WIN_SNAP + 18'(4 * w), data, err);
      refused += int'(err);
      $fwrite(fd, "%08h\n", data);
    end
    $fclose(fd);
    $display("snapshot %0d of point %0d at cycle %0d: %0d reads refused", snapshots, point,
             sink.cycle, refused);
    snapshots++;
  endtask

  // The counters run from reset, so a test that starts its clean run later
  // passes their values at that point as the base.
  task automatic expect_clean_run(input logic [31:0] base_events = '0,
                                  input logic [31:0] base_hdr = '0,
                                  input logic [31:0] base_drops = '0);
    logic [31:0] events, hdr, drops, irq_status;
    logic [15:0] slips, losses;
    read_monitors(events, hdr, drops);
    slips  = events[15:0] - base_events[15:0];
    losses = hdr[15:0] - base_hdr[15:0];
    check(slips == 0, $sformatf("%0d slips repaired in a slip-free run", slips));
    check(losses == 0, $sformatf("%0d header losses", losses));
    check(drops == base_drops, $sformatf("%0d beats dropped with TREADY high", drops - base_drops));
    rd(REG_IRQ_STATUS, irq_status);
    check(!irq_status[IRQ_HDR_LOST], "HDR_LOST raised");
  endtask

  // ---------------------------------------------------------------------------
  // Register tests
  // ---------------------------------------------------------------------------
  task automatic test_registers();
    int fd;
    int offset, kind, reset_value, rw_mask, test_mask;
    logic [31:0] data;
    logic err;

    fd = $fopen({case_dir, "/registers.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open the register table");

    // reset values, ahead of any write
    while ($fscanf(
        fd, "%h %d %h %h %h\n", offset, kind, reset_value, rw_mask, test_mask
    ) == 5) begin
      apb.apb_read(18'(offset), data, err);
      case (kind)
        0, 1, 2: begin
          check(!err, $sformatf("read %03h PSLVERR", offset));
          check(data == 32'(reset_value), $sformatf(
                "reset %03h = %08h, expected %08h", offset, data, reset_value));
          check(apb.last_waits == 1, $sformatf(
                "read %03h took %0d wait states", offset, apb.last_waits));
        end
        3: check(!err, $sformatf("read %03h PSLVERR", offset));
        4:
        check(err && data == 0, $sformatf("read of hole %03h: err %b data %08h", offset, err, data
              ));
        default: ;
      endcase
    end
    $fclose(fd);

    fd = $fopen({case_dir, "/registers.txt"}, "r");
    while ($fscanf(
        fd, "%h %d %h %h %h\n", offset, kind, reset_value, rw_mask, test_mask
    ) == 5) begin
      logic [31:0] old_value;
      apb.apb_read(18'(offset), old_value, err);
      case (kind)
        0, 3: begin
          apb.apb_write(18'(offset), ~old_value, err);
          check(err, $sformatf("write to read-only %03h accepted", offset));
          if (kind == 0) begin
            apb.apb_read(18'(offset), data, err);
            check(data == old_value, $sformatf("read-only %03h changed to %08h", offset, data));
          end
        end
        1: begin
          // testable bits to one, then to zero, then back
          apb.apb_write(18'(offset), old_value | 32'(test_mask), err);
          check(!err, $sformatf("write %03h PSLVERR", offset));
          apb.apb_read(18'(offset), data, err);
          check((data & rw_mask) == ((old_value | test_mask) & rw_mask), $sformatf(
                "%03h reads %08h after ones", offset, data));
          apb.apb_write(18'(offset), old_value & ~32'(test_mask), err);
          apb.apb_read(18'(offset), data, err);
          check((data & rw_mask) == ((old_value & ~test_mask) & rw_mask), $sformatf(
                "%03h reads %08h after zeros", offset, data));
          check((data & ~rw_mask) == (old_value & ~rw_mask), $sformatf(
                "%03h unlisted bits %08h", offset, data));
          apb.apb_write(18'(offset), old_value, err);
        end
        2: begin
          apb.apb_write(18'(offset), 32'hFFFF_FFFF, err);
          check(!err, $sformatf("W1C write %03h PSLVERR", offset));
        end
        4: begin
          apb.apb_write(18'(offset), 32'hFFFF_FFFF, err);
          check(err, $sformatf("write to hole %03h accepted", offset));
        end
        default: ;
      endcase
    end
    $fclose(fd);

    // CONFIG, sign extension, PSTRB and pulse fields
    apb.apb_read(18'h008, data, err);
    check(data == ((FFT_T << 16) | P), $sformatf("CONFIG %08h", data));
    wr(REG_PS_DISP, 32'h0002_0000);
    rd(REG_PS_DISP, data);
    check(data == 32'hFFFE_0000, $sformatf("PS_DISP sign extension %08h", data));
    wr(REG_PS_DISP, 32'hFFFC_1234);
    rd(REG_PS_DISP, data);
    check(data == 32'h0000_1234, $sformatf("PS_DISP upper bits written %08h", data));
    apb.apb_write(REG_PS_RING, 32'hFFFF_FFFF, err, 4'b0010);
    rd(REG_PS_RING, data);
    check(data == 32'h0000_FFAF, $sformatf("PSTRB on PS_RING gave %08h", data));
    wr(REG_PS_RING, 32'h0000_50AF);
    apb.apb_write(REG_PS_FRAME, 32'h0000_0000, err, 4'b0000);
    rd(REG_PS_FRAME, data);
    check(data == 32'h0020_0040, $sformatf("empty PSTRB changed PS_FRAME to %08h", data));
    wr(REG_MON_CTRL, 32'h1);
    rd(REG_MON_CTRL, data);
    check(data == 0, $sformatf("pulse field reads %08h", data));

    // windows and their wait states
    apb.apb_read(18'h01000, data, err);
    check(err && apb.last_waits == 1, $sformatf(
          "unmapped 0x01000: err %b waits %0d", err, apb.last_waits));
    apb.apb_read(18'h0FFFC, data, err);
    check(err && apb.last_waits == 1, "unmapped 0x0FFFC");
    apb.apb_read(18'h20000, data, err);
    check(err && apb.last_waits == 1, $sformatf(
          "unmapped 0x20000: err %b waits %0d", err, apb.last_waits));
    apb.apb_read(18'h3FFFC, data, err);
    check(err, "unmapped 0x3FFFC");
    apb.apb_read(WIN_SCAN + 18'h7FC, data, err);
    check(!err && apb.last_waits == 3, $sformatf("scan read: err %b waits %0d", err, apb.last_waits
          ));
    apb.apb_write(WIN_SCAN, 32'h1, err);
    check(err && apb.last_waits == 3, $sformatf("scan write: err %b waits %0d", err, apb.last_waits
          ));
    apb.apb_read(WIN_SNAP + 18'h4, data, err);
    check(!err && apb.last_waits == 4, $sformatf(
          "snapshot read: err %b waits %0d", err, apb.last_waits));
    apb.apb_write(WIN_SNAP, 32'h1, err);
    check(err && apb.last_waits == 4, $sformatf(
          "snapshot write: err %b waits %0d", err, apb.last_waits));
    apb.apb_read(REG_ID | 18'h3, data, err);
    check(!err && data == 32'h4753_5644, "address bits 1:0 not ignored");

    // staging is locked while a commit is pending
    wr(REG_PS_FRAME, 32'h0010_0020);
    wr(REG_PSET_CMD, 32'h1);
    apb.apb_write(REG_PS_FRAME, 32'h0020_0040, err);
    check(err, "staging write accepted while PENDING");
    rd(REG_PS_FRAME, data);
    check(data == 32'h0010_0020, $sformatf("staging changed while PENDING: %08h", data));
    apb.apb_write(REG_PS_MODE, 32'h1, err);
    check(err, "PS_MODE write accepted while PENDING");
    begin
      bit met;
      poll(REG_PSET_STATUS, 32'h1F, 32'h0, 40, "commit", met);
    end
    rd(REG_ACTIVE + 18'h24, data);
    check(data == 32'h0010_0020, $sformatf("active PS_FRAME %08h after the commit", data));
    rd(REG_IRQ_STATUS, data);
    check(data[0], "COMMIT_DONE not raised");

    // ADC gap, W1C and the interrupt line
    wr(REG_IRQ_ENABLE, 32'h0);
    wr(REG_IRQ_STATUS, 32'h7FFF);
    adc.gap(3);
    repeat (40) @(posedge clk);
    rd(REG_IRQ_STATUS, data);
    check(data[IRQ_ADC_GAP], "ADC_GAP not raised by a gap");
    check(irq == 1'b0, "o_irq high with every source disabled");
    wr(REG_IRQ_ENABLE, 32'h1 << IRQ_ADC_GAP);
    @(posedge clk);
    check(irq == 1'b1, "o_irq low with ADC_GAP enabled");
    wr(REG_IRQ_STATUS, 32'h1 << IRQ_ADC_GAP);
    rd(REG_IRQ_STATUS, data);
    check(!data[IRQ_ADC_GAP], "ADC_GAP not cleared by a write of 1");
    @(posedge clk);
    check(irq == 1'b0, "o_irq stays high after the clear");
    apb.apb_write(REG_IRQ_STATUS, 32'hFFFF_FFFF, err, 4'b0000);
    check(!err, "W1C write with no strobe ended with PSLVERR");
  endtask


  // ---------------------------------------------------------------------------
  // Reset with samples flowing
  // ---------------------------------------------------------------------------
  // Each reset alone with samples flowing through the datapath, and an APB
  // access in the first cycle after each release; needs no frame lock.
  task automatic test_reset_access();
    logic [31:0] data;
    logic [31:0] tr;
    logic err;
    program_link_staged(disp);
    rd(REG_TR_CTRL, tr);
    wr(REG_TR_CTRL, tr | 32'h4);
    wait_blocks(int'(tr[23:16]) + 2);
    wr(REG_TR_CTRL, tr | 32'h2);
    wait_blocks(8);

    // soft reset: registers kept, scan and snapshot reads refused until the release
    wr(REG_CTRL, 32'h3);
    repeat (2 * FFT_T) @(posedge clk);
    apb.apb_read(WIN_SCAN + 18'h10, data, err);
    check(err && data == 0, $sformatf("scan read during soft reset: err %b data %08h", err, data));
    apb.apb_read(WIN_SNAP + 18'h10, data, err);
    check(err && data == 0, $sformatf("snapshot read during soft reset: err %b data %08h", err, data
          ));
    rd(REG_PS_FRAME, data);
    check(data == ((frame_k << 16) | pilot_n), $sformatf("staging lost in soft reset: %08h", data));
    rd(REG_IRQ_ENABLE, data);
    check(data == 32'h7FFF, "IRQ_ENABLE lost in soft reset");
    wr(REG_CTRL, 32'h2);
    apb.apb_read(WIN_SCAN + 18'h10, data, err, 1'b1);
    check(!err && apb.last_waits == 3, $sformatf(
          "scan read in the first cycle after soft reset: err %b waits %0d", err, apb.last_waits));
    apb.apb_read(WIN_SNAP + 18'h10, data, err, 1'b1);
    check(!err && apb.last_waits == 4, $sformatf(
          "snapshot read right after soft reset: err %b waits %0d", err, apb.last_waits));
    rd(REG_ACTIVE + 18'h24, data);
    check(data == ((frame_k << 16) | pilot_n), $sformatf("active set lost in soft reset: %08h", data
          ));
    rd(REG_SEQ_STATUS, data);
    check(data[3:0] == 0, "sequencer not IDLE after soft reset");

    // i_rst_n alone: everything to reset values, first-cycle access after release
    wr(REG_TR_CTRL, tr | 32'h2);
    wait_blocks(4);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    check(!pready && !tvalid, "PREADY or TVALID high in reset");
    repeat (17) @(posedge clk);
    rst_n <= 1'b1;
    apb.apb_read(REG_ID, data, err, 1'b1);
    check(!err && data == 32'h4753_5644 && apb.last_waits == 1, $sformatf(
          "first-cycle read after reset: err %b data %08h waits %0d", err, data, apb.last_waits));
    apb.apb_write(REG_IRQ_ENABLE, 32'h1, err, 4'hF, 1'b1);
    check(!err, "write right after the first access ended with PSLVERR");
    rd(REG_PS_FRAME, data);
    check(data == 32'h0020_0040, $sformatf("staging not reset: %08h", data));
    rd(REG_ACTIVE + 18'h24, data);
    check(data == 32'h0020_0040, $sformatf("active set not reset: %08h", data));
    rd(REG_CTRL, data);
    check(data == 0, $sformatf("CTRL not reset: %08h", data));
    rd(REG_TR_CTRL, data);
    check(data == 32'h4004_0C60, $sformatf("TR_CTRL not reset: %08h", data));
  endtask


  // ---------------------------------------------------------------------------
  // Bring-up: the stages forced by software
  // ---------------------------------------------------------------------------
  task automatic test_bringup();
    bit locked;
    bring_up();
    acquire_forced(locked);
    if (!locked) return;
    run_traffic(run_frames);
    expect_clean_run();
  endtask

  // ---------------------------------------------------------------------------
  // Traffic under automatic acquisition
  // ---------------------------------------------------------------------------
  task automatic test_decode();
    bit locked;
    start_link(locked);
    if (!locked) return;
    run_traffic(run_frames);
    expect_clean_run();
  endtask

  // Acquisition from reset, then from the end of LOS, each within the budget.
  task automatic test_acquire();
    bit locked;
    logic [31:0] status;
    longint gap_start, gap_end;
    start_link(locked);
    if (!locked) begin
      figure("acquisition from the end of LOS: not measured, no lock from reset");
      check(1'b0, "acquisition from LOS not reached");
      return;
    end
    run_traffic(2);

    gap_start = sink.cycle;
    adc.gap(los_blocks * FFT_T);
    repeat (los_blocks * FFT_T) @(posedge clk);
    gap_end = sink.cycle;
    rd(REG_SEQ_STATUS, status);
    check(status[4] && status[3:0] == STATE_LOS, $sformatf(
          "not in LOS after %0d blocks of ADC gap, status %08h", los_blocks, status));
    rd(REG_IRQ_STATUS, status);
    check(status[IRQ_LOS_ENTER], "LOS_ENTER not raised");
    relock(gap_start, gap_end, "the end of LOS", 1'b0, locked);
    rd(REG_IRQ_STATUS, status);
    check(status[IRQ_LOS_EXIT], "LOS_EXIT not raised");
    if (!locked) return;
    run_traffic(run_frames);
  endtask

  // Transmit phase steps of pi/2 land on pilots; each must be repaired and counted.
  task automatic test_slip_at_pilot();
    bit locked;
    logic [31:0] events, hdr, drops, status;
    start_link(locked);
    if (!locked) return;
    run_traffic(run_frames);
    while (sink.cycle < run_until) @(posedge clk);
    read_monitors(events, hdr, drops);
    check(events[15:0] >= 1, "no slip counted for a pi/2 step at a pilot");
    check(hdr[15:0] == 0, $sformatf("%0d header losses", hdr[15:0]));
    check(drops == 0, $sformatf("%0d beats dropped with TREADY high", drops));
    rd(REG_IRQ_STATUS, status);
    check(status[IRQ_SLIP], "SLIP status not raised");
  endtask

  // One part of the long slip run. Repaired slips are counted from the stream,
  // so only lock losses and drops fail the part here.
  task automatic test_slip_run();
    bit locked;
    logic [31:0] events, hdr, drops;
    start_link(locked);
    if (!locked) return;
    run_traffic(run_frames);
    read_monitors(events, hdr, drops);
    check(hdr[15:0] == 0, $sformatf("%0d header losses", hdr[15:0]));
    check(drops == 0, $sformatf("%0d beats dropped with TREADY high", drops));
  endtask

  // Random TREADY at the given percentage; every drop must show as a disc beat.
  task automatic test_backpressure();
    bit locked;
    logic [31:0] events, hdr, drops;
    longint disc_before;
    start_link(locked);
    if (!locked) return;
    sink.set_ready(sink.READY_RANDOM, 92);
    disc_before = sink.disc_beats;
    run_traffic(run_frames);
    sink.set_ready(sink.READY_HIGH);
    read_monitors(events, hdr, drops);
    check(sink.stall_cycles > 0, "TREADY never stalled a beat");
    check(sink.disc_beats - disc_before >= ((drops > 0) ? 1 : 0), "drops without a disc beat");
    check(hdr[15:0] == 0, $sformatf("%0d header losses", hdr[15:0]));
    $display("backpressure: %0d stall cycles, %0d drops, %0d disc beats", sink.stall_cycles, drops,
             sink.disc_beats - disc_before);
  endtask

  // TREADY low long enough to fill the FIFO: drops, DROP status, disc on the next beat.
  task automatic test_fifo_full();
    bit locked;
    logic [31:0] events, hdr, drops, status;
    longint disc_before, beats_before;
    start_link(locked);
    if (!locked) return;
    wr(REG_IRQ_ENABLE, 32'h1 << IRQ_DROP);
    run_traffic(2);
    disc_before = sink.disc_beats;
    sink.set_ready(sink.READY_LOW);
    repeat (400) @(posedge clk);
    check(tvalid, "TVALID dropped while TREADY was low");
    beats_before = sink.beats;
    sink.set_ready(sink.READY_HIGH);
    run_traffic(4);
    read_monitors(events, hdr, drops);
    check(drops > 0, "no beat dropped with TREADY low for 400 cycles");
    rd(REG_IRQ_STATUS, status);
    check(status[IRQ_DROP], "DROP status not raised");
    check(irq, "o_irq low with DROP enabled");
    check(sink.disc_beats > disc_before, "no disc beat after the drops");
    check(sink.beats - beats_before >= 8, "FIFO held fewer than its depth");
  endtask

  // LOS by an ADC gap while TREADY is held low; the presented beat must stay.
  task automatic test_los_tready_low();
    bit locked;
    longint gap_start, gap_end;
    logic [31:0] status;
    longint disc_before;
    start_link(locked);
    if (!locked) return;
    run_traffic(2);
    sink.set_ready(sink.READY_LOW);
    repeat (20) @(posedge clk);
    gap_start = sink.cycle;
    adc.gap(los_blocks * FFT_T);
    repeat (los_blocks * FFT_T) @(posedge clk);
    gap_end = sink.cycle;
    rd(REG_SEQ_STATUS, status);
    check(status[4] && status[3:0] == STATE_LOS, $sformatf(
          "not in LOS after %0d blocks of ADC gap, status %08h", los_blocks, status));
    rd(REG_IRQ_STATUS, status);
    check(status[IRQ_LOS_ENTER], "LOS_ENTER not raised");
    check(tvalid, "TVALID dropped during LOS with TREADY low");
    disc_before = sink.disc_beats;
    sink.set_ready(sink.READY_HIGH);
    relock(gap_start, gap_end, "the end of LOS", 1'b0, locked);
    rd(REG_IRQ_STATUS, status);
    check(status[IRQ_LOS_EXIT], "LOS_EXIT not raised");
    if (!locked) return;
    run_traffic(4);
    check(sink.disc_beats > disc_before, "no disc beat after LOS");
  endtask

  // Soft reset with TREADY held low: beat held, registers kept, first-cycle access after release.
  task automatic test_soft_reset_tready_low();
    bit locked;
    logic [31:0] data;
    logic err;
    longint disc_before, from_cycle;
    start_link(locked);
    if (!locked) return;
    run_traffic(2);
    sink.set_ready(sink.READY_LOW);
    repeat (30) @(posedge clk);
    from_cycle = sink.cycle;
    wr(REG_CTRL, 32'h1);
    repeat (100) @(posedge clk);
    check(tvalid, "TVALID dropped during soft reset with TREADY low");
    apb.apb_read(WIN_SCAN, data, err);
    check(err, "scan read accepted during soft reset");
    apb.apb_read(WIN_SNAP, data, err);
    check(err, "snapshot read accepted during soft reset");
    rd(REG_PS_FRAME, data);
    check(data == ((frame_k << 16) | pilot_n), $sformatf("staging lost in soft reset: %08h", data));
    rd(REG_SEQ_CTRL, data);
    check(data == SEQ_EN, $sformatf("SEQ_CTRL lost in soft reset: %08h", data));
    wr(REG_CTRL, 32'h0);
    apb.apb_read(WIN_SCAN, data, err, 1'b1);
    check(!err, "scan read in the first cycle after the soft reset failed");
    disc_before = sink.disc_beats;
    sink.set_ready(sink.READY_HIGH);
    relock(from_cycle, sink.cycle, "soft reset", 1'b1, locked);
    if (!locked) return;
    run_traffic(4);
    check(sink.disc_beats > disc_before, "no disc beat after the soft reset");
  endtask

  // i_rst_n alone in mid-traffic, then an APB access in the first cycle after release.
  task automatic test_reset_mid_traffic();
    bit locked;
    logic [31:0] data;
    logic err;
    longint from_cycle;
    start_link(locked);
    if (!locked) return;
    run_traffic(2);
    repeat ($urandom_range(50)) @(posedge clk);
    @(posedge clk);
    from_cycle = sink.cycle;
    rst_n <= 1'b0;
    repeat (20) @(posedge clk);
    rst_n <= 1'b1;
    reset_cycle = sink.cycle;
    apb.apb_read(REG_ID, data, err, 1'b1);
    check(!err && data == 32'h4753_5644, $sformatf(
          "first-cycle read after reset: err %b data %08h", err, data));
    check(apb.last_waits == 1, "first-cycle read wait states");
    rd(REG_PS_FRAME, data);
    check(data == 32'h0020_0040, $sformatf("staging not reset: %08h", data));
    rd(REG_SEQ_CTRL, data);
    check(data == 0, $sformatf("SEQ_CTRL not reset: %08h", data));
    rd(REG_IRQ_ENABLE, data);
    check(data == 0, "IRQ_ENABLE not reset");
    program_link_settings();
    wr(REG_SEQ_CTRL, SEQ_EN);
    relock(from_cycle, reset_cycle, "reset in traffic", 1'b1, locked);
    if (locked) run_traffic(run_frames);
  endtask

  // Soft reset alone in mid-traffic, then an APB access in the first cycle after release.
  task automatic test_soft_reset_mid_traffic();
    bit locked;
    logic [31:0] data;
    logic err;
    longint disc_before, from_cycle;
    start_link(locked);
    if (!locked) return;
    wr(REG_IRQ_ENABLE, 32'h7FFF);
    run_traffic(2);
    from_cycle = sink.cycle;
    wr(REG_CTRL, 32'h1);
    repeat (3 * FFT_T) @(posedge clk);
    rd(REG_SEQ_STATUS, data);
    check(data[3:0] == 0, "sequencer not IDLE in the soft reset");
    wr(REG_CTRL, 32'h0);
    apb.apb_read(WIN_SNAP, data, err, 1'b1);
    check(!err, "snapshot read in the first cycle after the soft reset failed");
    rd(REG_IRQ_ENABLE, data);
    check(data == 32'h7FFF, "IRQ_ENABLE lost in the soft reset");
    disc_before = sink.disc_beats;
    relock(from_cycle, sink.cycle, "soft reset", 1'b1, locked);
    if (!locked) return;
    run_traffic(4);
    check(sink.disc_beats > disc_before, "no disc beat after the soft reset");
    expect_clean_run();
  endtask

  // ---------------------------------------------------------------------------
  // Corner cases
  // ---------------------------------------------------------------------------
  // One receiver input fades out under fast rotation, so both outputs lock to
  // the other input. The singularity must be counted and raised from the start
  // of the fade, and the sequencer must hold LOCKED or regain it afterwards.
  // Counts before the fade come from acquisition and are taken as the base.
  task automatic test_singularity();
    bit locked;
    logic [31:0] events, hdr, drops, status, base_events, base_hdr, base_drops;
    logic [31:0] dgd, adapt;
    int dgd_reads = 0;
    int singular_reads = 0;
    longint sing_cycle = -1;
    int state = -1;
    string history = "";
    start_link(locked);
    if (!locked) return;
    check(sink.cycle < fade_from, $sformatf(
          "locked at cycle %0d, after the fade started at %0d", sink.cycle, fade_from));
    if (sink.cycle >= fade_from) return;
    while (sink.cycle < fade_from - 2 * FFT_T) @(posedge clk);
    read_monitors(base_events, base_hdr, base_drops);
    wr(REG_IRQ_STATUS, 32'h7FFF);

    // fade
    while (sink.cycle < fade_to) begin
      rd(REG_SEQ_STATUS, status);
      if (int'(status[3:0]) != state) begin
        state   = int'(status[3:0]);
        history = {history, $sformatf(" %0d@%0d", state, sink.cycle - fade_from)};
      end
      if (sing_cycle < 0) begin
        rd(REG_IRQ_STATUS, status);
        if (status[IRQ_SING]) sing_cycle = sink.cycle;
      end
      rd(REG_MON_DGD, dgd);
      rd(REG_ADAPT_STATUS, adapt);
      dgd_reads++;
      if (!dgd[31]) singular_reads++;
      if (dump)
        $display(
            "fade cycle %0d: MON_DGD %08h ADAPT_STATUS %08h", sink.cycle - fade_from, dgd, adapt
        );
      repeat (FFT_T / 4) @(posedge clk);
    end
    $display("sequencer states from the fade start (state@cycle):%s", history);
    $display("MON_DGD.VALID low in %0d of %0d reads in the fade", singular_reads, dgd_reads);

    // rebuild and reacquisition
    relock(fade_from, sink.cycle, "the end of the fade", 1'b0, locked);
    read_monitors(events, hdr, drops);
    rd(REG_IRQ_STATUS, status);
    if (sing_cycle < 0 && status[IRQ_SING]) sing_cycle = sink.cycle;
    figure($sformatf(
           "singularities from the fade start %0d (%0d before it), SING first seen %0d cycles after the fade start",
           events[31:16] - base_events[31:16],
           base_events[31:16],
           sing_cycle < 0 ? -1 : sing_cycle - fade_from
           ));
    figure($sformatf(
           "slips %0d and header losses %0d from the fade start",
           events[15:0] - base_events[15:0],
           hdr[15:0] - base_hdr[15:0]
           ));
    check(events[31:16] != base_events[31:16], "no singularity counted from the fade start");
    check_irq(IRQ_SING, "SING");
    if (!locked) return;

    // the taps rebuilt from X still need DD to settle
    wait_blocks(16);
    skip_window(fade_from, sink.cycle);
    run_traffic(run_frames);
    rd(REG_SEQ_STATUS, status);
    check(status[3:0] == STATE_LOCKED, $sformatf("state %0d after the decode", status[3:0]));
  endtask

  // Under fast rotation CMA can bring both outputs onto one source during
  // acquisition. The singularity must be counted and raised, and the sequencer
  // must still reach LOCKED after the rebuild within the budget.
  task automatic test_singularity_acquisition();
    bit locked;
    logic [31:0] status, events, hdr, drops;
    longint sing_cycle = -1;
    int state = -1;
    int sing_state = -1;
    string history = "";
    program_link_settings();
    wr(REG_SEQ_CTRL, SEQ_EN);

    // acquisition, with the first SING noted against the sequencer state
    while (sink.cycle - reset_cycle <= acq_limit && state != STATE_LOCKED) begin
      rd(REG_SEQ_STATUS, status);
      if (int'(status[3:0]) != state) begin
        state   = int'(status[3:0]);
        history = {history, $sformatf(" %0d@%0d", state, sink.cycle - reset_cycle)};
      end
      if (sing_cycle < 0) begin
        rd(REG_IRQ_STATUS, status);
        if (status[IRQ_SING]) begin
          sing_cycle = sink.cycle;
          sing_state = state;
        end
      end
    end
    locked = state == STATE_LOCKED;
    lock_cycle = sink.cycle;
    $display("sequencer states (state@cycle):%s", history);
    figure($sformatf(
           "acquisition from reset: %0s after %0d cycles, %0d symbols per polarization, budget %0d",
           locked ? "LOCKED" : "not locked",
           lock_cycle - reset_cycle,
           (lock_cycle - reset_cycle) * P,
           acq_limit * P
           ));
    read_monitors(events, hdr, drops);
    figure($sformatf(
           "singularities %0d, SING first seen at cycle %0d in state %0d (-1 for never)",
           events[31:16],
           sing_cycle < 0 ? -1 : sing_cycle - reset_cycle,
           sing_state
           ));
    check(locked, $sformatf("sequencer not LOCKED within %0d symbols from reset", acq_limit * P));
    check(events[31:16] != 0, "no singularity counted in the acquisition");
    check(sing_cycle >= 0 && sing_cycle < lock_cycle, "SING not raised ahead of LOCKED");
    check_irq(IRQ_SING, "SING");
    if (!locked) return;
    wr(REG_IRQ_STATUS, 32'h1 << IRQ_HDR_LOST);
    wait_noise(locked);
    if (!locked) return;
    run_traffic(run_frames);
    expect_clean_run(events, hdr, drops);
  endtask

  // The rotation alone runs after lock until RUN_UNTIL. The first singularity
  // must be counted and raised, and the sequencer must hold LOCKED or regain
  // it within the budget from that event. The beats from the event to the new
  // lock are left out of the comparison.
  task automatic test_singularity_tracking();
    bit locked;
    logic [31:0] status, events, hdr, drops, base_events, base_hdr, base_drops;
    longint sing_cycle = -1;
    int state = -1;
    string history = "";
    start_link(locked);
    if (!locked) return;
    read_monitors(base_events, base_hdr, base_drops);
    wr(REG_IRQ_STATUS, 32'h7FFF);

    // watch
    while (sink.cycle < run_until && sing_cycle < 0) begin
      rd(REG_SEQ_STATUS, status);
      if (int'(status[3:0]) != state) begin
        state   = int'(status[3:0]);
        history = {history, $sformatf(" %0d@%0d", state, sink.cycle - lock_cycle)};
      end
      rd(REG_IRQ_STATUS, status);
      if (status[IRQ_SING]) sing_cycle = sink.cycle;
    end
    $display("sequencer states from LOCKED (state@cycle):%s", history);
    read_monitors(events, hdr, drops);
    figure($sformatf(
           "singularities after LOCKED %0d, first SING %0d cycles after LOCKED (-1 for never)",
           events[31:16] - base_events[31:16],
           sing_cycle < 0 ? -1 : sing_cycle - lock_cycle
           ));
    check(sing_cycle >= 0, $sformatf("SING not raised by cycle %0d", run_until));
    check(events[31:16] != base_events[31:16], "no singularity counted after LOCKED");
    if (sing_cycle < 0) return;
    check_irq(IRQ_SING, "SING");

    // rebuild and reacquisition
    relock(sing_cycle, sing_cycle, "the first singularity", 1'b0, locked);
    read_monitors(events, hdr, drops);
    figure($sformatf(
           "after LOCKED: singularities %0d, slips %0d, header losses %0d",
           events[31:16] - base_events[31:16],
           events[15:0] - base_events[15:0],
           hdr[15:0] - base_hdr[15:0]
           ));
    if (!locked) return;
    wait_blocks(16);
    skip_window(sing_cycle, sink.cycle);
    run_traffic(run_frames);
  endtask

  // A burst of fast rotation after LOCKED, then the tracked rate again. The
  // burst must bring both outputs onto one source, so the singularity is
  // counted and raised, the rebuilt output recovers (error power at 65,535
  // until it ends) and frame sync and the sequencer lock again by RUN_UNTIL.
  // The link then decodes with no slip, header loss or further singularity.
  // The beats from the burst start to 16 blocks after the new lock are left
  // out of the comparison.
  task automatic test_singularity_burst();
    bit locked;
    logic [31:0] status, adapt, fs, events, hdr, drops, base_events, base_hdr, base_drops;
    longint sing_cycle = -1;
    longint recovery_cycle = -1;
    longint recovered_cycle = -1;
    int state = -1;
    int sing_state = -1;
    int frame_locked = 1;
    string history = "";
    start_link(locked);
    if (!locked) return;
    check(sink.cycle < rotation_from - 2 * FFT_T, $sformatf(
          "locked at cycle %0d, too late for the burst at %0d", sink.cycle, rotation_from));
    if (sink.cycle >= rotation_from - 2 * FFT_T) return;
    while (sink.cycle < rotation_from - 2 * FFT_T) @(posedge clk);
    read_monitors(base_events, base_hdr, base_drops);
    wr(REG_IRQ_STATUS, 32'h7FFF);

    // burst, rebuild and recovery
    while (sink.cycle < run_until) begin
      rd(REG_SEQ_STATUS, status);
      if (int'(status[3:0]) != state) begin
        state   = int'(status[3:0]);
        history = {history, $sformatf(" %0d@%0d", state, sink.cycle - rotation_from)};
      end
      rd(REG_FS_STATUS, fs);
      if (int'(fs[0]) != frame_locked) begin
        frame_locked = int'(fs[0]);
        history = {history, $sformatf(" fs%0d@%0d", frame_locked, sink.cycle - rotation_from)};
      end
      rd(REG_ADAPT_STATUS, adapt);
      if (sing_cycle < 0) begin
        rd(REG_IRQ_STATUS, status);
        if (status[IRQ_SING]) begin
          sing_cycle = sink.cycle;
          sing_state = state;
          history = {history, $sformatf(" SING@%0d", sink.cycle - rotation_from)};
          // a rebuild in CMA goes on in CMA with no recovery of its own
          if (state <= STATE_CMA) recovered_cycle = sink.cycle;
        end
      end else if (recovery_cycle < 0 && recovered_cycle < 0) begin
        if (adapt[31:16] == 16'hFFFF) recovery_cycle = sink.cycle;
      end else if (recovered_cycle < 0) begin
        if (adapt[31:16] != 16'hFFFF) recovered_cycle = sink.cycle;
      end
      if (recovered_cycle >= 0 && state == STATE_LOCKED && frame_locked == 1 && sink.cycle >= rotation_to)
        break;
      repeat (FFT_T / 4) @(posedge clk);
    end
    $display("sequencer states and frame lock from the burst start (state@cycle):%s", history);
    read_monitors(events, hdr, drops);
    figure($sformatf(
           "singularities from the burst start %0d, SING first seen %0d cycles after it (-1 for never)",
           events[31:16] - base_events[31:16],
           sing_cycle < 0 ? -1 : sing_cycle - rotation_from
           ));
    figure($sformatf(
           "recovery of the rebuilt output from cycle %0d to %0d after the burst start, state %0d and frame lock %0d at %0d",
           recovery_cycle < 0 ? -1 : recovery_cycle - rotation_from,
           recovered_cycle < 0 ? -1 : recovered_cycle - rotation_from,
           state,
           frame_locked,
           sink.cycle - rotation_from
           ));
    figure($sformatf(
           "slips %0d and header losses %0d from the burst start",
           events[15:0] - base_events[15:0],
           hdr[15:0] - base_hdr[15:0]
           ));
    check(events[31:16] != base_events[31:16], "no singularity counted from the burst start");
    check(sing_cycle >= 0, $sformatf("SING not raised by cycle %0d", run_until));
    if (sing_cycle >= 0 && sing_state > STATE_CMA)
      check(recovery_cycle >= 0, $sformatf(
            "error power never at 65,535 after the singularity in state %0d", sing_state));
    check(recovered_cycle >= 0, $sformatf("recovery of the rebuilt output not ended by cycle %0d", run_until));
    check(state == STATE_LOCKED && frame_locked == 1, $sformatf(
          "state %0d, frame lock %0d at cycle %0d", state, frame_locked, run_until));
    if (sing_cycle >= 0) check_irq(IRQ_SING, "SING");
    if (state != STATE_LOCKED || frame_locked != 1 || recovered_cycle < 0) return;

    // decode at the tracked rate
    wait_blocks(16);
    skip_window(rotation_from, sink.cycle);
    read_monitors(base_events, base_hdr, base_drops);
    run_traffic(run_frames);
    read_monitors(events, hdr, drops);
    check(events[31:16] == base_events[31:16], $sformatf(
          "%0d singularities during the decode", events[31:16] - base_events[31:16]));
    expect_clean_run(base_events, base_hdr, base_drops);
    rd(REG_SEQ_STATUS, status);
    check(status[3:0] == STATE_LOCKED, $sformatf("state %0d after the decode", status[3:0]));
  endtask

  // P - 1 and P + 1 beats back to back must reach the output with no symbol
  // lost or repeated; the driver checks the symbol count of every superframe.
  task automatic test_short_long();
    bit locked;
    start_link(locked);
    if (!locked) return;
    count_beats = 1'b1;
    run_traffic(run_frames);
    count_beats = 1'b0;
    figure($sformatf(
           "beats of P - 1 %0d, of P + 1 %0d, back to back %0d",
           short_beats,
           long_beats,
           short_long_pairs
           ));
    check(short_beats > 0 && long_beats > 0, "no P - 1 or no P + 1 beat in the traffic");
    check(short_long_pairs > 0, "no P - 1 and P + 1 beats back to back in the traffic");
    expect_clean_run();
  endtask

  // BLOCKS of CD_RAMP, read with the ramp step
  int ramp_blocks = 0;

  // Traffic with SEQ_STATUS read once a block, and every read must show LOCKED.
  task automatic run_traffic_locked(input int frames, output int unlocked_reads);
    logic [31:0] status;
    longint start_frames = sink.frames_checked;
    longint start = sink.cycle;
    longint limit = longint'(frames + 4) * (64 + frame_k * pilot_n) / P * 2 + 2000;
    unlocked_reads = 0;
    while (sink.frames_checked - start_frames < frames && sink.cycle - start < limit) begin
      rd(REG_SEQ_STATUS, status);
      if (status[3:0] != STATE_LOCKED) unlocked_reads++;
      repeat (FFT_T) @(posedge clk);
    end
    check(sink.frames_checked - start_frames >= frames, $sformatf(
          "only %0d of %0d superframes delivered", sink.frames_checked - start_frames, frames));
  endtask

  // The loop phase sits at the wrap of the elastic stage, so P - 1 and P + 1
  // beats follow each other. Frame lock and the sequencer must stay locked
  // through them, and the driver checks the symbol count and the BER.
  task automatic test_short_long_wrap();
    bit locked;
    int unlocked_reads;
    string first_pairs = "";
    logic [31:0] status, fs_status, base_status;
    start_link(locked);
    if (!locked) return;
    rd(REG_SEQ_STATUS, base_status);
    wr(REG_IRQ_STATUS, 32'h1 << IRQ_SEQ_RETRY);
    beat_fd = $fopen({case_dir, "/short_long_beats.txt"}, "w");
    count_beats = 1'b1;
    run_traffic_locked(run_frames, unlocked_reads);
    count_beats = 1'b0;
    $fclose(beat_fd);
    beat_fd = 0;

    foreach (pair_cycles[k])
      if (k < 8) first_pairs = {first_pairs, $sformatf(" %0d", pair_cycles[k])};
    figure($sformatf(
           "beats of P - 1 %0d, of P + 1 %0d, back to back %0d, first pairs at cycles%s",
           short_beats,
           long_beats,
           short_long_pairs,
           first_pairs
           ));
    figure($sformatf("sequencer reads outside LOCKED during the traffic: %0d", unlocked_reads));
    check(short_long_pairs > 0, "no P - 1 and P + 1 beats back to back in the traffic");
    check(unlocked_reads == 0, $sformatf("sequencer left LOCKED in %0d reads", unlocked_reads));

    // frame lock held, no restart
    rd(REG_FS_STATUS, fs_status);
    check(fs_status[0], "frame sync not locked after the traffic");
    rd(REG_SEQ_STATUS, status);
    check(status[15:8] == base_status[15:8], $sformatf(
          "%0d sequencer restarts during the traffic", status[15:8] - base_status[15:8]));
    rd(REG_IRQ_STATUS, status);
    check(!status[IRQ_SEQ_RETRY], "SEQ_RETRY raised during the traffic");
    expect_clean_run();
  endtask

  // Wait for a software commit to end; COMMIT_DONE must follow.
  task automatic wait_commit(input string what, output bit done, input int steps = 1);
    logic [31:0] status;
    poll(REG_PSET_STATUS, 32'h1F, 32'h0, 80 + (ramp_blocks + 16) * steps, what, done);
    rd(REG_IRQ_STATUS, status);
    check(status[IRQ_COMMIT_DONE], $sformatf("COMMIT_DONE not raised by %s", what));
    wr(REG_IRQ_STATUS, 32'h1 << IRQ_COMMIT_DONE);
  endtask

  task automatic snapshot_flips(output longint flips[STREAMS]);
    foreach (flips[k]) flips[k] = set_flips[k];
  endtask

  // Every unit must have seen each new set exactly once, on a block start.
  task automatic check_flips(input longint flips_before[STREAMS], input int commits);
    foreach (flips_before[k]) begin
      check(set_flips[k] - flips_before[k] == commits, $sformatf(
            "%s saw %0d set changes for %0d commits",
            stream_names[k],
            set_flips[k] - flips_before[k],
            commits
            ));
    end
  endtask

  function automatic logic [31:0] scanned_plus(input logic [31:0] scan, input int delta);
    return 32'(signed'(scan[17:0]) + delta);
  endfunction

  // Set changes of one commit: one, or one per step of a ramp toward the
  // target, the last step partial
  function automatic int ramp_changes(input int from, input int to, input int step);
    int magnitude = (to > from) ? to - from : from - to;
    if (step == 0 || magnitude <= step) return 1;
    return (magnitude + step - 1) / step;
  endfunction

  // The ramp step in force for a commit made now: CD_RAMP.STEP while the
  // sequencer has the taps in DD, 0 otherwise
  task automatic ramp_step_now(output int step);
    logic [31:0] data, state;
    rd(REG_CD_RAMP, data);
    rd(REG_SEQ_STATUS, state);
    step = (state[3:0] == STATE_DD || state[3:0] == STATE_LOCKED) ? int'(data[15:0]) : 0;
    ramp_blocks = int'(data[23:16]);
  endtask

  // The active dispersion at LOCKED stands for the whole burst ahead of the
  // first commit, and each set change takes effect from the ADC beat that
  // opened its block. Each line gives the target of the commit and the ramp
  // step, and the driver moves the model dispersion toward the target by at
  // most that step at each set change, so the model sees the same ramp.
  task automatic write_dispersion(input logic [31:0] locked_disp, input logic [31:0] committed[$],
                                  input int steps[$] = {});
    int fd;
    int changes = 0;
    int from = signed'(locked_disp[17:0]);
    int per_commit[$];
    foreach (committed[k]) begin
      int step = (k < steps.size()) ? steps[k] : 0;
      per_commit.push_back(ramp_changes(from, signed'(committed[k][17:0]), step));
      changes += per_commit[k];
      from = signed'(committed[k][17:0]);
    end
    check(set_beats.size() >= changes, $sformatf(
          "%0d set changes at the front-end input for %0d commits and their steps",
          set_beats.size(),
          changes
          ));
    if (set_beats.size() < changes) return;
    fd = $fopen({case_dir, "/dispersion.txt"}, "w");
    $fwrite(fd, "0 %0d\n", signed'(locked_disp[17:0]));
    changes = set_beats.size() - changes;
    foreach (committed[k]) begin
      int step = (k < steps.size()) ? steps[k] : 0;
      repeat (per_commit[k]) begin
        $fwrite(fd, "%0d %0d %0d\n", set_beats[changes], signed'(committed[k][17:0]), step);
        changes++;
      end
    end
    $fwrite(fd, "end\n");
    $fclose(fd);
  endtask

  // A ramp shows RAMP from its first step, and COMMIT_DONE only at the end
  longint commit_blocks;

  task automatic expect_ramp(input string what);
    bit met;
    logic [31:0] status;
    longint start = sink.cycle;
    poll(REG_PSET_STATUS, 32'h1 << PSET_RAMP, 32'h1 << PSET_RAMP, 40, {what, " in progress"}, met);
    rd(REG_IRQ_STATUS, status);
    check(!status[IRQ_COMMIT_DONE], {"COMMIT_DONE raised by the first step of ", what});
    poll(REG_PSET_STATUS, 32'h1 << PSET_RAMP, 32'h0, 16000, {what, " done"}, met);
    commit_blocks = (sink.cycle - start) / FFT_T;
  endtask

  // A dispersion change committed under traffic (DR-12).
  task automatic test_commit_traffic();
    bit locked, done;
    logic [31:0] scan, data, locked_disp;
    logic [31:0] committed[$];
    int steps[$];
    int step, changes;
    longint flips_before[STREAMS];
    start_link(locked);
    if (!locked) return;
    run_traffic(4);

    // A link that starts to move at a set cycle takes the commit at that cycle
    if (commit_at > 0) begin
      check(sink.cycle < commit_at, $sformatf(
            "traffic after LOCKED reached cycle %0d, past the commit cycle %0d", sink.cycle, commit_at));
      while (sink.cycle < commit_at) @(posedge clk);
      figure($sformatf("commit at cycle %0d, %0d cycles after LOCKED", sink.cycle, sink.cycle - lock_cycle));
    end

    rd(REG_SCAN_DISP, scan);
    check(scan[31], "SCAN_DISP not valid after LOCKED");
    rd(REG_ACTIVE + 18'h04, locked_disp);
    snapshot_flips(flips_before);
    wr(REG_IRQ_STATUS, 32'h1 << IRQ_COMMIT_DONE);
    wr(REG_CTRL, 32'h2);
    wr(REG_PS_DISP, scanned_plus(scan, commit_delta));
    ramp_step_now(step);
    changes = ramp_changes(signed'(locked_disp[17:0]), signed'(scan[17:0]) + commit_delta, step);
    wr(REG_PSET_CMD, 32'h1);
    if (changes > 1) expect_ramp("the dispersion ramp");
    wait_commit("the dispersion commit", done, changes);
    rd(REG_ACTIVE + 18'h04, data);
    check(data == scanned_plus(scan, commit_delta), $sformatf("active PS_DISP %08h", data));
    figure($sformatf(
           "dispersion change of %0d ps/nm in %0d steps, %0d blocks from COMMIT to done",
           commit_delta,
           changes,
           commit_blocks
           ));
    committed.push_back(data);
    steps.push_back(step);
    write_dispersion(locked_disp, committed, steps);
    run_traffic(run_frames);
    check_flips(flips_before, changes);
    expect_clean_run();
  endtask


  // A second commit requested while the first is in flight (DR-09).
  task automatic test_commit_b2b();
    bit locked, done, met;
    logic [31:0] scan, data, status, locked_disp;
    logic [31:0] committed[$];
    int steps[$];
    int step, second_step, changes, second;
    longint flips_before[STREAMS];
    start_link(locked);
    if (!locked) return;
    run_traffic(4);
    rd(REG_SCAN_DISP, scan);
    check(scan[31], "SCAN_DISP not valid after LOCKED");
    rd(REG_ACTIVE + 18'h04, locked_disp);
    snapshot_flips(flips_before);
    wr(REG_IRQ_STATUS, 32'h1 << IRQ_COMMIT_DONE);
    wr(REG_CTRL, 32'h2);
    wr(REG_PS_DISP, scanned_plus(scan, commit_delta));
    ramp_step_now(step);
    changes = ramp_changes(signed'(locked_disp[17:0]), signed'(scan[17:0]) + commit_delta, step);
    wr(REG_PSET_CMD, 32'h1);
    poll(REG_PSET_STATUS, 32'h1 << PSET_PENDING, 32'h0, 40 + (ramp_blocks + 16) * changes,
         "first commit taken", met);
    wr(REG_PS_DISP, scanned_plus(scan, 0));
    wr(REG_PSET_CMD, 32'h1);
    rd(REG_PSET_STATUS, status);
    check(status[PSET_IN_FLIGHT] && status[PSET_PENDING], $sformatf(
          "second commit not pending behind the first in flight, PSET_STATUS %08h", status));
    poll(REG_PSET_STATUS, 32'h1 << PSET_IN_FLIGHT, 32'h0, 40, "first commit done", met);
    rd(REG_IRQ_STATUS, status);
    check(status[IRQ_COMMIT_DONE], "COMMIT_DONE not raised by the first commit");
    wr(REG_IRQ_STATUS, 32'h1 << IRQ_COMMIT_DONE);
    rd(REG_PSET_STATUS, status);
    check(status[PSET_PENDING] || status[PSET_IN_FLIGHT], $sformatf(
          "second commit lost when the first ended, PSET_STATUS %08h", status));
    ramp_step_now(second_step);
    second = ramp_changes(signed'(scan[17:0]) + commit_delta, signed'(scan[17:0]), second_step);
    wait_commit("the second commit", done, second);
    rd(REG_ACTIVE + 18'h04, data);
    check(data == scanned_plus(scan, 0), $sformatf("active PS_DISP %08h after both", data));
    committed.push_back(scanned_plus(scan, commit_delta));
    committed.push_back(data);
    steps.push_back(step);
    steps.push_back(second_step);
    write_dispersion(locked_disp, committed, steps);
    run_traffic(run_frames);
    check_flips(flips_before, changes + second);
    expect_clean_run();
  endtask

  // A COMMIT and a staging write in mid-ramp: the COMMIT is absorbed, the
  // write refused, and the ramp ends at its own target with one COMMIT_DONE.
  task automatic test_commit_ramp_recommit();
    bit locked, done, met;
    logic [31:0] scan, data, status, locked_disp;
    logic [31:0] committed[$];
    logic err;
    int steps[$];
    int step, changes;
    longint flips_before[STREAMS];
    start_link(locked);
    if (!locked) return;
    run_traffic(4);
    rd(REG_SCAN_DISP, scan);
    rd(REG_ACTIVE + 18'h04, locked_disp);
    snapshot_flips(flips_before);
    wr(REG_IRQ_STATUS, 32'h1 << IRQ_COMMIT_DONE);
    wr(REG_CTRL, 32'h2);
    wr(REG_PS_DISP, scanned_plus(scan, commit_delta));
    ramp_step_now(step);
    changes = ramp_changes(signed'(locked_disp[17:0]), signed'(scan[17:0]) + commit_delta, step);
    check(changes > 2, $sformatf("a change of %0d ps/nm makes no ramp of three steps", commit_delta
          ));
    wr(REG_PSET_CMD, 32'h1);
    poll(REG_PSET_STATUS, 32'h1 << PSET_RAMP, 32'h1 << PSET_RAMP, 40, "the ramp", met);
    wr(REG_PSET_CMD, 32'h1);
    apb.apb_write(REG_PS_DISP, scanned_plus(scan, 0), err);
    check(err, "staging write in mid-ramp not refused");
    rd(REG_PSET_STATUS, status);
    check(status[PSET_PENDING] && status[PSET_RAMP], $sformatf(
          "ramp lost after a COMMIT in mid-ramp, PSET_STATUS %08h", status));
    wait_commit("the ramp with a COMMIT in mid-ramp", done, changes);
    rd(REG_ACTIVE + 18'h04, data);
    check(data == scanned_plus(scan, commit_delta), $sformatf("active PS_DISP %08h", data));
    committed.push_back(data);
    steps.push_back(step);
    write_dispersion(locked_disp, committed, steps);
    wait_blocks(32);
    rd(REG_IRQ_STATUS, status);
    check(!status[IRQ_COMMIT_DONE], "second COMMIT_DONE after a COMMIT in mid-ramp");
    run_traffic(run_frames);
    check_flips(flips_before, changes);
    expect_clean_run();
  endtask

  // A soft reset in mid-ramp: the sequencer restarts, so the rest of the
  // change is taken at once, and the sequencer commit of the scan follows.
  task automatic test_commit_ramp_soft_reset();
    bit locked, done, met;
    logic [31:0] scan, data, status, locked_disp, reset_disp, relock_disp;
    logic [31:0] committed[$];
    int steps[$];
    int step, taken;
    longint from_cycle;
    start_link(locked);
    if (!locked) return;
    run_traffic(4);
    rd(REG_SCAN_DISP, scan);
    rd(REG_ACTIVE + 18'h04, locked_disp);
    wr(REG_IRQ_STATUS, 32'h1 << IRQ_COMMIT_DONE);
    wr(REG_CTRL, 32'h2);
    wr(REG_PS_DISP, scanned_plus(scan, commit_delta));
    ramp_step_now(step);
    check(ramp_changes(signed'(locked_disp[17:0]), signed'(scan[17:0]) + commit_delta, step) > 2,
          $sformatf("a change of %0d ps/nm makes no ramp of three steps", commit_delta));
    wr(REG_PSET_CMD, 32'h1);
    poll(REG_ACTIVE + 18'h04, 32'h3FFFF, (locked_disp + 32'(2 * step)) & 32'h3FFFF, 40,
         "second step of the ramp", met);
    from_cycle = sink.cycle;
    wr(REG_CTRL, 32'h3);
    rd(REG_ACTIVE + 18'h04, reset_disp);
    rd(REG_PSET_STATUS, status);
    check(status[PSET_PENDING] && status[PSET_RAMP], $sformatf(
          "PSET_STATUS %08h in a soft reset in mid-ramp", status));
    repeat (3 * FFT_T) @(posedge clk);
    wr(REG_CTRL, 32'h2);
    wait_commit("the ramp after a soft reset", done);
    rd(REG_ACTIVE + 18'h04, data);
    check(data == scanned_plus(scan, commit_delta), $sformatf("active PS_DISP %08h", data));
    relock(from_cycle, from_cycle, "a soft reset in mid-ramp", 1'b1, locked);
    if (!locked) return;
    rd(REG_ACTIVE + 18'h04, relock_disp);
    taken = ramp_changes(signed'(locked_disp[17:0]), signed'(reset_disp[17:0]), step);
    figure($sformatf(
           "soft reset after %0d ramp steps at %0d ps/nm, rest at once to %0d, scan %0d",
           taken,
           signed'(reset_disp[17:0]),
           signed'(data[17:0]),
           signed'(relock_disp[17:0])
           ));
    committed.push_back(reset_disp);
    steps.push_back(step);
    committed.push_back(data);
    steps.push_back(0);
    committed.push_back(relock_disp);
    steps.push_back(0);
    write_dispersion(locked_disp, committed, steps);
    run_traffic(run_frames);
    expect_clean_run();
  endtask

  // Soft reset during generation and during an in-flight commit, each
  // followed by a commit that must complete (DR-10); then acquisition.
  task automatic test_commit_soft_reset();
    bit locked, done, met;
    logic [31:0] status, data, tag;
    logic [31:0] committed[$];
    longint start;
    wr(REG_PS_MODE, (llr_shift << 8) | qpsk);
    wr(REG_PS_RING, (32'h50 << 8) | ring_ratio);
    wr(REG_PS_FRAME, (frame_k << 16) | pilot_n);
    sink.frame_symbols = frame_k * (pilot_n - 1);
    sink.expect_qpsk   = qpsk[0];
    wr(REG_IRQ_STATUS, 32'h7FFF);

    // soft reset while the generator runs
    wr(REG_PSET_CMD, 32'h1);
    poll(REG_PSET_STATUS, 32'h1 << PSET_GEN_BUSY, 32'h1 << PSET_GEN_BUSY, 8, "generation", met);
    wr(REG_CTRL, 32'h1);
    rd(REG_PSET_STATUS, status);
    check(status[PSET_PENDING], $sformatf("PENDING lost in the soft reset, %08h", status));
    repeat (2 * FFT_T) @(posedge clk);
    rd(REG_PSET_STATUS, status);
    check(!status[PSET_GEN_BUSY], $sformatf("generation not stopped by the soft reset, %08h", status
          ));
    wr(REG_CTRL, 32'h0);
    wait_commit("the commit after a soft reset in generation", done);
    rd(REG_ACTIVE + 18'h24, data);
    check(data == ((frame_k << 16) | pilot_n), $sformatf("active PS_FRAME %08h", data));

    // soft reset with a commit in flight
    wr(REG_CTRL, 32'h2);
    wr(REG_PS_DISP, 32'd1000);
    wr(REG_PSET_CMD, 32'h1);
    poll(REG_PSET_STATUS, 32'h1 << PSET_IN_FLIGHT, 32'h1 << PSET_IN_FLIGHT, 40, "commit in flight",
         met);
    rd(REG_PSET_STATUS, tag);
    wr(REG_CTRL, 32'h3);
    repeat (2 * FFT_T) @(posedge clk);
    rd(REG_PSET_STATUS, status);
    check(!status[PSET_IN_FLIGHT], $sformatf("IN_FLIGHT kept in the soft reset, %08h", status));
    check(status[PSET_TAG] == tag[PSET_TAG], "TAG changed by the soft reset");
    wr(REG_CTRL, 32'h2);
    wr(REG_IRQ_STATUS, 32'h1 << IRQ_COMMIT_DONE);
    wr(REG_PS_DISP, 32'd2000);
    wr(REG_PSET_CMD, 32'h1);
    wait_commit("the commit after a soft reset in flight", done);
    rd(REG_PSET_STATUS, status);
    check(status[PSET_TAG] != tag[PSET_TAG],
          "TAG did not flip for the commit after the soft reset");
    rd(REG_ACTIVE + 18'h04, data);
    check(data == 32'd2000, $sformatf("active PS_DISP %08h", data));

    // automatic acquisition with the dispersion from the scan
    wr(REG_CTRL, 32'h0);
    start = sink.cycle;
    wr(REG_SEQ_CTRL, SEQ_EN);
    wait_locked(start, "the sequencer start", locked);
    if (locked) wait_noise(locked);
    if (!locked) return;
    rd(REG_ACTIVE + 18'h04, data);
    write_dispersion(data, committed);
    run_traffic(run_frames);
    expect_clean_run();
  endtask

  // ---------------------------------------------------------------------------
  // Switch to QPSK
  // ---------------------------------------------------------------------------
  // With only COLLAPSE enabled, o_irq rises exactly when the ring tracker
  // enters collapse, so the point is seen at the ports of the top.
  bit     collapse_watch = 1'b0;
  longint collapse_covers = 0;

  c_top_collapse :
  cover property (@(posedge clk) disable iff (!rst_n) collapse_watch && $rose(
      irq
  ))
    collapse_covers++;

  // The link runs QPSK while the receiver is set to ring 8QAM, as after a
  // switch of the transmitter that software has not yet followed. The ring
  // tracker then sees one ring and is watched for collapse for switch_blocks.
  task automatic qpsk_link_in_8qam(output bit seen, output logic [31:0] cpe);
    logic [31:0] status;
    longint start;
    qpsk = 0;
    program_link_settings();
    sink.check_qpsk = 1'b0;
    wr(REG_IRQ_ENABLE, 32'h1 << IRQ_COLLAPSE);
    collapse_watch = 1'b1;
    wr(REG_SEQ_CTRL, SEQ_EN);
    start = sink.cycle;
    seen  = 1'b0;
    while (sink.cycle - start < longint'(switch_blocks) * FFT_T && !seen) begin
      rd(REG_IRQ_STATUS, status);
      seen = status[IRQ_COLLAPSE];
      repeat (FFT_T / 4) @(posedge clk);
    end
    rd(REG_CPE_STATUS, cpe);
    collapse_watch = 1'b0;
    wr(REG_IRQ_ENABLE, 32'h0);
    figure($sformatf(
           "ring collapse in ring 8QAM mode on the QPSK link: %0s after %0d cycles, CPE_STATUS %08h",
           seen ? "raised" : "not raised",
           sink.cycle - start,
           cpe
           ));
  endtask

  // The software switch to QPSK, then a restart of the sequencer. In QPSK mode
  // the threshold is zero and collapse is never set, so both are checked once
  // the commit has completed, and no COLLAPSE event may follow.
  task automatic switch_to_qpsk_and_decode();
    bit locked, done;
    logic [31:0] status, cpe, base_events, base_hdr, base_drops;
    longint start;

    // Slips and header losses of the ring 8QAM receiver on a QPSK link are
    // not errors, so the clean run is counted from the switch.
    read_monitors(base_events, base_hdr, base_drops);
    wr(REG_IRQ_STATUS, 32'(1) << IRQ_HDR_LOST);
    qpsk = 1;
    wr(REG_PS_MODE, (llr_shift << 8) | 1);
    wr(REG_PSET_CMD, 32'h1);
    wait_commit("the switch to QPSK", done);
    sink.expect_qpsk = 1'b1;
    rd(REG_CPE_STATUS, cpe);
    figure($sformatf("CPE_STATUS %08h once the switch to QPSK has completed", cpe));
    check(!cpe[1], "COLLAPSE still set in QPSK mode");
    check(cpe[27:16] == 0, $sformatf("ring threshold %0d in QPSK mode", cpe[27:16]));
    wr(REG_IRQ_STATUS, 32'(1) << IRQ_COLLAPSE);

    // acquisition restarts in the new mode
    wr(REG_SEQ_CTRL, 32'h0);
    wr(REG_SEQ_CTRL, SEQ_EN);
    start = sink.cycle;
    relock(0, start, "the switch to QPSK", 1'b0, locked);
    sink.check_qpsk = 1'b1;
    if (!locked) return;
    wait_noise(locked);
    skip_window(0, sink.cycle);
    if (!locked) return;
    run_traffic(run_frames);
    expect_clean_run(base_events, base_hdr, base_drops);
    rd(REG_IRQ_STATUS, status);
    check(!status[IRQ_COLLAPSE], "COLLAPSE raised in QPSK mode");
  endtask

  // At low SNR the single ring splits at its mean amplitude into classes
  // whose ratio stays above RING_MIN, so the collapse is reported, not
  // required, and the switch itself clears the threshold.
  task automatic test_qpsk_switch();
    bit seen;
    logic [31:0] cpe;
    qpsk_link_in_8qam(seen, cpe);
    switch_to_qpsk_and_decode();
  endtask

  // At an SNR where the class ratio of one ring falls below RING_MIN the
  // tracker must collapse, with the flag, a non-zero threshold, the interrupt
  // with its enable and o_irq, and the cover point at the top.
  task automatic test_qpsk_collapse();
    bit seen;
    logic [31:0] cpe;
    qpsk_link_in_8qam(seen, cpe);
    figure($sformatf("collapse cover point at the top hit %0d times", collapse_covers));
    check(seen, "COLLAPSE not raised on the QPSK link in ring 8QAM mode");
    check(collapse_covers > 0, "cover point c_top_collapse not hit");
    if (!seen) return;
    check(cpe[1], "CPE_STATUS.COLLAPSE low after the COLLAPSE event");
    check(cpe[27:16] != 0, "ring threshold zero in collapse");
    check_irq(IRQ_COLLAPSE, "COLLAPSE");
    switch_to_qpsk_and_decode();
  endtask

  // The receiver goes to QPSK and back under traffic while the link stays
  // ring 8QAM. The driver judges the mode of every beat against its flag, and
  // the stream from the first write to 16 blocks after the switch back is
  // left out of the comparison.
  task automatic test_qpsk_traffic();
    bit locked, done;
    logic [31:0] status, events, hdr, drops, base_events, base_hdr, base_drops;
    longint from_cycle, disc_before, qpsk_before;
    start_link(locked);
    if (!locked) return;
    run_traffic(4);
    read_monitors(base_events, base_hdr, base_drops);

    // to QPSK and back
    from_cycle = sink.cycle;
    disc_before = sink.disc_beats;
    qpsk_before = sink.qpsk_beats;
    sink.check_qpsk = 1'b0;
    wr(REG_IRQ_STATUS, 32'h1 << IRQ_COMMIT_DONE);
    wr(REG_PS_MODE, (llr_shift << 8) | 1);
    wr(REG_PSET_CMD, 32'h1);
    wait_commit("the switch to QPSK", done);
    figure($sformatf(
           "switch to QPSK done %0d cycles after the first write, %0d beats flagged QPSK so far",
           sink.cycle - from_cycle,
           sink.qpsk_beats - qpsk_before
           ));
    wr(REG_PS_MODE, (llr_shift << 8) | 0);
    wr(REG_PSET_CMD, 32'h1);
    wait_commit("the switch back to ring 8QAM", done);
    figure($sformatf(
           "switch back to ring 8QAM done %0d cycles after the first write", sink.cycle - from_cycle
           ));
    rd(REG_SEQ_STATUS, status);
    figure($sformatf(
           "state %0d after the switch back, %0d beats flagged QPSK, %0d disc beats since the first write",
           status[3:0],
           sink.qpsk_beats - qpsk_before,
           sink.disc_beats - disc_before
           ));
    check(sink.qpsk_beats > qpsk_before, "no beat flagged QPSK after the switch to QPSK");

    // settle in ring 8QAM
    relock(from_cycle, sink.cycle, "the switch back to ring 8QAM", 1'b0, locked);
    if (!locked) return;
    wait_blocks(16);
    skip_window(from_cycle, sink.cycle);
    sink.expect_qpsk = 1'b0;
    sink.check_qpsk  = 1'b1;
    read_monitors(events, hdr, drops);
    figure($sformatf(
           "slips %0d and header losses %0d from the first write to %0d cycles after it",
           events[15:0] - base_events[15:0],
           hdr[15:0] - base_hdr[15:0],
           sink.cycle - from_cycle
           ));
    wr(REG_IRQ_STATUS, 32'h1 << IRQ_HDR_LOST);
    run_traffic(run_frames);
    expect_clean_run(events, hdr, drops);
  endtask

  // ---------------------------------------------------------------------------
  // Interrupts at the top
  // ---------------------------------------------------------------------------
  task automatic test_interrupts();
    bit locked, met;
    logic [31:0] status, events, hdr, drops, timeouts;
    longint gap_start;

    // sources that need no lock
    program_link_settings();
    poll(REG_PSET_STATUS, 32'h1F, 32'h0, 40, "commit of the link settings", met);
    check_irq(IRQ_COMMIT_DONE, "COMMIT_DONE");
    adc.gap(3);
    repeat (40) @(posedge clk);
    check_irq(IRQ_ADC_GAP, "ADC_GAP");
    wr(REG_MON_CTRL, 32'h2);
    poll(REG_MON_SNAP, 32'h1, 32'h0, 400, "snapshot capture", met);
    check_irq(IRQ_SNAP_DONE, "SNAP_DONE");
    gap_start = sink.cycle;
    adc.gap(los_blocks * FFT_T);
    repeat (los_blocks * FFT_T) @(posedge clk);
    check_irq(IRQ_LOS_ENTER, "LOS_ENTER");
    repeat (4 * FFT_T) @(posedge clk);
    check_irq(IRQ_LOS_EXIT, "LOS_EXIT");

    // a one-block SCAN timeout forces a retry, then the reset value returns
    rd(REG_SEQ_TIMEOUT0, timeouts);
    wr(REG_SEQ_TIMEOUT0, {timeouts[31:8], 8'h01});
    wr(REG_SEQ_CTRL, SEQ_EN);
    met = 1'b0;
    for (int k = 0; k < 16 && !met; k++) begin
      repeat (FFT_T / 2) @(posedge clk);
      rd(REG_SEQ_STATUS, status);
      met = status[15:8] != 0;
    end
    check(met, "no retry within 8 blocks of a one-block SCAN timeout");
    wr(REG_SEQ_TIMEOUT0, timeouts);
    check_irq(IRQ_SEQ_RETRY, "SEQ_RETRY");
    wr(REG_SEQ_CTRL, 32'h0);
    wr(REG_IRQ_STATUS, 32'h7FFF);
    reset_cycle = sink.cycle;
    skip_window(0, sink.cycle);

    // sources of the locked receiver
    wr(REG_SEQ_CTRL, SEQ_EN);
    wait_locked(reset_cycle, "the sequencer start", locked);
    if (!locked) return;
    check_irq(IRQ_STAGE_MET, "STAGE_MET");
    check_irq(IRQ_SEQ_LOCKED, "SEQ_LOCKED");
    wait_noise(locked);
    run_traffic(2);
    sink.set_ready(sink.READY_LOW);
    repeat (400) @(posedge clk);
    sink.set_ready(sink.READY_HIGH);
    check_irq(IRQ_DROP, "DROP");
    run_traffic(run_frames);
    while (sink.cycle < run_until) @(posedge clk);
    check_irq(IRQ_SLIP, "SLIP");

    // a singularity threshold of 1 declares every tap set singular
    wr(REG_ADAPT_CTRL, 32'h0008_0A18);
    repeat (8 * FFT_T) @(posedge clk);
    check_irq(IRQ_SING, "SING");
    read_monitors(events, hdr, drops);
    check(events[31:16] > 0, "SING raised with no singularity counted");
  endtask

  // ---------------------------------------------------------------------------
  // Monitor estimates against the applied link
  // ---------------------------------------------------------------------------
  // Each bound is the accuracy of the Estimates section of Monitors plus the
  // limit of the stage behind the register. The NCO word may keep a residual
  // of up to FREQ_TOL (41,667 kHz) once FREQ has passed, and the tap analysis
  // is within 3.1 ps and 49 ps/nm of the link for ideal 31-tap inverses. The
  // SNR may fall short of the channel by an implementation penalty assumed to
  // be at most 1 dB, twice the model penalty against genie detection.
  // The expected frequency is the offset divided by (1 + clock ppm), because
  // the carrier turns per ADC sample and the ADC runs slower than the line.
  task automatic test_estimates();
    localparam logic [17:0] RegMonFreq = 18'h0052C;
    localparam logic [17:0] RegMonSnr = 18'h00530;
    localparam logic [17:0] RegMonDgd = 18'h00534;
    localparam logic [17:0] RegMonCd = 18'h00538;
    localparam logic [17:0] RegMonCdTotal = 18'h0053C;
    localparam longint FreqTolKhz = 41_667;
    localparam int SnrAboveQ8 = 5;
    localparam int SnrBelowQ8 = 256 + 5;
    localparam int DgdBoundCps = 340;
    localparam int CdBound = 52;
    localparam int ResidualRange = 600;
    bit locked;
    logic [31:0] freq, snr, dgd, residual, total, scan;
    longint freq_error, freq_bound;
    int snr_error, dgd_error, cd_error;
    int link_freq_khz = 0;
    int link_snr_q8 = 0;
    int link_dgd_cps = 0;
    int carrier_checks = 1;

    // applied link
    check($value$plusargs("LINK_FREQ_KHZ=%d", link_freq_khz), "no LINK_FREQ_KHZ");
    check($value$plusargs("LINK_SNR_Q8=%d", link_snr_q8), "no LINK_SNR_Q8");
    check($value$plusargs("LINK_DGD_CPS=%d", link_dgd_cps), "no LINK_DGD_CPS");

    // The monitors datasheet gives no accuracy of MON_FREQ and MON_SNR against the
    // link itself, only against the NCO word and the demapper input. CARRIER_CHECKS=0
    // reports both against the link and checks the tap estimates alone.
    void'($value$plusargs("CARRIER_CHECKS=%d", carrier_checks));

    start_link(locked);
    if (!locked) return;
    run_traffic(run_frames);

    // latch and read
    wr(REG_MON_CTRL, 32'h1);
    rd(RegMonFreq, freq);
    rd(RegMonSnr, snr);
    rd(RegMonDgd, dgd);
    rd(RegMonCd, residual);
    rd(RegMonCdTotal, total);
    rd(REG_SCAN_DISP, scan);

    freq_error = longint'(signed'(freq)) - longint'(link_freq_khz);
    freq_bound = FreqTolKhz + (longint'(link_freq_khz < 0 ? -link_freq_khz : link_freq_khz) * 12 +
                               999_999) / 1_000_000 + 1 + 1;
    snr_error = int'(signed'(snr)) - link_snr_q8;
    dgd_error = int'(dgd[15:0]) - link_dgd_cps;
    cd_error = int'(signed'(total)) - disp;

    figure($sformatf(
           "frequency %0d kHz, link %0d kHz, error %0d kHz, %s",
           signed'(freq),
           link_freq_khz,
           freq_error,
           carrier_checks != 0 ? $sformatf("bound %0d kHz", freq_bound) : "not checked"
           ));
    figure($sformatf(
           "SNR %0.3f dB, link %0.3f dB, error %0.3f dB, %s",
           real'(signed'(snr)) / 256.0,
           real'(link_snr_q8) / 256.0,
           real'(snr_error) / 256.0,
           carrier_checks != 0 ? $sformatf("bound +%0.3f -%0.3f dB", real'(SnrAboveQ8) / 256.0,
                                           real'(SnrBelowQ8) / 256.0) : "not checked"
           ));
    figure($sformatf(
           "DGD %0.2f ps (valid %0d), link %0.2f ps, error %0.2f ps, bound %0.2f ps",
           real'(dgd[15:0]) / 100.0,
           dgd[31],
           real'(link_dgd_cps) / 100.0,
           real'(dgd_error) / 100.0,
           real'(DgdBoundCps) / 100.0
           ));
    figure($sformatf(
           "dispersion total %0d ps/nm, residual %0d ps/nm, scanned %0d ps/nm, link %0d ps/nm, bound %0d ps/nm",
           signed'(total),
           signed'(residual),
           signed'(scan[17:0]),
           disp,
           CdBound
           ));

    if (carrier_checks != 0) begin
      check(freq_error <= freq_bound && freq_error >= -freq_bound, $sformatf(
            "MON_FREQ %0d kHz against %0d kHz", signed'(freq), link_freq_khz));
      check(snr_error <= SnrAboveQ8 && snr_error >= -SnrBelowQ8, $sformatf(
            "MON_SNR %0d/256 dB against %0d/256 dB", signed'(snr), link_snr_q8));
    end
    check(dgd[31], "MON_DGD.VALID low after LOCKED");
    check(dgd_error <= DgdBoundCps && dgd_error >= -DgdBoundCps, $sformatf(
          "MON_DGD %0d against %0d (0.01 ps)", dgd[15:0], link_dgd_cps));
    check(signed'(residual) <= ResidualRange && signed'(residual) >= -ResidualRange, $sformatf(
          "MON_CD %0d ps/nm outside the analysed range", signed'(residual)));
    check(cd_error <= CdBound && cd_error >= -CdBound, $sformatf(
          "MON_CD_TOTAL %0d ps/nm against %0d ps/nm", signed'(total), disp));
  endtask

  // ---------------------------------------------------------------------------
  // ADC gaps
  // ---------------------------------------------------------------------------
  int gap_list[$];

  task automatic parse_gaps(input string text);
    int  value = 0;
    bit  digits = 1'b0;
    byte letter;
    gap_list.delete();
    for (int k = 0; k <= text.len(); k++) begin
      letter = (k < text.len()) ? text.getc(k) : 8'h2C;
      if (letter >= 8'h30 && letter <= 8'h39) begin
        value  = value * 10 + int'(letter - 8'h30);
        digits = 1'b1;
      end else if (letter == 8'h2C && digits) begin
        gap_list.push_back(value);
        value  = 0;
        digits = 1'b0;
      end else begin
        check(1'b0, $sformatf("GAP_LENGTHS=%s not parsed", text));
        gap_list.delete();
        return;
      end
    end
  endtask

  // First block start at or after the cycle, on the grid of FFT_T cycles from
  // the first cycle after the datapath reset
  function automatic longint grid_after(input longint cycle);
    return reset_cycle + ((cycle - reset_cycle + FFT_T - 1) / FFT_T) * FFT_T;
  endfunction

  task automatic commit_reset_values(output bit met);
    wr(REG_LOS_CFG, 32'h0);
    wr(REG_PSET_CMD, 32'h1);
    poll(REG_PSET_STATUS, 32'h1F, 32'h0, 40, "commit of the reset staging values", met);
  endtask

  // Gaps of each length in turn on noise that starts after the commit, each
  // length at offsets -3 to +4 cycles from a block start, two blocks or more
  // apart. At P = 128 the offsets cover every phase of the block grid. Every
  // length must raise ADC_GAP, and once the last gap has passed the datapath
  // every stream must go on with one block start per FFT_T cycles.
  task automatic test_adc_gaps();
    localparam int Window = 32;
    bit met;
    logic [31:0] status;
    longint from;
    longint start_blocks[STREAMS];
    int drain = (32 * FFT_T > 1024) ? 32 * FFT_T : 1024;
    string line = "";
    parse_gaps(gap_lengths);
    check(gap_list.size() > 0, "no gap length given");
    if (gap_list.size() == 0) return;
    commit_reset_values(met);
    if (!met) return;
    adc.start_gaussian(real'(noise_rms));
    repeat (200) @(posedge clk);
    wr(REG_IRQ_STATUS, 32'h7FFF);

    // the gaps
    foreach (gap_list[k]) begin
      for (int offset = -3; offset <= 4; offset++) begin
        from = grid_after(sink.cycle + 2 * FFT_T) + offset;
        adc.window(from, gap_list[k], 1'b0);
        while (sink.cycle < from + gap_list[k]) @(posedge clk);
      end
      $display(
          "gaps of %0d cycles, the last from cycle %0d, %0d cycles after the first cycle out of reset",
          gap_list[k], from, from - reset_cycle);
      repeat (20) @(posedge clk);
      rd(REG_IRQ_STATUS, status);
      check(status[IRQ_ADC_GAP], $sformatf("ADC_GAP not raised by gaps of %0d cycles", gap_list[k]
            ));
      wr(REG_IRQ_STATUS, 32'h1 << IRQ_ADC_GAP);
    end

    // blocks of every stream after the drain
    repeat (drain) @(posedge clk);
    foreach (start_blocks[k]) start_blocks[k] = set_blocks[k];
    repeat (Window * FFT_T) @(posedge clk);
    foreach (start_blocks[k]) begin
      longint blocks = set_blocks[k] - start_blocks[k];
      line = {line, $sformatf(" %0d", blocks)};
      check(blocks >= Window - 1 && blocks <= Window + 1, $sformatf(
            "%s: %0d block starts in %0d blocks of input after the gaps", stream_names[k], blocks, Window
            ));
    end
    figure($sformatf("block starts per stream in %0d blocks after the gaps:%s", Window, line));
    rd(REG_IRQ_STATUS, status);
    check(!status[IRQ_ADC_GAP], "ADC_GAP raised with no gap");
  endtask

  // ---------------------------------------------------------------------------
  // Commits whose first block starts in an ADC gap
  // ---------------------------------------------------------------------------
  // Block count of the set change index of one stream
  function automatic longint flip_block(input int stream, input int index);
    case (stream)
      0: return set_in.flip_blocks[index];
      1: return set_fe.flip_blocks[index];
      2: return set_cdc.flip_blocks[index];
      3: return set_tr.flip_blocks[index];
      4: return set_mimo.flip_blocks[index];
      5: return set_foe.flip_blocks[index];
      6: return set_cpe.flip_blocks[index];
      7: return set_fs.flip_blocks[index];
      default: return set_dm.flip_blocks[index];
    endcase
  endfunction

  // After LOCKED the dispersion is committed again and again, alternately
  // 10 ps/nm above the scanned value and back, a change within CD_RAMP.STEP
  // and so one set change each. The first commit has no gap and gives the
  // cycles from an aligned COMMIT write to the block start of its new set.
  // Every later commit is written at the same phase of the block grid with a
  // gap placed over that block start, for each length of GAP_LENGTHS starting
  // at it, covering it and ending at it. o_irq carries COMMIT_DONE alone.
  task automatic test_commit_gaps();
    localparam int Delta = 10;
    bit locked, done;
    logic [31:0] scan, status, previous, data, locked_disp, target;
    logic [31:0] committed[$];
    int step, lengths[$], offsets[$];
    longint flips_before[STREAMS];
    longint lead = -1;
    longint write_cycle, swap, first_gap = -1, last_done = -1, drain_clean = -1;
    int changes_before, rises_before, first_flip[STREAMS];
    bit whole[$];

    lengths.push_back(0);
    offsets.push_back(0);
    parse_gaps(gap_lengths);
    foreach (gap_list[k]) begin
      int length = gap_list[k];
      lengths.push_back(length);
      offsets.push_back(0);
      if (length > 2) begin
        lengths.push_back(length);
        offsets.push_back(length / 2);
      end
      if (length > 1) begin
        lengths.push_back(length);
        offsets.push_back(length - 1);
      end
    end
    check(lengths.size() > 1, "no gap given");
    if (lengths.size() < 2) return;

    start_link(locked);
    if (!locked) return;
    run_traffic(4);
    rd(REG_SCAN_DISP, scan);
    check(scan[31], "SCAN_DISP not valid after LOCKED");
    rd(REG_ACTIVE + 18'h04, locked_disp);
    ramp_step_now(step);
    check(step == 0 || Delta <= step, $sformatf(
          "CD_RAMP.STEP %0d ramps a change of %0d", step, Delta));
    wr(REG_CTRL, 32'h2);
    wr(REG_IRQ_STATUS, 32'h1 << IRQ_COMMIT_DONE);
    wr(REG_IRQ_ENABLE, 32'h1 << IRQ_COMMIT_DONE);
    foreach (first_flip[k]) first_flip[k] = int'(set_flips[k]);

    foreach (lengths[j]) begin
      target = scanned_plus(scan, (j % 2 == 0) ? Delta : 0);
      wr(REG_PS_DISP, target);
      rd(REG_PSET_STATUS, previous);
      snapshot_flips(flips_before);
      changes_before = set_cycles.size();
      rises_before   = irq_rises.size();

      // COMMIT at the start of a block, the gap around the predicted swap
      while ((sink.cycle - reset_cycle) % FFT_T != 0) @(posedge clk);
      write_cycle = sink.cycle;
      whole.push_back(lengths[j] - offsets[j] >= FFT_T);
      if (lengths[j] > 0) begin
        swap = write_cycle + lead;
        adc.window(swap - offsets[j], lengths[j], 1'b0);
        if (first_gap < 0) first_gap = swap - offsets[j];
      end
      wr(REG_PSET_CMD, 32'h1);
      wait_commit($sformatf("commit %0d", j), done);
      if (!done) return;

      // one set change, on the predicted block start and inside the gap
      check(set_cycles.size() == changes_before + 1, $sformatf(
            "commit %0d: %0d set changes at the front-end input",
            j,
            set_cycles.size() - changes_before
            ));
      if (set_cycles.size() != changes_before + 1) return;
      if (lengths[j] == 0) begin
        lead = set_cycles[$] - write_cycle;
      end else begin
        check(set_cycles[$] == swap && set_in_gap[$], $sformatf(
              "commit %0d: new set from cycle %0d (ADC valid %0b), the gap of %0d cycles from %0d",
              j,
              set_cycles[$],
              !set_in_gap[$],
              lengths[j],
              swap - offsets[j]
              ));
      end

      // COMMIT_DONE once, the new set active at both ends. A gap moves the
      // first beat of the new set by at most its own cycles in the block, so
      // the commit must end less than a block after the commit without a gap,
      // or less than two when the gap covers the whole block.
      check(irq_rises.size() == rises_before + 1, $sformatf(
            "commit %0d: o_irq rose %0d times", j, irq_rises.size() - rises_before));
      if (irq_rises.size() > rises_before) begin
        last_done = irq_rises[$];
        if (lengths[j] == 0) drain_clean = last_done - set_cycles[$];
        check(last_done - set_cycles[$] < drain_clean + (whole[j] ? 2 : 1) * FFT_T, $sformatf(
              "commit %0d: COMMIT_DONE %0d cycles after the block start of the new set, %0d without a gap",
              j,
              last_done - set_cycles[$],
              drain_clean
              ));
        figure($sformatf(
               "commit %0d, gap of %0d cycles from %0d cycles before the block start: done %0d cycles after it (%0d without a gap)",
               j,
               lengths[j],
               offsets[j],
               last_done - set_cycles[$],
               drain_clean
               ));
      end
      rd(REG_PSET_STATUS, status);
      check(status[PSET_TAG] != previous[PSET_TAG] && status[PSET_TAIL_TAG] == status[PSET_TAG],
            $sformatf("commit %0d: PSET_STATUS %08h after done, %08h before", j, status, previous));
      rd(REG_ACTIVE + 18'h04, data);
      check(data == target, $sformatf("commit %0d: active PS_DISP %08h for %08h", j, data, target));
      check_flips(flips_before, 1);
      committed.push_back(target);
    end

    // Every stream changes set on the same block as the front-end input. A
    // block that is all gap carries no data, so the streams take the new set
    // from its first valid beat in the next block, and the two intervals
    // around such a commit are not compared.
    for (int j = 1; j < lengths.size(); j++) begin
      longint input_blocks;
      if (whole[j] || whole[j-1]) continue;
      input_blocks = flip_block(0, first_flip[0] + j);
      input_blocks -= flip_block(0, first_flip[0] + j - 1);
      for (int k = 1; k < STREAMS; k++) begin
        longint blocks;
        if (set_flips[k] < first_flip[k] + j + 1) continue;
        blocks = flip_block(k, first_flip[k] + j) - flip_block(k, first_flip[k] + j - 1);
        check(blocks == input_blocks, $sformatf(
              "%s: %0d blocks between the set changes of commits %0d and %0d, %0d at the front-end input",
              stream_names[k],
              blocks,
              j - 1,
              j,
              input_blocks
              ));
      end
    end

    write_dispersion(locked_disp, committed);
    skip_window(first_gap, last_done);
    run_traffic(run_frames);
    expect_clean_run();
  endtask

  // ---------------------------------------------------------------------------
  // Loss of signal on the block grid
  // ---------------------------------------------------------------------------
  // Block starts at the front-end input that fall off the grid of FFT_T
  // cycles from the first cycle after the datapath reset (interface
  // datasheet, section 4.6) are counted. At the falling edge the index of the
  // cycle is sink.cycle - 1.
  bit     grid_watch = 1'b0;
  longint grid_errors = 0;

  always @(negedge clk) begin
    if (grid_watch && dut.dp_rst_n === 1'b1 && dut.in_blk_start === 1'b1) begin
      if ((sink.cycle - 1 - reset_cycle) % FFT_T != 0) begin
        if (grid_errors < 4)
          $display(
              "block start at cycle %0d, %0d after the first cycle out of reset",
              sink.cycle - 1,
              sink.cycle - 1 - reset_cycle
          );
        grid_errors++;
      end
    end
  end

  // One block of LOS_CFG.BLOCKS = 1 declares LOS. A window of FFT_T cycles,
  // either with i_adc_valid low (gap blocks, POWER_THRESH 0) or with zero
  // samples and i_adc_valid high (low blocks, POWER_THRESH 1), is placed at
  // offsets -2 to +2 from a block start. Only the window on the grid covers
  // a whole block, so only it may declare LOS, and the next block of noise
  // clears it again (control datasheet, section 5.6).
  task automatic test_los_grid();
    logic [31:0] status;
    longint from;
    string kinds[2] = '{"gap", "zero-power"};
    grid_watch = 1'b1;
    wr(REG_IRQ_ENABLE, 32'h0);
    for (int kind = 0; kind < 2; kind++) begin
      wr(REG_LOS_CFG, (32'd1 << 16) | 32'(kind));
      for (int offset = -2; offset <= 2; offset++) begin
        bit expected = (offset == 0);
        repeat (2 * FFT_T) @(posedge clk);
        rd(REG_SEQ_STATUS, status);
        check(!status[4], $sformatf(
              "LOS set ahead of the %s window at offset %0d", kinds[kind], offset));
        wr(REG_IRQ_STATUS, 32'h7FFF);
        from = grid_after(sink.cycle + FFT_T) + offset;
        adc.window(from, FFT_T, kind == 1);
        while (sink.cycle < from + 4 * FFT_T + 32) @(posedge clk);
        rd(REG_IRQ_STATUS, status);
        figure($sformatf(
               "%s window from block start %0d %s %0d: LOS_ENTER %0d, LOS_EXIT %0d, ADC_GAP %0d, expected LOS %0d",
               kinds[kind],
               (from - offset - reset_cycle) / FFT_T,
               offset < 0 ? "-" : "+",
               offset < 0 ? -offset : offset,
               status[IRQ_LOS_ENTER],
               status[IRQ_LOS_EXIT],
               status[IRQ_ADC_GAP],
               expected
               ));
        check(status[IRQ_LOS_ENTER] == expected, $sformatf(
              "%s window at offset %0d from a block start: LOS %0s",
              kinds[kind],
              offset,
              expected ? "not declared" : "declared"
              ));
        if (expected)
          check(status[IRQ_LOS_EXIT], $sformatf(
                "LOS of the %s window not cleared by the next block", kinds[kind]));
        check(status[IRQ_ADC_GAP] == (kind == 0), $sformatf(
              "ADC_GAP %0d after the %s window", status[IRQ_ADC_GAP], kinds[kind]));
        rd(REG_SEQ_STATUS, status);
        check(!status[4], $sformatf(
              "LOS still set after the %s window at offset %0d", kinds[kind], offset));
      end
    end
    grid_watch = 1'b0;
    check(grid_errors == 0, $sformatf(
          "%0d block starts off the grid at the front-end input", grid_errors));
  endtask

  // ---------------------------------------------------------------------------
  // Frequency measurement requests
  // ---------------------------------------------------------------------------
  // FREQ_EST reaches timing recovery as the OR of the register and the
  // sequencer pulse, and FREQ_DONE has no register, so both are counted at
  // the unit. locked_cycle is the cycle in which LOCKED last rose, -1 while
  // it is low.
  longint freq_pulses = 0;
  longint freq_dones = 0;
  longint last_pulse_cycle = -1;
  longint prev_pulse_cycle = -1;
  longint done_cycle = -1;
  longint locked_cycle = -1;

  always @(posedge clk) begin
    if (dut.dp_rst_n === 1'b1) begin
      if (dut.tr_ctrl.freq_est === 1'b1) begin
        freq_pulses++;
        prev_pulse_cycle = last_pulse_cycle;
        last_pulse_cycle = sink.cycle;
      end
      if (dut.tr_status.freq_done === 1'b1) begin
        freq_dones++;
        done_cycle = sink.cycle;
      end
      if (dut.tr_status.locked !== 1'b1) locked_cycle = -1;
      else if (locked_cycle < 0) locked_cycle = sink.cycle;
    end
  end

  // Blocks of the timing stage of the acquisition budget (control datasheet,
  // section 5.7)
  localparam int TIMING_ALLOWANCE = 20;

  // After the last FREQ_EST pulse at the unit, timing recovery must be LOCKED
  // within the timing allowance and stay LOCKED for 8 more blocks, a FREQ_DONE
  // must have followed the first pulse of the test, and no other pulse may come.
  task automatic expect_timing_lock(input longint dones_before, input string what);
    logic [31:0] data;
    longint pulse = last_pulse_cycle;
    longint limit = pulse + longint'(TIMING_ALLOWANCE) * FFT_T;
    while (sink.cycle < limit + 8 * FFT_T) @(posedge clk);
    figure($sformatf(
           "%s: FREQ_DONE %0d times, the last %0d cycles after the last FREQ_EST, LOCKED %0s",
           what,
           freq_dones - dones_before,
           done_cycle - pulse,
           locked_cycle < 0 ? "low at the end" : $sformatf(
               "from %0d cycles after the last FREQ_EST", locked_cycle - pulse
           )
           ));
    check(!adc.at_end, $sformatf("%s: the stimulus ended", what));
    check(last_pulse_cycle == pulse, $sformatf("%s: FREQ_EST pulse after the last one", what));
    check(freq_dones > dones_before, $sformatf("%s: no FREQ_DONE", what));
    check(locked_cycle >= 0 && locked_cycle <= limit, $sformatf(
          "%s: timing recovery not LOCKED within %0d blocks of the last FREQ_EST",
          what,
          TIMING_ALLOWANCE
          ));
    rd(REG_TR_STATUS, data);
    check(data[0], $sformatf("%s: TR_STATUS.LOCKED low", what));

    // how late, for the report
    if (locked_cycle < 0 || locked_cycle > limit) begin
      while (locked_cycle < 0 && sink.cycle < limit + 4 * TIMING_ALLOWANCE * FFT_T) @(posedge clk);
      figure($sformatf(
             "%s: LOCKED %0s",
             what,
             locked_cycle < 0 ? $sformatf(
                 "still low %0d blocks after the last FREQ_EST", 5 * TIMING_ALLOWANCE
             ) : $sformatf(
                 "from %0d cycles after the last FREQ_EST", locked_cycle - pulse
             )
             ));
    end
  endtask

  // SEQ_TIMEOUT0.TIMING = 1 with SKIP_SCAN restarts TIMING at every block on
  // noise, with a FREQ_EST pulse at each entry. The sequencer must stay in
  // TIMING and count the restarts. With RELOCK a new TIMING entry on the
  // link must then meet its criterion within the timing allowance.
  bit relock_link = 1'b0;

  task automatic test_freq_est_restart();
    bit met;
    logic [31:0] status, timeouts;
    longint start, pulses_before, dones_before;
    int outside = 0;
    commit_reset_values(met);
    if (!met) return;
    rd(REG_SEQ_TIMEOUT0, timeouts);
    wr(REG_SEQ_TIMEOUT0, (timeouts & ~32'hFF00) | (32'd1 << 8));
    wr(REG_IRQ_STATUS, 32'h7FFF);
    pulses_before = freq_pulses;
    start = sink.cycle;
    wr(REG_SEQ_CTRL, SEQ_EN | SEQ_SKIP_SCAN);
    while (sink.cycle - start < longint'(restart_blocks) * FFT_T) begin
      rd(REG_SEQ_STATUS, status);
      if (status[3:0] != STATE_TIMING) outside++;
      repeat (FFT_T) @(posedge clk);
    end
    rd(REG_SEQ_STATUS, status);
    figure($sformatf(
           "%0d blocks of TIMING restarts on noise: %0d FREQ_EST pulses, RETRIES %0d, %0d reads outside TIMING",
           restart_blocks,
           freq_pulses - pulses_before,
           status[15:8],
           outside
           ));
    check(outside == 0, $sformatf("%0d reads of SEQ_STATUS outside TIMING", outside));
    check(
        freq_pulses - pulses_before >= restart_blocks - 2, $sformatf(
        "%0d FREQ_EST pulses in %0d blocks of restarts", freq_pulses - pulses_before, restart_blocks
        ));
    check(status[15:8] == 8'hFF || status[15:8] >= restart_blocks - 2, $sformatf(
          "RETRIES %0d after %0d blocks of restarts", status[15:8], restart_blocks));
    rd(REG_IRQ_STATUS, status);
    check(status[IRQ_SEQ_RETRY], "SEQ_RETRY not raised");
    if (!relock_link) return;

    // a new entry on the link
    wr(REG_SEQ_CTRL, 32'h0);
    wr(REG_SEQ_TIMEOUT0, timeouts);
    adc.open_files(case_dir);
    wait_blocks(16);
    dones_before  = freq_dones;
    pulses_before = freq_pulses;
    wr(REG_SEQ_CTRL, SEQ_EN | SEQ_HOLD | SEQ_SKIP_SCAN);
    repeat (8) @(posedge clk);
    check(freq_pulses == pulses_before + 1, $sformatf(
          "%0d FREQ_EST pulses at the TIMING entry", freq_pulses - pulses_before));
    expect_timing_lock(dones_before, "TIMING entry on the link after the restarts");
    rd(REG_SEQ_STATUS, status);
    check(status[3:0] == STATE_TIMING && status[5], $sformatf(
          "TIMING criterion not met after the restarts, SEQ_STATUS %08h", status));
  endtask

  // FREQ_EST written every 15 cycles from a new TIMING entry under HOLD,
  // FREQ_WRITES times and once more. The last request must end in a locked
  // loop and the TIMING criterion within the timing allowance.
  task automatic test_freq_est_writes();
    bit met;
    logic [31:0] tr, status;
    longint next, pulses_before, dones_before;
    bring_up();
    wait_blocks(16);
    wr(REG_SEQ_CTRL, SEQ_EN | SEQ_HOLD | SEQ_SKIP_SCAN);
    wait_stage(STATE_TIMING, 2 * TIMING_ALLOWANCE, met);
    if (!met) return;
    figure($sformatf(
           "first TIMING entry: LOCKED %0d cycles after FREQ_EST", locked_cycle - last_pulse_cycle
           ));

    // a new entry, then the writes
    force_stage(STATE_TIMING);
    rd(REG_TR_CTRL, tr);
    dones_before = freq_dones;
    pulses_before = freq_pulses;
    next = sink.cycle;
    for (int k = 0; k <= freq_writes; k++) begin
      while (sink.cycle < next) @(posedge clk);
      wr(REG_TR_CTRL, tr | 32'h4);
      next += 15;
    end
    repeat (4) @(posedge clk);
    check(freq_pulses - pulses_before == freq_writes + 1, $sformatf(
          "%0d FREQ_EST pulses at the unit for %0d writes",
          freq_pulses - pulses_before,
          freq_writes + 1
          ));
    check(last_pulse_cycle - prev_pulse_cycle == 15, $sformatf(
          "last two FREQ_EST pulses %0d cycles apart", last_pulse_cycle - prev_pulse_cycle));
    expect_timing_lock(dones_before, $sformatf(
                       "FREQ_EST written %0d times 15 cycles apart", freq_writes + 1));
    rd(REG_SEQ_STATUS, status);
    check(status[3:0] == STATE_TIMING && status[5], $sformatf(
          "TIMING criterion not met after the writes, SEQ_STATUS %08h", status));
  endtask

  // The sequencer off and the loop closed by TR_CTRL with FREQ_BLOCKS 1. Once
  // it is locked, two FREQ_EST writes 50, 51 or 52 cycles apart, so that the
  // second comes during the phase jump of the first measurement.
  task automatic test_freq_est_pair();
    localparam logic [31:0] TrPair = 32'h4001_0C62;
    bit met;
    longint first, dones_before;
    int spacing[3] = '{50, 51, 52};
    bring_up();
    wait_blocks(16);
    wr(REG_TR_CTRL, TrPair | 32'h4);
    poll(REG_TR_STATUS, 32'h1, 32'h1, 2 * TIMING_ALLOWANCE, "timing lock after the first FREQ_EST",
         met);
    if (!met) return;
    foreach (spacing[k]) begin
      wait_blocks(8);
      dones_before = freq_dones;
      first = sink.cycle;
      wr(REG_TR_CTRL, TrPair | 32'h4);
      while (sink.cycle < first + spacing[k]) @(posedge clk);
      wr(REG_TR_CTRL, TrPair | 32'h4);
      repeat (4) @(posedge clk);
      check(last_pulse_cycle - prev_pulse_cycle == spacing[k], $sformatf(
            "FREQ_EST pulses %0d cycles apart, written %0d apart",
            last_pulse_cycle - prev_pulse_cycle,
            spacing[k]
            ));
      expect_timing_lock(dones_before, $sformatf("two FREQ_EST %0d cycles apart", spacing[k]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    static string test_name = "registers";
    string log_name;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("CASE=%s", case_dir));
    void'($value$plusargs("DISP=%d", disp));
    void'($value$plusargs("PILOT_N=%d", pilot_n));
    void'($value$plusargs("FRAME_K=%d", frame_k));
    void'($value$plusargs("QPSK=%d", qpsk));
    void'($value$plusargs("RATIO=%d", ring_ratio));
    void'($value$plusargs("LLR_SHIFT=%d", llr_shift));
    void'($value$plusargs("FRAMES=%d", run_frames));
    void'($value$plusargs("ACQ_LIMIT=%d", acq_limit));
    void'($value$plusargs("LOS_BLOCKS=%d", los_blocks));
    void'($value$plusargs("COMMIT_DELTA=%d", commit_delta));
    void'($value$plusargs("FADE_FROM=%d", fade_from));
    void'($value$plusargs("FADE_TO=%d", fade_to));
    void'($value$plusargs("SWITCH_BLOCKS=%d", switch_blocks));
    void'($value$plusargs("RUN_UNTIL=%d", run_until));
    void'($value$plusargs("COMMIT_AT=%d", commit_at));
    void'($value$plusargs("ROTATION_FROM=%d", rotation_from));
    void'($value$plusargs("ROTATION_TO=%d", rotation_to));
    skip_scan = $test$plusargs("SKIP_SCAN");
    void'($value$plusargs("GAP_LENGTHS=%s", gap_lengths));
    void'($value$plusargs("GAP_FILE=%s", gap_file));
    void'($value$plusargs("NOISE_RMS=%d", noise_rms));
    void'($value$plusargs("RESTART_BLOCKS=%d", restart_blocks));
    void'($value$plusargs("FREQ_WRITES=%d", freq_writes));
    dump  = $test$plusargs("DUMP");
    probe = $test$plusargs("PROBE");
    void'($value$plusargs("CMA_BLOCKS=%d", cma_blocks));
    void'($value$plusargs("LIMIT_SCALE=%d", limit_scale));
    relock_link = $test$plusargs("RELOCK");
    seq_trace   = $test$plusargs("SEQ_TRACE");
    if (cma_blocks == 0) cma_blocks = qpsk ? 64 : 100;
    $display("test %s, case %s, P = %0d", test_name, case_dir, P);

    log_name = {case_dir, "/rx_beats.txt"};
    sink.open_log(log_name);
    sink.set_ready(sink.READY_HIGH);
    // The ADC stream starts inside the reset so that no gap beat follows the release.
    if (test_name == "registers") adc.start_noise(40);
    else if (noise_rms > 0 && test_name != "adc_gaps") adc.start_gaussian(real'(noise_rms));
    else if (noise_rms > 0) adc.stop();
    else adc.open_files(case_dir);
    if (gap_file != "") begin
      adc.load_gaps(gap_file);
      sink.count_across_disc = 1'b1;
    end
    // Both simulators start every register at random (and Verilator every $past
    // value too), and the RAM wrappers have no reset of their own, so the
    // assertions are held off until the reset has reached all units.
    $assertoff;
    repeat (4) @(posedge clk);
    $asserton;
    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    reset_cycle = sink.cycle;

    case (test_name)
      "registers":         test_registers();
      "reset_access":      test_reset_access();
      "bringup":           test_bringup();
      "decode":            test_decode();
      "acquire":           test_acquire();
      "slip_at_pilot":     test_slip_at_pilot();
      "slip_run":          test_slip_run();
      "backpressure":      test_backpressure();
      "fifo_full":         test_fifo_full();
      "los_tready_low":    test_los_tready_low();
      "soft_reset_tready": test_soft_reset_tready_low();
      "reset_mid_traffic": test_reset_mid_traffic();
      "soft_reset_mid":    test_soft_reset_mid_traffic();
      "singularity":       test_singularity();
      "singularity_acq":   test_singularity_acquisition();
      "singularity_track": test_singularity_tracking();
      "singularity_burst": test_singularity_burst();
      "short_long":        test_short_long();
      "short_long_wrap":   test_short_long_wrap();
      "commit_traffic":    test_commit_traffic();
      "commit_b2b":        test_commit_b2b();
      "commit_soft_reset": test_commit_soft_reset();
      "commit_gaps":       test_commit_gaps();
      "ramp_recommit":     test_commit_ramp_recommit();
      "ramp_soft_reset":   test_commit_ramp_soft_reset();
      "qpsk_switch":       test_qpsk_switch();
      "qpsk_collapse":     test_qpsk_collapse();
      "qpsk_traffic":      test_qpsk_traffic();
      "interrupts":        test_interrupts();
      "estimates":         test_estimates();
      "adc_gaps":          test_adc_gaps();
      "los_grid":          test_los_grid();
      "freq_est_restart":  test_freq_est_restart();
      "freq_est_writes":   test_freq_est_writes();
      "freq_est_pair":     test_freq_est_pair();
      default:             $fatal(1, "unknown test %s", test_name);
    endcase

    repeat (20) @(posedge clk);
    sink.close_log();
    check(set_errors == 0, $sformatf("%0d beats of another set inside a block", set_errors));
    failures += int'(sink.errors) + int'(apb.errors);
    $display("sink: %0d beats, %0d symbols, %0d superframes checked, %0d disc beats, %0d flushed",
             sink.beats, sink.symbols, sink.frames_checked, sink.disc_beats, sink.flushed_beats);
    $display("blocks seen: front end %0d, dispersion %0d, timing %0d, demapper %0d", set_fe.blocks,
             set_cdc.blocks, set_tr.blocks, set_dm.blocks);
    if (adc.gap_beats > 0)
      $display("ADC: %0d beats sent, %0d cycles with valid low", adc.beats_sent, adc.gap_beats);
    if (failures == 0 && checks > 0) $display("TEST PASSED: %0d checks", checks);
    else $error("TEST FAILED: %0d failures in %0d checks", failures, checks);
    $finish;
  end

endmodule
