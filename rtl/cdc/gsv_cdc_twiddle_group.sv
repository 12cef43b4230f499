// =============================================================================
// gsv_cdc_twiddle_group.sv : twiddle tables and multipliers of a lane group
// =============================================================================

module gsv_cdc_twiddle_group
  import gsv_cdc_fft_pkg::*;
#(
    parameter int LANES      = 8,
    parameter int FIRST_LANE = 0,
    parameter int POINTS     = 64,
    parameter int SPAN       = 64,
    parameter bit CROSS      = 1'b0,
    parameter bit INVERSE    = 1'b0
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic  [$clog2(POINTS)-1:0] i_position,
    input  cplx_t [         LANES-1:0] i_data,
    output cplx_t [         LANES-1:0] o_data
);

  // A temporal stage of span 4 turns by 1 or -j (+j inverse) alone. It takes
  // that turn with a mux and a negation in one cycle, in place of a multiply.
  localparam bit QUARTER = !CROSS && (SPAN == 4);
  localparam int POINT_BITS = $clog2(POINTS);
  localparam int LANE_TABLES = CROSS ? LANES : 1;

  typedef cplx_t [POINTS-1:0] table_t;

  // ---------------------------------------------------------------------------
  // Twiddle exponents, one table per lane for the cross twiddle, else one shared
  // ---------------------------------------------------------------------------
  function automatic int table_index(input int lane, input int u);
    int exponent;
    if (CROSS) begin
      exponent = lane * bit_reverse(u, POINT_BITS);
    end else begin
      exponent = ((u % SPAN) >= SPAN / 2) ? (u % (SPAN / 2)) * (gsv_pkg::NFFT / SPAN) : 0;
    end
    if (INVERSE) exponent = -exponent;
    return ((exponent % gsv_pkg::NFFT) + gsv_pkg::NFFT) % gsv_pkg::NFFT;
  endfunction

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------
  for (genvar t = 0; t < LANE_TABLES; t++) begin : g_table
    table_t table_w;
    cplx_t  factor;

    for (genvar u = 0; u < POINTS; u++) begin : g_point
      localparam int INDEX = table_index(FIRST_LANE + t, u);
      assign table_w[u] = twiddle_of(
          quadrant_of(
              INDEX
          ),
          gsv_cdc_sine_pkg::SINE[near_offset(
              INDEX
          )],
          gsv_cdc_sine_pkg::SINE[far_offset(
              INDEX)]
      );
    end

    assign factor = table_w[i_position];
  end

  // ---------------------------------------------------------------------------
  // Multipliers
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    cplx_t factor;
    if (CROSS) begin : g_own
      assign factor = g_table[l].factor;
    end else begin : g_shared
      assign factor = g_table[0].factor;
    end

    if (QUARTER) begin : g_turn
      /* verilator lint_off UNUSEDSIGNAL */  // the turn needs no table value
      cplx_t factor_unused;
      /* verilator lint_on UNUSEDSIGNAL */
      cplx_t data_r;

      assign factor_unused = factor;

      always_ff @(posedge i_clk) begin
        if (i_position[1:0] != 2'd3) begin
          data_r <= i_data[l];
        end else if (INVERSE) begin
          data_r.re <= saturate(-(DATA_W + 2)'(i_data[l].im));
          data_r.im <= i_data[l].re;
        end else begin
          data_r.re <= i_data[l].im;
          data_r.im <= saturate(-(DATA_W + 2)'(i_data[l].re));
        end
      end

      assign o_data[l] = data_r;
    end else begin : g_multiply
      gsv_cdc_cmul u_cmul (
          .i_clk    (i_clk),
          .i_data   (i_data[l]),
          .i_coef_re(factor.re),
          .i_coef_im(factor.im),
          .o_data   (o_data[l])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_position_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_position));

endmodule
