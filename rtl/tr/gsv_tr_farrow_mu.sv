// =============================================================================
// gsv_tr_farrow_mu.sv : Farrow fractional-delay pipeline
// =============================================================================

module gsv_tr_farrow_mu #(
    parameter int P = 16,
    parameter int MU_W = 10
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_valid,
    input  logic [2*P:0][MU_W-1:0] i_mu,
    output logic [2*P:0][MU_W-1:0] o_mu_cubic,
    output logic [2*P:0][MU_W-1:0] o_mu_square,
    output logic [2*P:0][  MU_W:0] o_mu6_linear
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int OUT_N = 2 * P + 1;
  localparam int MU6_W = MU_W + 1;

  // ---------------------------------------------------------------------------
  // mu and mu / 6 beside the basepoint mux, then delayed to each Horner step
  // ---------------------------------------------------------------------------
  logic [OUT_N-1:0][ MU_W-1:0]            mu_r;
  logic [OUT_N-1:0][MU6_W-1:0]            mu6_r;
  logic [      1:0][OUT_N-1:0][ MU_W-1:0] mu_pipe_r;
  logic [      3:0][OUT_N-1:0][MU6_W-1:0] mu6_pipe_r;

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < OUT_N; m++) begin
      mu_r[m]  <= i_mu[m];
      mu6_r[m] <= MU6_W'((32'(i_mu[m]) * 32'd5461 + 32'd2048) >> 12);
    end
  end

  always_ff @(posedge i_clk) begin
    mu_pipe_r[0]  <= mu_r;
    mu6_pipe_r[0] <= mu6_r;
    mu_pipe_r[1]  <= mu_pipe_r[0];
    for (int s = 1; s < 4; s++) mu6_pipe_r[s] <= mu6_pipe_r[s-1];
  end

  assign o_mu_cubic   = mu_r;
  assign o_mu_square  = mu_pipe_r[1];
  assign o_mu6_linear = mu6_pipe_r[3];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  function automatic int mu6_error(logic [MU_W-1:0] mu, logic [MU6_W-1:0] mu6);
    return 3 * int'(mu6) - 4 * int'(mu);
  endfunction

  for (genvar m = 0; m < OUT_N; m++) begin : g_check
    a_mu6_scale :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_valid
    ) |-> (mu6_error(
        mu_r[m], mu6_r[m]
    ) <= 2 && mu6_error(
        mu_r[m], mu6_r[m]
    ) >= -2));
  end

endmodule
