// =============================================================================
// gsv_ctrl_pkg.sv : register offsets, fields and reset values
// =============================================================================

package gsv_ctrl_pkg;

  import gsv_pkg::*;

  /* verilator lint_off UNUSEDPARAM */  // the map is complete, the RTL decodes parts of it by range

  localparam int ADDR_W = 18;
  localparam int DATA_W = 32;
  localparam int REG_W = 9;  // word index inside the register page

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [DATA_W-1:0] word_t;

  // ---------------------------------------------------------------------------
  // Address windows
  // ---------------------------------------------------------------------------
  localparam addr_t SCAN_BASE = 18'h00800;  // 512 metric words, to 0x00FFF
  localparam addr_t SNAP_BASE = 18'h10000;  // 16,384 snapshot words, to 0x1FFFF

  // Wait states per window, counted from the first access cycle
  localparam int REG_WAIT = 1;
  localparam int SCAN_WAIT = 3;
  localparam int SNAP_WAIT = 4;

  // ---------------------------------------------------------------------------
  // Register offsets
  // ---------------------------------------------------------------------------
  // Identification and commit
  localparam addr_t ID_OFS = 18'h000;
  localparam addr_t VERSION_OFS = 18'h004;
  localparam addr_t CONFIG_OFS = 18'h008;
  localparam addr_t CTRL_OFS = 18'h010;
  localparam addr_t PSET_CMD_OFS = 18'h014;
  localparam addr_t PSET_STATUS_OFS = 18'h018;
  localparam addr_t SCAN_DISP_OFS = 18'h01C;
  localparam addr_t IRQ_STATUS_OFS = 18'h020;
  localparam addr_t IRQ_ENABLE_OFS = 18'h024;

  // Sequencer and LOS
  localparam addr_t SEQ_CTRL_OFS = 18'h030;
  localparam addr_t SEQ_STATUS_OFS = 18'h034;
  localparam addr_t SEQ_TIMEOUT0_OFS = 18'h038;
  localparam addr_t SEQ_TIMEOUT1_OFS = 18'h03C;
  localparam addr_t SEQ_ACQ_OFS = 18'h040;
  localparam addr_t SEQ_THRESH_OFS = 18'h044;
  localparam addr_t SEQ_FREQ_TOL_OFS = 18'h048;
  localparam addr_t SCAN_STEP_OFS = 18'h04C;
  localparam addr_t LOS_CFG_OFS = 18'h050;
  localparam addr_t SEQ_CRIT_OFS = 18'h054;
  localparam addr_t CD_RAMP_OFS = 18'h058;

  // Parameter set, staging at 0x100 and active copy at 0x200
  localparam addr_t STAGE_OFS = 18'h100;
  localparam addr_t ACTIVE_OFS = 18'h200;
  localparam addr_t PS_MODE_OFS = 18'h000;
  localparam addr_t PS_DISP_OFS = 18'h004;
  localparam addr_t PS_CD_SCALE_OFS = 18'h008;
  localparam addr_t PS_SKEW_X_OFS = 18'h00C;
  localparam addr_t PS_SKEW_Y_OFS = 18'h010;
  localparam addr_t PS_FE_OFS = 18'h014;
  localparam addr_t PS_MIMO_OFS = 18'h018;
  localparam addr_t PS_CPE_OFS = 18'h01C;
  localparam addr_t PS_RING_OFS = 18'h020;
  localparam addr_t PS_FRAME_OFS = 18'h024;
  localparam int PS_WORDS = 10;

  // Unit controls
  localparam addr_t FE_CTRL_OFS = 18'h300;
  localparam addr_t CDC_CTRL_OFS = 18'h304;
  localparam addr_t TR_CTRL_OFS = 18'h308;
  localparam addr_t ADAPT_CTRL_OFS = 18'h30C;
  localparam addr_t FOE_CTRL_OFS = 18'h310;
  localparam addr_t CPE_CTRL_OFS = 18'h314;
  localparam addr_t FS_CTRL_OFS = 18'h318;
  localparam addr_t OUT_CTRL_OFS = 18'h31C;
  localparam addr_t MON_CTRL_OFS = 18'h320;
  localparam addr_t ADAPT_STEP_OFS = 18'h328;

  // Unit status
  localparam addr_t FE_POWER_OFS = 18'h400;
  localparam addr_t FE_GAIN_OFS = 18'h404;
  localparam addr_t CDC_STATUS_OFS = 18'h408;
  localparam addr_t CDC_METRIC_OFS = 18'h40C;
  localparam addr_t TR_STATUS_OFS = 18'h410;
  localparam addr_t TR_DELTA_OFS = 18'h414;
  localparam addr_t ADAPT_STATUS_OFS = 18'h418;
  localparam addr_t FOE_FREQ_OFS = 18'h41C;
  localparam addr_t CPE_STATUS_OFS = 18'h420;
  localparam addr_t CPE_RADII_OFS = 18'h424;
  localparam addr_t FS_STATUS_OFS = 18'h428;

  // Monitor counters, latched together
  localparam addr_t MON_BER_ERR_OFS = 18'h500;
  localparam addr_t MON_BER_BITS_OFS = 18'h504;
  localparam addr_t MON_EVM_SUM_OFS = 18'h508;
  localparam addr_t MON_EVM_CNT_OFS = 18'h50C;
  localparam addr_t MON_NOISE_OFS = 18'h510;
  localparam addr_t MON_EVENTS_OFS = 18'h514;
  localparam addr_t MON_HDR_LOSS_OFS = 18'h518;
  localparam addr_t MON_DROPS_OFS = 18'h51C;
  localparam addr_t MON_SNAP_OFS = 18'h520;
  localparam addr_t MON_SLIPS_OFS = 18'h524;
  localparam addr_t MON_STEPS_OFS = 18'h528;

  // Monitor estimates, published at block starts
  localparam addr_t MON_FREQ_OFS = 18'h52C;
  localparam addr_t MON_SNR_OFS = 18'h530;
  localparam addr_t MON_DGD_OFS = 18'h534;
  localparam addr_t MON_CD_OFS = 18'h538;
  localparam addr_t MON_CD_TOTAL_OFS = 18'h53C;

  // ---------------------------------------------------------------------------
  // Constant values
  // ---------------------------------------------------------------------------
  localparam word_t ID_VALUE = 32'h4753_5644;  // "GSVD"
  localparam word_t VERSION_VALUE = 32'h0000_0101;  // 1.1

  // ---------------------------------------------------------------------------
  // Field positions
  // ---------------------------------------------------------------------------
  // CTRL
  localparam int CTRL_SOFT_RST = 0;
  localparam int CTRL_DISP_SEL = 1;

  // PSET_CMD and PSET_STATUS
  localparam int PSET_COMMIT = 0;
  localparam int PSET_PENDING = 0;
  localparam int PSET_SEQ_PENDING = 1;
  localparam int PSET_GEN_BUSY = 2;
  localparam int PSET_GEN_READY = 3;
  localparam int PSET_IN_FLIGHT = 4;
  localparam int PSET_TAG = 5;
  localparam int PSET_TAIL_TAG = 6;
  localparam int PSET_RAMP = 7;

  // CD_RAMP
  localparam int RAMP_STEP_W = 16;
  localparam int RAMP_BLOCKS_W = 8;
  localparam int RAMP_BLOCKS = 16;  // field position

  // SCAN_DISP
  localparam int SCAN_DISP_VALID = 31;

  // SEQ_CTRL
  localparam int SEQ_EN = 0;
  localparam int SEQ_HOLD = 1;
  localparam int SEQ_SKIP_SCAN = 2;
  localparam int SEQ_FORCE = 3;
  localparam int SEQ_FORCE_STATE = 4;  // 4 bits

  // SEQ_STATUS
  localparam int SEQ_ST_STATE = 0;  // 4 bits
  localparam int SEQ_ST_LOS = 4;
  localparam int SEQ_ST_STAGE_MET = 5;
  localparam int SEQ_ST_RETRIES = 8;  // 8 bits
  localparam int SEQ_ST_BLOCKS = 16;  // 16 bits

  // Interrupt sources
  localparam int IRQ_COMMIT_DONE = 0;
  localparam int IRQ_SEQ_LOCKED = 1;
  localparam int IRQ_SEQ_RETRY = 2;
  localparam int IRQ_LOS_ENTER = 3;
  localparam int IRQ_LOS_EXIT = 4;
  localparam int IRQ_ELASTIC = 5;
  localparam int IRQ_SLIP = 6;
  localparam int IRQ_HDR_LOST = 7;
  localparam int IRQ_SING = 8;
  localparam int IRQ_COLLAPSE = 9;
  localparam int IRQ_DROP = 10;
  localparam int IRQ_SNAP_DONE = 11;
  localparam int IRQ_SCAN_DONE = 12;
  localparam int IRQ_ADC_GAP = 13;
  localparam int IRQ_STAGE_MET = 14;
  localparam int IRQ_N = 15;

  // ---------------------------------------------------------------------------
  // Word indices inside the register page
  // ---------------------------------------------------------------------------
  typedef logic [REG_W-1:0] index_t;

  localparam index_t I_ID = ID_OFS[REG_W+1:2];
  localparam index_t I_VERSION = VERSION_OFS[REG_W+1:2];
  localparam index_t I_CONFIG = CONFIG_OFS[REG_W+1:2];
  localparam index_t I_CTRL = CTRL_OFS[REG_W+1:2];
  localparam index_t I_PSET_CMD = PSET_CMD_OFS[REG_W+1:2];
  localparam index_t I_PSET_STATUS = PSET_STATUS_OFS[REG_W+1:2];
  localparam index_t I_SCAN_DISP = SCAN_DISP_OFS[REG_W+1:2];
  localparam index_t I_IRQ_STATUS = IRQ_STATUS_OFS[REG_W+1:2];
  localparam index_t I_IRQ_ENABLE = IRQ_ENABLE_OFS[REG_W+1:2];
  localparam index_t I_SEQ_CTRL = SEQ_CTRL_OFS[REG_W+1:2];
  localparam index_t I_SEQ_STATUS = SEQ_STATUS_OFS[REG_W+1:2];
  localparam index_t I_SEQ_TIMEOUT0 = SEQ_TIMEOUT0_OFS[REG_W+1:2];
  localparam index_t I_SEQ_TIMEOUT1 = SEQ_TIMEOUT1_OFS[REG_W+1:2];
  localparam index_t I_SEQ_ACQ = SEQ_ACQ_OFS[REG_W+1:2];
  localparam index_t I_SEQ_THRESH = SEQ_THRESH_OFS[REG_W+1:2];
  localparam index_t I_SEQ_FREQ_TOL = SEQ_FREQ_TOL_OFS[REG_W+1:2];
  localparam index_t I_SCAN_STEP = SCAN_STEP_OFS[REG_W+1:2];
  localparam index_t I_LOS_CFG = LOS_CFG_OFS[REG_W+1:2];
  localparam index_t I_SEQ_CRIT = SEQ_CRIT_OFS[REG_W+1:2];
  localparam index_t I_CD_RAMP = CD_RAMP_OFS[REG_W+1:2];
  localparam index_t I_STAGE = STAGE_OFS[REG_W+1:2];
  localparam index_t I_ACTIVE = ACTIVE_OFS[REG_W+1:2];
  localparam index_t I_FE_CTRL = FE_CTRL_OFS[REG_W+1:2];
  localparam index_t I_CDC_CTRL = CDC_CTRL_OFS[REG_W+1:2];
  localparam index_t I_TR_CTRL = TR_CTRL_OFS[REG_W+1:2];
  localparam index_t I_ADAPT_CTRL = ADAPT_CTRL_OFS[REG_W+1:2];
  localparam index_t I_FOE_CTRL = FOE_CTRL_OFS[REG_W+1:2];
  localparam index_t I_CPE_CTRL = CPE_CTRL_OFS[REG_W+1:2];
  localparam index_t I_FS_CTRL = FS_CTRL_OFS[REG_W+1:2];
  localparam index_t I_OUT_CTRL = OUT_CTRL_OFS[REG_W+1:2];
  localparam index_t I_MON_CTRL = MON_CTRL_OFS[REG_W+1:2];
  localparam index_t I_ADAPT_STEP = ADAPT_STEP_OFS[REG_W+1:2];
  localparam index_t I_FE_POWER = FE_POWER_OFS[REG_W+1:2];
  localparam index_t I_FE_GAIN = FE_GAIN_OFS[REG_W+1:2];
  localparam index_t I_CDC_STATUS = CDC_STATUS_OFS[REG_W+1:2];
  localparam index_t I_CDC_METRIC = CDC_METRIC_OFS[REG_W+1:2];
  localparam index_t I_TR_STATUS = TR_STATUS_OFS[REG_W+1:2];
  localparam index_t I_TR_DELTA = TR_DELTA_OFS[REG_W+1:2];
  localparam index_t I_ADAPT_STATUS = ADAPT_STATUS_OFS[REG_W+1:2];
  localparam index_t I_FOE_FREQ = FOE_FREQ_OFS[REG_W+1:2];
  localparam index_t I_CPE_STATUS = CPE_STATUS_OFS[REG_W+1:2];
  localparam index_t I_CPE_RADII = CPE_RADII_OFS[REG_W+1:2];
  localparam index_t I_FS_STATUS = FS_STATUS_OFS[REG_W+1:2];
  localparam index_t I_MON_BER_ERR = MON_BER_ERR_OFS[REG_W+1:2];
  localparam index_t I_MON_BER_BITS = MON_BER_BITS_OFS[REG_W+1:2];
  localparam index_t I_MON_EVM_SUM = MON_EVM_SUM_OFS[REG_W+1:2];
  localparam index_t I_MON_EVM_CNT = MON_EVM_CNT_OFS[REG_W+1:2];
  localparam index_t I_MON_NOISE = MON_NOISE_OFS[REG_W+1:2];
  localparam index_t I_MON_EVENTS = MON_EVENTS_OFS[REG_W+1:2];
  localparam index_t I_MON_HDR_LOSS = MON_HDR_LOSS_OFS[REG_W+1:2];
  localparam index_t I_MON_DROPS = MON_DROPS_OFS[REG_W+1:2];
  localparam index_t I_MON_SNAP = MON_SNAP_OFS[REG_W+1:2];
  localparam index_t I_MON_SLIPS = MON_SLIPS_OFS[REG_W+1:2];
  localparam index_t I_MON_STEPS = MON_STEPS_OFS[REG_W+1:2];
  localparam index_t I_MON_FREQ = MON_FREQ_OFS[REG_W+1:2];
  localparam index_t I_MON_SNR = MON_SNR_OFS[REG_W+1:2];
  localparam index_t I_MON_DGD = MON_DGD_OFS[REG_W+1:2];
  localparam index_t I_MON_CD = MON_CD_OFS[REG_W+1:2];
  localparam index_t I_MON_CD_TOTAL = MON_CD_TOTAL_OFS[REG_W+1:2];

  // ---------------------------------------------------------------------------
  // Writable bits, pulse bits excluded
  // ---------------------------------------------------------------------------
  localparam word_t CTRL_MASK = 32'h0000_0003;
  localparam word_t IRQ_MASK = word_t'((1 << IRQ_N) - 1);
  localparam word_t SEQ_CTRL_MASK = 32'h0000_00F7;
  localparam word_t SEQ_TIMEOUT0_MASK = 32'hFFFF_FFFF;
  localparam word_t SEQ_TIMEOUT1_MASK = 32'h00FF_FFFF;
  localparam word_t SEQ_ACQ_MASK = 32'h0000_FFFF;
  localparam word_t SEQ_THRESH_MASK = 32'hFFFF_FFFF;
  localparam word_t HALF_MASK = 32'h0000_FFFF;
  localparam word_t LOS_CFG_MASK = 32'h00FF_FFFF;
  localparam word_t SEQ_CRIT_MASK = 32'h00FF_FFFF;
  localparam word_t CD_RAMP_MASK = 32'h00FF_FFFF;
  localparam word_t SEQ_FREQ_TOL_MASK = 32'h00FF_FFFF;
  localparam word_t FE_CTRL_MASK = 32'h0000_FF0F;
  localparam word_t CDC_CTRL_MASK = 32'h0000_FF01;
  localparam word_t TR_CTRL_MASK = 32'hFFFF_0FF3;
  localparam word_t ADAPT_CTRL_MASK = 32'h00FF_F01F;
  localparam word_t ADAPT_STEP_MASK = 32'h1FFF_3FFF;
  localparam word_t FOE_CTRL_MASK = 32'h0000_FFF3;
  localparam word_t CPE_CTRL_MASK = 32'h0000_FF07;
  localparam word_t FS_CTRL_MASK = 32'h0000_7FF3;
  localparam word_t OUT_CTRL_MASK = 32'h0000_00F1;
  localparam word_t MON_CTRL_MASK = 32'h0000_FF04;

  // Byte-lane merge of a write into the writable bits
  function automatic word_t merge(word_t old, word_t data, logic [3:0] strb, word_t mask);
    word_t lanes;
    lanes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}} & mask;
    return (old & ~lanes) | (data & lanes);
  endfunction

  // ---------------------------------------------------------------------------
  // Stored registers
  // ---------------------------------------------------------------------------
  typedef struct packed {
    word_t ctrl;
    word_t irq_status;
    word_t irq_enable;
    word_t seq_ctrl;
    word_t seq_timeout0;
    word_t seq_timeout1;
    word_t seq_acq;
    word_t seq_thresh;
    word_t seq_freq_tol;
    word_t scan_step;
    word_t los_cfg;
    word_t seq_crit;
    word_t cd_ramp;
    word_t fe_ctrl;
    word_t cdc_ctrl;
    word_t tr_ctrl;
    word_t adapt_ctrl;
    word_t foe_ctrl;
    word_t cpe_ctrl;
    word_t fs_ctrl;
    word_t out_ctrl;
    word_t mon_ctrl;
    word_t adapt_step;
  } reg_words_t;

  // ---------------------------------------------------------------------------
  // Reset values of writable registers
  // ---------------------------------------------------------------------------
  localparam word_t CTRL_RESET = 32'h0000_0000;
  localparam word_t IRQ_ENABLE_RESET = 32'h0000_0000;
  localparam word_t SEQ_CTRL_RESET = 32'h0000_0000;
  localparam word_t SEQ_TIMEOUT0_RESET = 32'h3080_2880;  // FREQ 48, CMA 128, TIMING 40, SCAN 128
  localparam word_t SEQ_TIMEOUT1_RESET = 32'h0050_4010;  // DD 80, FRAME 64, PHASE 16
  localparam word_t SEQ_ACQ_RESET = 32'h0000_0420;  // PHASE_BLOCKS 4, CMA_BLOCKS 32
  localparam word_t SEQ_THRESH_RESET = 32'h2000_2000;  // DD 0x2000, RDE 0x2000
  localparam word_t SEQ_FREQ_TOL_RESET = 32'h0040_0000;  // Rs / 1024, 41.7 MHz
  localparam word_t SCAN_STEP_RESET = 32'h0000_0112;  // 274 ps/nm per candidate
  localparam word_t LOS_CFG_RESET = 32'h0004_0040;  // 4 blocks under 0x0040
  localparam word_t SEQ_CRIT_RESET = 32'h0004_0808;  // FREQ 4 blocks, DD 8 and RDE 8 updates
  localparam word_t CD_RAMP_RESET = 32'h0010_000A;  // 16 blocks per step, 10 ps/nm

  localparam word_t PS_MODE_RESET = 32'h0000_0000;
  localparam word_t PS_DISP_RESET = 32'h0000_0000;
  localparam word_t PS_CD_SCALE_RESET = 32'h0000_0778;  // 1550 nm, 85.33 GS/s
  localparam word_t PS_SKEW_X_RESET = 32'h0000_0000;
  localparam word_t PS_SKEW_Y_RESET = 32'h0000_0000;
  localparam word_t PS_FE_RESET = 32'h2000_000A;
  localparam word_t PS_MIMO_RESET = 32'h0000_000F;
  localparam word_t PS_CPE_RESET = 32'h0821_2040;
  localparam word_t PS_RING_RESET = 32'h0000_50AF;  // ratio 2.73, minimum 1.25
  localparam word_t PS_FRAME_RESET = 32'h0020_0040;  // K 32, N 64

  localparam word_t FE_CTRL_RESET = 32'h0000_880E;
  localparam word_t CDC_CTRL_RESET = 32'h0000_1000;
  localparam word_t TR_CTRL_RESET = 32'h4004_0C60;
  localparam word_t ADAPT_CTRL_RESET = 32'h0008_4018;
  // leak 2^-18, 16 updates per gear, gear 0, DD 10, RDE 8, CMA 7 (P = 16) or 8 (P = 128)
  localparam word_t ADAPT_STEP_RESET_P16 = 32'h1210_0A87;
  localparam word_t ADAPT_STEP_RESET_P128 = 32'h1210_0A88;
  localparam word_t FOE_CTRL_RESET = 32'h0000_4060;
  localparam word_t CPE_CTRL_RESET = 32'h0000_0800;
  localparam word_t FS_CTRL_RESET = 32'h0000_3032;
  localparam word_t OUT_CTRL_RESET = 32'h0000_0080;
  localparam word_t MON_CTRL_RESET = 32'h0000_0000;

  // ---------------------------------------------------------------------------
  // Parameter set packing
  // ---------------------------------------------------------------------------
  typedef word_t [PS_WORDS-1:0] ps_words_t;

  function automatic ps_words_t pack_set(param_set_t set);
    ps_words_t words;
    words = '0;
    words[0] = {21'd0, set.llr_shift, 7'd0, set.qpsk};
    words[1] = {{(32 - DISP_W) {set.disp[DISP_W-1]}}, set.disp};
    words[2] = {16'd0, set.cd_scale};
    words[3] = {7'd0, set.skew[1], 7'd0, set.skew[0]};
    words[4] = {7'd0, set.skew[3], 7'd0, set.skew[2]};
    words[5] = {set.agc_target, 12'd0, set.dc_shift};
    words[6] = {27'd0, set.num_taps};
    words[7] = {
      4'd0,
      set.weight_out,
      set.weight_in,
      3'd0,
      set.cpe_joint,
      1'b0,
      set.cpe_win2,
      1'b0,
      set.cpe_win
    };
    words[8] = {16'd0, set.ring_min, set.ring_ratio};
    words[9] = {9'd0, set.frame_k, 7'd0, set.pilot_n};
    return words;
  endfunction

  function automatic param_set_t unpack_set(ps_words_t words);
    param_set_t set;
    set.qpsk       = words[0][0];
    set.llr_shift  = words[0][10:8];
    set.disp       = words[1][DISP_W-1:0];
    set.cd_scale   = words[2][15:0];
    set.skew[0]    = words[3][8:0];
    set.skew[1]    = words[3][24:16];
    set.skew[2]    = words[4][8:0];
    set.skew[3]    = words[4][24:16];
    set.dc_shift   = words[5][3:0];
    set.agc_target = words[5][31:16];
    set.num_taps   = words[6][4:0];
    set.cpe_win    = words[7][6:0];
    set.cpe_win2   = words[7][14:8];
    set.cpe_joint  = words[7][16];
    set.weight_in  = words[7][23:20];
    set.weight_out = words[7][27:24];
    set.ring_ratio = words[8][7:0];
    set.ring_min   = words[8][15:8];
    set.pilot_n    = words[9][8:0];
    set.frame_k    = words[9][22:16];
    return set;
  endfunction

  // Writable bits of each staging word
  localparam ps_words_t PS_MASK = '{
      32'h007F_01FF,
      32'h0000_FFFF,
      32'h0FF1_7F7F,
      32'h0000_001F,
      32'hFFFF_000F,
      32'h01FF_01FF,
      32'h01FF_01FF,
      32'h0000_FFFF,
      32'h0003_FFFF,
      32'h0000_0701
  };

  localparam ps_words_t PS_RESET = '{
      PS_FRAME_RESET,
      PS_RING_RESET,
      PS_CPE_RESET,
      PS_MIMO_RESET,
      PS_FE_RESET,
      PS_SKEW_Y_RESET,
      PS_SKEW_X_RESET,
      PS_CD_SCALE_RESET,
      PS_DISP_RESET,
      PS_MODE_RESET
  };

  /* verilator lint_on UNUSEDPARAM */

endpackage
