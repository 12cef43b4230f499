// =============================================================================
// gsv_ctrl_commit.sv : parameter banks, set tag and commit path
// =============================================================================

module gsv_ctrl_commit
  import gsv_pkg::*;
  import gsv_cdc_pkg::*;
  import gsv_ctrl_pkg::*;
#(
    parameter int P = 128
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dp_rst_n,
    input logic i_soft_rst,

    // requests
    input param_set_t i_stage,
    input logic       i_disp_sel,
    input logic       i_sw_commit,
    input logic       i_seq_commit,

    // dispersion ramp
    input logic                     i_ramp_en,
    input logic [  RAMP_STEP_W-1:0] i_ramp_step,
    input logic [RAMP_BLOCKS_W-1:0] i_ramp_blocks,

    // scan result
    input logic                          i_scan_done,
    input logic        [SCAN_ADDR_W-1:0] i_scan_peak,
    input logic signed [           15:0] i_scan_step,

    // datapath
    output param_bank_t              o_bank,
    output logic                     o_in_blk_start,
    output logic                     o_in_set,
    input  sb_t                      i_cdc_sb,
    input  sb_t                      i_det_sb,
    input  logic                     i_tail_set,
    input  logic                     i_tail_valid,
    output logic                     o_gen_start,
    output logic                     o_gen_bank,
    output logic signed [DISP_W-1:0] o_gen_disp,
    output logic        [      15:0] o_gen_scale,
    input  logic                     i_gen_done,

    // status
    output logic                     o_pending,
    output logic                     o_seq_pending,
    output logic                     o_gen_busy,
    output logic                     o_gen_ready,
    output logic                     o_in_flight,
    output logic                     o_seq_busy,
    output logic                     o_commit_done,
    output logic                     o_ramp,
    output logic signed [DISP_W-1:0] o_scan_disp,
    output logic                     o_scan_valid,
    output logic                     o_scan_result
);

  localparam int FFT_W = 4 * P;
  localparam int FFT_T = NFFT / FFT_W;
  localparam int BLK_W = (FFT_T > 1) ? $clog2(FFT_T) : 1;
  localparam int PROD_W = SCAN_ADDR_W + 16;
  localparam int RAMP_W = DISP_W + 2;

  localparam logic signed [PROD_W-1:0] DISP_MAX = PROD_W'((1 <<< (DISP_W - 1)) - 1);
  localparam logic signed [PROD_W-1:0] DISP_MIN = -PROD_W'(1 <<< (DISP_W - 1));

  if (SCAN_CAND != 2 ** SCAN_ADDR_W) begin : g_scan_size
    $error("scan candidates must fill the peak index");
  end

  // both resets clear the flow state, only i_rst_n the banks and requests
  logic flow_rst_n;
  assign flow_rst_n = i_rst_n && i_dp_rst_n;

  // ---------------------------------------------------------------------------
  // Block counter
  // ---------------------------------------------------------------------------
  logic [BLK_W-1:0] blk_count_r;
  logic             blk_last;

  always_ff @(posedge i_clk) begin
    if (!flow_rst_n) begin
      blk_count_r <= '0;
    end else if (blk_count_r == BLK_W'(FFT_T - 1)) begin
      blk_count_r <= '0;
    end else begin
      blk_count_r <= blk_count_r + 1'b1;
    end
  end

  assign blk_last       = flow_rst_n && (blk_count_r == BLK_W'(FFT_T - 1));
  assign o_in_blk_start = i_dp_rst_n && (blk_count_r == '0);

  // ---------------------------------------------------------------------------
  // Scanned dispersion
  // ---------------------------------------------------------------------------
  // Candidates above SCAN_CAND/2 are negative dispersions, as the transform
  // output wraps. Candidate k covers k to k + 1 steps, so its centre
  // (2k + 1) x STEP / 2 is taken, with the factor 2k + 1 formed by wiring.
  logic                          peak_valid_r;
  logic signed [SCAN_ADDR_W-1:0] peak_r;
  logic signed [       PROD_W:0] product_twice;
  logic signed [     PROD_W-1:0] product;
  logic signed [     DISP_W-1:0] scan_disp_r;
  logic                          scan_valid_r;
  logic                          scan_result_r;

  assign product_twice = $signed({peak_r, 1'b1}) * i_scan_step;
  assign product = PROD_W'(product_twice >>> 1);

  always_ff @(posedge i_clk) begin
    if (!flow_rst_n) begin
      peak_valid_r  <= 1'b0;
      peak_r        <= '0;
      scan_result_r <= 1'b0;
    end else begin
      peak_valid_r  <= i_scan_done;
      scan_result_r <= peak_valid_r;
      if (i_scan_done) begin
        peak_r <= i_scan_peak;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_disp_r  <= '0;
      scan_valid_r <= 1'b0;
    end else if (peak_valid_r && i_dp_rst_n) begin
      scan_valid_r <= 1'b1;
      if (product > DISP_MAX) begin
        scan_disp_r <= DISP_MAX[DISP_W-1:0];
      end else if (product < DISP_MIN) begin
        scan_disp_r <= DISP_MIN[DISP_W-1:0];
      end else begin
        scan_disp_r <= product[DISP_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  logic                     pending_r;
  logic                     seq_pending_r;
  logic                     src_seq_r;
  logic                     gen_start_r;
  logic                     gen_busy_r;
  logic                     gen_ready_r;
  logic                     in_flight_r;
  logic                     tail_wait_r;
  logic                     set_r;
  param_bank_t              bank_r;
  logic signed [DISP_W-1:0] gen_disp_r;
  logic        [      15:0] gen_scale_r;
  logic                     step_r;
  logic                     ramp_r;

  logic                     gen_go;
  logic                     sw_go;
  logic                     sw_last;
  logic signed [DISP_W-1:0] sw_disp;
  logic signed [DISP_W-1:0] sw_target;
  logic                     take;
  logic                     use_seq;
  param_set_t               active;
  param_set_t               request;

  assign active = bank_r[set_r];
  assign use_seq = !pending_r;

  // Nothing starts in the last cycle before a soft reset takes the datapath,
  // or the tag would flip in a cycle that is no block start.
  assign gen_go = flow_rst_n && !i_soft_rst && (sw_go || (!pending_r && seq_pending_r)) &&
      !in_flight_r && !gen_start_r && !gen_busy_r && !gen_ready_r;

  assign take = blk_last && !i_soft_rst && gen_ready_r && !in_flight_r && !tail_wait_r;

  always_comb begin
    request = src_seq_r ? active : i_stage;
    request.disp = gen_disp_r;
    request.cd_scale = gen_scale_r;
  end

  // Software pending survives the soft reset, so generation restarts for it.
  // It is kept through the steps of a ramp and cleared by the last.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
    end else if (take && !src_seq_r && !step_r) begin
      pending_r <= 1'b0;
    end else if (i_sw_commit) begin
      pending_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!flow_rst_n) begin
      seq_pending_r <= 1'b0;
    end else if (take && src_seq_r) begin
      seq_pending_r <= 1'b0;
    end else if (i_seq_commit) begin
      seq_pending_r <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Dispersion ramp
  // ---------------------------------------------------------------------------
  // The bounds one step away from the active dispersion are registered, so
  // that the step choice at generation start is a single compare. They are
  // one cycle late after a take, which the in-flight commit covers.
  logic signed [       RAMP_W-1:0] up_r;
  logic signed [       RAMP_W-1:0] down_r;
  logic signed [       RAMP_W-1:0] target_wide;
  logic signed [       DISP_W-1:0] ramp_target_r;
  logic        [RAMP_BLOCKS_W-1:0] ramp_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_r   <= '0;
      down_r <= '0;
    end else begin
      up_r   <= RAMP_W'(active.disp) + RAMP_W'(i_ramp_step);
      down_r <= RAMP_W'(active.disp) - RAMP_W'(i_ramp_step);
    end
  end

  // The target of a ramp is fixed once its first step is taken
  assign sw_target = ramp_r ? ramp_target_r :
      (i_disp_sel || !scan_valid_r) ? i_stage.disp : scan_disp_r;
  assign target_wide = RAMP_W'(sw_target);

  always_comb begin
    sw_last = 1'b1;
    sw_disp = sw_target;
    if (i_ramp_en && (i_ramp_step != '0)) begin
      if (target_wide > up_r) begin
        sw_last = 1'b0;
        sw_disp = up_r[DISP_W-1:0];
      end else if (target_wide < down_r) begin
        sw_last = 1'b0;
        sw_disp = down_r[DISP_W-1:0];
      end
    end
  end

  assign sw_go = pending_r && (ramp_wait_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ramp_r        <= 1'b0;
      ramp_target_r <= '0;
    end else begin
      if (gen_go && !use_seq) begin
        ramp_target_r <= sw_target;
      end
      if (take && !src_seq_r) begin
        ramp_r <= step_r;
      end
    end
  end

  // Blocks to the next step, counted from the take of the step before
  always_ff @(posedge i_clk) begin
    if (!flow_rst_n) begin
      ramp_wait_r <= '0;
    end else if (take && !src_seq_r && step_r) begin
      ramp_wait_r <= i_ramp_blocks;
    end else if (o_in_blk_start && (ramp_wait_r != '0)) begin
      ramp_wait_r <= ramp_wait_r - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Coefficient generation
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!flow_rst_n) begin
      gen_start_r <= 1'b0;
      gen_busy_r  <= 1'b0;
      gen_ready_r <= 1'b0;
    end else begin
      gen_start_r <= gen_go;
      if (gen_go) begin
        gen_busy_r <= 1'b1;
      end else if (i_gen_done) begin
        gen_busy_r <= 1'b0;
      end
      if (take) begin
        gen_ready_r <= 1'b0;
      end else if (gen_busy_r && i_gen_done) begin
        gen_ready_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      src_seq_r   <= 1'b0;
      gen_disp_r  <= '0;
      gen_scale_r <= '0;
      step_r      <= 1'b0;
    end else if (gen_go) begin
      src_seq_r <= use_seq;
      if (use_seq) begin
        gen_disp_r  <= scan_disp_r;
        gen_scale_r <= active.cd_scale;
        step_r      <= 1'b0;
      end else begin
        gen_disp_r  <= sw_disp;
        gen_scale_r <= i_stage.cd_scale;
        step_r      <= !sw_last;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Take and drain
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_r  <= 1'b0;
      bank_r <= {unpack_set(PS_RESET), unpack_set(PS_RESET)};
    end else if (take) begin
      set_r          <= !set_r;
      bank_r[!set_r] <= request;
    end
  end

  // Only a valid beat at the tail counts. Tags on invalid beats can be stale
  // after a soft reset or held while a unit waits for input, but valid beats
  // leave every unit in order, so the first valid beat with the new tag
  // follows the last valid beat of the old set.
  logic tail_done;
  logic empty_done;
  logic cdc_done;
  logic done;
  logic cdc_seen_r;
  logic tr_wait_r;

  assign tail_done = i_tail_valid && (i_tail_set == set_r);

  // The front end and compensator sidebands are plain delay lines cleared by
  // the reset, so their block starts are trusted even on invalid beats. While
  // no valid beat has left the compensator since the reset, nothing after it
  // uses a bank, and the commit ends when its first block leaves the
  // compensator. This lets the commit made at reset finish during the scan.
  assign empty_done = !cdc_seen_r && i_cdc_sb.blk_start && (i_cdc_sb.set == set_r);

  // A sequencer commit changes only the dispersion, which is used only in the
  // compensator, so it ends at the compensator output. The next take still
  // waits for the tail, because the old bank is in use there until then.
  assign cdc_done = src_seq_r && i_cdc_sb.valid && (i_cdc_sb.set == set_r);

  assign done = in_flight_r && (tail_done || empty_done || cdc_done);

  /* verilator lint_off UNUSEDSIGNAL */  // only tag and valid of the detector window
  logic det_blk_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign det_blk_unused = i_det_sb.blk_start;

  // The sequencer moves on only once the timing detector window holds the
  // new set alone, so that the clock-frequency measurement of TIMING starts
  // on compensated samples. At P = 128 the detector output trails the timing
  // recovery output by about 16 beats, which is two of the five measured
  // blocks.
  always_ff @(posedge i_clk) begin
    if (!flow_rst_n) begin
      tr_wait_r <= 1'b0;
    end else if (take) begin
      tr_wait_r <= src_seq_r;
    end else if ((i_det_sb.valid && (i_det_sb.set == set_r)) || tail_done || empty_done) begin
      tr_wait_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!flow_rst_n) begin
      cdc_seen_r <= 1'b0;
    end else if (i_cdc_sb.valid) begin
      cdc_seen_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!flow_rst_n) begin
      in_flight_r <= 1'b0;
      tail_wait_r <= 1'b0;
    end else if (take) begin
      in_flight_r <= 1'b1;
      tail_wait_r <= 1'b1;
    end else begin
      if (done) in_flight_r <= 1'b0;
      if (tail_done || empty_done) tail_wait_r <= 1'b0;
    end
  end

  assign o_bank        = bank_r;
  assign o_in_set      = set_r;
  assign o_gen_start   = gen_start_r;
  assign o_gen_bank    = !set_r;
  assign o_gen_disp    = gen_disp_r;
  assign o_gen_scale   = gen_scale_r;
  assign o_pending     = pending_r;
  assign o_seq_pending = seq_pending_r;
  assign o_gen_busy    = gen_busy_r;
  assign o_gen_ready   = gen_ready_r;
  assign o_in_flight   = in_flight_r;
  assign o_seq_busy    = seq_pending_r || in_flight_r || tr_wait_r;
  assign o_commit_done = done && !step_r;
  assign o_ramp        = ramp_r;
  assign o_scan_disp   = scan_disp_r;
  assign o_scan_valid  = scan_valid_r;
  assign o_scan_result = scan_result_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_gen_not_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_gen_start |-> !in_flight_r);

  a_gen_busy_not_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gen_busy_r |-> !in_flight_r);

  a_tag_on_block_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(set_r) |-> o_in_blk_start);

  a_take_needs_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> gen_ready_r && (pending_r || seq_pending_r));

  a_one_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> !in_flight_r && !tail_wait_r);

  a_flight_within_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_flight_r |-> tail_wait_r);

  a_gen_start_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_gen_start |=> !o_gen_start);

  a_gen_args_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gen_busy_r && !gen_go |=> $stable(
      gen_disp_r
  ) && $stable(
      gen_scale_r
  ) && $stable(
      o_gen_bank
  ));

  a_ready_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(gen_ready_r && gen_busy_r));

  a_inactive_bank_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !take |=> $stable(bank_r));

  a_step_from_software :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_r |-> !src_seq_r);

  a_ramp_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ramp_r |-> pending_r);

  a_ramp_wait_in_ramp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ramp_wait_r != '0) |-> ramp_r);

  a_step_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_gen_start && step_r && $stable(
      i_ramp_step
  ) && $past(
      $stable(i_ramp_step)
  ) |-> (gen_disp_r - active.disp == DISP_W'(i_ramp_step)) ||
      (active.disp - gen_disp_r == DISP_W'(i_ramp_step)));
`endif

endmodule
