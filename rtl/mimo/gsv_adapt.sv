// =============================================================================
// gsv_adapt.sv : MIMO equalizer adaptation
// =============================================================================

module gsv_adapt
  import gsv_pkg::*;
  import gsv_mimo_pkg::*;
  import gsv_adapt_rom_pkg::*;
#(
    parameter  int P         = 128,
    localparam int ERR_SLOTS = err_slots(P)
) (
    input logic i_clk,
    input logic i_rst_n,

    // MIMO input beat
    /* verilator lint_off UNUSEDSIGNAL */  // blk_start is not needed here
    input  sb_t                         i_in_sb,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [$clog2(P+2)-1:0]      i_in_count,
    input  smp_t [            P:0][1:0] i_in_x,
    input  smp_t [            P:0][1:0] i_in_y,
    output logic [      SEQ_W-1:0]      o_in_seq,
    output logic [            P:0]      o_in_err,

    // MIMO output beat
    /* verilator lint_off UNUSEDSIGNAL */  // blk_start is not needed here
    input sb_t                    i_out_sb,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [$clog2(P+2)-1:0] i_out_count,
    input sym_t [            P:0] i_out_x,
    input sym_t [            P:0] i_out_y,
    input logic [      SEQ_W-1:0] i_out_seq,
    input logic [            P:0] i_out_err,

    // DD errors from the carrier-phase estimator
    input logic [ERR_SLOTS-1:0]                  i_dd_valid,
    input logic [    SEQ_W-1:0]                  i_dd_seq,
    input logic [ERR_SLOTS-1:0][$clog2(P+2)-1:0] i_dd_slot,
    input sym_t [ERR_SLOTS-1:0]                  i_dd_err_x,
    input sym_t [ERR_SLOTS-1:0]                  i_dd_err_y,

    input  param_bank_t   i_bank,
    input  adapt_ctrl_t   i_ctrl,
    output adapt_status_t o_status,

    // Tap set to the MIMO
    output tap_set_t                   o_taps,
    output logic                       o_tap_load,
    output logic signed [OFFSET_W-1:0] o_offset
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int STRIDE = err_stride(P);
  localparam int ROT_W = (STRIDE > 1) ? $clog2(STRIDE) : 1;
  localparam int S = SLACK_SYM;
  localparam int CENTRE = (MAX_TAPS - 1) / 2;
  localparam int HIST = (MAX_TAPS + 1) / 2 + 2 * S - 1;
  localparam int WIN = HIST + SLOTS;
  localparam int WIN_SYM = (MAX_TAPS + 1) / 2;
  localparam int WIN_BASE = HIST - S - CENTRE;  // window start at c = 0
  localparam int SHIFTS = STRIDE + 2 * S;
  localparam int SYM_BITS = 4 * $bits(smp_t);
  localparam int ERR_W = 16;
  localparam int ACC_W = 32;
  localparam int ROW_ADDR_W = $clog2(DELAY_ROWS);
  localparam int ROW_W = ERR_SLOTS * (WIN_SYM * SYM_BITS + COUNT_W + 1) + SEQ_W + OFFSET_W;
  localparam int DD_SHIFT = 3;
  localparam int QPSK_LEVEL = 64;  // ring ratio 1
  localparam int LINE_W = ERR_SLOTS * (2 * ERR_W + 1) + SEQ_W + $bits(adapt_mode_e);
  // The doubled CMA step of close rings is kept for one error slot in 16 symbols only. With
  // four slots it took QPSK past the stability bound at the level of the reset AGC target.
  localparam logic CMA_FAST_ON = (STRIDE >= 16);

  typedef logic [SYM_BITS-1:0] sym_bits_t;

  // ---------------------------------------------------------------------------
  // Sequence tag and error slots
  // ---------------------------------------------------------------------------
  logic [SEQ_W-1:0] seq_r;
  logic [ROT_W-1:0] rot_r;
  logic [ERR_SLOTS-1:0] in_slot_valid;

  always_comb begin
    o_in_err = '0;
    for (int j = 0; j < ERR_SLOTS; j++) begin
      in_slot_valid[j] = i_in_sb.valid && ((j * STRIDE + int'(rot_r)) < int'(i_in_count));
      if (in_slot_valid[j]) o_in_err[j*STRIDE+int'(rot_r)] = 1'b1;
    end
  end

  assign o_in_seq = seq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r <= '0;
      rot_r <= '0;
    end else if (i_in_sb.valid) begin
      seq_r <= seq_r + 1'b1;
      rot_r <= (int'(rot_r) == STRIDE - 1) ? '0 : rot_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Input windows of the error slots
  // ---------------------------------------------------------------------------
  sym_bits_t [SLOTS-1:0] in_sym;
  sym_bits_t [  WIN-1:0] window;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      in_sym[s] = {i_in_y[s][1], i_in_y[s][0], i_in_x[s][1], i_in_x[s][0]};
    end
  end

  gsv_slot_window #(
      .P(P),
      .H(HIST),
      .W(SYM_BITS)
  ) u_window (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_in_sb.valid),
      .i_count (i_in_count),
      .i_data  (in_sym),
      .o_window(window)
  );

  sym_bits_t   [      WIN-1:0] window_r;
  logic                        win_valid_r;
  logic        [ERR_SLOTS-1:0] win_slot_valid_r;
  logic        [    SEQ_W-1:0] win_seq_r;
  logic        [    ROT_W-1:0] win_rot_r;
  logic signed [ OFFSET_W-1:0] win_offset_r;

  // o_offset is the offset the MIMO applies to this beat, since it only changes with a load.
  always_ff @(posedge i_clk) begin
    window_r         <= window;
    win_slot_valid_r <= in_slot_valid;
    win_seq_r        <= seq_r;
    win_rot_r        <= rot_r;
    win_offset_r     <= o_offset;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) win_valid_r <= 1'b0;
    else win_valid_r <= i_in_sb.valid;
  end

  // ---------------------------------------------------------------------------
  // Delay line write, one row per valid beat
  // ---------------------------------------------------------------------------
  sym_bits_t   [     ERR_SLOTS-1:0][WIN_SYM-1:0] wr_window_r;
  logic        [     ERR_SLOTS-1:0][COUNT_W-1:0] wr_slot_r;
  logic        [     ERR_SLOTS-1:0]              wr_slot_valid_r;
  logic        [         SEQ_W-1:0]              wr_seq_r;
  logic signed [      OFFSET_W-1:0]              wr_offset_r;
  logic                                          wr_en_r;
  logic        [$clog2(SHIFTS)-1:0]              shift;

  assign shift = $clog2(SHIFTS)'(int'(win_rot_r) + int'(win_offset_r) + S);

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < ERR_SLOTS; j++) begin
      wr_window_r[j] <= '0;
      for (int k = 0; k < SHIFTS; k++) begin
        if (int'(shift) == k) begin
          for (int q = 0; q < WIN_SYM; q++) begin
            wr_window_r[j][q] <= window_r[j*STRIDE+WIN_BASE-S+k+q];
          end
        end
      end
      wr_slot_r[j] <= COUNT_W'(j * STRIDE + int'(win_rot_r));
    end
    wr_slot_valid_r <= win_slot_valid_r;
    wr_seq_r        <= win_seq_r;
    wr_offset_r     <= win_offset_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wr_en_r <= 1'b0;
    else wr_en_r <= win_valid_r;
  end

  logic             rd_en;
  logic [SEQ_W-1:0] rd_seq;
  logic [ROW_W-1:0] rd_row;

  gsv_ram_1r1w #(
      .DEPTH(DELAY_ROWS),
      .WIDTH(ROW_W)
  ) u_delay (
      .i_clk  (i_clk),
      .i_wen  (wr_en_r),
      .i_waddr(wr_seq_r[ROW_ADDR_W-1:0]),
      .i_wdata({wr_offset_r, wr_seq_r, wr_slot_valid_r, wr_slot_r, wr_window_r}),
      .i_ren  (rd_en),
      .i_raddr(rd_seq[ROW_ADDR_W-1:0]),
      .o_rdata(rd_row)
  );

  // ---------------------------------------------------------------------------
  // Errors: CMA and RDE from the MIMO output, DD from the CPE
  // ---------------------------------------------------------------------------
  logic                                        mode_active;
  logic                                        mode_change;
  logic                                        use_dd;
  ring_level_t                                 level_r;
  adapt_mode_e                                 mode_y;
  logic                                        recovering;
  logic                                        cma_valid;
  adapt_mode_e [          1:0]                 cma_mode;
  logic        [    SEQ_W-1:0]                 cma_seq;
  logic        [ERR_SLOTS-1:0]                 cma_slot_valid;
  logic signed [ERR_SLOTS-1:0][1:0][ERR_W-1:0] cma_err_re;
  logic signed [ERR_SLOTS-1:0][1:0][ERR_W-1:0] cma_err_im;
  /* verilator lint_off UNUSEDSIGNAL */  // the error power is taken from slot 0 only
  logic signed [ERR_SLOTS-1:0][1:0][ERR_W-1:0] cma_diff;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mode_active = (i_ctrl.mode != ADAPT_OFF) && !i_ctrl.hold;
  assign use_dd      = (i_ctrl.mode == ADAPT_DD);

  // RDE levels are fixed by the programmed ratio, so the tracked radii cannot pull them.
  always_ff @(posedge i_clk) begin
    if (i_bank[i_out_sb.set].qpsk) level_r <= RING_LEVEL[QPSK_LEVEL];
    else level_r <= RING_LEVEL[i_bank[i_out_sb.set].ring_ratio];
  end

  gsv_adapt_error #(
      .P(P)
  ) u_error (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_mode     ({mode_y, i_ctrl.mode}),
      .i_level    (level_r),
      .i_valid    (i_out_sb.valid),
      .i_x        (i_out_x),
      .i_y        (i_out_y),
      .i_seq      (i_out_seq),
      .i_err      (i_out_err),
      .o_valid    (cma_valid),
      .o_mode     (cma_mode),
      .o_seq      (cma_seq),
      .o_err_valid(cma_slot_valid),
      .o_err_re   (cma_err_re),
      .o_err_im   (cma_err_im),
      .o_diff     (cma_diff)
  );

  // Read the row in the cycle the error is ready, so row and error meet one cycle later
  logic                                                err_valid_r;
  logic                                                err_dd_r;
  logic        [          1:0]                         err_mode_ok_r;
  logic                                                err_line_r;
  logic signed [          1:0][  ERR_W-1:0]            err_diff_r;
  logic        [    SEQ_W-1:0]                         err_seq_r;
  logic        [ERR_SLOTS-1:0]                         err_slot_valid_r;
  logic        [ERR_SLOTS-1:0][COUNT_W-1:0]            err_slot_r;
  logic signed [ERR_SLOTS-1:0][        1:0][ERR_W-1:0] err_re_r;
  logic signed [ERR_SLOTS-1:0][        1:0][ERR_W-1:0] err_im_r;

  assign rd_en  = use_dd ? (i_dd_valid != '0) : cma_valid;
  assign rd_seq = use_dd ? i_dd_seq : cma_seq;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= rd_en;
    end
  end

  // An error formed under another mode than its output's is dropped, so a block after a mode
  // change holds only the new mode.
  always_ff @(posedge i_clk) begin
    err_dd_r         <= use_dd;
    err_line_r       <= use_dd && recovering;
    err_mode_ok_r[0] <= use_dd || (cma_mode[0] == i_ctrl.mode);
    err_mode_ok_r[1] <= use_dd ? (mode_y == ADAPT_DD) : (cma_mode[1] == mode_y);
    err_seq_r        <= rd_seq;
    err_slot_r       <= i_dd_slot;
    err_diff_r       <= cma_diff[0];
    if (use_dd) begin
      err_slot_valid_r <= i_dd_valid;
      for (int j = 0; j < ERR_SLOTS; j++) begin
        err_re_r[j][0] <= ERR_W'($signed(i_dd_err_x[j].re) <<< DD_SHIFT);
        err_im_r[j][0] <= ERR_W'($signed(i_dd_err_x[j].im) <<< DD_SHIFT);
        err_re_r[j][1] <= ERR_W'($signed(i_dd_err_y[j].re) <<< DD_SHIFT);
        err_im_r[j][1] <= ERR_W'($signed(i_dd_err_y[j].im) <<< DD_SHIFT);
      end
    end else begin
      err_slot_valid_r <= cma_slot_valid;
      err_re_r         <= cma_err_re;
      err_im_r         <= cma_err_im;
    end
  end

  // ---------------------------------------------------------------------------
  // Error line of Y, for a rebuilt Y output that recovers blind while X runs DD
  // ---------------------------------------------------------------------------
  // The blind error of Y is kept by tag until the DD error of its beat returns, so
  // both errors of a beat reach the gradient together.
  logic        [   LINE_W-1:0]                         line_row;
  adapt_mode_e                                         line_mode;
  logic        [    SEQ_W-1:0]                         line_seq;
  logic        [ERR_SLOTS-1:0]                         line_slot_valid;
  logic signed [ERR_SLOTS-1:0][        1:0][ERR_W-1:0] line_err;
  logic        [ERR_SLOTS-1:0][2*ERR_W-1:0]            line_wdata;
  logic                                                y_ok;

  always_comb begin
    for (int j = 0; j < ERR_SLOTS; j++) line_wdata[j] = {cma_err_im[j][1], cma_err_re[j][1]};
  end

  gsv_ram_1r1w #(
      .DEPTH(DELAY_ROWS),
      .WIDTH(LINE_W)
  ) u_line (
      .i_clk  (i_clk),
      .i_wen  (cma_valid),
      .i_waddr(cma_seq[ROW_ADDR_W-1:0]),
      .i_wdata({cma_mode[1], cma_seq, cma_slot_valid, line_wdata}),
      .i_ren  (rd_en && use_dd),
      .i_raddr(rd_seq[ROW_ADDR_W-1:0]),
      .o_rdata(line_row)
  );

  assign {line_mode, line_seq, line_slot_valid, line_err} = line_row;

  assign y_ok = err_line_r ? (line_seq == err_seq_r) && (line_mode == mode_y) : err_mode_ok_r[1];

  logic signed [ERR_SLOTS-1:0][1:0][ERR_W-1:0] grad_err_re;
  logic signed [ERR_SLOTS-1:0][1:0][ERR_W-1:0] grad_err_im;

  always_comb begin
    for (int j = 0; j < ERR_SLOTS; j++) begin
      grad_err_re[j][0] = err_mode_ok_r[0] ? err_re_r[j][0] : '0;
      grad_err_im[j][0] = err_mode_ok_r[0] ? err_im_r[j][0] : '0;
      if (!y_ok || (err_line_r && !line_slot_valid[j])) begin
        grad_err_re[j][1] = '0;
        grad_err_im[j][1] = '0;
      end else if (err_line_r) begin
        grad_err_re[j][1] = line_err[j][0];
        grad_err_im[j][1] = line_err[j][1];
      end else begin
        grad_err_re[j][1] = err_re_r[j][1];
        grad_err_im[j][1] = err_im_r[j][1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Row check and gradient
  // ---------------------------------------------------------------------------
  sym_bits_t   [ERR_SLOTS-1:0][WIN_SYM-1:0] row_window;
  logic        [ERR_SLOTS-1:0][COUNT_W-1:0] row_slot;
  logic        [ERR_SLOTS-1:0]              row_slot_valid;
  logic        [    SEQ_W-1:0]              row_seq;
  logic signed [ OFFSET_W-1:0]              row_offset;
  logic                                     row_match;
  logic                                     grad_valid;
  logic        [ERR_SLOTS-1:0]              grad_slot_valid;

  assign {row_offset, row_seq, row_slot_valid, row_slot, row_window} = rd_row;

  // A row written under another offset had its taps aligned differently, so it is skipped.
  assign row_match = (row_seq == err_seq_r) && (row_offset == o_offset);
  assign grad_valid = err_valid_r && (err_mode_ok_r[0] || y_ok) && row_match && mode_active &&
                      !mode_change;
  assign grad_slot_valid = err_slot_valid_r & row_slot_valid;

  logic                                       grad_clear;
  logic                                       grad_restart;
  logic                                       grad_enable;
  logic                                       grad_beat;
  logic signed [3:0][MAX_TAPS-1:0][ACC_W-1:0] acc_re;
  logic signed [3:0][MAX_TAPS-1:0][ACC_W-1:0] acc_im;

  gsv_adapt_grad #(
      .P(P)
  ) u_grad (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (grad_valid),
      .i_slot_valid(grad_slot_valid),
      .i_err_re    (grad_err_re),
      .i_err_im    (grad_err_im),
      .i_window    (row_window),
      .i_clear     (grad_clear),
      .i_restart   (grad_restart),
      .i_enable    (grad_enable),
      .o_beat      (grad_beat),
      .o_acc_re    (acc_re),
      .o_acc_im    (acc_im)
  );

  // ---------------------------------------------------------------------------
  // Error power, slot 0 of each polarization, normalized to the symbol power
  // ---------------------------------------------------------------------------
  logic [15:0] pow_report;
  logic        pow_uneven;

  gsv_adapt_power u_power (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (grad_valid && grad_slot_valid[0]),
      .i_restart (mode_change || i_ctrl.reinit),
      .i_dd      (err_dd_r),
      .i_err_re  (err_re_r[0]),
      .i_err_im  (err_im_r[0]),
      .i_diff    (err_diff_r),
      .i_rde_norm(level_r.rde_norm),
      .i_dd_norm (level_r.dd_norm),
      .o_power   (pow_report),
      .o_uneven  (pow_uneven)
  );

  // ---------------------------------------------------------------------------
  // Block control and tap update
  // ---------------------------------------------------------------------------
  logic update;
  logic sing_event;
  logic recover_flush;
  logic rebuilt_hold;

  gsv_adapt_recover #(
      .P(P)
  ) u_recover (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_mode      (i_ctrl.mode),
      .i_reinit    (i_ctrl.reinit),
      .i_rebuild   (sing_event),
      .i_grad_beat (grad_beat),
      .i_diff_valid(cma_valid && cma_slot_valid[0]),
      .i_diff_mode (cma_mode[1]),
      .i_diff      (cma_diff[0][1]),
      .i_rde_norm  (level_r.rde_norm),
      .o_active    (recovering),
      .o_hold      (rebuilt_hold),
      .o_mode_y    (mode_y),
      .o_flush     (recover_flush)
  );

  // ---------------------------------------------------------------------------
  // Blind steps, halved for every doubling of the input power
  // ---------------------------------------------------------------------------
  logic        [1:0] level;
  adapt_ctrl_t       update_ctrl;

  gsv_adapt_level u_level (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_in_sb.valid),
      .i_sample({i_in_y[0][0], i_in_x[0][0]}),
      .o_level (level)
  );

  function automatic logic [3:0] step_down(input logic [3:0] step, input logic [1:0] halvings);
    logic [4:0] sum;
    sum = 5'(step) + 5'(halvings);
    return sum[4] ? 4'hF : sum[3:0];
  endfunction

  always_comb begin
    update_ctrl          = i_ctrl;
    update_ctrl.cma_step = step_down(i_ctrl.cma_step, level);
    update_ctrl.rde_step = step_down(i_ctrl.rde_step, level);
  end

  gsv_adapt_update #(
      .P(P)
  ) u_update (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_active      (mode_active),
      .i_reinit      (i_ctrl.reinit),
      .i_mode        (i_ctrl.mode),
      .i_mode_y      (mode_y),
      .i_flush       (recover_flush),
      .i_recovering  (recovering),
      .i_ctrl        (update_ctrl),
      .i_half_taps   (i_bank[i_in_sb.set].num_taps[4:1]),
      .i_cma_fast    (level_r.cma_fast && CMA_FAST_ON),
      .i_grad_beat   (grad_beat),
      .i_acc_re      (acc_re),
      .i_acc_im      (acc_im),
      .o_grad_enable (grad_enable),
      .o_grad_clear  (grad_clear),
      .o_grad_restart(grad_restart),
      .o_taps        (o_taps),
      .o_tap_load    (o_tap_load),
      .o_offset      (o_offset),
      .o_update      (update),
      .o_mode_change (mode_change),
      .o_sing_event  (sing_event)
  );

  // ---------------------------------------------------------------------------
  // Output coupling check
  // ---------------------------------------------------------------------------
  logic               xcorr_high;
  /* verilator lint_off UNUSEDSIGNAL */  // window pulse for the testbench
  logic               xcorr_window;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RATIO_W-1:0] xcorr_ratio;

  assign xcorr_ratio = i_bank[i_out_sb.set].qpsk ? RATIO_W'(QPSK_LEVEL) : i_bank[i_out_sb.set].ring_ratio;

  gsv_adapt_xcorr #(
      .P(P)
  ) u_xcorr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_restart(mode_change || i_ctrl.reinit),
      .i_ratio  (xcorr_ratio),
      .i_valid  (i_out_sb.valid),
      .i_x      (i_out_x),
      .i_y      (i_out_y),
      .o_high   (xcorr_high),
      .o_window (xcorr_window)
  );

  // Coupled outputs, and a Y output recovering from a rebuild or rebuilt in CMA, report full
  // scale, so that no power threshold passes a mixed pair whose radii have settled.
  logic [15:0] error_power_r;
  logic        uneven_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_power_r <= '0;
      uneven_r      <= 1'b0;
    end else if (update) begin
      error_power_r <= (xcorr_high || recovering || rebuilt_hold) ? 16'hffff : pow_report;
      uneven_r      <= pow_uneven;
    end
  end

  assign o_status.update       = update;
  assign o_status.offset       = o_offset;
  assign o_status.center_limit = (o_offset == OFFSET_W'(S)) || (o_offset == -OFFSET_W'(S));
  assign o_status.sing_event   = sing_event;
  assign o_status.uneven       = uneven_r;
  assign o_status.error_power  = error_power_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Delay line alignment: the row read back belongs to the beat of the error.
  a_row_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      err_valid_r && mode_active |-> row_seq == err_seq_r);

  a_dd_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      err_valid_r && err_dd_r && row_seq == err_seq_r |->
      ((err_slot_valid_r & ~row_slot_valid) == '0) &&
      ((err_slot_valid_r & ~(row_slot_valid & slot_equal(
      err_slot_r, row_slot
  ))) == '0));

  a_err_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      o_in_err
  ) <= ERR_SLOTS && (o_in_err >> i_in_count) == '0);

  a_out_err_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_out_sb.valid |-> (i_out_err >> i_out_count) == '0);

  function automatic logic [ERR_SLOTS-1:0] slot_equal(
      input logic [ERR_SLOTS-1:0][COUNT_W-1:0] slot_a,
      input logic [ERR_SLOTS-1:0][COUNT_W-1:0] slot_b);
    for (int j = 0; j < ERR_SLOTS; j++) slot_equal[j] = (slot_a[j] == slot_b[j]);
  endfunction

endmodule
