// =============================================================================
// gsv_demap.sv : ring-aware max-log soft demapper
// =============================================================================

module gsv_demap
  import gsv_pkg::*;
  import gsv_back_pkg::*;
#(
    parameter int P = 16
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  sb_t                                             i_sb,
    input  logic        [$clog2(P + 2)-1:0]                 i_count,
    input  sym_t        [              P:0]                 i_x,
    input  sym_t        [              P:0]                 i_y,
    input  slot_kind_e  [              P:0]                 i_kind,
    input  logic        [              P:0]                 i_sf_last,
    input  logic        [     RADIUS_W-1:0]                 i_radius_in,
    input  logic        [     RADIUS_W-1:0]                 i_radius_out,
    /* verilator lint_off UNUSEDSIGNAL */  // exact max-log needs the radii only
    input  logic        [     RADIUS_W-1:0]                 i_thresh,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [    INV_VAR_W-1:0]                 i_inv_var,
    input  param_bank_t                                     i_bank,
    output sb_t                                             o_sb,
    output logic        [$clog2(P + 2)-1:0]                 o_count,
    output logic        [              P:0][LLR_SLOT_W-1:0] o_llr,
    output logic        [              P:0]                 o_data,
    output logic        [              P:0]                 o_sf_last
);

  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int LATENCY = 10;
  localparam int RADIUS2_W = 2 * RADIUS_W;
  localparam int RH_W = 14;
  localparam int HALF_MUL = 46341;  // 2^16 / sqrt(2)

  // ---------------------------------------------------------------------------
  // Data slots
  // ---------------------------------------------------------------------------
  logic [SLOTS-1:0] data_in;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      data_in[s] = i_sb.valid && (COUNT_W'(s) < i_count) && (i_kind[s] == KIND_DATA);
    end
  end

  // ---------------------------------------------------------------------------
  // Beat constants
  // ---------------------------------------------------------------------------
  logic [RADIUS2_W-1:0] radius_out_sq_r;
  logic [RADIUS2_W-1:0] radius_in_sq_r;
  logic [RADIUS2_W-1:0] radius_in_sq_s2_r;
  logic [     RH_W-1:0] radius_half_r;
  /* verilator lint_off UNUSEDSIGNAL */  // low bits are the rounded-off fraction
  logic [    RH_W+13:0] radius_half_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign radius_half_full = (RH_W + 14)'(i_radius_in) * (RH_W + 14)'(HALF_MUL) + (RH_W + 14)'(8192);

  always_ff @(posedge i_clk) begin
    radius_out_sq_r   <= i_radius_out * i_radius_out;
    radius_in_sq_r    <= i_radius_in * i_radius_in;
    radius_half_r     <= radius_half_full[RH_W+13:14];
    radius_in_sq_s2_r <= radius_in_sq_r;
  end

  // ---------------------------------------------------------------------------
  // Beat fields along the pipeline
  // ---------------------------------------------------------------------------
  sb_t                  sb_r     [LATENCY];
  logic [  COUNT_W-1:0] count_r  [LATENCY];
  logic [    SLOTS-1:0] data_r   [LATENCY];
  logic [    SLOTS-1:0] sf_last_r[LATENCY];
  logic                 qpsk_r   [LATENCY];
  logic [          2:0] shift_r  [LATENCY];
  logic [INV_VAR_W-1:0] inv_var_r[LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < LATENCY; k++) begin
        sb_r[k]      <= '0;
        data_r[k]    <= '0;
        sf_last_r[k] <= '0;
      end
    end else begin
      sb_r[0]      <= i_sb;
      data_r[0]    <= data_in;
      sf_last_r[0] <= i_sf_last & data_in;
      for (int k = 1; k < LATENCY; k++) begin
        sb_r[k]      <= sb_r[k-1];
        data_r[k]    <= data_r[k-1];
        sf_last_r[k] <= sf_last_r[k-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    count_r[0]   <= i_count;
    qpsk_r[0]    <= i_bank[i_sb.set].qpsk;
    shift_r[0]   <= i_bank[i_sb.set].llr_shift;
    inv_var_r[0] <= i_inv_var;
    for (int k = 1; k < LATENCY; k++) begin
      count_r[k]   <= count_r[k-1];
      qpsk_r[k]    <= qpsk_r[k-1];
      shift_r[k]   <= shift_r[k-1];
      inv_var_r[k] <= inv_var_r[k-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol slices
  // ---------------------------------------------------------------------------
  logic [SLOTS-1:0][3*LLR_W-1:0] llr_x;
  logic [SLOTS-1:0][3*LLR_W-1:0] llr_y;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    gsv_demap_slice #(
        .RADIUS2_W(RADIUS2_W),
        .RH_W     (RH_W)
    ) u_x (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_sym             (i_x[s]),
        .i_radius_out      (i_radius_out),
        .i_radius_out_sq_s1(radius_out_sq_r),
        .i_radius_half_s1  (radius_half_r),
        .i_radius_in_sq_s2 (radius_in_sq_s2_r),
        .i_qpsk_s2         (qpsk_r[1]),
        .i_inv_var_s6      (inv_var_r[5]),
        .i_shift_s8        (shift_r[7]),
        .i_qpsk_s9         (qpsk_r[8]),
        .i_keep_s9         (data_r[8][s]),
        .o_llr             (llr_x[s])
    );

    gsv_demap_slice #(
        .RADIUS2_W(RADIUS2_W),
        .RH_W     (RH_W)
    ) u_y (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_sym             (i_y[s]),
        .i_radius_out      (i_radius_out),
        .i_radius_out_sq_s1(radius_out_sq_r),
        .i_radius_half_s1  (radius_half_r),
        .i_radius_in_sq_s2 (radius_in_sq_s2_r),
        .i_qpsk_s2         (qpsk_r[1]),
        .i_inv_var_s6      (inv_var_r[5]),
        .i_shift_s8        (shift_r[7]),
        .i_qpsk_s9         (qpsk_r[8]),
        .i_keep_s9         (data_r[8][s]),
        .o_llr             (llr_y[s])
    );

    assign o_llr[s] = {4'b0, llr_y[s], llr_x[s]};
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_sb      = sb_r[LATENCY-1];
  assign o_count   = count_r[LATENCY-1];
  assign o_data    = data_r[LATENCY-1];
  assign o_sf_last = sf_last_r[LATENCY-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_data_in_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sb.valid |-> ((o_data >> o_count) == '0));
  a_data_needs_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_sb.valid |-> (o_data == '0));
  a_sf_last_on_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_sf_last & ~o_data) == '0);
  a_llr_masked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sb.valid |-> (o_llr[0] == '0 || o_data[0]));

endmodule
