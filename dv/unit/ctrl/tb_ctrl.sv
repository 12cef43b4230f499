// =============================================================================
// tb_ctrl.sv : control unit testbench
// =============================================================================

module tb_ctrl
  import gsv_pkg::*;
  import gsv_fe_pkg::*;
  import gsv_cdc_pkg::*;
  import gsv_tr_pkg::*;
  import gsv_mimo_pkg::*;
  import gsv_carrier_pkg::*;
  import gsv_back_pkg::*;
#(
    parameter int P = 16
);

  localparam int FFT_T = 4096 / (4 * P);
  localparam int MAX_LAT = 1024;
  localparam int MAX_CYCLES = 400000;

  // ---------------------------------------------------------------------------
  // Register map, typed in from the register tables
  // ---------------------------------------------------------------------------
  localparam logic [17:0] ID = 18'h000, VERSION = 18'h004, CONFIG = 18'h008;
  localparam logic [17:0] CTRL = 18'h010, PSET_CMD = 18'h014, PSET_STATUS = 18'h018;
  localparam logic [17:0] SCAN_DISP = 18'h01C, IRQ_STATUS = 18'h020, IRQ_ENABLE = 18'h024;
  localparam logic [17:0] SEQ_CTRL = 18'h030, SEQ_STATUS = 18'h034;
  localparam logic [17:0] SEQ_TIMEOUT0 = 18'h038, SEQ_TIMEOUT1 = 18'h03C, SEQ_ACQ = 18'h040;
  localparam logic [17:0] SEQ_THRESH = 18'h044, SEQ_FREQ_TOL = 18'h048, SCAN_STEP = 18'h04C;
  localparam logic [17:0] LOS_CFG = 18'h050, SEQ_CRIT = 18'h054, CD_RAMP = 18'h058;
  localparam logic [17:0] STAGE = 18'h100, ACTIVE = 18'h200;
  localparam logic [17:0] FE_CTRL = 18'h300, CDC_CTRL = 18'h304, TR_CTRL = 18'h308;
  localparam logic [17:0] ADAPT_CTRL = 18'h30C, FOE_CTRL = 18'h310, CPE_CTRL = 18'h314;
  localparam logic [17:0] FS_CTRL = 18'h318, OUT_CTRL = 18'h31C, MON_CTRL = 18'h320;
  localparam logic [17:0] SCAN_WIN = 18'h00800, SNAP_WIN = 18'h10000;

  // IRQ bits
  localparam int B_COMMIT = 0, B_LOCKED = 1, B_RETRY = 2, B_LOS_ENTER = 3, B_LOS_EXIT = 4;
  localparam int B_ELASTIC = 5, B_SLIP = 6, B_HDR_LOST = 7, B_SING = 8, B_COLLAPSE = 9;
  localparam int B_DROP = 10, B_SNAP = 11, B_SCAN = 12, B_GAP = 13, B_MET = 14;

  // Sequencer states
  localparam int S_IDLE = 0, S_SCAN = 1, S_TIMING = 2, S_CMA = 3, S_FREQ = 4, S_PHASE = 5;
  localparam int S_FRAME = 6, S_DD = 7, S_LOCKED = 8, S_LOS = 9;

  typedef enum int {
    K_RW,
    K_RO
  } kind_e;

  typedef struct {
    logic [17:0] offset;
    kind_e       kind;
    logic [31:0] reset;
    logic [31:0] mask;
  } reg_t;

  reg_t regs[$];

  localparam logic [31:0] STAGE_RESET[10] = '{
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0778,
      32'h0000_0000,
      32'h0000_0000,
      32'h2000_000A,
      32'h0000_000F,
      32'h0821_2040,
      32'h0000_50AF,
      32'h0020_0040
  };
  localparam logic [31:0] STAGE_MASK[10] = '{
      32'h0000_0701,
      32'h0003_FFFF,
      32'h0000_FFFF,
      32'h01FF_01FF,
      32'h01FF_01FF,
      32'hFFFF_000F,
      32'h0000_001F,
      32'h0FF1_7F7F,
      32'h0000_FFFF,
      32'h007F_01FF
  };

  function automatic void build_map();
    regs.push_back('{ID, K_RO, 32'h4753_5644, 32'h0});
    regs.push_back('{VERSION, K_RO, 32'h0000_0101, 32'h0});
    regs.push_back('{CONFIG, K_RO, (32'(FFT_T) << 16) | 32'(P), 32'h0});
    regs.push_back('{CTRL, K_RW, 32'h0, 32'h0000_0003});
    regs.push_back('{PSET_STATUS, K_RO, 32'h0, 32'h0});
    regs.push_back('{SCAN_DISP, K_RO, 32'h0, 32'h0});
    regs.push_back('{IRQ_ENABLE, K_RW, 32'h0, 32'h0000_7FFF});
    regs.push_back('{SEQ_CTRL, K_RW, 32'h0, 32'h0000_00F7});
    regs.push_back('{SEQ_STATUS, K_RO, 32'h0, 32'h0});
    regs.push_back('{SEQ_TIMEOUT0, K_RW, 32'h3080_2880, 32'hFFFF_FFFF});
    regs.push_back('{SEQ_TIMEOUT1, K_RW, 32'h0050_4010, 32'h00FF_FFFF});
    regs.push_back('{SEQ_ACQ, K_RW, 32'h0000_0420, 32'h0000_FFFF});
    regs.push_back('{SEQ_THRESH, K_RW, 32'h2000_2000, 32'hFFFF_FFFF});
    regs.push_back('{SEQ_FREQ_TOL, K_RW, 32'h0040_0000, 32'h00FF_FFFF});
    regs.push_back('{SCAN_STEP, K_RW, 32'h0000_0112, 32'h0000_FFFF});
    regs.push_back('{LOS_CFG, K_RW, 32'h0004_0040, 32'h00FF_FFFF});
    regs.push_back('{SEQ_CRIT, K_RW, 32'h0004_0808, 32'h00FF_FFFF});
    regs.push_back('{CD_RAMP, K_RW, 32'h0010_000A, 32'h00FF_FFFF});
    for (int i = 0; i < 10; i++) begin
      regs.push_back('{STAGE + 18'(4 * i), K_RW, STAGE_RESET[i], STAGE_MASK[i]});
      regs.push_back('{ACTIVE + 18'(4 * i), K_RO, STAGE_RESET[i], 32'h0});
    end
    regs.push_back('{FE_CTRL, K_RW, 32'h0000_880E, 32'h0000_FF0F});
    regs.push_back('{CDC_CTRL, K_RW, 32'h0000_1000, 32'h0000_FF01});
    regs.push_back('{TR_CTRL, K_RW, 32'h4004_0C60, 32'hFFFF_0FF3});
    regs.push_back('{ADAPT_CTRL, K_RW, 32'h0008_4018, 32'h00FF_F01F});
    regs.push_back('{FOE_CTRL, K_RW, 32'h0000_4060, 32'h0000_FFF3});
    regs.push_back('{CPE_CTRL, K_RW, 32'h0000_0800, 32'h0000_FF07});
    regs.push_back('{FS_CTRL, K_RW, 32'h0000_3032, 32'h0000_7FF3});
    regs.push_back('{OUT_CTRL, K_RW, 32'h0000_0080, 32'h0000_00F1});
    regs.push_back('{MON_CTRL, K_RW, 32'h0, 32'h0000_FF04});
    for (int i = 0; i < 11; i++) begin
      regs.push_back('{18'h400 + 18'(4 * i), K_RO, 32'h0, 32'h0});
    end
    for (int i = 0; i < 9; i++) begin
      regs.push_back('{18'h500 + 18'(4 * i), K_RO, 32'h0, 32'h0});
    end
  endfunction

  // Staged DISP reads back sign extended from bit 17
  function automatic logic [31:0] readback(logic [17:0] offset, logic [31:0] value);
    if (offset == STAGE + 18'h4 || offset == ACTIVE + 18'h4) begin
      return {{14{value[17]}}, value[17:0]};
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  logic                            psel;
  logic                            penable;
  logic                            pwrite;
  logic          [           17:0] paddr;
  logic          [           31:0] pwdata;
  logic          [            3:0] pstrb;
  logic          [           31:0] prdata;
  logic                            pready;
  logic                            pslverr;
  logic          [            2:0] pprot;
  logic                            irq;
  logic                            dp_rst_n;
  param_bank_t                     bank;
  logic                            blk_start;
  logic                            in_set;
  sb_t                             cdc_sb;
  sb_t                             tr_sb;
  logic                            tail_set;
  logic                            tail_valid;
  fe_ctrl_t                        fe_ctrl;
  fe_status_t                      fe_status;
  fe_status_t                      fe_status_dut;
  cdc_ctrl_t                       cdc_ctrl;
  cdc_status_t                     cdc_status;
  logic          [SCAN_ADDR_W-1:0] scan_raddr;
  logic          [     SCAN_W-1:0] scan_rdata;
  tr_ctrl_t                        tr_ctrl;
  tr_status_t                      tr_status;
  tr_status_t                      tr_status_dut;
  adapt_ctrl_t                     adapt_ctrl;
  adapt_status_t                   adapt_status;
  foe_ctrl_t                       foe_ctrl;
  foe_status_t                     foe_status;
  logic          [           31:0] foe_residual;
  cpe_ctrl_t                       cpe_ctrl;
  cpe_status_t                     cpe_status;
  fs_ctrl_t                        fs_ctrl;
  fs_status_t                      fs_status;
  out_ctrl_t                       out_ctrl;
  logic                            out_drop;
  mon_ctrl_t                       mon_ctrl;
  mon_status_t                     mon_status;
  logic                            snap_req;
  logic          [SNAP_ADDR_W-1:0] snap_addr;
  logic                            snap_ack;
  logic                            snap_err;
  logic          [           31:0] snap_rdata;

  gsv_ctrl #(
      .P(P)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_psel        (psel),
      .i_penable     (penable),
      .i_pwrite      (pwrite),
      .i_paddr       (paddr),
      .i_pwdata      (pwdata),
      .i_pstrb       (pstrb),
      .i_pprot       (pprot),
      .o_prdata      (prdata),
      .o_pready      (pready),
      .o_pslverr     (pslverr),
      .o_irq         (irq),
      .o_dp_rst_n    (dp_rst_n),
      .o_bank        (bank),
      .o_in_blk_start(blk_start),
      .o_in_set      (in_set),
      .i_cdc_sb      (cdc_sb),
      .i_tr_sb       (tr_sb),
      .i_tail_set    (tail_set),
      .i_tail_valid  (tail_valid),
      .o_fe_ctrl     (fe_ctrl),
      .i_fe_status   (fe_status_dut),
      .o_cdc_ctrl    (cdc_ctrl),
      .i_cdc_status  (cdc_status),
      .o_scan_raddr  (scan_raddr),
      .i_scan_rdata  (scan_rdata),
      .o_tr_ctrl     (tr_ctrl),
      .i_tr_status   (tr_status_dut),
      .o_adapt_ctrl  (adapt_ctrl),
      .i_adapt_status(adapt_status),
      .o_foe_ctrl    (foe_ctrl),
      .i_foe_status  (foe_status),
      .i_foe_residual(foe_residual),
      .o_cpe_ctrl    (cpe_ctrl),
      .i_cpe_status  (cpe_status),
      .o_fs_ctrl     (fs_ctrl),
      .i_fs_status   (fs_status),
      .o_out_ctrl    (out_ctrl),
      .i_out_drop    (out_drop),
      .o_mon_ctrl    (mon_ctrl),
      .i_mon_status  (mon_status),
      .o_snap_req    (snap_req),
      .o_snap_addr   (snap_addr),
      .i_snap_ack    (snap_ack),
      .i_snap_err    (snap_err),
      .i_snap_rdata  (snap_rdata)
  );

  // ---------------------------------------------------------------------------
  // Checks and watchdog
  // ---------------------------------------------------------------------------
  int checks = 0;
  int errors = 0;
  longint cycle = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // ---------------------------------------------------------------------------
  // APB requester
  // ---------------------------------------------------------------------------
  tb_apb_bfm u_apb (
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

  int     last_waits;
  longint last_first_access;  // cycle of the first access phase
  int     hook_source = -1;  // status pulse driven during a transfer
  int     hook_phase = 0;  // 0 in the setup cycle, 1 in the first access cycle

  logic   access_r = 1'b0;

  always @(posedge clk) access_r <= psel && penable && !pready;

  always @(negedge clk) begin
    if (psel && penable && !access_r) last_first_access = cycle;
  end

  // With now set, the setup phase starts in the current cycle, which must
  // have been entered by a posedge just before.
  task automatic apb_xfer(input bit write, input logic [17:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                          input bit now = 1'b0);
    logic error;
    fork
      u_apb.transfer(write, addr, wdata, strb, rdata, error, now);
      if (hook_source >= 0) begin
        if (!now) @(posedge clk);
        if (hook_phase == 0) drive_pulse(hook_source, 1'b1);
        @(posedge clk);
        drive_pulse(hook_source, hook_phase == 1);
        @(posedge clk);
        drive_pulse(hook_source, 1'b0);
      end
    join
    err        = error;
    last_waits = u_apb.last_waits;
  endtask

  task automatic apb_write(input logic [17:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input bit exp_err = 1'b0);
    logic [31:0] rdata;
    bit          err;
    apb_xfer(1'b1, addr, data, strb, rdata, err);
    check(err == exp_err, $sformatf("write 0x%05h PSLVERR %0b, expected %0b", addr, err, exp_err));
  endtask

  task automatic apb_read(input logic [17:0] addr, output logic [31:0] data, output bit err);
    apb_xfer(1'b0, addr, 32'h0, 4'h0, data, err);
  endtask

  task automatic apb_read_check(input logic [17:0] addr, input logic [31:0] expected,
                                input bit exp_err = 1'b0, input logic [31:0] mask = '1);
    logic [31:0] data;
    bit          err;
    apb_read(addr, data, err);
    check(err == exp_err, $sformatf("read 0x%05h PSLVERR %0b, expected %0b", addr, err, exp_err));
    if (exp_err) begin
      check(data == '0, $sformatf("read 0x%05h with error returned 0x%08h", addr, data));
    end else begin
      check((data & mask) == (expected & mask), $sformatf(
            "read 0x%05h = 0x%08h, expected 0x%08h mask 0x%08h", addr, data, expected, mask));
    end
  endtask

  task automatic read_field(input logic [17:0] addr, output logic [31:0] data);
    bit err;
    apb_read(addr, data, err);
    check(!err, $sformatf("read 0x%05h failed", addr));
  endtask

  // ---------------------------------------------------------------------------
  // Datapath stand-in: set tag delay line
  // ---------------------------------------------------------------------------
  // The compensator output sits cdc_lat cycles down the line and the timing
  // recovery output halfway from there to the tail. cdc_mute marks the beats
  // leaving the compensator invalid, as the scan does, and stream_on is the
  // ADC valid at the input.
  int tail_lat = 40;
  int cdc_lat = 16;
  int tr_lat;
  bit stream_on = 1'b1;
  bit cdc_mute = 1'b0;
  logic [MAX_LAT-1:0] line_tag;
  logic [MAX_LAT-1:0] line_real;
  logic [MAX_LAT-1:0] line_blk;
  logic [MAX_LAT-1:0] lat_mask;
  logic [MAX_LAT-1:0] cdc_mask;

  // Units clear their tag registers to 0 in reset, and those carry no data
  always @(posedge clk) begin
    if (!dp_rst_n) begin
      line_tag  <= '0;
      line_real <= '0;
      line_blk  <= '0;
    end else begin
      line_tag  <= {line_tag[MAX_LAT-2:0], in_set};
      line_real <= {line_real[MAX_LAT-2:0], stream_on};
      line_blk  <= {line_blk[MAX_LAT-2:0], blk_start};
      if (cdc_mute) line_real[cdc_lat] <= 1'b0;
    end
  end

  assign lat_mask         = (MAX_LAT'(1) << tail_lat) - 1;
  assign cdc_mask         = (MAX_LAT'(1) << cdc_lat) - 1;
  assign tail_set         = line_tag[tail_lat-1];
  assign tail_valid       = line_real[tail_lat-1];
  assign cdc_sb.set       = line_tag[cdc_lat-1];
  assign cdc_sb.blk_start = line_blk[cdc_lat-1];
  assign cdc_sb.valid     = line_real[cdc_lat-1] && !cdc_mute;
  assign tr_sb.set        = line_tag[tr_lat-1];
  assign tr_sb.blk_start  = line_blk[tr_lat-1];
  assign tr_sb.valid      = line_real[tr_lat-1];

  // the tag line at tr_lat stands for the timing detector window
  always_comb begin
    tr_status_dut           = tr_status;
    tr_status_dut.det_valid = tr_sb.valid;
    tr_status_dut.det_set   = tr_sb.set;
  end

  function automatic bit bank_in_use(bit which);
    logic [MAX_LAT-1:0] tags;
    tags = which ? line_tag : ~line_tag;
    return |(tags & line_real & lat_mask) || (dp_rst_n && stream_on && (in_set == which));
  endfunction

  // coefficients are read only before the compensator output
  function automatic bit coef_in_use(bit which);
    logic [MAX_LAT-1:0] tags;
    tags = which ? line_tag : ~line_tag;
    return |(tags & line_real & cdc_mask) || (dp_rst_n && stream_on && (in_set == which));
  endfunction

  // first cycle in which a real beat of the given tag leaves the tail
  function automatic bit tail_real(bit which);
    return line_real[tail_lat-1] && (line_tag[tail_lat-1] == which);
  endfunction

  // A bank must never change while a real beat of its tag is in the line
  param_bank_t bank_before;
  bit [1:0]    in_use_before;

  always @(negedge clk) begin
    if (rst_n && dp_rst_n) begin
      for (int b = 0; b < 2; b++) begin
        if (in_use_before[b])
          check(bank[b] == bank_before[b], $sformatf("bank %0d changed while in use", b));
      end
    end
    bank_before      <= bank;
    in_use_before[0] <= bank_in_use(1'b0);
    in_use_before[1] <= bank_in_use(1'b1);
  end

  // ---------------------------------------------------------------------------
  // Datapath stand-in: coefficient generator
  // ---------------------------------------------------------------------------
  int                       gen_lat = 2 * FFT_T;
  int                       gen_left = 0;
  bit                       gen_active = 1'b0;
  bit                       gen_bank_r;
  logic signed [DISP_W-1:0] gen_disp_r;
  logic        [      15:0] gen_scale_r;
  int                       gen_starts = 0;
  longint                   gen_start_cycle;
  longint                   gen_done_cycle;

  always @(posedge clk) begin
    cdc_status.gen_done <= 1'b0;
    if (!dp_rst_n) begin
      gen_active          <= 1'b0;
      cdc_status.gen_busy <= 1'b0;
    end else if (cdc_ctrl.gen_start) begin
      gen_active          <= 1'b1;
      cdc_status.gen_busy <= 1'b1;
      gen_left            <= gen_lat;
      gen_bank_r          <= cdc_ctrl.gen_bank;
      gen_disp_r          <= cdc_ctrl.gen_disp;
      gen_scale_r         <= cdc_ctrl.gen_scale;
      gen_starts          <= gen_starts + 1;
      gen_start_cycle     <= cycle;
    end else if (gen_active) begin
      gen_left <= gen_left - 1;
      if (gen_left == 1) begin
        cdc_status.gen_done <= 1'b1;
        cdc_status.gen_busy <= 1'b0;
        gen_active          <= 1'b0;
        gen_done_cycle      <= cycle;
      end
    end
  end

  // Generation must never write a bank that a real beat still uses
  always @(negedge clk) begin
    if (rst_n && dp_rst_n && cdc_ctrl.gen_start) begin
      check(!coef_in_use(cdc_ctrl.gen_bank), $sformatf(
            "generation started on bank %0d while in use", cdc_ctrl.gen_bank));
    end
    if (rst_n && dp_rst_n && gen_active) begin
      check(!coef_in_use(gen_bank_r), $sformatf("bank %0d in use during generation", gen_bank_r));
      check(
          cdc_ctrl.gen_bank == gen_bank_r && cdc_ctrl.gen_disp == gen_disp_r &&
                cdc_ctrl.gen_scale == gen_scale_r,
          "generation arguments changed");
    end
  end

  // ---------------------------------------------------------------------------
  // Block and tag monitor
  // ---------------------------------------------------------------------------
  bit     last_set = 1'b0;
  int     since_block = -1;
  int     flips = 0;
  longint last_flip_cycle;

  always @(negedge clk) begin
    if (!rst_n || !dp_rst_n) begin
      since_block <= -1;
      check(!blk_start || !rst_n, "block start while the datapath is in reset");
    end else begin
      if (since_block == -1) begin
        check(blk_start, "no block start in the first cycle after reset");
      end else if (blk_start) begin
        check(since_block == FFT_T - 1, $sformatf("block of %0d cycles", since_block + 1));
      end
      since_block <= blk_start ? 0 : since_block + 1;
    end
    if (rst_n && (in_set != last_set)) begin
      check(blk_start && dp_rst_n, "set tag changed away from a block start");
      flips           <= flips + 1;
      last_flip_cycle <= cycle;
    end
    last_set <= in_set;
  end

  // ---------------------------------------------------------------------------
  // Datapath stand-in: scan metric RAM and snapshot port
  // ---------------------------------------------------------------------------
  bit                     snap_refuse = 1'b0;
  bit                     snap_mute = 1'b0;
  int                     snap_reqs = 0;
  logic [            1:0] snap_pipe;
  logic [SNAP_ADDR_W-1:0] snap_addr_1;
  logic [SNAP_ADDR_W-1:0] snap_addr_2;

  function automatic logic [31:0] scan_word(int n);
    return 32'hC0DE_0000 + 32'(n) * 32'd7;
  endfunction

  function automatic logic [31:0] snap_word(int n);
    return 32'h5A00_0000 ^ (32'(n) * 32'h0001_9E37);
  endfunction

  always @(posedge clk) begin
    scan_rdata <= scan_word(int'(scan_raddr));
    if (!dp_rst_n) begin
      snap_pipe <= '0;
    end else begin
      snap_pipe   <= {snap_pipe[0], snap_req && !snap_mute};
      snap_addr_1 <= snap_addr;
      snap_addr_2 <= snap_addr_1;
      if (snap_req) snap_reqs <= snap_reqs + 1;
    end
  end

  assign snap_ack = snap_pipe[1];
  assign snap_err = snap_pipe[1] && snap_refuse;
  assign snap_rdata = (snap_pipe[1] && !snap_refuse) ? snap_word(int'(snap_addr_2)) : 32'hDEAD_BEEF;

  // ---------------------------------------------------------------------------
  // Status drivers
  // ---------------------------------------------------------------------------
  task automatic idle_status();
    fe_status                   = '0;
    cdc_status.scan_done        = 1'b0;
    cdc_status.scan_peak        = '0;
    cdc_status.scan_peak_metric = '0;
    tr_status                   = '0;
    adapt_status                = '0;
    foe_status                  = '0;
    foe_residual                = '0;
    cpe_status                  = '0;
    fs_status                   = '0;
    out_drop                    = 1'b0;
    mon_status                  = '0;
  endtask

  // one-cycle pulse of a status field, starting at the next posedge
  task automatic pulse(input int source);
    @(posedge clk);
    drive_pulse(source, 1'b1);
    @(posedge clk);
    drive_pulse(source, 1'b0);
  endtask

  task automatic drive_pulse(input int source, input bit value);
    case (source)
      B_ELASTIC:  tr_status.elastic_err <= value;
      B_SLIP:     fs_status.slip <= value;
      B_HDR_LOST: fs_status.hdr_lost <= value;
      B_SING:     adapt_status.sing_event <= value;
      B_COLLAPSE: cpe_status.collapse <= value;
      B_DROP:     out_drop <= value;
      B_SNAP:     mon_status.snap_done <= value;
      B_SCAN:     cdc_status.scan_done <= value;
      B_GAP:      fe_status.adc_gap <= value;
      default:    $fatal(1, "no driver for source %0d", source);
    endcase
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_blocks(input int n);
    repeat (n * FFT_T) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Pulse counters on unit controls
  // ---------------------------------------------------------------------------
  int          freq_est_pulses = 0;
  longint      freq_est_cycle = 0;
  int          foe_first_pulses = 0;
  int          reinit_pulses = 0;
  int          snap_arm_pulses = 0;
  int          latch_pulses = 0;
  longint      gen_done_seen = 0;
  bit          mon_running = 1'b0;
  mon_status_t latched_expect;

  always @(negedge clk) begin
    if (tr_ctrl.freq_est) begin
      freq_est_pulses <= freq_est_pulses + 1;
      freq_est_cycle  <= cycle;
    end
    if (foe_ctrl.first) foe_first_pulses <= foe_first_pulses + 1;
    if (adapt_ctrl.reinit) reinit_pulses <= reinit_pulses + 1;
    if (mon_ctrl.snap_arm) snap_arm_pulses <= snap_arm_pulses + 1;
    if (mon_ctrl.latch) latch_pulses <= latch_pulses + 1;
    if (cdc_status.gen_done) gen_done_seen <= cycle;
  end

  always @(posedge clk) begin
    if (mon_running) begin
      mon_status.ber_errors <= mon_status.ber_errors + 1;
      mon_status.ber_bits   <= mon_status.ber_bits + 3;
      mon_status.evm_sum    <= mon_status.evm_sum + 5;
      mon_status.drops      <= mon_status.drops + 7;
    end
  end

  task automatic pulse_freq_done();
    @(posedge clk);
    tr_status.freq_done <= 1'b1;
    @(posedge clk);
    tr_status.freq_done <= 1'b0;
    wait_cycles(2);
  endtask

  localparam logic [17:0] UNMAPPED_REGS[15] = '{
      18'h00C,
      18'h028,
      18'h02C,
      18'h05C,
      18'h0FC,
      18'h128,
      18'h1FC,
      18'h228,
      18'h2FC,
      18'h324,
      18'h3FC,
      18'h42C,
      18'h4FC,
      18'h540,
      18'h7FC
  };
  localparam logic [17:0] UNMAPPED_FAR[5] = '{
      18'h01000,
      18'h0FFFC,
      18'h20000,
      18'h2FFFC,
      18'h3FFFC
  };

  // The counters are sampled in the cycle after the latch pulse
  logic latch_d;
  always @(posedge clk) begin
    latch_d <= mon_ctrl.latch;
    if (latch_d) latched_expect <= mon_status;
  end

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  task automatic apply_reset(input int n = 5);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (n) begin
      @(negedge clk);
      check(!pready, "PREADY high in reset");
      @(posedge clk);
    end
    rst_n <= 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Parameter set words and fields
  // ---------------------------------------------------------------------------
  typedef logic [31:0] words_t[10];

  function automatic words_t random_set();
    words_t words;
    for (int i = 0; i < 10; i++) words[i] = $urandom() & STAGE_MASK[i];
    return words;
  endfunction

  // Field positions of the PS_* registers, used to check the bank outputs
  function automatic param_set_t words_to_set(words_t w);
    param_set_t s;
    s.qpsk       = w[0][0];
    s.llr_shift  = w[0][10:8];
    s.disp       = w[1][17:0];
    s.cd_scale   = w[2][15:0];
    s.skew[0]    = w[3][8:0];
    s.skew[1]    = w[3][24:16];
    s.skew[2]    = w[4][8:0];
    s.skew[3]    = w[4][24:16];
    s.dc_shift   = w[5][3:0];
    s.agc_target = w[5][31:16];
    s.num_taps   = w[6][4:0];
    s.cpe_win    = w[7][6:0];
    s.cpe_win2   = w[7][14:8];
    s.cpe_joint  = w[7][16];
    s.weight_in  = w[7][23:20];
    s.weight_out = w[7][27:24];
    s.ring_ratio = w[8][7:0];
    s.ring_min   = w[8][15:8];
    s.pilot_n    = w[9][8:0];
    s.frame_k    = w[9][22:16];
    return s;
  endfunction

  task automatic write_stage(input words_t w);
    for (int i = 0; i < 10; i++) apb_write(STAGE + 18'(4 * i), w[i]);
  endtask

  task automatic check_active(input words_t w, input string what);
    for (int i = 0; i < 10; i++) begin
      apb_read_check(ACTIVE + 18'(4 * i), readback(ACTIVE + 18'(4 * i), w[i]));
    end
    check(bank[in_set] == words_to_set(w), {"active bank output differs: ", what});
  endtask

  task automatic wait_flip(input int limit, output longint at);
    int start_flips = flips;
    int n = 0;
    while (flips == start_flips) begin
      @(posedge clk);
      n++;
      if (n > limit) begin
        check(1'b0, "no tag flip in time");
        break;
      end
    end
    at = last_flip_cycle;
  endtask

  // Waits for the new tag to reach the tail in a real beat and checks that
  // COMMIT_DONE is set exactly in the cycle after
  // Waits for the new tag to reach a drain point and checks that COMMIT_DONE
  // is set exactly in the cycle after: the tail in a real beat, or the
  // compensator output in a real beat or, with on_block set, on the block
  // start of any beat
  task automatic wait_drain(input bit new_tag, input bit at_cdc, input bit on_block);
    string where = at_cdc ? "the compensator" : "the tail";
    bit reached;
    int n = 0;
    forever begin
      @(negedge clk);
      check(!irq, {"COMMIT_DONE before the new tag left ", where});
      if (at_cdc) reached = (on_block ? cdc_sb.blk_start : cdc_sb.valid) && cdc_sb.set == new_tag;
      else reached = tail_real(new_tag);
      if (reached) break;
      n++;
      if (n > MAX_LAT + 4 * FFT_T) begin
        check(1'b0, {"new tag never ", at_cdc ? "left the compensator" : "reached the tail"});
        return;
      end
    end
    @(negedge clk);
    check(irq, {"COMMIT_DONE not raised in the cycle after the new tag left ", where});
  endtask

  task automatic check_drain(input bit new_tag);
    wait_drain(new_tag, 1'b0, 1'b0);
  endtask

  task automatic check_drain_at_cdc(input bit new_tag, input bit on_block);
    wait_drain(new_tag, 1'b1, on_block);
  endtask

  task automatic check_line_empty(input string what);
    check((line_real & lat_mask) == '0, {"real beats in the line: ", what});
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // ---------------------------------------------------------------------------
  // Registers: reset values, write and read, strobes, errors, pulses, status
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] lanes(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  task automatic test_regs();
    logic [31:0] value;
    logic [31:0] stored;
    logic [31:0] data;
    logic [3:0] strobes[7] = '{4'b0001, 4'b0010, 4'b0100, 4'b1000, 4'b0101, 4'b1010, 4'b0000};
    int earlier;
    longint pulse_cycle;
    logic [31:0] mon_words[8];

    // reset values
    foreach (regs[i]) begin
      apb_read_check(regs[i].offset, readback(regs[i].offset, regs[i].reset));
      check(last_waits == 1, $sformatf("0x%05h took %0d wait states", regs[i].offset, last_waits));
    end
    apb_read_check(PSET_CMD, 32'h0);
    apb_read_check(IRQ_STATUS, 32'h0);
    apb_read_check(ID + 18'h1, 32'h4753_5644);
    apb_read_check(ID + 18'h3, 32'h4753_5644);

    // write and read back, then every strobe pattern
    foreach (regs[i]) begin
      if (regs[i].kind != K_RW) continue;
      for (int k = 0; k < 4; k++) begin
        value = (k == 0) ? '1 : (k == 1) ? '0 : $urandom();
        apb_write(regs[i].offset, value);
        apb_read_check(regs[i].offset, readback(regs[i].offset, value & regs[i].mask));
      end
      stored = $urandom() & regs[i].mask;
      apb_write(regs[i].offset, stored);
      foreach (strobes[s]) begin
        value = $urandom();
        apb_write(regs[i].offset, value, strobes[s]);
        stored = ((stored & ~lanes(strobes[s])) | (value & lanes(strobes[s]))) & regs[i].mask;
        apb_read_check(regs[i].offset, readback(regs[i].offset, stored));
      end
      apb_write(regs[i].offset, regs[i].reset);
    end
    wait_cycles(4 * FFT_T);

    // read-only registers refuse writes and keep their value
    foreach (regs[i]) begin
      if (regs[i].kind != K_RO) continue;
      read_field(regs[i].offset, data);
      apb_write(regs[i].offset, 32'hFFFF_FFFF, 4'hF, 1'b1);
      check(last_waits == 1, "read-only write wait states");
      apb_read_check(regs[i].offset, data);
    end

    // unmapped words in the register window
    foreach (UNMAPPED_REGS[i]) begin
      apb_read_check(UNMAPPED_REGS[i], 32'h0, 1'b1);
      check(last_waits == 1, "unmapped read wait states");
      apb_write(UNMAPPED_REGS[i], 32'h1234_5678, 4'hF, 1'b1);
    end

    // pulse fields: one cycle, in the ready cycle of the write, honour strobes
    earlier = freq_est_pulses;
    apb_write(TR_CTRL, 32'h4008_0C64);
    pulse_cycle = last_first_access;
    wait_cycles(2);
    check(freq_est_pulses == earlier + 1, "FREQ_EST pulse count");
    check(freq_est_cycle == pulse_cycle + 1, "FREQ_EST pulse not in the ready cycle");
    apb_read_check(TR_CTRL, 32'h4008_0C60);
    apb_write(TR_CTRL, 32'h4008_0C64, 4'b1110);
    wait_cycles(2);
    check(freq_est_pulses == earlier + 1, "FREQ_EST pulsed without its strobe");
    earlier = foe_first_pulses;
    apb_write(FOE_CTRL, 32'h0000_1064);
    wait_cycles(2);
    check(foe_first_pulses == earlier + 1, "FOE FIRST pulse count");
    apb_read_check(FOE_CTRL, 32'h0000_1060);
    earlier = reinit_pulses;
    apb_write(ADAPT_CTRL, 32'h0008_4038);
    wait_cycles(2);
    check(reinit_pulses == earlier + 1, "REINIT pulse count");
    apb_read_check(ADAPT_CTRL, 32'h0008_4018);
    earlier = snap_arm_pulses;
    apb_write(MON_CTRL, 32'h0000_0002);
    wait_cycles(2);
    check(snap_arm_pulses == earlier + 1, "SNAP_ARM pulse count");
    apb_write(PSET_CMD, 32'h0);
    apb_read_check(PSET_STATUS, 32'h0, 1'b0, 32'h1);

    // monitor counters latched together while they run
    mon_status.ber_errors = 32'h1000_0000;
    mon_status.ber_bits   = 32'h2000_0000;
    mon_status.evm_sum    = 32'h3000_0000;
    mon_status.evm_count  = 32'h4000_0000;
    mon_status.noise_var  = 16'h1111;
    mon_status.inv_var    = 16'h2222;
    mon_status.slips      = 16'h3333;
    mon_status.sing       = 16'h4444;
    mon_status.hdr_loss   = 16'h5555;
    mon_status.drops      = 32'h6000_0000;
    mon_running           = 1'b1;
    earlier               = latch_pulses;
    apb_write(MON_CTRL, 32'h0000_0001);
    read_field(18'h500, mon_words[0]);
    read_field(18'h504, mon_words[1]);
    read_field(18'h508, mon_words[2]);
    read_field(18'h50C, mon_words[3]);
    read_field(18'h510, mon_words[4]);
    read_field(18'h514, mon_words[5]);
    read_field(18'h518, mon_words[6]);
    read_field(18'h51C, mon_words[7]);
    check(mon_words[0] == latched_expect.ber_errors, "MON_BER_ERR");
    check(mon_words[1] == latched_expect.ber_bits, "MON_BER_BITS");
    check(mon_words[2] == latched_expect.evm_sum, "MON_EVM_SUM");
    check(mon_words[3] == latched_expect.evm_count, "MON_EVM_CNT");
    check(mon_words[4] == {latched_expect.inv_var, latched_expect.noise_var}, "MON_NOISE");
    check(mon_words[5] == {latched_expect.sing, latched_expect.slips}, "MON_EVENTS");
    check(mon_words[6] == {16'h0, latched_expect.hdr_loss}, "MON_HDR_LOSS");
    check(mon_words[7] == latched_expect.drops, "MON_DROPS");
    check(latch_pulses == earlier + 1, "LATCH pulse count");
    check(latched_expect.ber_errors != 32'h1000_0000, "counters were not running");
    mon_running = 1'b0;
    mon_status.snap_busy = 1'b1;
    apb_read_check(18'h520, 32'h1);
    mon_status.snap_busy = 1'b0;
    apb_read_check(18'h520, 32'h0);

    // unit status
    fe_status.agc_gain_x = 16'h1357;
    fe_status.agc_gain_y = 16'h2468;
    tr_status.locked = 1'b1;
    tr_status.fill = 8'h9A;
    tr_status.delta = -24'sd5;
    adapt_status.offset = -4'sd3;
    adapt_status.center_limit = 1'b1;
    adapt_status.uneven = 1'b1;
    adapt_status.error_power = 16'hBEEF;
    foe_status.freq = 32'hCAFE_F00D;
    cpe_status.radii_valid = 1'b1;
    cpe_status.thresh = 12'hABC;
    cpe_status.radius_in = 12'h123;
    cpe_status.radius_out = 12'h456;
    fs_status.locked = 1'b1;
    fs_status.swap = 1'b1;
    fs_status.quadrant_x = 2'd2;
    fs_status.quadrant_y = 2'd3;
    apb_read_check(18'h404, 32'h2468_1357);
    apb_read_check(18'h410, 32'h0000_9A01);
    apb_read_check(18'h414, 32'hFFFF_FFFB);
    apb_read_check(18'h418, 32'hBEEF_003D);
    apb_read_check(18'h41C, 32'hCAFE_F00D);
    apb_read_check(18'h420, 32'h0ABC_0001);
    apb_read_check(18'h424, 32'h0456_0123);
    apb_read_check(18'h428, 32'h0000_00E3);
    cpe_status.collapse = 1'b1;
    apb_read_check(18'h420, 32'h0ABC_0003);

    // captured on the unit pulses
    @(posedge clk);
    fe_status.power_x <= 16'h0101;
    fe_status.power_y <= 16'h0202;
    fe_status.power_valid <= 1'b1;
    @(posedge clk);
    fe_status.power_x <= 16'h0303;
    fe_status.power_valid <= 1'b0;
    apb_read_check(18'h400, 32'h0202_0101);
    @(posedge clk);
    cdc_status.scan_peak <= 9'h155;
    cdc_status.scan_peak_metric <= 32'h7777_8888;
    cdc_status.scan_done <= 1'b1;
    @(posedge clk);
    cdc_status.scan_done <= 1'b0;
    cdc_status.scan_peak <= 9'h0;
    apb_read_check(18'h408, 32'h0155_0000);
    apb_read_check(18'h40C, 32'h7777_8888);
    idle_status();
  endtask

  // ---------------------------------------------------------------------------
  // Scan metric and snapshot windows
  // ---------------------------------------------------------------------------
  task automatic test_windows();
    int          words   [6] = '{0, 1, 2, 255, 256, 511};
    int          snaps   [5] = '{0, 1, 8191, 8192, 16383};
    int          earlier;
    logic [31:0] data;
    bit          err;

    foreach (words[i]) begin
      apb_read_check(SCAN_WIN + 18'(4 * words[i]), scan_word(words[i]));
      check(last_waits == 3, $sformatf("scan read took %0d wait states", last_waits));
    end
    apb_write(SCAN_WIN, 32'h1, 4'hF, 1'b1);
    check(last_waits == 3, "scan write wait states");

    foreach (snaps[i]) begin
      earlier = snap_reqs;
      apb_read_check(SNAP_WIN + 18'(4 * snaps[i]), snap_word(snaps[i]));
      check(last_waits == 4, $sformatf("snapshot read took %0d wait states", last_waits));
      check(snap_reqs == earlier + 1, "one snapshot request per read");
    end

    // refused, unanswered and written
    snap_refuse = 1'b1;
    apb_read_check(SNAP_WIN + 18'h40, 32'h0, 1'b1);
    check(last_waits == 4, "refused snapshot wait states");
    snap_refuse = 1'b0;
    snap_mute   = 1'b1;
    apb_read_check(SNAP_WIN + 18'h40, 32'h0, 1'b1);
    snap_mute = 1'b0;
    earlier   = snap_reqs;
    apb_write(SNAP_WIN + 18'h40, 32'h1, 4'hF, 1'b1);
    check(last_waits == 4, "snapshot write wait states");
    check(snap_reqs == earlier, "a snapshot write sent a request");

    // unmapped windows
    foreach (UNMAPPED_FAR[i]) begin
      apb_read_check(UNMAPPED_FAR[i], 32'h0, 1'b1);
      check(last_waits == 1, "unmapped window wait states");
      apb_write(UNMAPPED_FAR[i], 32'h1, 4'hF, 1'b1);
    end

    // soft reset: registers stay, windows refuse, first access after release works
    apb_write(FE_CTRL, 32'h0000_1234);
    apb_write(CTRL, 32'h1);
    wait_cycles(2);
    check(!dp_rst_n, "datapath not in reset");
    apb_read_check(CTRL, 32'h1);
    apb_read_check(FE_CTRL, 32'h0000_1204);
    earlier = snap_reqs;
    apb_read_check(SNAP_WIN + 18'h8, 32'h0, 1'b1);
    check(last_waits == 4, "snapshot in soft reset wait states");
    check(snap_reqs == earlier, "snapshot request sent in soft reset");
    apb_read_check(SCAN_WIN + 18'h8, 32'h0, 1'b1);
    apb_write(CTRL, 32'h0);
    @(negedge clk);
    check(dp_rst_n, "datapath still in reset after SOFT_RST cleared");
    apb_xfer(1'b0, SNAP_WIN + 18'h8, 32'h0, 4'h0, data, err, 1'b1);
    check(!err && data == snap_word(2), "snapshot read in the first cycle after soft reset");
    apb_xfer(1'b0, SCAN_WIN + 18'hC, 32'h0, 4'h0, data, err);
    check(!err && data == scan_word(3), "scan read after soft reset");
  endtask

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------
  function automatic logic signed [DISP_W-1:0] disp_of(words_t w);
    return w[1][17:0];
  endfunction

  task automatic wait_gen_start(input int earlier);
    int n = 0;
    while (gen_starts == earlier) begin
      @(posedge clk);
      n++;
      if (n > 20 * FFT_T + 2 * MAX_LAT) begin
        check(1'b0, "generation never started");
        return;
      end
    end
  endtask

  task automatic clear_commit_irq();
    apb_write(IRQ_STATUS, 32'h1 << B_COMMIT);
    @(negedge clk);
    check(!irq, "o_irq still high after clearing COMMIT_DONE");
  endtask

  task automatic check_flip_timing(input longint flip_at);
    check(flip_at >= gen_done_seen + 2, "tag flipped earlier the coefficients were ready");
    check(flip_at - FFT_T < gen_done_seen + 2, "tag flip missed the first block boundary");
  endtask

  task automatic test_commit();
    words_t w;
    words_t reset_words;
    longint flip_at;
    int     earlier;

    foreach (reset_words[i]) reset_words[i] = STAGE_RESET[i];
    w = random_set();
    apb_write(CTRL, 32'h2);
    apb_write(IRQ_ENABLE, 32'h1 << B_COMMIT);
    write_stage(w);
    check(in_set == 1'b0, "tag not 0 after reset");
    check_active(reset_words, "reset");

    earlier = gen_starts;
    apb_write(PSET_CMD, 32'h1);
    apb_read_check(PSET_STATUS, 32'h1, 1'b0, 32'h1);
    apb_write(STAGE + 18'h8, 32'h0000_1234, 4'hF, 1'b1);
    apb_read_check(STAGE + 18'h8, w[2]);

    wait_gen_start(earlier);
    @(negedge clk);
    check(gen_bank_r == 1'b1, "generation not on the inactive bank");
    check(gen_disp_r == disp_of(w), "generation dispersion is not the staged value");
    check(gen_scale_r == w[2][15:0], "generation scale is not the staged value");
    apb_read_check(PSET_STATUS, 32'h5, 1'b0, 32'h1D);

    wait_flip(20 * FFT_T, flip_at);
    check_flip_timing(flip_at);
    check(in_set == 1'b1, "tag did not flip to 1");
    check(bank[1] == words_to_set(w), "bank 1 does not hold the staged set");
    check(bank[0] == words_to_set(reset_words), "bank 0 changed");
    if (tail_lat > 60) begin
      apb_read_check(PSET_STATUS, 32'h30, 1'b0, 32'h3F);
      check(!irq, "COMMIT_DONE before the tail saw the new set");
    end
    apb_write(STAGE + 18'h8, w[2]);

    check_drain(1'b1);
    apb_read_check(PSET_STATUS, 32'h20, 1'b0, 32'h3F);
    apb_read_check(IRQ_STATUS, 32'h1 << B_COMMIT);
    check_active(w, "after commit");
    clear_commit_irq();
    wait_blocks(3);
    check(flips == 1, "more than one flip");
  endtask

  task automatic test_commit_b2b();
    words_t a;
    words_t b;
    words_t c;
    longint flip_at;
    longint a_done;
    int     earlier;

    apb_write(CTRL, 32'h2);
    apb_write(IRQ_ENABLE, 32'h1 << B_COMMIT);
    a = random_set();
    write_stage(a);
    apb_write(PSET_CMD, 32'h1);
    wait_flip(20 * FFT_T, flip_at);

    // B is requested while A is in flight, and COMMIT twice
    b = random_set();
    write_stage(b);
    earlier = gen_starts;
    apb_write(PSET_CMD, 32'h1);
    apb_write(PSET_CMD, 32'h1);
    apb_read_check(PSET_STATUS, 32'h11, 1'b0, 32'h1F);
    check_drain(1'b1);
    a_done = cycle;
    clear_commit_irq();
    wait_gen_start(earlier);
    check(gen_start_cycle >= a_done, "second generation started while the first was in flight");
    check(gen_starts == earlier + 1, "second generation count");
    wait_flip(20 * FFT_T, flip_at);
    check_flip_timing(flip_at);
    check(in_set == 1'b0 && bank[0] == words_to_set(b) && bank[1] == words_to_set(a),
          "banks after two commits");
    check_drain(1'b0);
    clear_commit_irq();
    wait_blocks(2 * gen_lat / FFT_T + 4);
    check(flips == 2, $sformatf("%0d flips for two commits", flips));

    // scanned dispersion: candidate 510 is -2, centre -1.5 steps
    @(posedge clk);
    cdc_status.scan_peak <= 9'd510;
    cdc_status.scan_done <= 1'b1;
    @(posedge clk);
    cdc_status.scan_done <= 1'b0;
    wait_cycles(3);
    apb_read_check(SCAN_DISP, 32'h8000_0000 | 32'(-32'sd411) & 32'h7FFF_FFFF);
    apb_write(CTRL, 32'h0);
    c = random_set();
    write_stage(c);
    earlier = gen_starts;
    apb_write(PSET_CMD, 32'h1);
    wait_gen_start(earlier);
    @(negedge clk);
    check(gen_disp_r == -18'sd411, "software commit did not take the scanned dispersion");
    wait_flip(20 * FFT_T, flip_at);
    check(bank[1].disp == -18'sd411, "bank dispersion is not the scanned value");
    c[1] = 32'(-32'sd411) & 32'h0003_FFFF;
    check(bank[1] == words_to_set(c), "other fields differ from staging");
    check_drain(1'b1);
    clear_commit_irq();
    apb_read_check(ACTIVE + 18'h4, 32'hFFFF_FE65);

    // saturation of the scanned value
    apb_write(SCAN_STEP, 32'h0000_7FFF);
    @(posedge clk);
    cdc_status.scan_peak <= 9'd255;
    cdc_status.scan_done <= 1'b1;
    @(posedge clk);
    cdc_status.scan_done <= 1'b0;
    wait_cycles(3);
    apb_read_check(SCAN_DISP, 32'h8001_FFFF);
    @(posedge clk);
    cdc_status.scan_peak <= 9'd256;
    cdc_status.scan_done <= 1'b1;
    @(posedge clk);
    cdc_status.scan_done <= 1'b0;
    wait_cycles(3);
    apb_read_check(SCAN_DISP, 32'hFFFE_0000);
  endtask

  // The tail latency is set far above the generation time, so a commit taken
  // just after a soft reset sees the reset value of the tail tag first.
  task automatic test_commit_reset();
    words_t w;
    words_t held;
    longint flip_at;
    int     earlier;

    apb_write(CTRL, 32'h2);
    apb_write(IRQ_ENABLE, 32'h1 << B_COMMIT);

    // first commit, tag 1
    w = random_set();
    write_stage(w);
    apb_write(PSET_CMD, 32'h1);
    wait_flip(20 * FFT_T, flip_at);
    check_drain(1'b1);
    clear_commit_irq();

    // soft reset during generation
    w = random_set();
    write_stage(w);
    earlier = gen_starts;
    apb_write(PSET_CMD, 32'h1);
    wait_gen_start(earlier);
    wait_cycles(3);
    apb_write(CTRL, 32'h3);
    wait_cycles(5);
    check(!dp_rst_n, "soft reset not applied");
    apb_read_check(PSET_STATUS, 32'h21, 1'b0, 32'h3F);
    apb_write(STAGE, 32'h0, 4'hF, 1'b1);
    earlier = gen_starts;
    apb_write(CTRL, 32'h2);
    wait_gen_start(earlier);
    check(gen_start_cycle <= cycle && gen_start_cycle - last_first_access < 8,
          "generation not restarted at once after the soft reset");
    wait_flip(20 * FFT_T, flip_at);
    check(bank[0] == words_to_set(w), "bank 0 after restarted commit");
    check(!irq, "commit done on the reset value of the tail tag");
    check_drain(1'b0);
    clear_commit_irq();

    // soft reset while a commit is in flight
    held = w;
    w = random_set();
    write_stage(w);
    apb_write(PSET_CMD, 32'h1);
    wait_flip(20 * FFT_T, flip_at);
    apb_write(CTRL, 32'h3);
    wait_cycles(3);
    apb_read_check(PSET_STATUS, 32'h20, 1'b0, 32'h3F);
    check(in_set == 1'b1, "soft reset changed the tag");
    check(bank[1] == words_to_set(w) && bank[0] == words_to_set(held), "soft reset changed a bank");
    apb_write(CTRL, 32'h2);
    check_active(w, "after soft reset in flight");

    // new tag 0 equals the reset value at the tail, and a third commit waits
    w = random_set();
    write_stage(w);
    apb_write(PSET_CMD, 32'h1);
    wait_flip(20 * FFT_T, flip_at);
    check(line_tag[tail_lat-1] == 1'b0 && !line_real[tail_lat-1],
          "tail not showing the reset value at the flip");
    held = w;
    w = random_set();
    write_stage(w);
    earlier = gen_starts;
    apb_write(PSET_CMD, 32'h1);
    check(!irq, "commit done on the reset value of the tail tag");
    check_drain(1'b0);
    clear_commit_irq();
    wait_flip(20 * FFT_T + MAX_LAT, flip_at);
    check(bank[1] == words_to_set(w) && bank[0] == words_to_set(held),
          "banks after the third commit");
    check_drain(1'b1);
  endtask

  // The soft reset write is placed so that its ready cycle is the last cycle
  // of a block in which a commit would be taken, which needs a generation time
  // of one cycle.
  task automatic test_commit_soft_edge();
    words_t        w;
    logic   [31:0] data;
    bit            err;
    longint        flip_at;
    int            flips_before;

    check(gen_lat == 1, "this case needs a generation time of one cycle");
    apb_write(CTRL, 32'h2);
    apb_write(IRQ_ENABLE, 32'h1 << B_COMMIT);
    w = random_set();
    write_stage(w);

    // COMMIT has its first access cycle 6 cycles before a block ends, so the
    // coefficients are ready in the ready cycle of the SOFT_RST write
    do @(negedge clk); while (!blk_start);
    repeat (FFT_T - 8) @(posedge clk);
    flips_before = flips;
    apb_xfer(1'b1, PSET_CMD, 32'h1, 4'hF, data, err, 1'b1);
    check(!err, "COMMIT refused");
    wait_cycles(1);
    apb_write(CTRL, 32'h3);
    wait_cycles(4);
    check(flips == flips_before, "commit taken as the soft reset began");
    apb_read_check(PSET_STATUS, 32'h1, 1'b0, 32'h3F);
    apb_write(CTRL, 32'h2);
    wait_flip(20 * FFT_T, flip_at);
    check(bank[1] == words_to_set(w), "bank after the commit held by the soft reset");
    check_drain(1'b1);
  endtask

  // Software and sequencer requests waiting together: software goes first
  task automatic test_commit_seq();
    words_t w;
    words_t expect_seq;
    longint flip_at;
    longint sw_done;
    int     earlier;

    apb_write(CTRL, 32'h2);
    apb_write(IRQ_ENABLE, 32'h1 << B_COMMIT);
    apb_write(SEQ_TIMEOUT0, 32'h0);
    apb_write(SEQ_TIMEOUT1, 32'h0);
    apb_write(SEQ_CTRL, 32'h1);
    w = random_set();
    write_stage(w);
    earlier = gen_starts;
    apb_write(PSET_CMD, 32'h1);
    wait_gen_start(earlier);

    // scan result while the software commit generates
    @(posedge clk);
    cdc_status.scan_peak <= 9'd7;
    cdc_status.scan_done <= 1'b1;
    @(posedge clk);
    cdc_status.scan_done <= 1'b0;
    wait_cycles(4);
    apb_read_check(PSET_STATUS, 32'h3, 1'b0, 32'h3);
    check(gen_disp_r == disp_of(w), "software generation lost its dispersion");

    wait_flip(20 * FFT_T, flip_at);
    check(bank[1] == words_to_set(w), "software set not taken first");
    apb_read_check(PSET_STATUS, 32'h12, 1'b0, 32'h13);
    apb_write(STAGE + 18'h18, 32'h0000_0007);
    apb_read_check(STAGE + 18'h18, 32'h0000_0007);
    earlier = gen_starts;
    check_drain(1'b1);
    sw_done = cycle;
    clear_commit_irq();

    wait_gen_start(earlier);
    check(gen_start_cycle >= sw_done, "sequencer generation during the software commit");
    check(gen_disp_r == 18'sd2055, "sequencer generation dispersion");
    wait_flip(20 * FFT_T, flip_at);
    expect_seq = w;
    expect_seq[1] = 32'd2055;
    check(bank[0] == words_to_set(expect_seq), "sequencer set is not the active set with the scan");
    check_drain_at_cdc(1'b0, 1'b0);
    check(!tail_real(1'b0), "tail reached before the sequencer commit ended");
    clear_commit_irq();
    expect_state(S_SCAN, "before the new tag filled the timing detector window");
    while (!(tr_sb.valid && tr_sb.set == 1'b0)) @(negedge clk);
    wait_state(S_TIMING, 20, "after the new tag filled the timing detector window");

    // the next software commit is taken only once the tail has the new tag
    w = random_set();
    write_stage(w);
    apb_write(PSET_CMD, 32'h1);
    wait_flip(20 * FFT_T + MAX_LAT, flip_at);
    check(bank[1] == words_to_set(w), "software set after the sequencer commit");
    check_drain(1'b1);
  endtask

  // Commits that end without a valid beat at the tail: made under the scan
  // after a reset, made before the stream starts, and made while the stream
  // is stopped after data has flowed.
  task automatic commit_and_flip(output words_t w);
    longint flip_at;
    w = random_set();
    write_stage(w);
    apb_write(PSET_CMD, 32'h1);
    wait_flip(20 * FFT_T + 2 * MAX_LAT, flip_at);
  endtask

  task automatic test_commit_empty();
    words_t w;
    longint start;

    check(cdc_lat > 2 * FFT_T && tail_lat > cdc_lat + 2 * FFT_T,
          "latencies too short for this test");

    // reset under the scan, valid beats only before the compensator output
    cdc_mute = 1'b1;
    apply_reset();
    apb_write(CTRL, 32'h2);
    apb_write(IRQ_ENABLE, 32'h1 << B_COMMIT);
    commit_and_flip(w);
    check_drain_at_cdc(in_set, 1'b1);
    apb_read_check(PSET_STATUS, {26'h0, in_set, 5'h0}, 1'b0, 32'h3F);
    check_active(w, "commit ended under the scan");
    clear_commit_irq();
    cdc_mute = 1'b0;
    commit_and_flip(w);
    check_drain(in_set);
    check_active(w, "first commit after the scan");
    clear_commit_irq();

    // stream stopped since the reset
    stream_on = 1'b0;
    apply_reset();
    apb_write(CTRL, 32'h2);
    apb_write(IRQ_ENABLE, 32'h1 << B_COMMIT);
    commit_and_flip(w);
    check_drain_at_cdc(in_set, 1'b1);
    check_line_empty("stream stopped since the reset");
    check_active(w, "commit before the stream starts");
    clear_commit_irq();

    // stream stopped after data: the commit stays in flight until data flows
    stream_on = 1'b1;
    wait_cycles(tail_lat + 2 * FFT_T);
    stream_on = 1'b0;
    wait_cycles(tail_lat + 2);
    commit_and_flip(w);
    wait_blocks(40);
    apb_read_check(PSET_STATUS, {26'h0, in_set, 5'h10}, 1'b0, 32'h3F);
    check(!irq, "commit ended with the stream stopped");
    start = cycle;
    stream_on = 1'b1;
    check_drain(in_set);
    check(cycle - start <= tail_lat + 2, "commit did not end once data flowed");
    check_active(w, "commit ended when data flowed again");
    clear_commit_irq();

    // stream stopped after data: a soft reset empties the datapath, and the
    // commit made after it ends at the compensator output
    wait_cycles(tail_lat);
    stream_on = 1'b0;
    commit_and_flip(w);
    wait_blocks(10);
    check(!irq, "commit ended with the stream stopped");
    apb_write(CTRL, 32'h3);
    wait_cycles(3);
    apb_read_check(PSET_STATUS, {26'h0, in_set, 5'h00}, 1'b0, 32'h3F);
    apb_write(CTRL, 32'h2);
    commit_and_flip(w);
    check_drain_at_cdc(in_set, 1'b1);
    check_line_empty("stream stopped across the soft reset");
    check_active(w, "commit after the soft reset");
    clear_commit_irq();
    stream_on = 1'b1;
  endtask

  // Random commits, soft resets and waits. The bank and tag monitors run
  // throughout, and in the end the last set committed must be active.
  task automatic test_commit_random();
    words_t        w;
    words_t        last;
    logic   [31:0] data;
    int            commits = 0;
    int            resets = 0;
    int            n;
    bit            err;

    foreach (last[i]) last[i] = STAGE_RESET[i];
    apb_write(CTRL, 32'h2);
    for (int step = 0; step < 100; step++) begin
      case ($urandom_range(
          0, 5
      ))
        0, 1, 2: begin
          read_field(PSET_STATUS, data);
          if (data[0]) begin
            // the commit may be taken between the status read and the write
            apb_xfer(1'b1, STAGE + 18'h18, 32'h0000_0009, 4'hF, data, err);
            if (!err) begin
              read_field(PSET_STATUS, data);
              check(!data[0], "staging write accepted while PENDING");
            end
          end else begin
            w = random_set();
            write_stage(w);
            apb_write(PSET_CMD, 32'h1);
            last = w;
            commits++;
          end
        end
        3: begin
          apb_write(CTRL, 32'h3);
          wait_cycles($urandom_range(0, 2 * FFT_T));
          apb_write(CTRL, 32'h2);
          resets++;
        end
        4: wait_cycles($urandom_range(1, 4 * FFT_T));
        default: wait_cycles($urandom_range(1, tail_lat));
      endcase
    end

    n = 0;
    do begin
      read_field(PSET_STATUS, data);
      n++;
    end while ((data & 32'h13) != 0 && n < 4000);
    check((data & 32'h13) == 0, "commits never drained");
    check_active(last, "after random commits");
    check(flips == commits, $sformatf("%0d flips for %0d commits", flips, commits));
    check(commits >= 3 && resets >= 3, $sformatf("%0d commits and %0d resets", commits, resets));
  endtask

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  task automatic test_irq();
    int sources[8] = '{B_ELASTIC, B_SLIP, B_HDR_LOST, B_SING, B_DROP, B_SNAP, B_SCAN, B_GAP};
    logic [31:0] data;
    bit err;

    apb_write(IRQ_ENABLE, 32'h0000_7FFF);
    @(negedge clk);
    check(!irq, "o_irq high with no status");

    foreach (sources[i]) begin
      pulse(sources[i]);
      @(negedge clk);
      check(irq, $sformatf("o_irq not set by source %0d", sources[i]));
      apb_read_check(IRQ_STATUS, 32'h1 << sources[i]);
      apb_write(IRQ_STATUS, 32'h1 << sources[i]);
      @(negedge clk);
      check(!irq, "o_irq still high after clear");
      apb_read_check(IRQ_STATUS, 32'h0);
    end

    // collapse is an edge
    @(posedge clk);
    cpe_status.collapse <= 1'b1;
    wait_cycles(3);
    apb_read_check(IRQ_STATUS, 32'h1 << B_COLLAPSE);
    apb_write(IRQ_STATUS, 32'h1 << B_COLLAPSE);
    wait_cycles(3);
    apb_read_check(IRQ_STATUS, 32'h0);
    cpe_status.collapse <= 1'b0;

    // mask
    apb_write(IRQ_ENABLE, 32'h1 << B_SING);
    pulse(B_SLIP);
    @(negedge clk);
    check(!irq, "masked source raised o_irq");
    apb_read_check(IRQ_STATUS, 32'h1 << B_SLIP);
    apb_write(IRQ_ENABLE, 32'h1 << B_SLIP);
    @(negedge clk);
    check(irq, "o_irq not raised when the source was enabled");
    apb_write(IRQ_STATUS, 32'h1 << B_SLIP, 4'b1110);
    apb_read_check(IRQ_STATUS, 32'h1 << B_SLIP);
    apb_write(IRQ_STATUS, 32'h1 << B_SLIP);
    apb_read_check(IRQ_STATUS, 32'h0);

    // two events in one cycle
    @(posedge clk);
    fs_status.slip <= 1'b1;
    adapt_status.sing_event <= 1'b1;
    @(posedge clk);
    fs_status.slip <= 1'b0;
    adapt_status.sing_event <= 1'b0;
    apb_read_check(IRQ_STATUS, (32'h1 << B_SLIP) | (32'h1 << B_SING));
    apb_write(IRQ_STATUS, 32'hFFFF_FFFF);
    apb_read_check(IRQ_STATUS, 32'h0);

    // clear against a new event: in the first access cycle the event wins,
    // one cycle before, the clear wins
    pulse(B_SLIP);
    hook_source = B_SLIP;
    hook_phase  = 1;
    apb_write(IRQ_STATUS, 32'h1 << B_SLIP);
    hook_source = -1;
    apb_read_check(IRQ_STATUS, 32'h1 << B_SLIP);
    hook_source = B_SLIP;
    hook_phase  = 0;
    apb_write(IRQ_STATUS, 32'h1 << B_SLIP);
    hook_source = -1;
    apb_read_check(IRQ_STATUS, 32'h0);
    @(negedge clk);
    check(irq == 1'b0, "o_irq after the clear won");
  endtask

  // ---------------------------------------------------------------------------
  // Both resets in mid traffic, with an access in the first cycle after each
  // ---------------------------------------------------------------------------
  task automatic test_resets();
    words_t w;
    logic [31:0] data;
    bit err;
    longint flip_at;

    // i_rst_n alone, during a snapshot read and a pending commit
    apb_write(FE_CTRL, 32'h0000_1234);
    apb_write(IRQ_ENABLE, 32'h1 << B_SLIP);
    apb_write(CTRL, 32'h2);
    w = random_set();
    write_stage(w);
    apb_write(PSET_CMD, 32'h1);
    pulse(B_SLIP);
    @(negedge clk);
    check(irq, "o_irq before reset");

    // A snapshot read cut off by the reset in its first access cycle. The
    // requester waits for PREADY, so the transfer is abandoned and its pins
    // are returned to idle here.
    fork
      begin
        logic [31:0] lost;
        logic        lost_err;
        u_apb.transfer(1'b0, SNAP_WIN + 18'h10, 32'h0, 4'h0, lost, lost_err);
      end
    join_none
    repeat (3) @(posedge clk);
    disable fork;
    rst_n           <= 1'b0;
    u_apb.o_psel    <= 1'b0;
    u_apb.o_penable <= 1'b0;
    repeat (4) begin
      @(negedge clk);
      check(!pready, "PREADY in reset");
      @(posedge clk);
    end
    @(negedge clk);
    check(!dp_rst_n && !irq, "datapath reset or o_irq in reset");
    @(posedge clk);
    rst_n <= 1'b1;
    apb_xfer(1'b0, FE_CTRL, 32'h0, 4'h0, data, err, 1'b1);
    check(!err && data == 32'h0000_880E, "register not at reset value after i_rst_n");
    check(last_waits == 1, "wait states after reset");
    apb_read_check(IRQ_ENABLE, 32'h0);
    apb_read_check(IRQ_STATUS, 32'h0);
    apb_read_check(PSET_STATUS, 32'h0);
    apb_read_check(STAGE + 18'h24, STAGE_RESET[9]);
    check(in_set == 1'b0 && dp_rst_n, "tag or datapath reset after i_rst_n");

    // soft reset alone, during a pending commit
    apb_write(FE_CTRL, 32'h0000_1234);
    apb_write(IRQ_ENABLE, 32'h1 << B_COMMIT);
    apb_write(CTRL, 32'h2);
    w = random_set();
    write_stage(w);
    apb_write(PSET_CMD, 32'h1);
    apb_write(CTRL, 32'h3);
    @(negedge clk);
    check(!dp_rst_n, "datapath not in reset in the cycle after SOFT_RST");
    apb_read_check(FE_CTRL, 32'h0000_1204);
    apb_read_check(PSET_STATUS, 32'h1, 1'b0, 32'h1F);
    apb_read_check(STAGE + 18'h8, w[2]);
    apb_read_check(SCAN_WIN, 32'h0, 1'b1);
    apb_write(CTRL, 32'h2);
    @(negedge clk);
    check(dp_rst_n, "datapath still in reset");
    apb_xfer(1'b0, SNAP_WIN + 18'h20, 32'h0, 4'h0, data, err, 1'b1);
    check(!err && data == snap_word(8), "snapshot read in the first cycle after soft reset");
    wait_flip(20 * FFT_T, flip_at);
    check(bank[1] == words_to_set(w), "commit after soft reset");
    check_drain(1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  task automatic expect_state(input int state, input string what);
    logic [31:0] data;
    read_field(SEQ_STATUS, data);
    check(data[3:0] == 4'(state), $sformatf("%s: state %0d, expected %0d", what, data[3:0], state));
  endtask

  // polls SEQ_STATUS, limit in cycles
  task automatic wait_state(input int state, input int limit, input string what);
    logic [31:0] data;
    longint start = cycle;
    forever begin
      read_field(SEQ_STATUS, data);
      if (int'(data[3:0]) == state || cycle - start > limit) break;
    end
    check(int'(data[3:0]) == state, $sformatf("%s: state %0d, expected %0d", what, data[3:0], state
          ));
  endtask

  // controls per state: scan, loop, mode, foe, tracker, cpe, fs, out
  task automatic expect_drive(input bit scan, input bit loop, input int mode, input bit foe,
                              input bit tracker, input bit cpe, input bit fs, input bit out,
                              input string what);
    @(negedge clk);
    check(cdc_ctrl.scan_en == scan, {what, ": scan_en"});
    check(tr_ctrl.loop_en == loop, {what, ": loop_en"});
    check(int'(adapt_ctrl.mode) == mode, {what, ": adaptation mode"});
    check(foe_ctrl.en == foe, {what, ": foe en"});
    check(cpe_ctrl.tracker_en == tracker, {what, ": tracker_en"});
    check(cpe_ctrl.en == cpe, {what, ": cpe en"});
    check(fs_ctrl.en == fs, {what, ": fs en"});
    check(out_ctrl.en == out, {what, ": out en"});
  endtask

  task automatic adapt_update(input logic [15:0] power, input bit uneven = 1'b0);
    @(posedge clk);
    adapt_status.error_power <= power;
    adapt_status.uneven <= uneven;
    adapt_status.update <= 1'b1;
    @(posedge clk);
    adapt_status.update <= 1'b0;
    wait_cycles(6);
  endtask

  task automatic foe_update(input logic [31:0] residual);
    @(posedge clk);
    foe_residual      <= residual;
    foe_status.update <= 1'b1;
    @(posedge clk);
    foe_status.update <= 1'b0;
    wait_cycles(4);
  endtask

  // FREQ windows of 256 cycles at every P
  localparam int FREQ_WINDOW = 256;

  task automatic test_seq();
    longint freq_entry;
    int earlier;
    int pulses;
    longint flip_at;
    logic [31:0] data;

    apb_write(SEQ_TIMEOUT0, 32'h0);
    apb_write(SEQ_TIMEOUT1, 32'h0);
    apb_write(SEQ_ACQ, 32'h0000_0203);
    apb_write(SEQ_CRIT, (32'(FREQ_WINDOW / FFT_T) << 16) | 32'h0000_0202);
    apb_write(SEQ_THRESH, 32'h0400_0800);
    apb_write(IRQ_ENABLE, 32'h0);

    // register values that the sequencer must override
    apb_write(TR_CTRL, 32'h4008_0C62);
    apb_write(OUT_CTRL, 32'h0000_0081);
    expect_drive(0, 1, 0, 0, 0, 0, 0, 1, "sequencer off");

    // SCAN and its dispersion commit
    pulses = freq_est_pulses;
    apb_write(SEQ_CTRL, 32'h1);
    wait_cycles(2);
    expect_state(S_SCAN, "enabled");
    expect_drive(1, 0, 0, 0, 0, 0, 0, 0, "SCAN");
    earlier = gen_starts;
    @(posedge clk);
    cdc_status.scan_peak <= 9'd3;
    cdc_status.scan_done <= 1'b1;
    @(posedge clk);
    cdc_status.scan_done <= 1'b0;
    wait_gen_start(earlier);
    @(negedge clk);
    check(gen_disp_r == 18'sd959 && gen_scale_r == 16'h0778, "sequencer commit arguments");
    apb_read_check(PSET_STATUS, 32'h2, 1'b0, 32'h3);
    expect_drive(0, 0, 0, 0, 0, 0, 0, 0, "SCAN commit");
    wait_flip(20 * FFT_T, flip_at);
    check(bank[1].disp == 18'sd959, "sequencer commit dispersion");
    check(bank[1].cd_scale == bank[0].cd_scale && bank[1].pilot_n == bank[0].pilot_n,
          "sequencer commit changed other fields");
    wait_state(S_TIMING, tail_lat + 20, "after the dispersion commit");
    expect_drive(0, 0, 0, 0, 0, 0, 0, 0, "TIMING");
    check(freq_est_pulses == pulses + 1, "FREQ_EST on entry to TIMING");

    // TIMING
    pulse_freq_done();
    expect_drive(0, 1, 0, 0, 0, 0, 0, 0, "TIMING loop closed");
    tr_status.locked = 1'b1;
    wait_state(S_CMA, 10, "timing lock");
    expect_drive(0, 1, 1, 0, 1, 0, 0, 0, "CMA");

    // CMA then RDE, CMA held on while the outputs read coupled
    earlier = foe_first_pulses;
    adapt_update(16'hFFFF);
    wait_blocks(4);
    wait_cycles(2);
    expect_drive(0, 1, 1, 0, 1, 0, 0, 0, "CMA past CMA_BLOCKS with coupled outputs");
    adapt_update(16'h0100);
    expect_drive(0, 1, 2, 1, 1, 0, 0, 0, "RDE");
    check(foe_first_pulses == earlier + 1, "FOE FIRST on entry to RDE");
    adapt_update(16'h0800);
    expect_state(S_CMA, "first RDE update counted");
    adapt_update(16'h0801);
    adapt_update(16'h0800);
    expect_state(S_CMA, "run broken by an error above the RDE threshold");
    adapt_update(16'h0100);
    freq_entry = cycle;
    expect_state(S_FREQ, "two errors at or under the RDE threshold");
    expect_drive(0, 1, 2, 1, 1, 0, 0, 0, "FREQ");

    // FREQ, the last estimate of the first window and the signed mean are
    // within the tolerance but the mean magnitude is not, and the first of
    // the second window is not but the mean magnitude is
    foe_update(32'h0100_0000);
    foe_update(32'hFF00_0000);
    foe_update(32'h0020_0000);
    wait_cycles(int'(freq_entry + FREQ_WINDOW + 40 - cycle));
    expect_state(S_FREQ, "mean residual magnitude above the tolerance");
    foe_update(32'h0060_0000);
    foe_update(32'hFFE0_0000);
    wait_cycles(int'(freq_entry + 2 * FREQ_WINDOW - 40 - cycle));
    expect_state(S_FREQ, "second window still open");
    wait_cycles(60);
    expect_state(S_PHASE, "mean residual magnitude within the tolerance");
    expect_drive(0, 1, 2, 1, 1, 1, 0, 0, "PHASE");

    // PHASE
    cpe_status.radii_valid = 1'b1;
    cpe_status.collapse = 1'b1;
    wait_blocks(4);
    expect_state(S_PHASE, "collapsed ring tracker");
    cpe_status.collapse = 1'b0;
    wait_state(S_FRAME, 4 * FFT_T, "radii stable");
    expect_drive(0, 1, 2, 1, 1, 1, 1, 0, "FRAME");

    // FRAME, DD, LOCKED
    fs_status.locked = 1'b1;
    wait_state(S_DD, 10, "frame lock");
    expect_drive(0, 1, 3, 1, 1, 1, 1, 0, "DD");
    adapt_update(16'h0100);
    adapt_update(16'h0401);
    adapt_update(16'h0100);
    expect_state(S_DD, "one error under the DD threshold after the first update");
    apb_write(IRQ_ENABLE, 32'h1 << B_LOCKED);
    adapt_update(16'h0400);
    expect_state(S_LOCKED, "two errors at or under the DD threshold");
    expect_drive(0, 1, 3, 1, 1, 1, 1, 1, "LOCKED");
    check(irq, "SEQ_LOCKED interrupt");
    apb_write(IRQ_STATUS, 32'h7FFF);

    // frame lock lost
    fs_status.locked = 1'b0;
    wait_state(S_FRAME, 10, "frame lock lost");
    expect_drive(0, 1, 2, 1, 1, 1, 1, 0, "FRAME again");

    // hold and force
    apb_write(SEQ_CTRL, 32'h3);
    fs_status.locked = 1'b1;
    wait_blocks(3);
    expect_state(S_FRAME, "held");
    read_field(SEQ_STATUS, data);
    check(data[5], "STAGE_MET not set under hold");
    apb_write(SEQ_CTRL, 32'h1);
    wait_state(S_DD, 10, "hold released");
    apb_write(SEQ_CTRL, 32'h0000_002B);
    wait_cycles(2);
    expect_state(S_TIMING, "forced to TIMING");
    apb_write(SEQ_CTRL, 32'h0000_00CB);
    wait_cycles(2);
    expect_state(S_TIMING, "force to an illegal state ignored");
    apb_write(SEQ_CTRL, 32'h0000_004B);
    wait_cycles(2);
    expect_state(S_FREQ, "forced to FREQ");
    expect_drive(0, 1, 2, 1, 1, 0, 0, 0, "forced FREQ");

    // off: registers drive the units again
    apb_write(SEQ_CTRL, 32'h0);
    wait_cycles(2);
    expect_state(S_IDLE, "disabled");
    apb_write(SEQ_CTRL, 32'h0000_0048);
    wait_cycles(2);
    expect_state(S_IDLE, "FORCE with EN clear");
    expect_drive(0, 1, 0, 0, 0, 0, 0, 1, "disabled");

    // skip scan
    tr_status.locked = 1'b0;
    earlier = freq_est_pulses;
    apb_write(SEQ_CTRL, 32'h5);
    wait_cycles(2);
    expect_state(S_TIMING, "skip scan");
    check(freq_est_pulses == earlier + 1, "FREQ_EST with skip scan");
  endtask

  // DD criterion: DD_UPDATES updates in a row at or under DD_THRESH with the outputs even
  task automatic test_seq_dd();
    apb_write(SEQ_TIMEOUT0, 32'h0);
    apb_write(SEQ_TIMEOUT1, 32'h0);
    apb_write(LOS_CFG, 32'h0);
    apb_write(SEQ_CRIT, 32'h0000_0400);
    apb_write(SEQ_THRESH, 32'h0800_2000);
    apb_write(IRQ_ENABLE, 32'h0);
    fs_status.locked = 1'b1;
    apb_write(SEQ_CTRL, 32'h0000_0079);
    wait_state(S_DD, 20, "forced DD");
    adapt_update(16'h0100);

    // one output more than 3 dB behind the other
    repeat (6) adapt_update(16'h0200, 1'b1);
    expect_state(S_DD, "six updates under DD_THRESH with the outputs uneven");
    adapt_update(16'h0200, 1'b0);
    adapt_update(16'h0200, 1'b0);
    adapt_update(16'h0200, 1'b1);
    adapt_update(16'h0200, 1'b0);
    expect_state(S_DD, "run broken by uneven outputs");
    adapt_update(16'h0800, 1'b0);
    adapt_update(16'h0900, 1'b0);
    expect_state(S_DD, "run broken by an update over DD_THRESH");
    repeat (3) adapt_update(16'h0800, 1'b0);
    expect_state(S_DD, "three even updates at DD_THRESH");
    adapt_update(16'h0800, 1'b0);
    expect_state(S_LOCKED, "four even updates at or under DD_THRESH");
  endtask

  task automatic test_seq_timeout();
    logic [31:0] data;
    longint entry;
    longint restart;

    apb_write(SEQ_TIMEOUT0, 32'h0000_0203);
    apb_write(SEQ_TIMEOUT1, 32'h0);
    apb_write(IRQ_ENABLE, 32'h1 << B_RETRY);

    // TIMING times out after 2 block starts and restarts at TIMING
    apb_write(SEQ_CTRL, 32'h5);
    entry = cycle;
    wait_retry(entry, 2, restart);
    expect_state(S_TIMING, "restart with skip scan");
    read_field(SEQ_STATUS, data);
    check(data[15:8] == 8'd1, "RETRIES after one timeout");
    wait_retry(restart, 2, restart);
    read_field(SEQ_STATUS, data);
    check(data[15:8] == 8'd2, "RETRIES after two timeouts");

    // SCAN times out after 3 block starts
    apb_write(SEQ_CTRL, 32'h0);
    apb_write(SEQ_CTRL, 32'h1);
    entry = cycle;
    wait_retry(entry, 3, restart);
    expect_state(S_SCAN, "scan restarted");

    // hold stops timeouts
    apb_write(SEQ_CTRL, 32'h3);
    wait_blocks(6);
    @(negedge clk);
    check(!irq, "timeout under hold");
    apb_write(SEQ_TIMEOUT0, 32'h0);
    apb_write(SEQ_CTRL, 32'h1);

    // elastic error fails acquisition in CMA
    apb_write(SEQ_CTRL, 32'h0000_0039);
    wait_cycles(2);
    expect_state(S_CMA, "forced CMA");
    apb_write(IRQ_ENABLE, (32'h1 << B_ELASTIC) | (32'h1 << B_RETRY));
    pulse(B_ELASTIC);
    wait_cycles(3);
    expect_state(S_SCAN, "elastic error restarts");
    apb_read_check(IRQ_STATUS, (32'h1 << B_ELASTIC) | (32'h1 << B_RETRY));
    read_field(SEQ_STATUS, data);
    check(data[15:8] == 8'd4, "RETRIES after the elastic error");
  endtask

  // A retry must come after exactly the given number of block starts
  task automatic wait_retry(input longint from, input int blocks, output longint at);
    int n = 0;
    forever begin
      @(negedge clk);
      if (irq) break;
      n++;
      if (n > (blocks + 2) * FFT_T) begin
        check(1'b0, "no timeout");
        break;
      end
    end
    at = cycle;
    apb_write(IRQ_STATUS, 32'h1 << B_RETRY);
    check(at - from > (blocks - 1) * FFT_T && at - from <= blocks * FFT_T + 4, $sformatf(
          "timeout after %0d cycles for %0d blocks", at - from, blocks));
  endtask

  // ---------------------------------------------------------------------------
  // Loss of signal
  // ---------------------------------------------------------------------------
  logic [15:0] power = 16'h0100;
  logic [15:0] power_y_only = 16'h0;
  bit          power_on = 1'b0;

  always @(posedge clk) begin
    if (power_on) begin
      fe_status.power_valid <= blk_start;
      if (blk_start) begin
        fe_status.power_x <= power;
        fe_status.power_y <= (power_y_only != 0) ? power_y_only : power;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Front end for the LOS block grid
  // ---------------------------------------------------------------------------
  // With fe_on set the DUT sees the status of a real front end, fed with ADC
  // samples of amplitude 40 except in one window of cycles, where either
  // i_adc_valid is low or the samples are zero.
  localparam logic [ADC_W-1:0] ADC_LEVEL = ADC_W'(40);

  bit                              fe_on = 1'b0;
  bit                              window_zero = 1'b0;
  longint                          window_first = -1;
  longint                          window_last = -1;
  logic                            in_window;
  logic                            adc_valid;
  logic       [2*P-1:0][ADC_W-1:0] adc_lane;
  fe_status_t                      fe_live;
  sb_t                             fe_sb;
  smp_t       [2*P-1:0]            fe_x;
  smp_t       [2*P-1:0]            fe_y;

  always_comb begin
    in_window = cycle >= window_first && cycle <= window_last;
    adc_valid = !(in_window && !window_zero);
    adc_lane  = (in_window && window_zero) ? '0 : {(2 * P) {ADC_LEVEL}};
  end

  gsv_fe #(
      .P(P)
  ) u_fe (
      .i_clk      (clk),
      .i_rst_n    (dp_rst_n),
      .i_adc_valid(adc_valid),
      .i_adc_xi   (adc_lane),
      .i_adc_xq   (adc_lane),
      .i_adc_yi   (adc_lane),
      .i_adc_yq   (adc_lane),
      .i_blk_start(blk_start),
      .i_set      (in_set),
      .i_bank     (bank),
      .i_ctrl     (fe_ctrl),
      .o_status   (fe_live),
      .o_sb       (fe_sb),
      .o_x        (fe_x),
      .o_y        (fe_y)
  );

  assign fe_status_dut = fe_on ? fe_live : fe_status;

  // Whether one window of FFT_T cycles, d cycles after a block start, enters
  // LOS with BLOCKS = 1. By the rule of gap and low blocks only d = 0 covers a
  // whole block.
  task automatic los_window(input bit zero, input int d);
    logic   [31:0] status;
    longint        start;
    string         what;
    what = $sformatf("%s window at %0d cycles from a block start", zero ? "zero" : "gap", d);
    apb_write(IRQ_STATUS, 32'h7FFF);
    do @(negedge clk); while (!blk_start);
    start        = cycle + 2 * FFT_T;
    window_zero  = zero;
    window_first = start + d;
    window_last  = start + d + FFT_T - 1;
    while (cycle < window_last + 3 * FFT_T + 40) @(negedge clk);
    read_field(IRQ_STATUS, status);
    check(status[B_LOS_ENTER] == (d == 0), {what, ": LOS_ENTER"});
    check(status[B_LOS_EXIT] == (d == 0), {what, ": LOS_EXIT"});
    read_field(SEQ_STATUS, status);
    check(!status[4], {what, ": LOS still set"});
  endtask

  // The first block after a soft reset never counts, the second does
  task automatic los_after_reset(input int blocks);
    logic  [31:0] status;
    string        what;
    what = $sformatf("ADC valid low for %0d blocks from a soft reset", blocks);
    window_zero = 1'b0;
    window_first = cycle;
    window_last = cycle + MAX_CYCLES;
    apb_write(CTRL, 32'h1);
    apb_write(IRQ_STATUS, 32'h7FFF);
    fork
      apb_write(CTRL, 32'h0);
      begin
        do @(negedge clk); while (!blk_start);
        window_last = cycle + blocks * FFT_T - 1;
      end
    join
    while (cycle < window_last + 3 * FFT_T + 40) @(negedge clk);
    read_field(IRQ_STATUS, status);
    check(status[B_LOS_ENTER] == (blocks > 1), {what, ": LOS_ENTER"});
  endtask

  task automatic test_los_grid();
    apb_write(IRQ_ENABLE, (32'h1 << B_LOS_ENTER) | (32'h1 << B_LOS_EXIT));
    fe_on = 1'b1;
    wait_blocks(4);

    // gap blocks, no low block with a threshold of 0
    apb_write(LOS_CFG, 32'h0001_0000);
    for (int d = -2; d <= 2; d++) los_window(1'b0, d);

    // low blocks of zero samples with ADC valid high
    apb_write(LOS_CFG, 32'h0001_0001);
    for (int d = -2; d <= 2; d++) los_window(1'b1, d);

    apb_write(LOS_CFG, 32'h0001_0000);
    los_after_reset(1);
    los_after_reset(2);
    fe_on = 1'b0;
  endtask

  task automatic expect_holds(input bit held, input string what);
    @(negedge clk);
    check(
        fe_ctrl.hold == held && tr_ctrl.hold == held && adapt_ctrl.hold == held &&
              foe_ctrl.hold == held && cpe_ctrl.hold == held,
        {what, ": loop holds"});
  endtask

  task automatic test_los();
    logic [31:0] data;

    apb_write(SEQ_TIMEOUT0, 32'h0);
    apb_write(SEQ_TIMEOUT1, 32'h0);
    apb_write(LOS_CFG, 32'h0002_0040);
    apb_write(IRQ_ENABLE, (32'h1 << B_LOS_ENTER) | (32'h1 << B_LOS_EXIT));
    power_on = 1'b1;

    apb_write(SEQ_CTRL, 32'h0000_0039);
    wait_cycles(2);
    expect_state(S_CMA, "forced CMA");
    expect_holds(1'b0, "CMA");

    // one polarization still strong is not LOS
    wait_blocks(2);
    power = 16'h0010;
    power_y_only = 16'h0100;
    wait_blocks(4);
    expect_state(S_CMA, "one polarization low");
    power_y_only = 16'h0;
    wait_blocks(1);
    power = 16'h0100;
    wait_blocks(3);
    expect_state(S_CMA, "power back after one block");

    // two low blocks
    power = 16'h003F;
    wait_blocks(3);
    expect_state(S_LOS, "two low blocks");
    read_field(SEQ_STATUS, data);
    check(data[4], "SEQ_STATUS.LOS");
    expect_holds(1'b1, "LOS");
    expect_drive(0, 1, 1, 0, 1, 0, 0, 0, "LOS keeps the stage enables");
    check(irq, "LOS_ENTER interrupt");
    apb_read_check(IRQ_STATUS, 32'h1 << B_LOS_ENTER);
    apb_write(IRQ_STATUS, 32'h7FFF);

    // power returns: acquisition restarts from SCAN
    power = 16'h0040;
    wait_blocks(2);
    expect_state(S_SCAN, "power returned");
    expect_holds(1'b0, "after LOS");
    apb_read_check(IRQ_STATUS, 32'h1 << B_LOS_EXIT);
    apb_write(IRQ_STATUS, 32'h7FFF);

    // ADC valid low for two whole blocks
    fe_status.adc_gap = 1'b1;
    wait_blocks(4);
    expect_state(S_LOS, "ADC gap");
    fe_status.adc_gap = 1'b0;
    wait_blocks(3);
    expect_state(S_SCAN, "ADC back");

    // disabled detector
    apb_write(LOS_CFG, 32'h0000_0040);
    power = 16'h0000;
    wait_blocks(4);
    expect_state(S_SCAN, "LOS disabled");

    // without the sequencer the status and interrupt still work
    apb_write(SEQ_CTRL, 32'h0);
    apb_write(IRQ_STATUS, 32'h7FFF);
    apb_write(LOS_CFG, 32'h0002_0040);
    wait_blocks(4);
    read_field(SEQ_STATUS, data);
    check(data[4] && data[3:0] == 4'(S_IDLE), "LOS status with the sequencer off");
    apb_read_check(IRQ_STATUS, 32'h1 << B_LOS_ENTER);
    expect_holds(1'b0, "no holds with the sequencer off");
    power_on = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Dispersion ramp
  // ---------------------------------------------------------------------------
  localparam int PSET_RAMP = 7;
  localparam logic [31:0] ADAPT_DD = 32'h0008_401B;
  localparam logic [31:0] ADAPT_DD_HELD = 32'h0008_401F;
  localparam logic [31:0] ADAPT_RDE = 32'h0008_401A;

  // Expected dispersion of every step, from the register description: steps
  // of STEP toward the target, the last one partial, or the target at once
  function automatic void ramp_plan(input int from, input int to, input int step, ref int plan[$]);
    int value = from;
    plan.delete();
    do begin
      if (step != 0 && to - value > step) value += step;
      else if (step != 0 && value - to > step) value -= step;
      else value = to;
      plan.push_back(value);
    end while (value != to);
  endfunction

  function automatic words_t with_disp(words_t w, int value);
    words_t out = w;
    out[1] = 32'(value) & STAGE_MASK[1];
    return out;
  endfunction

  // Waits for the real beats of a step to leave the tail and checks that no
  // COMMIT_DONE comes of it
  task automatic check_step_drain(input bit new_tag);
    int n = 0;
    while (!tail_real(
        new_tag
    )) begin
      @(negedge clk);
      n++;
      if (n > MAX_LAT + 4 * FFT_T) begin
        check(1'b0, "step never reached the tail");
        return;
      end
    end
    repeat (3) begin
      @(negedge clk);
      check(!irq, "COMMIT_DONE raised by a step before the last");
    end
  endtask

  // Runs one commit from the staging words w and checks each step against
  // the plan. A negative break_after leaves the ramp alone; otherwise the
  // task returns after that many steps with the ramp in progress.
  task automatic ramp_steps(input words_t w, input int plan[$], input int blocks, input string what,
                            input int break_after = -1);
    longint        flip_at;
    longint        prev_flip;
    int            earlier;
    int            flips_before;
    logic   [31:0] status;

    flips_before = flips;
    earlier = gen_starts;
    apb_write(PSET_CMD, 32'h1);
    foreach (plan[k]) begin
      if (k > 0) begin
        wait_gen_start(earlier);
        // the next step waits for the drain and for BLOCKS block starts
        check(gen_start_cycle - prev_flip >= longint'(blocks - 1) * FFT_T, $sformatf(
              "%s: step %0d generated %0d cycles after the step before, BLOCKS %0d",
              what,
              k,
              gen_start_cycle - prev_flip,
              blocks
              ));
        check(gen_start_cycle - prev_flip <= longint'(blocks) * FFT_T + tail_lat + 8, $sformatf(
              "%s: step %0d generated late, %0d cycles after the step before",
              what,
              k,
              gen_start_cycle - prev_flip
              ));
      end
      wait_flip(20 * FFT_T + MAX_LAT, flip_at);
      earlier   = gen_starts;
      prev_flip = flip_at;
      check(bank[in_set] == words_to_set(with_disp(w, plan[k])), $sformatf(
            "%s: step %0d set, dispersion %0d, expected %0d", what, k, bank[in_set].disp, plan[k]));
      if (k < plan.size() - 1) begin
        read_field(PSET_STATUS, status);
        check(status[0] && status[PSET_RAMP], $sformatf(
              "%s: PENDING or RAMP clear after step %0d, PSET_STATUS %08h", what, k, status));
        if (k == break_after) return;
        check_step_drain(in_set);
      end
    end
    check_drain(in_set);
    read_field(PSET_STATUS, status);
    check(status[4:0] == 5'h0 && !status[PSET_RAMP], $sformatf(
          "%s: PSET_STATUS %08h after the last step", what, status));
    check(flips - flips_before == plan.size(), $sformatf(
          "%s: %0d flips for %0d steps", what, flips - flips_before, plan.size()));
    clear_commit_irq();
  endtask

  task automatic ramp_commit(input int to, input int step, input int blocks, input bit ramped,
                             input string what);
    words_t w;
    int     plan[$];
    w = with_disp(random_set(), to);
    apb_write(CD_RAMP, (32'(blocks) << 16) | 32'(step));
    write_stage(w);
    ramp_plan(int'(bank[in_set].disp), to, ramped ? step : 0, plan);
    ramp_steps(w, plan, blocks, what);
  endtask

  task automatic test_commit_ramp();
    apb_read_check(CD_RAMP, 32'h0010_000A);
    apb_write(CD_RAMP, 32'hFFFF_FFFF);
    apb_read_check(CD_RAMP, 32'h00FF_FFFF);
    apb_write(CTRL, 32'h2);
    apb_write(IRQ_ENABLE, 32'h1 << B_COMMIT);
    apb_write(ADAPT_CTRL, ADAPT_DD);

    ramp_commit(137, 10, 16, 1'b1, "137 ps/nm at the reset values");
    ramp_commit(-45, 50, 2, 1'b1, "down by 182 in steps of 50");
    ramp_commit(15, 20, 1, 1'b1, "up by a multiple of the step");
    ramp_commit(-300, 100, 0, 1'b1, "BLOCKS 0");
    ramp_commit(1000, 0, 3, 1'b1, "STEP 0");
    ramp_commit(1000, 20, 3, 1'b1, "no change");
    ramp_commit(-2000, 65535, 1, 1'b1, "step above the change");
    apb_write(ADAPT_CTRL, ADAPT_DD_HELD);
    ramp_commit(500, 20, 1, 1'b0, "taps held in DD");
    apb_write(ADAPT_CTRL, ADAPT_RDE);
    ramp_commit(-131072, 20, 1, 1'b0, "RDE");
    apb_write(ADAPT_CTRL, ADAPT_DD);
    ramp_commit(-131000, 20, 1, 1'b1, "from the range end");
  endtask

  // Requests that meet a ramp: COMMIT and staging writes, leaving DD by the
  // register and by the sequencer, soft reset with and without the
  // sequencer, and LOS
  task automatic ramp_break(input int to, input int step, input int blocks, input int after,
                            output words_t w, output int plan[$]);
    w = with_disp(random_set(), to);
    apb_write(CD_RAMP, (32'(blocks) << 16) | 32'(step));
    write_stage(w);
    ramp_plan(int'(bank[in_set].disp), to, step, plan);
    ramp_steps(w, plan, blocks, $sformatf("ramp to %0d", to), after);
  endtask

  task automatic finish_at_once(input words_t w, input int blocks, input string what);
    int plan[$];
    logic [31:0] status;
    longint flip_at;
    wait_flip(20 * FFT_T + MAX_LAT + blocks * FFT_T, flip_at);
    check(bank[in_set] == words_to_set(w), $sformatf(
          "%s: dispersion %0d after the break, expected %0d at once",
          what,
          bank[in_set].disp,
          disp_of(
              w
          )
          ));
    check_drain(in_set);
    read_field(PSET_STATUS, status);
    check(status[4:0] == 5'h0 && !status[PSET_RAMP], $sformatf(
          "%s: PSET_STATUS %08h at the end", what, status));
    clear_commit_irq();
  endtask

  task automatic test_commit_ramp_break();
    words_t        w;
    int            plan         [$];
    int            rest         [$];
    int            flips_before;
    logic   [31:0] status;

    apb_write(CTRL, 32'h2);
    apb_write(IRQ_ENABLE, 32'h1 << B_COMMIT);
    apb_write(SEQ_TIMEOUT0, 32'h0);
    apb_write(SEQ_TIMEOUT1, 32'h0);
    apb_write(ADAPT_CTRL, ADAPT_DD);

    // COMMIT and a staging write during the ramp
    flips_before = flips;
    ramp_break(100, 20, 4, 1, w, plan);
    apb_write(PSET_CMD, 32'h1);
    apb_write(STAGE + 18'h4, 32'h0000_0777, 4'hF, 1'b1);
    apb_read_check(STAGE + 18'h4, w[1]);
    read_field(PSET_STATUS, status);
    check(status[0] && status[PSET_RAMP], "ramp lost after a COMMIT in mid-ramp");
    for (int k = 2; k < plan.size(); k++) rest.push_back(plan[k]);
    check_step_drain(in_set);
    ramp_steps(w, rest, 4, "after a COMMIT in mid-ramp");
    wait_blocks(8 + (tail_lat + gen_lat) / FFT_T);
    check(flips - flips_before == plan.size(), $sformatf(
          "%0d flips for a ramp of %0d steps and a COMMIT in mid-ramp",
          flips - flips_before,
          plan.size()
          ));
    check(!irq, "second COMMIT_DONE after a COMMIT in mid-ramp");

    // adaptation leaves DD by its register
    ramp_break(300, 20, 2, 2, w, plan);
    apb_write(ADAPT_CTRL, ADAPT_RDE);
    finish_at_once(w, 2, "RDE written in mid-ramp");

    // sequencer in DD, then forced to FRAME
    apb_write(ADAPT_CTRL, ADAPT_RDE);
    apb_write(SEQ_CTRL, 32'h0000_007B);
    wait_state(S_DD, 20, "forced DD");
    ramp_break(200, 20, 2, 1, w, plan);
    apb_write(SEQ_CTRL, 32'h0000_006B);
    wait_state(S_FRAME, 20, "forced FRAME");
    finish_at_once(w, 2, "sequencer left DD in mid-ramp");

    // soft reset with the sequencer in DD: it restarts, and the rest is at once
    apb_write(SEQ_CTRL, 32'h0000_007B);
    wait_state(S_DD, 20, "forced DD");
    ramp_break(400, 20, 2, 1, w, plan);
    apb_write(CTRL, 32'h3);
    wait_blocks(2);
    read_field(PSET_STATUS, status);
    check(status[0] && status[PSET_RAMP] && !status[4], $sformatf(
          "PSET_STATUS %08h in a soft reset in mid-ramp", status));
    apb_write(CTRL, 32'h2);
    finish_at_once(w, 2, "soft reset in mid-ramp, sequencer on");

    // soft reset with the adaptation in DD by its register: the ramp goes on
    apb_write(SEQ_CTRL, 32'h0);
    apb_write(ADAPT_CTRL, ADAPT_DD);
    ramp_break(500, 20, 2, 1, w, plan);
    apb_write(CTRL, 32'h3);
    wait_blocks(2);
    apb_write(CTRL, 32'h2);
    ramp_plan(int'(bank[in_set].disp), 500, 20, rest);
    rest.delete(0);  // generation restarts for the step lost in the reset
    ramp_plan(int'(bank[in_set].disp), 500, 20, plan);
    begin
      longint flip_at;
      foreach (plan[k]) begin
        wait_flip(20 * FFT_T + MAX_LAT + 2 * FFT_T, flip_at);
        check(bank[in_set] == words_to_set(with_disp(w, plan[k])), $sformatf(
              "after a soft reset in mid-ramp: dispersion %0d, expected %0d",
              bank[in_set].disp,
              plan[k]
              ));
      end
    end
    check_drain(in_set);
    clear_commit_irq();

    // LOS in mid-ramp holds the taps, and the rest is at once
    apb_write(LOS_CFG, 32'h0002_0040);
    power    = 16'h0100;
    power_on = 1'b1;
    apb_write(SEQ_CTRL, 32'h0000_007B);
    wait_state(S_DD, 20, "forced DD");
    ramp_break(700, 20, 6, 1, w, plan);
    power = 16'h0010;
    wait_state(S_LOS, 6 * FFT_T, "LOS");
    finish_at_once(w, 6, "LOS in mid-ramp");
    power = 16'h0100;
  endtask

`ifdef VERILATOR
  // The DUT registers and every $past value start at random in this build, so
  // the assertions wait until the reset has been sampled twice.
  initial begin
    $assertoff;
    repeat (2) @(posedge clk);
    $asserton;
  end
`endif

  initial begin
    string test;
    int    value;
    rst_n = 1'b0;
    cdc_status.gen_busy = 1'b0;
    cdc_status.gen_done = 1'b0;
    idle_status();
    build_map();
    if (!$value$plusargs("TEST=%s", test)) test = "regs";
    if ($value$plusargs("TAIL_LAT=%d", value)) tail_lat = value;
    if ($value$plusargs("GEN_LAT=%d", value)) gen_lat = value;
    if ($value$plusargs("CDC_LAT=%d", value)) cdc_lat = value;
    tr_lat = (cdc_lat + tail_lat) / 2;
    apply_reset();
    wait_cycles(2);
    case (test)
      "regs":              test_regs();
      "windows":           test_windows();
      "commit":            test_commit();
      "commit_b2b":        test_commit_b2b();
      "commit_reset":      test_commit_reset();
      "commit_soft_edge":  test_commit_soft_edge();
      "commit_seq":        test_commit_seq();
      "commit_empty":      test_commit_empty();
      "commit_random":     test_commit_random();
      "irq":               test_irq();
      "resets":            test_resets();
      "seq":               test_seq();
      "seq_timeout":       test_seq_timeout();
      "seq_dd":            test_seq_dd();
      "los":               test_los();
      "los_grid":          test_los_grid();
      "commit_ramp":       test_commit_ramp();
      "commit_ramp_break": test_commit_ramp_break();
      default:             $fatal(1, "unknown test %s", test);
    endcase
    wait_cycles(4);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED: %0d checks", checks);
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
