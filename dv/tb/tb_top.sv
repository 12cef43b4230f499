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
  localparam logic [17:0] REG_IRQ_STATUS = 18'h00020;
  localparam logic [17:0] REG_IRQ_ENABLE = 18'h00024;
  localparam logic [17:0] REG_SEQ_CTRL = 18'h00030;
  localparam logic [17:0] REG_SEQ_STATUS = 18'h00034;
  localparam logic [17:0] REG_SEQ_ACQ = 18'h00040;
  localparam logic [17:0] REG_LOS_CFG = 18'h00050;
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
  localparam logic [17:0] WIN_SCAN = 18'h00800;
  localparam logic [17:0] WIN_SNAP = 18'h10000;

  localparam int IRQ_SEQ_LOCKED = 1;
  localparam int IRQ_LOS_ENTER = 3;
  localparam int IRQ_LOS_EXIT = 4;
  localparam int IRQ_SLIP = 6;
  localparam int IRQ_HDR_LOST = 7;
  localparam int IRQ_DROP = 10;
  localparam int IRQ_ADC_GAP = 13;
  localparam int IRQ_STAGE_MET = 14;

  localparam int STATE_TIMING = 2;
  localparam int STATE_CMA = 3;
  localparam int STATE_FREQ = 4;
  localparam int STATE_PHASE = 5;
  localparam int STATE_FRAME = 6;
  localparam int STATE_DD = 7;
  localparam int STATE_LOCKED = 8;

  localparam logic [31:0] SEQ_EN = 32'h1;
  localparam logic [31:0] SEQ_HOLD = 32'h2;
  localparam logic [31:0] SEQ_SKIP_SCAN = 32'h4;
  localparam logic [31:0] SEQ_FORCE = 32'h8;

  // ADAPT_CTRL with CENTER_EN, SING_EN, SING_SHIFT 4 and ACC_BEATS 8; STEP_SHIFT goes in 11:8
  localparam logic [31:0] ADAPT_BASE = 32'h00080418;
  localparam int TRACK_STEP_SHIFT = 10;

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
  int    step_shift = 0;
  longint noise_cycle = -1;
  int    limit_scale = 1;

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

  // ---------------------------------------------------------------------------
  // Link programming and acquisition
  // ---------------------------------------------------------------------------
  task automatic program_link(input int staged_disp);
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
    program_link(disp);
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
    wr(REG_ADAPT_CTRL, ADAPT_BASE | (32'(step_shift) << 8));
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
      if (state == STATE_FRAME) wr(REG_ADAPT_CTRL, ADAPT_BASE | (32'(TRACK_STEP_SHIFT) << 8));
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
    fd = $fopen({case_dir, "/noise_cycle.txt"}, "w");
    $fwrite(fd, "%0d\n", met ? noise_cycle : -1);
    $fclose(fd);
  endtask

  // The sequencer runs the whole acquisition; the budget is 2^18 symbols per polarization.
  task automatic acquire_sequencer(input longint start, output bit locked);
    logic [31:0] status;
    locked = 1'b0;
    wr(REG_OUT_CTRL, 32'h80 | 32'h1);
    wr(REG_SEQ_CTRL, 32'h1);
    while (sink.cycle - start <= acq_limit + 64) begin
      rd(REG_SEQ_STATUS, status);
      if (status[3:0] == STATE_LOCKED) begin
        locked = 1'b1;
        break;
      end
      repeat (8) @(posedge clk);
    end
    lock_cycle = sink.cycle;
    $display("acquisition: %0s after %0d cycles (%0d symbols per polarization, budget %0d)",
             locked ? "LOCKED" : "not locked", lock_cycle - start, (lock_cycle - start) * P,
             acq_limit * P);
    check(locked, $sformatf(
          "sequencer not LOCKED within %0d cycles, state %0d", acq_limit, status[3:0]));
    if (locked) wait_noise(locked);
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

  task automatic expect_clean_run();
    logic [31:0] events, hdr, drops, irq_status;
    read_monitors(events, hdr, drops);
    check(events[15:0] == 0, $sformatf("%0d slips repaired in a slip-free run", events[15:0]));
    check(hdr[15:0] == 0, $sformatf("%0d header losses", hdr[15:0]));
    check(drops == 0, $sformatf("%0d beats dropped with TREADY high", drops));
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
  // Decode and acquisition tests
  // ---------------------------------------------------------------------------
  task automatic test_decode_manual();
    bit locked;
    bring_up();
    acquire_forced(locked);
    if (!locked) return;
    run_traffic(run_frames);
    expect_clean_run();
  endtask

  // Transmit phase steps of pi/2 land on pilots; each must be repaired and counted.
  task automatic test_slip_at_pilot();
    bit locked;
    logic [31:0] events, hdr, drops, status;
    bring_up();
    acquire_forced(locked);
    if (!locked) return;
    run_traffic(run_frames);
    read_monitors(events, hdr, drops);
    check(events[15:0] >= 1, "no slip counted for a pi/2 step at a pilot");
    check(hdr[15:0] == 0, $sformatf("%0d header losses", hdr[15:0]));
    rd(REG_IRQ_STATUS, status);
    check(status[IRQ_SLIP], "SLIP status not raised");
  endtask

  task automatic test_acquire_sequencer();
    bit locked;
    longint start;
    // The staged dispersion is zero, so the scan must find the link's own.
    program_link(0);
    start = sink.cycle;
    acquire_sequencer(start, locked);
    if (!locked) return;
    run_traffic(run_frames);
    expect_clean_run();
  endtask

  // Random TREADY at the given percentage; every drop must show as a disc beat.
  task automatic test_backpressure();
    bit locked;
    logic [31:0] events, hdr, drops;
    longint disc_before;
    bring_up();
    acquire_forced(locked);
    if (!locked) return;
    sink.set_ready(sink.READY_RANDOM, 92);
    disc_before = sink.disc_beats;
    run_traffic(run_frames);
    sink.set_ready(sink.READY_HIGH);
    read_monitors(events, hdr, drops);
    check(sink.stall_cycles > 0, "TREADY never stalled a beat");
    check(sink.disc_beats - disc_before >= ((drops > 0) ? 1 : 0), "drops without a disc beat");
    $display("backpressure: %0d stall cycles, %0d drops, %0d disc beats", sink.stall_cycles, drops,
             sink.disc_beats - disc_before);
  endtask

  // TREADY low long enough to fill the FIFO: drops, DROP status, disc on the next beat.
  task automatic test_fifo_full();
    bit locked;
    logic [31:0] events, hdr, drops, status;
    longint disc_before, beats_before;
    bring_up();
    acquire_forced(locked);
    if (!locked) return;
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
    longint start;
    logic [31:0] status;
    longint disc_before;
    // The staged dispersion is zero, so the scan must find the link's own.
    program_link(0);
    start = sink.cycle;
    acquire_sequencer(start, locked);
    if (!locked) return;
    run_traffic(2);
    sink.set_ready(sink.READY_LOW);
    repeat (20) @(posedge clk);
    adc.gap(12 * FFT_T);
    repeat (12 * FFT_T) @(posedge clk);
    rd(REG_SEQ_STATUS, status);
    check(status[4] || status[3:0] == 9, $sformatf(
          "no LOS after 12 blocks of ADC gap, status %08h", status));
    rd(REG_IRQ_STATUS, status);
    check(status[IRQ_LOS_ENTER], "LOS_ENTER not raised");
    check(tvalid, "TVALID dropped during LOS with TREADY low");
    disc_before = sink.disc_beats;
    sink.set_ready(sink.READY_HIGH);
    start = sink.cycle;
    acquire_wait_relock(start);
    rd(REG_IRQ_STATUS, status);
    check(status[IRQ_LOS_EXIT], "LOS_EXIT not raised");
    run_traffic(4);
    check(sink.disc_beats > disc_before, "no disc beat after LOS");
  endtask

  task automatic acquire_wait_relock(input longint start);
    logic [31:0] status;
    bit locked = 1'b0;
    while (sink.cycle - start <= acq_limit + 64) begin
      rd(REG_SEQ_STATUS, status);
      if (status[3:0] == STATE_LOCKED) begin
        locked = 1'b1;
        break;
      end
      repeat (8) @(posedge clk);
    end
    $display("re-acquisition: %0d cycles", sink.cycle - start);
    check(locked, "no re-lock within the acquisition budget after LOS");
  endtask

  // Soft reset with TREADY held low: beat held, registers kept, first-cycle access after release.
  task automatic test_soft_reset_tready_low();
    bit locked;
    logic [31:0] data;
    logic err;
    longint disc_before;
    bring_up();
    acquire_forced(locked);
    if (!locked) return;
    run_traffic(2);
    sink.set_ready(sink.READY_LOW);
    repeat (30) @(posedge clk);
    wr(REG_CTRL, 32'h3);
    repeat (100) @(posedge clk);
    check(tvalid, "TVALID dropped during soft reset with TREADY low");
    apb.apb_read(WIN_SCAN, data, err);
    check(err, "scan read accepted during soft reset");
    apb.apb_read(WIN_SNAP, data, err);
    check(err, "snapshot read accepted during soft reset");
    rd(REG_PS_FRAME, data);
    check(data == ((frame_k << 16) | pilot_n), $sformatf("staging lost in soft reset: %08h", data));
    wr(REG_CTRL, 32'h2);
    apb.apb_read(WIN_SCAN, data, err, 1'b1);
    check(!err, "scan read in the first cycle after the soft reset failed");
    disc_before = sink.disc_beats;
    sink.set_ready(sink.READY_HIGH);
    relock_forced();
    check(sink.disc_beats > disc_before, "no disc beat after the soft reset");
  endtask

  // After a soft reset the sequencer restarts at TIMING, still held, and
  // the stages are forced again from the acquisition step size.
  task automatic relock_forced();
    bit locked;
    acquire_forced(locked);
    if (locked) run_traffic(4);
  endtask

  // i_rst_n alone in mid-traffic, then an APB access in the first cycle after release.
  task automatic test_reset_mid_traffic();
    bit locked;
    logic [31:0] data;
    logic err;
    bring_up();
    acquire_forced(locked);
    if (!locked) return;
    run_traffic(2);
    repeat ($urandom_range(50)) @(posedge clk);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (20) @(posedge clk);
    rst_n <= 1'b1;
    apb.apb_read(REG_ID, data, err, 1'b1);
    check(!err && data == 32'h4753_5644, $sformatf(
          "first-cycle read after reset: err %b data %08h", err, data));
    check(apb.last_waits == 1, "first-cycle read wait states");
    rd(REG_PS_FRAME, data);
    check(data == 32'h0020_0040, $sformatf("staging not reset: %08h", data));
    rd(REG_IRQ_ENABLE, data);
    check(data == 0, "IRQ_ENABLE not reset");
    bring_up();
    acquire_forced(locked);
    if (locked) run_traffic(4);
  endtask

  // Soft reset alone in mid-traffic, then an APB access in the first cycle after release.
  task automatic test_soft_reset_mid_traffic();
    bit locked;
    logic [31:0] data;
    logic err;
    longint disc_before;
    bring_up();
    acquire_forced(locked);
    if (!locked) return;
    run_traffic(2);
    wr(REG_CTRL, 32'h3);
    repeat (3 * FFT_T) @(posedge clk);
    rd(REG_SEQ_STATUS, data);
    check(data[3:0] == 0, "sequencer not IDLE in the soft reset");
    wr(REG_CTRL, 32'h2);
    apb.apb_read(WIN_SNAP, data, err, 1'b1);
    check(!err, "snapshot read in the first cycle after the soft reset failed");
    rd(REG_IRQ_ENABLE, data);
    check(data == 32'h7FFF, "IRQ_ENABLE lost in the soft reset");
    disc_before = sink.disc_beats;
    relock_forced();
    check(sink.disc_beats > disc_before, "no disc beat after the soft reset");
    expect_clean_run();
  endtask

  // Each reset alone with samples flowing through the datapath, and an APB
  // access in the first cycle after each release; needs no frame lock.
  task automatic test_reset_access();
    logic [31:0] data;
    logic [31:0] tr;
    logic err;
    program_link(disp);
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
    check(data == 32'h4008_0C60, $sformatf("TR_CTRL not reset: %08h", data));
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
    dump  = $test$plusargs("DUMP");
    probe = $test$plusargs("PROBE");
    void'($value$plusargs("CMA_BLOCKS=%d", cma_blocks));
    void'($value$plusargs("STEP_SHIFT=%d", step_shift));
    void'($value$plusargs("LIMIT_SCALE=%d", limit_scale));
    if (cma_blocks == 0) cma_blocks = qpsk ? 64 : 100;
    if (step_shift == 0) step_shift = qpsk ? 6 : 7;
    $display("test %s, case %s, P = %0d", test_name, case_dir, P);

    log_name = {case_dir, "/rx_beats.txt"};
    sink.open_log(log_name);
    sink.set_ready(sink.READY_HIGH);
    // The ADC stream starts inside the reset so that no gap beat follows the release.
    if (test_name == "registers") adc.start_noise(40);
    else adc.open_files(case_dir);
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;

    case (test_name)
      "registers":         test_registers();
      "decode":            test_decode_manual();
      "acquire":           test_acquire_sequencer();
      "slip_at_pilot":     test_slip_at_pilot();
      "reset_access":      test_reset_access();
      "backpressure":      test_backpressure();
      "fifo_full":         test_fifo_full();
      "los_tready_low":    test_los_tready_low();
      "soft_reset_tready": test_soft_reset_tready_low();
      "reset_mid_traffic": test_reset_mid_traffic();
      "soft_reset_mid":    test_soft_reset_mid_traffic();
      default:             $fatal(1, "unknown test %s", test_name);
    endcase

    repeat (20) @(posedge clk);
    sink.close_log();
    failures += int'(sink.errors) + int'(apb.errors);
    $display("sink: %0d beats, %0d symbols, %0d superframes checked, %0d disc beats, %0d flushed",
             sink.beats, sink.symbols, sink.frames_checked, sink.disc_beats, sink.flushed_beats);
    if (failures == 0 && checks > 0) $display("TEST PASSED: %0d checks", checks);
    else $error("TEST FAILED: %0d failures in %0d checks", failures, checks);
    $finish;
  end

endmodule
