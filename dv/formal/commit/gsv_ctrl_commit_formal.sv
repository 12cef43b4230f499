// =============================================================================
// gsv_ctrl_commit_formal.sv : commit path against a tag delay line
// =============================================================================

module gsv_ctrl_commit_formal
  import gsv_pkg::*;
  import gsv_cdc_pkg::*;
  import gsv_ctrl_pkg::*;
#(
    parameter int P = 512,
    parameter int L = 4,
    parameter int M = 2
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_soft_rst,
    input  param_set_t                           i_stage,
    input  logic                                 i_disp_sel,
    input  logic                                 i_sw_commit,
    input  logic                                 i_seq_commit,
    input  logic                                 i_ramp_en,
    input  logic        [  RAMP_STEP_W-1:0]      i_ramp_step,
    input  logic        [RAMP_BLOCKS_W-1:0]      i_ramp_blocks,
    input  logic                                 i_scan_done,
    input  logic        [  SCAN_ADDR_W-1:0]      i_scan_peak,
    input  logic signed [             15:0]      i_scan_step,
    input  logic                                 i_gen_done,
    input  logic                                 i_beat_valid,
    input  logic                                 i_cdc_drop,
    input  logic        [            L-1:0][1:0] i_stage_kind,
    output logic                                 o_take,
    output logic                                 o_commit_done,
    output logic                                 o_in_set
);

  // ---------------------------------------------------------------------------
  // Soft reset register, as in the control unit
  // ---------------------------------------------------------------------------
  logic dp_rst_n_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) dp_rst_n_r <= 1'b0;
    else dp_rst_n_r <= !i_soft_rst;
  end

  // ---------------------------------------------------------------------------
  // Commit path
  // ---------------------------------------------------------------------------
  param_bank_t              bank;
  logic                     in_blk_start;
  logic                     in_set;
  sb_t                      cdc_sb;
  sb_t                      tail_sb;
  logic                     tail_set;
  logic                     tail_valid;
  logic                     gen_start;
  logic                     gen_bank;
  logic signed [DISP_W-1:0] gen_disp;
  logic        [      15:0] gen_scale;
  logic                     pending;
  logic                     seq_pending;
  logic                     gen_busy;
  logic                     gen_ready;
  logic                     in_flight;
  logic                     seq_busy;
  logic                     commit_done;
  logic                     ramp;
  logic signed [DISP_W-1:0] scan_disp;
  logic                     scan_valid;
  logic                     scan_result;

  gsv_ctrl_commit #(
      .P(P)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_dp_rst_n    (dp_rst_n_r),
      .i_soft_rst    (i_soft_rst),
      .i_stage       (i_stage),
      .i_disp_sel    (i_disp_sel),
      .i_sw_commit   (i_sw_commit),
      .i_seq_commit  (i_seq_commit),
      .i_ramp_en     (i_ramp_en),
      .i_ramp_step   (i_ramp_step),
      .i_ramp_blocks (i_ramp_blocks),
      .i_scan_done   (i_scan_done),
      .i_scan_peak   (i_scan_peak),
      .i_scan_step   (i_scan_step),
      .o_bank        (bank),
      .o_in_blk_start(in_blk_start),
      .o_in_set      (in_set),
      .i_cdc_sb      (cdc_sb),
      .i_det_sb      (tail_sb),
      .i_tail_set    (tail_set),
      .i_tail_valid  (tail_valid),
      .o_gen_start   (gen_start),
      .o_gen_bank    (gen_bank),
      .o_gen_disp    (gen_disp),
      .o_gen_scale   (gen_scale),
      .i_gen_done    (i_gen_done),
      .o_pending     (pending),
      .o_seq_pending (seq_pending),
      .o_gen_busy    (gen_busy),
      .o_gen_ready   (gen_ready),
      .o_in_flight   (in_flight),
      .o_seq_busy    (seq_busy),
      .o_commit_done (commit_done),
      .o_ramp        (ramp),
      .o_scan_disp   (scan_disp),
      .o_scan_valid  (scan_valid),
      .o_scan_result (scan_result)
  );

  assign o_commit_done = commit_done;
  assign o_in_set      = in_set;

  // ---------------------------------------------------------------------------
  // Datapath as a line of tagged beats
  // ---------------------------------------------------------------------------
  // Stage kinds: 0 clears its tag in the soft reset, 1 keeps shifting tags
  // through it, 2 clears in the reset and holds its tag while its input is not
  // valid, as the elastic stage does. The units as built are kinds 0 and 2,
  // and the proof with kind 1 stages shows the drain does not depend on it.
  // The first M stages stand for the front end and the compensator. They are
  // always of kind 0 and carry the block start, as the sideband delay lines of
  // those units do, and the last of them is the compensator output, where a
  // free input can mark beats invalid as the scan does.
  localparam logic [1:0] KIND_CLEAR = 2'd0;
  localparam logic [1:0] KIND_SHIFT = 2'd1;
  localparam logic [1:0] KIND_HOLD = 2'd2;

  if (M < 2 || M >= L) begin : g_split
    $error("the compensator output must lie inside the line");
  end

  logic [L-1:0] line_set_r;
  logic [L-1:0] line_valid_r;
  logic [M-1:0] line_blk_r;
  logic         enter_set;
  logic         enter_valid;

  assign enter_set   = in_set;
  assign enter_valid = i_beat_valid && dp_rst_n_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < L; k++) begin
      logic up_set;
      logic up_valid;
      logic kind_clear;
      up_set     = (k == 0) ? enter_set : line_set_r[k-1];
      up_valid   = (k == 0) ? enter_valid : (k == M) ? cdc_sb.valid : line_valid_r[k-1];
      kind_clear = (k < M) || (i_stage_kind[k] == KIND_CLEAR);
      if (!i_rst_n) begin
        line_valid_r[k] <= 1'b0;
        line_set_r[k]   <= 1'b0;
      end else if (!dp_rst_n_r) begin
        line_valid_r[k] <= 1'b0;
        if (kind_clear || i_stage_kind[k] != KIND_SHIFT) line_set_r[k] <= 1'b0;
        else line_set_r[k] <= up_set;
      end else begin
        line_valid_r[k] <= up_valid;
        if (kind_clear || i_stage_kind[k] != KIND_HOLD || up_valid) line_set_r[k] <= up_set;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !dp_rst_n_r) line_blk_r <= '0;
    else line_blk_r <= {line_blk_r[M-2:0], in_blk_start};
  end

  always_comb begin
    cdc_sb.set       = line_set_r[M-1];
    cdc_sb.blk_start = line_blk_r[M-1];
    cdc_sb.valid     = line_valid_r[M-1] && !i_cdc_drop;
  end

  assign tail_set   = line_set_r[L-1];
  assign tail_valid = line_valid_r[L-1];

  // The timing recovery output only delays the sequencer, which is not modelled
  always_comb begin
    tail_sb.set       = tail_set;
    tail_sb.valid     = tail_valid;
    tail_sb.blk_start = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Observations
  // ---------------------------------------------------------------------------
  logic        [1:0] in_use;
  logic        [1:0] in_use_r;
  logic        [1:0] coef_in_use;
  logic              set_r;
  logic              was_rst_r;
  logic              check;
  logic              bank_ok;
  logic              coef_ok;
  logic              tag_ok;
  logic              gen_ok;
  logic              done_ok;
  logic              ramp_ok;
  param_bank_t       bank_r;

  always_comb begin
    in_use = '0;
    for (int k = 0; k < L; k++) begin
      if (line_valid_r[k]) in_use[line_set_r[k]] = 1'b1;
    end
    if (enter_valid) in_use[enter_set] = 1'b1;
  end

  // Coefficients are read only inside the compensator
  always_comb begin
    coef_in_use = '0;
    for (int k = 0; k < M; k++) begin
      if (line_valid_r[k]) coef_in_use[line_set_r[k]] = 1'b1;
    end
    if (enter_valid) coef_in_use[enter_set] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    was_rst_r <= !i_rst_n;
    in_use_r <= in_use;
    set_r    <= in_set;
    bank_r   <= bank;
  end

  assign check = i_rst_n && !was_rst_r;
  assign tag_ok = set_r == in_set || in_blk_start;
  assign gen_ok = !gen_start || !in_flight;
  assign bank_ok = (bank[0] == bank_r[0] || !in_use_r[0]) && (bank[1] == bank_r[1] || !in_use_r[1]);
  assign coef_ok = !(gen_start || gen_busy) || !coef_in_use[gen_bank];

  // A ramp step is a commit of its own, but only the last one completes the
  // request, and software sees it pending from the first step to the last.
  assign done_ok = !commit_done || !u_dut.step_r;
  assign ramp_ok = !ramp || pending;
  assign o_take = u_dut.take;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  logic past_valid_r = 1'b0;
  logic [L-1:0][1:0] kind_r;

  always_ff @(posedge i_clk) begin
    past_valid_r <= 1'b1;
    kind_r       <= i_stage_kind;
  end

  always @(*) begin
    if (!past_valid_r) assume (!i_rst_n);
    if (past_valid_r) assume (i_stage_kind == kind_r);
    for (int k = 0; k < L; k++) begin
