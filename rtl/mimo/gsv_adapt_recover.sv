// =============================================================================
// gsv_adapt_recover.sv : blind recovery of a rebuilt Y output
// =============================================================================

module gsv_adapt_recover
  import gsv_pkg::*;
  import gsv_mimo_pkg::*;
#(
    parameter int P = 128
) (
    input logic i_clk,
    input logic i_rst_n,

    input adapt_mode_e i_mode,
    input logic        i_reinit,
    input logic        i_rebuild,
    input logic        i_grad_beat,

    // RDE radius difference of Y at error slot 0, from the error stage
    input logic               i_diff_valid,
    input adapt_mode_e        i_diff_mode,
    input logic signed [15:0] i_diff,
    input logic        [15:0] i_rde_norm,

    output logic        o_active,
    output logic        o_hold,
    output adapt_mode_e o_mode_y,
    output logic        o_flush
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int CMA_BEATS = 32768 / P;
  localparam int COUNT_W = $clog2(CMA_BEATS + 1);
  localparam int WINDOW = 16;
  localparam int WINDOW_W = $clog2(WINDOW);
  localparam int WINDOWS = 8;
  localparam int THRESH = 8192;  // mean Y error power of a passing window
  localparam int SUM_W = 16 + WINDOW_W;
  localparam int NORM_SHIFT = 12;

  typedef enum logic [1:0] {
    REC_IDLE,
    REC_CMA,
    REC_RDE
  } rec_state_e;

  // ---------------------------------------------------------------------------
  // Y error power per beat, as error_power takes it for one output
  // ---------------------------------------------------------------------------
  logic signed [31:0] prod_r;
  logic signed [15:0] scaled_r;
  /* verilator lint_off UNUSEDSIGNAL */  // the low bits are below the reported LSB
  logic        [31:0] square_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [ 2:0] pow_valid_r;
  logic        [15:0] beat_pow;

  function automatic logic signed [15:0] sat16(input logic signed [31:0] value);
    if (value > 32'sd32767) return 16'sd32767;
    if (value < -32'sd32768) return -16'sd32768;
    return value[15:0];
  endfunction

  always_ff @(posedge i_clk) begin
    prod_r   <= 32'($signed(i_diff) * $signed({1'b0, i_rde_norm}));
    scaled_r <= sat16(prod_r >>> NORM_SHIFT);
    square_r <= 32'($signed(scaled_r) * $signed(scaled_r));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pow_valid_r <= '0;
    else pow_valid_r <= {pow_valid_r[1:0], i_diff_valid && (i_diff_mode == ADAPT_RDE)};
  end

  assign beat_pow = (square_r[31:8] > 24'hffff) ? 16'hffff : square_r[23:8];

  // ---------------------------------------------------------------------------
  // Recovery state
  // ---------------------------------------------------------------------------
  rec_state_e                state_r;
  logic       [ COUNT_W-1:0] count_r;
  logic       [WINDOW_W-1:0] fill_r;
  logic       [   SUM_W-1:0] sum_r;
  logic       [         3:0] passes_r;
  logic                      cancel;
  logic                      window_end;
  logic                      window_pass;
  logic                      flush_r;

  assign cancel = (i_mode == ADAPT_OFF) || (i_mode == ADAPT_CMA) || i_reinit;
  assign window_end = pow_valid_r[2] && (fill_r == WINDOW_W'(WINDOW - 1));
  assign window_pass = ({1'b0, sum_r} + (SUM_W + 1)'(beat_pow)) <= (SUM_W + 1)'(WINDOW * THRESH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cancel) begin
      state_r  <= REC_IDLE;
      count_r  <= '0;
      fill_r   <= '0;
      sum_r    <= '0;
      passes_r <= '0;
      flush_r  <= 1'b0;
    end else if (i_rebuild && (i_mode == ADAPT_RDE || i_mode == ADAPT_DD)) begin
      state_r  <= REC_CMA;
      count_r  <= '0;
      fill_r   <= '0;
      sum_r    <= '0;
      passes_r <= '0;
      flush_r  <= 1'b0;
    end else begin
      flush_r <= 1'b0;
      case (state_r)
        REC_CMA: begin
          if (i_grad_beat) count_r <= count_r + 1'b1;
          if (count_r == COUNT_W'(CMA_BEATS)) begin
            state_r <= REC_RDE;
            flush_r <= 1'b1;
          end
        end

        REC_RDE: begin
          if (pow_valid_r[2]) begin
            fill_r <= fill_r + 1'b1;
            sum_r  <= window_end ? '0 : sum_r + SUM_W'(beat_pow);
          end
          if (window_end) begin
            if (!window_pass) begin
              passes_r <= '0;
            end else if (passes_r == 4'(WINDOWS - 1)) begin
              state_r <= REC_IDLE;
              flush_r <= 1'b1;
            end else begin
              passes_r <= passes_r + 1'b1;
            end
          end
        end

        default: ;
      endcase
    end
  end

  always_comb begin
    case (state_r)
      REC_CMA: o_mode_y = ADAPT_CMA;
      REC_RDE: o_mode_y = ADAPT_RDE;
      default: o_mode_y = i_mode;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Hold after a rebuild in CMA
  // ---------------------------------------------------------------------------
  // Both outputs go on in CMA, so Y needs no mode of its own. The CMA stage
  // could still end before the rebuilt Y has converged again, so the hold
  // lasts the CMA part of a recovery.
  logic               hold_r;
  logic [COUNT_W-1:0] hold_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_reinit || (i_mode != ADAPT_CMA)) begin
      hold_r       <= 1'b0;
      hold_count_r <= '0;
    end else if (i_rebuild) begin
      hold_r       <= 1'b1;
      hold_count_r <= '0;
    end else if (hold_r) begin
      if (i_grad_beat) hold_count_r <= hold_count_r + 1'b1;
      if (hold_count_r == COUNT_W'(CMA_BEATS)) hold_r <= 1'b0;
    end
  end

  assign o_active = (state_r != REC_IDLE);
  assign o_hold   = hold_r;
  assign o_flush  = flush_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_recover_blind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_active |-> o_mode_y == ADAPT_CMA || o_mode_y == ADAPT_RDE);

  a_recover_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(o_active) |-> $past(i_rebuild));

  a_hold_cma :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hold |-> !o_active);

endmodule
