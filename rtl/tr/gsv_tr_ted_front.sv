// =============================================================================
// gsv_tr_ted_front.sv : Gardner detector sample run and factors
// =============================================================================

module gsv_tr_ted_front
  import gsv_pkg::*;
#(
    parameter int P = 16,
    parameter int TED_W = 8
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_valid,
    input  logic [$clog2(2*P+2)-1:0]                  i_count,
    input  logic                                      i_parity,
    input  smp_t [            2*P:0]                  i_x,
    input  smp_t [            2*P:0]                  i_y,
    output logic [            2*P:0][2*(TED_W+1)-1:0] o_cen_x,
    output logic [            2*P:0][2*(TED_W+1)-1:0] o_cen_y,
    output logic [            2*P:0][2*(TED_W+1)-1:0] o_dif_y,
    output logic [            2*P:0][2*(TED_W+1)-1:0] o_sgn_x,
    output logic [            2*P:0][2*(TED_W+1)-1:0] o_sgn_y,
    output logic [            2*P:0][2*(TED_W+1)-1:0] o_sgn_dif_x
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int IN_N = 2 * P + 1;
  localparam int CNT_W = $clog2(2 * P + 2);
  localparam int DIF_W = TED_W + 1;

  typedef struct packed {
    logic signed [TED_W-1:0] re;
    logic signed [TED_W-1:0] im;
  } ted_t;

  typedef struct packed {
    logic signed [DIF_W-1:0] re;
    logic signed [DIF_W-1:0] im;
  } dif_t;

  function automatic ted_t narrow(smp_t value);
    ted_t out;
    out.re = value.re[SMP_W-1-:TED_W];
    out.im = value.im[SMP_W-1-:TED_W];
    return out;
  endfunction

  // ---------------------------------------------------------------------------
  // Sample run with the last two samples of the previous beat
  // ---------------------------------------------------------------------------
  ted_t [IN_N+1:0] run_x;
  ted_t [IN_N+1:0] run_y;
  ted_t [     1:0] hist_x_r;
  ted_t [     1:0] hist_y_r;

  always_comb begin
    run_x[0] = hist_x_r[1];
    run_x[1] = hist_x_r[0];
    run_y[0] = hist_y_r[1];
    run_y[1] = hist_y_r[0];
    for (int i = 0; i < IN_N; i++) begin
      run_x[i+2] = narrow(i_x[i]);
      run_y[i+2] = narrow(i_y[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_x_r <= '0;
      hist_y_r <= '0;
    end else if (i_valid) begin
      case (i_count)
        CNT_W'(2 * P - 1): begin
          hist_x_r <= {run_x[2*P-1], run_x[2*P]};
          hist_y_r <= {run_y[2*P-1], run_y[2*P]};
        end
        CNT_W'(2 * P + 1): begin
          hist_x_r <= {run_x[2*P+1], run_x[2*P+2]};
          hist_y_r <= {run_y[2*P+1], run_y[2*P+2]};
        end
        default: begin
          hist_x_r <= {run_x[2*P], run_x[2*P+1]};
          hist_y_r <= {run_y[2*P], run_y[2*P+1]};
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Centre samples, neighbour differences and running-parity signs
  // ---------------------------------------------------------------------------
  // Term j is centred on run entry j + 1. Its sample index in the stream is
  // one less than that of input sample j, so its sign is set by the running
  // parity and never by j alone. The sign and the slot mask are applied to
  // one factor of every product, so the terms need no negation.
  dif_t [IN_N-1:0] cen_x_r;
  dif_t [IN_N-1:0] cen_y_r;
  dif_t [IN_N-1:0] dif_y_r;
  dif_t [IN_N-1:0] sgn_x_r;
  dif_t [IN_N-1:0] sgn_y_r;
  dif_t [IN_N-1:0] sgn_dif_x_r;

  function automatic dif_t widen(ted_t value);
    dif_t out;
    out.re = DIF_W'(value.re);
    out.im = DIF_W'(value.im);
    return out;
  endfunction

  function automatic dif_t signed_copy(dif_t value, logic used, logic negate);
    dif_t out;
    out.re = !used ? '0 : negate ? -value.re : value.re;
    out.im = !used ? '0 : negate ? -value.im : value.im;
    return out;
  endfunction

  function automatic dif_t neighbours(ted_t earlier, ted_t later);
    dif_t out;
    out.re = DIF_W'(earlier.re) - DIF_W'(later.re);
    out.im = DIF_W'(earlier.im) - DIF_W'(later.im);
    return out;
  endfunction

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < IN_N; j++) begin
      logic used;
      logic negate;
      used   = j < int'(i_count);
      negate = ~(i_parity ^ 1'(j));
      cen_x_r[j] <= widen(run_x[j+1]);
      cen_y_r[j] <= widen(run_y[j+1]);
      dif_y_r[j] <= neighbours(run_y[j], run_y[j+2]);
      sgn_x_r[j] <= signed_copy(widen(run_x[j+1]), used, negate);
      sgn_y_r[j] <= signed_copy(widen(run_y[j+1]), used, negate);
      sgn_dif_x_r[j] <= used ? (negate ? neighbours(
          run_x[j+2], run_x[j]
      ) : neighbours(
          run_x[j], run_x[j+2]
      )) : '0;
    end
  end

  assign o_cen_x     = cen_x_r;
  assign o_cen_y     = cen_y_r;
  assign o_dif_y     = dif_y_r;
  assign o_sgn_x     = sgn_x_r;
  assign o_sgn_y     = sgn_y_r;
  assign o_sgn_dif_x = sgn_dif_x_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The top sample of a beat is used only in beats of 2P + 1 samples.
  a_top_masked :
  assert property (@(posedge i_clk) i_count < CNT_W'(IN_N) |=>
    sgn_x_r[IN_N-1] == '0 && sgn_y_r[IN_N-1] == '0 && sgn_dif_x_r[IN_N-1] == '0);

endmodule