`ifdef SHIFT_STAGES
      assume (i_stage_kind[k] != 2'd3);
`else
      assume (i_stage_kind[k] != 2'd3 && i_stage_kind[k] != KIND_SHIFT);
`endif
    end
    if (i_gen_done) assume (gen_busy);
  end

  always @(posedge i_clk) begin
    if (past_valid_r && check) begin
      assert (tag_ok);
      assert (gen_ok);
      assert (bank_ok);
      assert (coef_ok);
      assert (done_ok);
      assert (ramp_ok);
      cover (commit_done && in_use != '0);
      cover (u_dut.take && !u_dut.step_r && ramp);
      cover (u_dut.take && u_dut.step_r && ramp);
      cover (gen_busy && in_use[!gen_bank]);
      cover (u_dut.take && in_use != '0);
      cover (commit_done && u_dut.src_seq_r);
      cover (u_dut.empty_done && u_dut.in_flight_r && in_use != '0);
      cover (u_dut.cdc_done && u_dut.in_flight_r && in_use[!in_set]);
      cover (gen_busy && in_use[gen_bank]);
    end
  end
`else
  int failures = 0;

  a_tag_on_block_start :
  assert property (@(posedge i_clk) disable iff (!check) tag_ok)
  else begin
    failures++;
    $error("a_tag_on_block_start");
  end
  a_no_gen_in_flight :
  assert property (@(posedge i_clk) disable iff (!check) gen_ok)
  else begin
    failures++;
    $error("a_no_gen_in_flight");
  end
  a_bank_not_in_use :
  assert property (@(posedge i_clk) disable iff (!check) bank_ok)
  else begin
    failures++;
    $error("a_bank_not_in_use");
  end
  a_coef_not_in_use :
  assert property (@(posedge i_clk) disable iff (!check) coef_ok)
  else begin
    failures++;
    $error("a_coef_not_in_use");
  end
  a_done_at_last_step :
  assert property (@(posedge i_clk) disable iff (!check) done_ok)
  else begin
    failures++;
    $error("a_done_at_last_step");
  end
  a_ramp_pending :
  assert property (@(posedge i_clk) disable iff (!check) ramp_ok)
  else begin
    failures++;
    $error("a_ramp_pending");
  end
`endif

endmodule
