// =============================================================================
// gsv_cpe_dd.sv : decision-directed error at the error slots
// =============================================================================

module gsv_cpe_dd
  import gsv_pkg::*;
  import gsv_carrier_pkg::*;
  import gsv_adapt_rom_pkg::*;
#(
    parameter  int P         = 16,
    localparam int ERR_SLOTS = gsv_mimo_pkg::err_slots(P)
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_valid,
    input  logic [    SEQ_W-1:0]                    i_seq,
    input  logic [          P:0]                    i_err,
    input  sym_t [          P:0]                    i_x,
    input  sym_t [          P:0]                    i_y,
    input  logic [          P:0]                    i_outer_x,
    input  logic [          P:0]                    i_outer_y,
    input  logic [          P:0][             15:0] i_phase_x,
    input  logic [          P:0][             15:0] i_phase_y,
    input  logic [  RATIO_W-1:0]                    i_ring_ratio,
    input  logic                                    i_qpsk,
    output logic [ERR_SLOTS-1:0]                    o_valid,
    output logic [    SEQ_W-1:0]                    o_seq,
    output logic [ERR_SLOTS-1:0][$clog2(P + 2)-1:0] o_slot,
    output sym_t [ERR_SLOTS-1:0]                    o_err_x,
    output sym_t [ERR_SLOTS-1:0]                    o_err_y
);

  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int PREFIX_LAT = $clog2(SLOTS);
  localparam int ROT_LAT = ROTATE_LAT;
  localparam int DIFF_W = SYM_W + 1;
  /* verilator lint_off UNUSEDPARAM */  // documented latency
  localparam int LATENCY = 1 + PREFIX_LAT + 1 + 1 + ROT_LAT;
  /* verilator lint_on UNUSEDPARAM */

  // 2^16 / sqrt(2)
  localparam logic [15:0] INV_SQRT2 = 16'd46341;
  localparam int QPSK_LEVEL = 64;  // ring ratio 1

  typedef struct packed {
    sym_t        x;
    sym_t        y;
    logic        outer_x;
    logic        outer_y;
    logic [15:0] phase_x;
    logic [15:0] phase_y;
  } entry_t;

  // ---------------------------------------------------------------------------
  // Rank of every error slot
  // ---------------------------------------------------------------------------
  logic   [SLOTS-1:0][COUNT_W-1:0] err_bits;
  logic   [SLOTS-1:0][COUNT_W-1:0] rank;
  entry_t [SLOTS-1:0]              entry;
  entry_t [SLOTS-1:0]              entry_rank;
  logic   [SLOTS-1:0]              err_rank;
  logic                            valid_rank;
  logic   [SEQ_W-1:0]              seq_rank;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      err_bits[i] = COUNT_W'(i_valid && i_err[i]);
      entry[i]    = '{i_x[i], i_y[i], i_outer_x[i], i_outer_y[i], i_phase_x[i], i_phase_y[i]};
    end
  end

  gsv_prefix #(
      .N(SLOTS),
      .W(COUNT_W)
  ) u_rank (
      .i_clk   (i_clk),
      .i_in    (err_bits),
      .o_prefix(rank)
  );

  gsv_carrier_delay #(
      .W(SLOTS * $bits(entry_t) + SLOTS + SEQ_W),
      .N(PREFIX_LAT)
  ) u_delay_rank (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data ({entry, i_err, i_seq}),
      .o_data ({entry_rank, err_rank, seq_rank})
  );

  gsv_carrier_delay #(
      .W    (1),
      .N    (PREFIX_LAT),
      .RESET(1'b1)
  ) u_delay_valid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (i_valid),
      .o_data (valid_rank)
  );

  // ---------------------------------------------------------------------------
  // Error slot selection
  // ---------------------------------------------------------------------------
  entry_t [ERR_SLOTS-1:0]              pick_r;
  logic   [ERR_SLOTS-1:0]              pick_valid_r;
  logic   [ERR_SLOTS-1:0][COUNT_W-1:0] pick_slot_r;
  logic   [    SEQ_W-1:0]              pick_seq_r;

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ERR_SLOTS; e++) begin
      pick_r[e]      <= '0;
      pick_slot_r[e] <= '0;
      for (int i = 0; i < SLOTS; i++) begin
        if (err_rank[i] && rank[i] == COUNT_W'(e + 1)) begin
          pick_r[e]      <= entry_rank[i];
          pick_slot_r[e] <= COUNT_W'(i);
        end
      end
    end
    pick_seq_r <= seq_rank;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= '0;
    end else begin
      for (int e = 0; e < ERR_SLOTS; e++) begin
        pick_valid_r[e] <= valid_rank && rank[SLOTS-1] > COUNT_W'(e);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decision and d - z
  // ---------------------------------------------------------------------------
  // The decision points are the programmed levels of the equalizer, not the tracked
  // radii, so DD holds the output level to the CMA modulus. Only the ring choice is tracked.
  /* verilator lint_off UNUSEDSIGNAL */  // fraction of the scaled radius
  logic [RADIUS_W+15:0] diagonal_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ RADIUS_W-1:0] diagonal_r;
  logic [ RADIUS_W-1:0] radius_in_r;
  logic [ RADIUS_W-1:0] radius_out_r;

  // The radius table is read as two constant halves, because layout synthesis
  // refuses a constant array over 4,096 bits. The top ratio bit picks the half.
  localparam int RADIUS_HALF = LEVEL_ENTRIES / 2;
  localparam logic [23:0] RADIUS_LOW[RADIUS_HALF] = DD_RADIUS[0:RADIUS_HALF-1];
  localparam logic [23:0] RADIUS_HIGH[RADIUS_HALF] = DD_RADIUS[RADIUS_HALF:LEVEL_ENTRIES-1];

  always_ff @(posedge i_clk) begin
    if (i_qpsk) {radius_in_r, radius_out_r} <= DD_RADIUS[QPSK_LEVEL];
    else if (i_ring_ratio[RATIO_W-1])
      {radius_in_r, radius_out_r} <= RADIUS_HIGH[i_ring_ratio[RATIO_W-2:0]];
    else {radius_in_r, radius_out_r} <= RADIUS_LOW[i_ring_ratio[RATIO_W-2:0]];
  end

  assign diagonal_product = radius_in_r * INV_SQRT2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) diagonal_r <= '0;
    else diagonal_r <= diagonal_product[RADIUS_W+15:16];
  end

  function automatic logic [2*DIFF_W-1:0] distance(sym_t z, logic outer, logic qpsk,
                                                   logic [RADIUS_W-1:0] radius_out,
                                                   logic [RADIUS_W-1:0] diagonal);
    logic signed [DIFF_W-1:0] re;
    logic signed [DIFF_W-1:0] im;
    logic signed [DIFF_W-1:0] abs_re;
    logic signed [DIFF_W-1:0] abs_im;
    logic signed [DIFF_W-1:0] d_re;
    logic signed [DIFF_W-1:0] d_im;
    logic signed [DIFF_W-1:0] ring;
    re     = DIFF_W'($signed(z.re));
    im     = DIFF_W'($signed(z.im));
    abs_re = re[DIFF_W-1] ? -re : re;
    abs_im = im[DIFF_W-1] ? -im : im;
    ring   = DIFF_W'({1'b0, radius_out});
    if (outer || qpsk) begin
      if (abs_re >= abs_im) begin
        d_re = re[DIFF_W-1] ? -ring : ring;
        d_im = '0;
      end else begin
        d_re = '0;
        d_im = im[DIFF_W-1] ? -ring : ring;
      end
    end else begin
      d_re = re[DIFF_W-1] ? -DIFF_W'({1'b0, diagonal}) : DIFF_W'({1'b0, diagonal});
      d_im = im[DIFF_W-1] ? -DIFF_W'({1'b0, diagonal}) : DIFF_W'({1'b0, diagonal});
    end
    return {d_re - re, d_im - im};
  endfunction

  logic signed [ERR_SLOTS-1:0][        1:0][DIFF_W-1:0] diff_re_r;
  logic signed [ERR_SLOTS-1:0][        1:0][DIFF_W-1:0] diff_im_r;
  logic        [ERR_SLOTS-1:0][        1:0][      15:0] diff_phase_r;
  logic        [ERR_SLOTS-1:0]                          diff_valid_r;
  logic        [ERR_SLOTS-1:0][COUNT_W-1:0]             diff_slot_r;
  logic        [    SEQ_W-1:0]                          diff_seq_r;

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ERR_SLOTS; e++) begin
      {diff_re_r[e][0], diff_im_r[e][0]} <= distance(
          pick_r[e].x, pick_r[e].outer_x, i_qpsk, radius_out_r, diagonal_r
      );
      {diff_re_r[e][1], diff_im_r[e][1]} <= distance(
          pick_r[e].y, pick_r[e].outer_y, i_qpsk, radius_out_r, diagonal_r
      );
      diff_phase_r[e][0] <= pick_r[e].phase_x;
      diff_phase_r[e][1] <= pick_r[e].phase_y;
    end
    diff_slot_r <= pick_slot_r;
    diff_seq_r  <= pick_seq_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) diff_valid_r <= '0;
    else diff_valid_r <= pick_valid_r;
  end

  // ---------------------------------------------------------------------------
  // Back to the MIMO frame
  // ---------------------------------------------------------------------------
  for (genvar e = 0; e < ERR_SLOTS; e++) begin : g_entry
    for (genvar pol = 0; pol < 2; pol++) begin : g_pol
      logic signed [0:0][SYM_W-1:0] back_re;
      logic signed [0:0][SYM_W-1:0] back_im;

      gsv_carrier_rotate #(
          .NUM    (1),
          .IN_W   (DIFF_W),
          .OUT_W  (SYM_W),
          .PHASE_W(16),
          .INVERSE(1'b1)
      ) u_rotate (
          .i_clk  (i_clk),
          .i_phase(diff_phase_r[e][pol]),
          .i_re   (diff_re_r[e][pol]),
          .i_im   (diff_im_r[e][pol]),
          .o_re   (back_re),
          .o_im   (back_im)
      );

      if (pol == 0) begin : g_x
        assign o_err_x[e].re = back_re[0];
        assign o_err_x[e].im = back_im[0];
      end else begin : g_y
        assign o_err_y[e].re = back_re[0];
        assign o_err_y[e].im = back_im[0];
      end
    end
  end

  gsv_carrier_delay #(
      .W    (ERR_SLOTS),
      .N    (ROT_LAT),
      .RESET(1'b1)
  ) u_delay_out_valid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (diff_valid_r),
      .o_data (o_valid)
  );

  gsv_carrier_delay #(
      .W(ERR_SLOTS * COUNT_W + SEQ_W),
      .N(ROT_LAT)
  ) u_delay_out_tag (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data ({diff_slot_r, diff_seq_r}),
      .o_data ({o_slot, o_seq})
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_error_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_rank |-> rank[SLOTS-1] <= COUNT_W'(ERR_SLOTS));

endmodule
