// =============================================================================
// gsv_adapt_update.sv : block control, tap update, centering and rebuild
// =============================================================================

module gsv_adapt_update
  import gsv_pkg::*;
  import gsv_mimo_pkg::*;
#(
    localparam int ACC_W = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic       i_active,
    input logic       i_reinit,
    input logic [3:0] i_step_shift,
    input logic [7:0] i_acc_beats,
    input logic       i_center_en,
    input logic       i_sing_en,
    input logic [3:0] i_sing_shift,
    input logic [3:0] i_half_taps,

    input  logic                                       i_grad_beat,
    input  logic signed [3:0][MAX_TAPS-1:0][ACC_W-1:0] i_acc_re,
    input  logic signed [3:0][MAX_TAPS-1:0][ACC_W-1:0] i_acc_im,
    output logic                                       o_grad_enable,
    output logic                                       o_grad_clear,

    output tap_set_t                   o_taps,
    output logic                       o_tap_load,
    output logic signed [OFFSET_W-1:0] o_offset,
    output logic                       o_update,
    output logic                       o_sing_event
);

  localparam int S = SLACK_SYM;
  localparam int CENTRE = (MAX_TAPS - 1) / 2;
  localparam int STEP_BASE = 8;
  localparam int UPD_LAT = 16;  // covers the 13-cycle tap tests and the 3-cycle update
  localparam int SING_HOLDOFF = 16;  // updates without a singularity test after a rebuild

  // ---------------------------------------------------------------------------
  // Block control
  // ---------------------------------------------------------------------------
  logic       busy_r;
  logic [4:0] busy_count_r;
  logic [7:0] beats_r;
  logic [7:0] block_beats;
  logic       block_end;
  logic       finish;
  logic [3:0] half_taps_r;
  logic [4:0] step_r;

  assign block_beats   = (i_acc_beats == '0) ? 8'd1 : i_acc_beats;
  assign block_end     = i_grad_beat && (beats_r + 8'd1 >= block_beats) && !busy_r;
  assign finish        = busy_r && (int'(busy_count_r) == UPD_LAT - 1);
  assign o_grad_enable = i_active && !busy_r && !block_end;
  assign o_grad_clear  = !i_active || i_reinit || finish;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_active || i_reinit) begin
      busy_r       <= 1'b0;
      busy_count_r <= '0;
      beats_r      <= '0;
    end else if (block_end) begin
      busy_r       <= 1'b1;
      busy_count_r <= '0;
      beats_r      <= '0;
    end else if (finish) begin
      busy_r <= 1'b0;
    end else if (busy_r) begin
      busy_count_r <= busy_count_r + 1'b1;
    end else if (i_grad_beat) begin
      beats_r <= beats_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (block_end) begin
      half_taps_r <= i_half_taps;
      step_r      <= 5'(STEP_BASE) + 5'(i_step_shift);
    end
  end

  // ---------------------------------------------------------------------------
  // Tap update: delta, new taps, masks
  // ---------------------------------------------------------------------------
  tap_set_t taps_r;
  logic signed [OFFSET_W-1:0] offset_r;
  tap_set_t taps_new_r;
  tap_set_t taps_mask;
  logic signed [3:0][MAX_TAPS-1:0][ACC_W:0] delta_re_r;
  logic signed [3:0][MAX_TAPS-1:0][ACC_W:0] delta_im_r;
  logic signed [3:0][MAX_TAPS-1:0][TAP_W+1:0] step_re_r;
  logic signed [3:0][MAX_TAPS-1:0][TAP_W+1:0] step_im_r;

  function automatic logic signed [TAP_W+1:0] sat_step(input logic signed [ACC_W:0] value);
    if (value > (ACC_W + 1)'(32767)) return (TAP_W + 2)'(32767);
    if (value < (ACC_W + 1)'(-32768)) return (TAP_W + 2)'(-32768);
    return value[TAP_W+1:0];
  endfunction

  function automatic logic signed [TAP_W-1:0] sat_tap(input logic signed [TAP_W+2:0] value);
    if (value > (TAP_W + 3)'(8191)) return TAP_W'(8191);
    if (value < (TAP_W + 3)'(-8192)) return TAP_W'(-8192);
    return value[TAP_W-1:0];
  endfunction

  function automatic logic signed [TAP_W-1:0] neg_tap(input logic signed [TAP_W-1:0] value);
    return sat_tap(-(TAP_W + 3)'(value));
  endfunction

  always_comb begin
    for (int f = 0; f < 4; f++) begin
      for (int i = 0; i < MAX_TAPS; i++) begin
        taps_mask[f][i] = (i - CENTRE <= int'(half_taps_r)) &&
                          (CENTRE - i <= int'(half_taps_r)) ? '1 : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int f = 0; f < 4; f++) begin
      for (int i = 0; i < MAX_TAPS; i++) begin
        delta_re_r[f][i] <= ((ACC_W + 1)'($signed(
            i_acc_re[f][i]
        )) + ((ACC_W + 1)'(1) <<< (step_r - 1))) >>> step_r;
        delta_im_r[f][i] <= ((ACC_W + 1)'($signed(
            i_acc_im[f][i]
        )) + ((ACC_W + 1)'(1) <<< (step_r - 1))) >>> step_r;
        step_re_r[f][i] <= sat_step($signed(delta_re_r[f][i]));
        step_im_r[f][i] <= sat_step($signed(delta_im_r[f][i]));
        taps_new_r[f][i].re <= sat_tap(
            (TAP_W + 3)'(taps_r[f][i].re) + (TAP_W + 3)'($signed(step_re_r[f][i]))
        );
        taps_new_r[f][i].im <= sat_tap(
            (TAP_W + 3)'(taps_r[f][i].im) + (TAP_W + 3)'($signed(step_im_r[f][i]))
        );
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Centering and singularity tests on the current taps
  // ---------------------------------------------------------------------------
  logic        late;
  logic        early;
  logic [31:0] energy;
  logic        singular;

  gsv_adapt_center u_center (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_taps  (taps_r),
      .o_late  (late),
      .o_early (early),
      .o_energy(energy)
  );

  gsv_adapt_sing u_sing (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_taps    (taps_r),
      .i_energy  (energy),
      .i_shift   (i_sing_shift),
      .o_singular(singular)
  );

  // ---------------------------------------------------------------------------
  // Next tap set
  // ---------------------------------------------------------------------------
  tap_set_t spike;
  tap_set_t shift_older;
  tap_set_t shift_newer;
  tap_set_t rebuilt;
  logic     move_older;
  logic     move_newer;
  logic     rebuild;

  always_comb begin
    spike = '0;
    spike[FILT_XX][CENTRE].re = TAP_W'(1 << (TAP_W - 2));
    spike[FILT_YY][CENTRE].re = TAP_W'(1 << (TAP_W - 2));
  end

  // late taps move towards tap 0 and c decreases, early taps the other way
  always_comb begin
    shift_older = '0;
    shift_newer = '0;
    for (int f = 0; f < 4; f++) begin
      for (int i = 0; i < MAX_TAPS - 2; i++) begin
        shift_older[f][i]   = taps_r[f][i+2];
        shift_newer[f][i+2] = taps_r[f][i];
      end
    end
  end

  always_comb begin
    rebuilt = taps_new_r;
    for (int i = 0; i < MAX_TAPS; i++) begin
      rebuilt[FILT_YY][i].re = taps_new_r[FILT_XX][MAX_TAPS-1-i].re;
      rebuilt[FILT_YY][i].im = neg_tap(taps_new_r[FILT_XX][MAX_TAPS-1-i].im);
      rebuilt[FILT_YX][i].re = neg_tap(taps_new_r[FILT_XY][MAX_TAPS-1-i].re);
      rebuilt[FILT_YX][i].im = taps_new_r[FILT_XY][MAX_TAPS-1-i].im;
    end
  end

  // A rebuilt Y output needs a few blocks to settle before its DC response means anything.
  logic [$clog2(SING_HOLDOFF+1)-1:0] sing_holdoff_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_reinit) sing_holdoff_r <= '0;
    else if (finish && i_active && rebuild)
      sing_holdoff_r <= ($clog2(SING_HOLDOFF + 1))'(SING_HOLDOFF);
    else if (finish && i_active && sing_holdoff_r != '0) sing_holdoff_r <= sing_holdoff_r - 1'b1;
  end

  assign move_older = i_center_en && late && (offset_r > -OFFSET_W'(S));
  assign move_newer = i_center_en && early && !late && (offset_r < OFFSET_W'(S));
  assign rebuild    = i_sing_en && singular && !move_older && !move_newer &&
                      (sing_holdoff_r == '0);

  logic tap_load_r;
  logic update_r;
  logic sing_event_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taps_r     <= spike;
      offset_r   <= '0;
      tap_load_r <= 1'b0;
    end else if (i_reinit) begin
      taps_r     <= spike;
      offset_r   <= '0;
      tap_load_r <= 1'b1;
    end else if (finish && i_active) begin
      tap_load_r <= 1'b1;
      if (move_older) begin
        taps_r   <= shift_older & taps_mask;
        offset_r <= offset_r - 1'b1;
      end else if (move_newer) begin
        taps_r   <= shift_newer & taps_mask;
        offset_r <= offset_r + 1'b1;
      end else if (rebuild) begin
        taps_r <= rebuilt & taps_mask;
      end else begin
        taps_r <= taps_new_r & taps_mask;
      end
    end else begin
      tap_load_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_r     <= 1'b0;
      sing_event_r <= 1'b0;
    end else begin
      update_r     <= finish && i_active && !i_reinit;
      sing_event_r <= finish && i_active && !i_reinit && rebuild;
    end
  end

  assign o_taps       = taps_r;
  assign o_tap_load   = tap_load_r;
  assign o_offset     = offset_r;
  assign o_update     = update_r;
  assign o_sing_event = sing_event_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_load_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tap_load && $past(
      i_rst_n
  ) && !$past(
      i_reinit
  ) |-> $past(
      finish
  ));

  a_offset_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_offset >= -OFFSET_W'(S) && o_offset <= OFFSET_W'(S));

endmodule
