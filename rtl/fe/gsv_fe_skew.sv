// =============================================================================
// gsv_fe_skew.sv : lane integer delay and fractional FIR
// =============================================================================

module gsv_fe_skew
  import gsv_pkg::*;
  import gsv_fe_fir_pkg::*;
  import gsv_fe_stage_pkg::*;
#(
    parameter int P = 16
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic signed [SKEW_W-1:0]            i_skew,
    input  logic        [   2*P-1:0][ADC_W-1:0] i_x,
    output logic        [   2*P-1:0][ S1_W-1:0] o_s1
);

  localparam int N = 2 * P;
  localparam int HIST = 11;
  localparam int SPAN = N + 7;
  localparam int PROD_W = ADC_W + COEF_W;
  localparam int SUM_W = PROD_W + 3;

  // ---------------------------------------------------------------------------
  // Delay and phase from the skew, registered with the beat
  // ---------------------------------------------------------------------------
  // The tap table is read as two halves, because layout synthesis refuses a
  // constant array of more than 4,096 bits.
  localparam int HALF = FIR_PHASES / 2;
  localparam fir_row_t ROM_LOW[HALF] = FIR_ROM[0:HALF-1];
  localparam fir_row_t ROM_HIGH[HALF] = FIR_ROM[HALF:FIR_PHASES-1];

  logic signed [SKEW_W-1:0] skew_clip;
  logic [8:0] offset;
  fir_row_t row;
  logic [2:0] delay_r;
  logic signed [COEF_W-1:0] coef_r[FIR_TAPS];

  always_comb begin
    if (i_skew < -SKEW_W'(128)) skew_clip = -SKEW_W'(128);
    else if (i_skew > SKEW_W'(128)) skew_clip = SKEW_W'(128);
    else skew_clip = i_skew;
    offset = 9'(skew_clip + SKEW_W'(128));
    row = offset[5] ? ROM_HIGH[offset[4:0]] : ROM_LOW[offset[4:0]];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delay_r <= 3'd2;
      for (int k = 0; k < FIR_TAPS; k++) coef_r[k] <= FIR_ROM[0][k];
    end else begin
      delay_r <= offset[8:6];
      for (int k = 0; k < FIR_TAPS; k++) coef_r[k] <= row[k];
    end
  end

  // ---------------------------------------------------------------------------
  // History and integer delay
  // ---------------------------------------------------------------------------
  logic [HIST-1:0][ADC_W-1:0] hist_r;
  logic [N+HIST-1:0][ADC_W-1:0] window;
  logic signed [ADC_W-1:0] shifted[SPAN];
  logic signed [ADC_W-1:0] shifted_r[SPAN];
  logic signed [COEF_W-1:0] coef_d_r[FIR_TAPS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) hist_r <= '0;
    else hist_r <= i_x[N-1-:HIST];
  end

  assign window = {i_x, hist_r};

  always_comb begin
    for (int j = 0; j < SPAN; j++) begin
      case (delay_r)
        3'd0: shifted[j] = window[j+4];
        3'd1: shifted[j] = window[j+3];
        3'd2: shifted[j] = window[j+2];
        3'd3: shifted[j] = window[j+1];
        default: shifted[j] = window[j];
      endcase
    end
  end

  // The selected window is registered, so the lane-wide select fan-out and
  // the tap products fall in separate stages
  always_ff @(posedge i_clk) begin
    shifted_r <= shifted;
    coef_d_r  <= coef_r;
  end

  // ---------------------------------------------------------------------------
  // Taps, then a three-level sum
  // ---------------------------------------------------------------------------
  logic signed [PROD_W-1:0] prod_r[N][FIR_TAPS];
  logic signed [SUM_W-1:0] pair_r[N][4];
  logic signed [SUM_W-1:0] quad_r[N][2];
  logic [N-1:0][S1_W-1:0] s1_r;

  // Operands are cast to the product width, because one simulator dropped the
  // sign extension of mixed-width signed products
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N; i++) begin
      for (int k = 0; k < FIR_TAPS; k++) begin
        prod_r[i][k] <= PROD_W'(coef_d_r[k]) * PROD_W'(shifted_r[7+i-k]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N; i++) begin
      for (int k = 0; k < 4; k++) begin
        pair_r[i][k] <= SUM_W'(prod_r[i][2*k]) + SUM_W'(prod_r[i][2*k+1]);
      end
      for (int k = 0; k < 2; k++) begin
        quad_r[i][k] <= pair_r[i][2*k] + pair_r[i][2*k+1];
      end
    end
  end

  // Rounding constant enters with the last add
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N; i++) begin
      /* verilator lint_off UNUSEDSIGNAL */  // bits below the rounding point
      logic signed [SUM_W-1:0] total;
      /* verilator lint_on UNUSEDSIGNAL */
      logic signed [SUM_W-9:0] scaled;
      total  = quad_r[i][0] + quad_r[i][1] + SUM_W'(128);
      scaled = total[SUM_W-1:8];
      if (scaled > (SUM_W - 8)'(1023)) s1_r[i] <= S1_W'(1023);
      else if (scaled < -(SUM_W - 8)'(1024)) s1_r[i] <= -S1_W'(1024);
      else s1_r[i] <= S1_W'(scaled);
    end
  end

  assign o_s1 = s1_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_delay_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) delay_r <= 3'd4);

endmodule
