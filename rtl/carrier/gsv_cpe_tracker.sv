// =============================================================================
// gsv_cpe_tracker.sv : ring radius and threshold tracker
// =============================================================================

module gsv_cpe_tracker
  import gsv_pkg::*;
  import gsv_carrier_pkg::*;
#(
    parameter int P = 16
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_valid,
    input  logic                                  i_blk_start,
    input  logic        [$clog2(P + 2)-1:0]       i_count,
    input  logic        [              P:0][12:0] i_mag_x,
    input  logic        [              P:0][12:0] i_mag_y,
    input  logic                                  i_qpsk,
    input  logic        [      RATIO_W-1:0]       i_ring_ratio,
    input  logic        [      RATIO_W-1:0]       i_ring_min,
    /* verilator lint_off UNUSEDSIGNAL */  // en gates the phase, not the tracker
    input  cpe_ctrl_t                             i_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    output cpe_status_t                           o_status
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // Radii are kept in CORDIC scale (gain 1.6468) with FRAC fraction bits.
  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int MAG_W = 13;
  localparam int LEAVES = 2 * SLOTS;
  localparam int TREE_LAT = $clog2(LEAVES);
  localparam int R_W = 16;
  localparam int FRAC = 3;
  localparam int SQUARE_W = 18;
  localparam int N_W = 13;
  localparam int SUM_W = 26;
  localparam int POWER_SUM_W = 30;
  localparam int BLOCK_MAX = 4096;
  localparam int GAIN_MEASURE = 12;
  localparam int GAIN_POWER = 12;
  localparam int WARMUP = 8;

  // 2^15 / 1.646760, so a product shifted right by 18 is in symbol scale
  localparam logic [15:0] INV_GAIN = 16'd19898;

  // ---------------------------------------------------------------------------
  // Classes against the measuring threshold
  // ---------------------------------------------------------------------------
  // The measuring classes split at the mean amplitude. It is the midpoint of
  // equiprobable rings, and unlike the midpoint of the two class means it
  // keeps both classes filled on a single ring, so that collapse is seen.
  logic [R_W-1:0] radius_in_r;
  logic [R_W-1:0] radius_out_r;
  logic [R_W-1:0] radius_mean_r;
  logic [MAG_W:0] thresh_measure;

  assign thresh_measure = i_qpsk ? '0 : {1'b0, radius_mean_r[R_W-1:FRAC]};

  logic [LEAVES-1:0][ MAG_W+1:0] inner_mag_r;
  logic [LEAVES-1:0][ MAG_W+1:0] outer_mag_r;
  logic [LEAVES-1:0][       1:0] inner_bit_r;
  logic [LEAVES-1:0][       1:0] outer_bit_r;
  logic [LEAVES-1:0][SQUARE_W:0] power_r;
  logic                          valid_class_r;
  logic                          blk_class_r;

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < LEAVES; n++) begin
      logic [MAG_W-1:0] mag;
      /* verilator lint_off UNUSEDSIGNAL */  // the power drops 8 bits per symbol
      logic [2*MAG_W-1:0] square;
      /* verilator lint_on UNUSEDSIGNAL */
      logic live;
      logic outer;
      mag    = (n < SLOTS) ? i_mag_x[n%SLOTS] : i_mag_y[n%SLOTS];
      live   = i_valid && COUNT_W'(n % SLOTS) < i_count;
      outer  = {1'b0, mag} >= thresh_measure;
      square = mag * mag;
      inner_mag_r[n] <= (live && !outer) ? (MAG_W + 2)'(mag) : '0;
      outer_mag_r[n] <= (live && outer) ? (MAG_W + 2)'(mag) : '0;
      inner_bit_r[n] <= {1'b0, live && !outer};
      outer_bit_r[n] <= {1'b0, live && outer};
      power_r[n]     <= live ? (SQUARE_W + 1)'(square[2*MAG_W-1:8]) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_class_r <= 1'b0;
      blk_class_r   <= 1'b0;
    end else begin
      valid_class_r <= i_valid;
      blk_class_r   <= i_valid && i_blk_start;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat sums
  // ---------------------------------------------------------------------------
  localparam int MAG_SUM_W = MAG_W + 2 + TREE_LAT;
  localparam int BIT_SUM_W = 2 + TREE_LAT;
  localparam int POW_SUM_W = SQUARE_W + 1 + TREE_LAT;

  logic [MAG_SUM_W-1:0] beat_inner_mag;
  logic [MAG_SUM_W-1:0] beat_outer_mag;
  logic [BIT_SUM_W-1:0] beat_inner_n;
  logic [BIT_SUM_W-1:0] beat_outer_n;
  logic [POW_SUM_W-1:0] beat_power;
  logic                 valid_beat;
  logic                 blk_beat;

  gsv_adder_tree #(
      .N    (LEAVES),
      .IN_W (MAG_W + 2),
      .OUT_W(MAG_SUM_W)
  ) u_tree_inner_mag (
      .i_clk(i_clk),
      .i_in (inner_mag_r),
      .o_sum(beat_inner_mag)
  );

  gsv_adder_tree #(
      .N    (LEAVES),
      .IN_W (MAG_W + 2),
      .OUT_W(MAG_SUM_W)
  ) u_tree_outer_mag (
      .i_clk(i_clk),
      .i_in (outer_mag_r),
      .o_sum(beat_outer_mag)
  );

  gsv_adder_tree #(
      .N    (LEAVES),
      .IN_W (2),
      .OUT_W(BIT_SUM_W)
  ) u_tree_inner_n (
      .i_clk(i_clk),
      .i_in (inner_bit_r),
      .o_sum(beat_inner_n)
  );

  gsv_adder_tree #(
      .N    (LEAVES),
      .IN_W (2),
      .OUT_W(BIT_SUM_W)
  ) u_tree_outer_n (
      .i_clk(i_clk),
      .i_in (outer_bit_r),
      .o_sum(beat_outer_n)
  );

  gsv_adder_tree #(
      .N    (LEAVES),
      .IN_W (SQUARE_W + 1),
      .OUT_W(POW_SUM_W)
  ) u_tree_power (
      .i_clk(i_clk),
      .i_in (power_r),
      .o_sum(beat_power)
  );

  gsv_carrier_delay #(
      .W    (2),
      .N    (TREE_LAT),
      .RESET(1'b1)
  ) u_delay_beat (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data ({valid_class_r, blk_class_r}),
      .o_data ({valid_beat, blk_beat})
  );

  // ---------------------------------------------------------------------------
  // Block sums
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [SUM_W-1:0]       inner_mag;
    logic [SUM_W-1:0]       outer_mag;
    logic [N_W-1:0]         inner_n;
    logic [N_W-1:0]         outer_n;
    logic [POWER_SUM_W-1:0] power;
  } sums_t;

  sums_t acc_r;
  sums_t beat_sums;
  logic  block_end;
  logic  room;

  assign beat_sums = '{
          inner_mag: SUM_W'(beat_inner_mag),
          outer_mag: SUM_W'(beat_outer_mag),
          inner_n: N_W'(beat_inner_n),
          outer_n: N_W'(beat_outer_n),
          power: POWER_SUM_W'(beat_power)
      };

  // A block also ends when the sums could no longer grow safely. An end that
  // finds the queue full is not taken, and the block runs on to the next end.
  assign block_end = valid_beat && room &&
      (blk_beat || 32'(acc_r.inner_n) + 32'(acc_r.outer_n) >= BLOCK_MAX - 2 * SLOTS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r <= '0;
    end else if (block_end) begin
      acc_r <= beat_sums;
    end else if (valid_beat) begin
      acc_r.inner_mag <= acc_r.inner_mag + beat_sums.inner_mag;
      acc_r.outer_mag <= acc_r.outer_mag + beat_sums.outer_mag;
      acc_r.inner_n   <= acc_r.inner_n + beat_sums.inner_n;
      acc_r.outer_n   <= acc_r.outer_n + beat_sums.outer_n;
      acc_r.power     <= acc_r.power + beat_sums.power;
    end
  end

  // ---------------------------------------------------------------------------
  // Queue of ended blocks
  // ---------------------------------------------------------------------------
  // An update reads the radii that the one before it wrote, so updates start
  // at least UPDATE_SPACING cycles apart. Blocks that end closer wait here in
  // order. A block that ends with the queue empty and the pipeline free starts
  // in the cycle after its end.
  localparam int UPDATE_SPACING = 6;
  localparam int WAIT_W = $clog2(UPDATE_SPACING);
  localparam int QUEUE_DEPTH = 3;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH + 1);

  sums_t [QUEUE_DEPTH-1:0] queue_r;
  logic  [    QUEUE_W-1:0] queue_count_r;
  logic  [     WAIT_W-1:0] wait_r;
  logic                    free;
  logic                    waiting;
  logic                    issue;
  logic                    pop;
  logic                    push;
  logic  [    QUEUE_W-1:0] push_index;
  sums_t                   block_r;
  logic                    block_valid_r;

  assign free       = wait_r == '0;
  assign waiting    = queue_count_r != '0;
  assign room       = queue_count_r != QUEUE_W'(QUEUE_DEPTH) || free;
  assign pop        = free && waiting;
  assign issue      = free && (waiting || block_end);
  assign push       = block_end && (waiting || !free);
  assign push_index = queue_count_r - QUEUE_W'(pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_count_r <= '0;
      wait_r        <= '0;
      block_r       <= '0;
      block_valid_r <= 1'b0;
    end else begin
      queue_count_r <= queue_count_r + QUEUE_W'(push) - QUEUE_W'(pop);
      block_valid_r <= issue;
      if (issue) begin
        block_r <= waiting ? queue_r[0] : acc_r;
        wait_r  <= WAIT_W'(UPDATE_SPACING - 1);
      end else if (!free) begin
        wait_r <= wait_r - WAIT_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) begin
      for (int k = 0; k < QUEUE_DEPTH - 1; k++) queue_r[k] <= queue_r[k+1];
    end
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      if (push && push_index == QUEUE_W'(k)) queue_r[k] <= acc_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Radius updates, one multiply or add per stage
  // ---------------------------------------------------------------------------
  // Measured radii move by (S - n r) 2^-12 per block, which converges to the
  // class means. The collapse radius r_c moves until n (1 + ratio^2) / 2 r_c^2
  // matches the measured power, so its ratio companion is the programmed ratio
  // at the measured mean power.
  logic                          update_en;
  logic        [            4:0] stage_r;
  logic        [    N_W+R_W-1:0] inner_product_r;
  logic        [    N_W+R_W-1:0] outer_product_r;
  logic        [    N_W+R_W-1:0] mean_product_r;
  logic signed [ SUM_W+FRAC+2:0] mean_error_r;
  /* verilator lint_off UNUSEDSIGNAL */  // low bits below the model's precision
  logic        [      2*R_W-1:0] square_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [  2*RATIO_W-1:0] ratio_square_r;
  logic        [           16:0] ratio_gain_r;
  /* verilator lint_off UNUSEDSIGNAL */  // fraction bits of the ratio gain
  logic        [       N_W+16:0] count_gain_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [           33:0] power_model_r;
  logic signed [ SUM_W+FRAC+1:0] inner_error_r;
  logic signed [ SUM_W+FRAC+1:0] outer_error_r;
  logic signed [           35:0] power_error_r;
  logic        [        R_W-1:0] collapse_in_r;
  /* verilator lint_off UNUSEDSIGNAL */  // ratio fraction and unused headroom
  logic        [R_W+RATIO_W-1:0] collapse_out_product_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [        N_W-1:0] total_n_r;
  logic        [        SUM_W:0] total_mag_r;

  assign update_en = i_ctrl.tracker_en && !i_ctrl.hold;

  function automatic logic [R_W-1:0] clamp_radius(logic [R_W-1:0] radius, logic signed [25:0] step);
    logic signed [25:0] value;
    value = $signed({10'd0, radius}) + step;
    if (value < 0) return '0;
    if (value > 26'sd65535) return '1;
    return value[R_W-1:0];
  endfunction

  // Every stage reads block_r, which holds until the next update starts.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stage_r <= '0;
    else stage_r <= {stage_r[3:0], block_valid_r && update_en};
  end

  // stage 0: products
  always_ff @(posedge i_clk) begin
    inner_product_r <= block_r.inner_n * radius_in_r;
    outer_product_r <= block_r.outer_n * radius_out_r;
    total_n_r       <= block_r.inner_n + block_r.outer_n;
    total_mag_r     <= (SUM_W + 1)'(block_r.inner_mag) + (SUM_W + 1)'(block_r.outer_mag);
    square_r        <= collapse_in_r * collapse_in_r;
    ratio_square_r  <= i_ring_ratio * i_ring_ratio;
  end

  // stage 1: errors and ratio gain, (4096 + ratio^2) / 2 with 12 fraction bits
  always_ff @(posedge i_clk) begin
    inner_error_r <= $signed(
        {2'b0, block_r.inner_mag, FRAC'(0)}
    ) - $signed(
        (SUM_W + FRAC + 2)'(inner_product_r)
    );
    outer_error_r <= $signed(
        {2'b0, block_r.outer_mag, FRAC'(0)}
    ) - $signed(
        (SUM_W + FRAC + 2)'(outer_product_r)
    );
    mean_product_r <= total_n_r * radius_mean_r;
    ratio_gain_r <= (17'd4096 + 17'(ratio_square_r)) >> 1;
  end

  // stage 2: mean error and n (1 + ratio^2) / 2, 12 fraction bits
  always_ff @(posedge i_clk) begin
    mean_error_r <= $signed(
        {2'b0, total_mag_r, FRAC'(0)}
    ) - $signed(
        (SUM_W + FRAC + 3)'(mean_product_r)
    );
    count_gain_r <= total_n_r * ratio_gain_r;
  end

  // stage 3: n (1 + ratio^2) / 2 x r_c^2 / 1024, since r_c^2 carries 6 fraction bits
  always_ff @(posedge i_clk) power_model_r <= count_gain_r[N_W+16:12] * square_r[2*R_W-1:16];

  // stage 4: the block power dropped 8 bits per symbol, so it is 4 x the model
  always_ff @(posedge i_clk) begin
    power_error_r <= $signed(36'(block_r.power >> 2)) - $signed(36'(power_model_r));
  end

  // ---------------------------------------------------------------------------
  // Measured and collapse radii
  // ---------------------------------------------------------------------------
  logic [            3:0] warmup_r;
  logic                   collapse_r;
  logic [            7:0] recover_r;
  logic                   ratio_ok;
  logic [R_W+RATIO_W-1:0] ratio_left;
  logic [R_W+RATIO_W-1:0] ratio_right;

  assign ratio_left  = (R_W + RATIO_W)'(radius_out_r) << 6;
  assign ratio_right = i_ring_min * radius_in_r;
  assign ratio_ok    = ratio_left >= ratio_right;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      radius_in_r   <= '0;
      radius_out_r  <= '0;
      radius_mean_r <= '0;
      collapse_in_r <= R_W'(256 << FRAC);
    end else if (stage_r[2]) begin
      radius_mean_r <= clamp_radius(radius_mean_r, 26'(mean_error_r >>> GAIN_MEASURE));
    end else if (stage_r[1]) begin
      if (i_qpsk) radius_in_r <= '0;
      else radius_in_r <= clamp_radius(radius_in_r, 26'(inner_error_r >>> GAIN_MEASURE));
      radius_out_r <= clamp_radius(radius_out_r, 26'(outer_error_r >>> GAIN_MEASURE));
    end else if (stage_r[4]) begin
      collapse_in_r <= clamp_radius(collapse_in_r, 26'(power_error_r >>> GAIN_POWER));
    end
  end

  always_ff @(posedge i_clk) collapse_out_product_r <= i_ring_ratio * collapse_in_r;

  // ---------------------------------------------------------------------------
  // Collapse and recovery, checked once per block
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      warmup_r   <= '0;
      collapse_r <= 1'b0;
      recover_r  <= '0;
    end else if (i_qpsk) begin
      // QPSK mode clears collapse at once rather than at the next block end,
      // so the flag never reads set in that mode.
      if (stage_r[2] && warmup_r != 4'(WARMUP)) warmup_r <= warmup_r + 4'd1;
      collapse_r <= 1'b0;
      recover_r  <= '0;
    end else if (stage_r[2]) begin
      if (warmup_r != 4'(WARMUP)) warmup_r <= warmup_r + 4'd1;
      if (!collapse_r) begin
        if (warmup_r == 4'(WARMUP) && !ratio_ok) begin
          collapse_r <= 1'b1;
          recover_r  <= '0;
        end
      end else if (ratio_ok) begin
        if (recover_r + 8'd1 >= i_ctrl.recover_blocks) begin
          collapse_r <= 1'b0;
          recover_r  <= '0;
        end else begin
          recover_r <= recover_r + 8'd1;
        end
      end else begin
        recover_r <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Exported radii in symbol scale
  // ---------------------------------------------------------------------------
  logic [     R_W-1:0] export_in_r;
  logic [     R_W-1:0] export_out_r;
  logic [    R_W+15:0] scaled_in;
  logic [    R_W+15:0] scaled_out;
  logic [RADIUS_W-1:0] status_in_r;
  logic [RADIUS_W-1:0] status_out_r;
  logic [RADIUS_W-1:0] status_thresh_r;
  logic                status_qpsk_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      export_in_r  <= '0;
      export_out_r <= '0;
    end else if (i_qpsk) begin
      export_in_r  <= radius_out_r;
      export_out_r <= radius_out_r;
    end else if (collapse_r) begin
      export_in_r  <= collapse_in_r;
      export_out_r <= collapse_out_product_r[R_W+5:6];
    end else begin
      export_in_r  <= radius_in_r;
      export_out_r <= radius_out_r;
    end
  end

  assign scaled_in  = export_in_r * INV_GAIN;
  assign scaled_out = export_out_r * INV_GAIN;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_in_r     <= '0;
      status_out_r    <= '0;
      status_thresh_r <= '0;
      status_qpsk_r   <= 1'b0;
    end else begin
      status_in_r <= RADIUS_W'(scaled_in >> 18);
      status_out_r <= RADIUS_W'(scaled_out >> 18);
      status_qpsk_r <= i_qpsk;
      status_thresh_r <= status_qpsk_r ? '0 :
          RADIUS_W'(({1'b0, status_in_r} + {1'b0, status_out_r}) >> 1);
    end
  end

  assign o_status.radii_valid = warmup_r == 4'(WARMUP);
  assign o_status.radius_in   = status_in_r;
  assign o_status.radius_out  = status_out_r;
  assign o_status.thresh      = status_thresh_r;
  assign o_status.collapse    = collapse_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_update_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      block_valid_r |=> !block_valid_r [* UPDATE_SPACING - 1]);
  a_block_end_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_beat && blk_beat |-> room);
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> push_index < QUEUE_W'(QUEUE_DEPTH));
  a_collapse_not_qpsk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_qpsk |=> !collapse_r);

endmodule
