// =============================================================================
// gsv_cdc_coef_lookup.sv : sine-table lookups of one lane group
// =============================================================================

module gsv_cdc_coef_lookup
  import gsv_cdc_fft_pkg::*;
#(
    parameter int LANES = 8
) (
    input  logic                           i_clk,
    input  logic  [LANES-1:0][INDEX_W-1:0] i_index,
    output cplx_t [LANES-1:0]              o_lookup
);

  cplx_t [LANES-1:0] lookup_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LANES; i++) lookup_r[i] <= twiddle(i_index[i]);
  end

  assign o_lookup = lookup_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_known_in_known_out :
  assert property (@(posedge i_clk) !$isunknown(i_index) |=> !$isunknown(o_lookup));

endmodule
