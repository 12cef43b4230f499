// =============================================================================
// gsv_mon_recip.sv : sequential Newton reciprocal of the noise variance
// =============================================================================

module gsv_mon_recip (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_start,
    input  logic [23:0] i_value,
    output logic        o_busy,
    output logic        o_done,
    output logic [15:0] o_recip
);

  localparam int ITERATIONS = 2;
  localparam int MAX_STEPS = 32;
  localparam logic [15:0] SEED_OFFSET = 16'd46261;  // 48/17 in Q2.14
  localparam logic [15:0] SEED_SLOPE = 16'd30840;  // 32/17 in Q2.14
  localparam logic [25:0] TARGET = 26'd1 << 25;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_NORM,
    ST_SEED,
    ST_SEED_DONE,
    ST_MY,
    ST_YE,
    ST_YE_DONE,
    ST_SCALE,
    ST_PROD_LO,
    ST_PROD_HI,
    ST_SUM,
    ST_CHECK,
    ST_DONE
  } state_e;

  state_e state_r;
  logic [23:0] value_r;
  logic [4:0] shift_r;
  logic [15:0] mant_r;
  logic [15:0] y_r;
  logic [15:0] recip_r;
  logic [15:0] result_r;
  logic [1:0] iter_r;
  logic [5:0] steps_r;
  logic [31:0] low_r;
  logic [25:0] upper_r;
  logic [25:0] lower_r;
  logic [25:0] prod_hi_r;
  logic [42:0] twice;
  logic done_r;

  // ---------------------------------------------------------------------------
  // Shared multiplier, one product per cycle
  // ---------------------------------------------------------------------------
  logic [15:0] mul_a;
  logic [15:0] mul_b;
  logic [31:0] mul_r;

  always_comb begin
    mul_a = recip_r;
    mul_b = value_r[15:0];
    case (state_r)
      ST_SEED: begin
        mul_a = SEED_SLOPE;
        mul_b = mant_r;
      end
      ST_MY: begin
        mul_a = mant_r;
        mul_b = y_r;
      end
      ST_YE: begin
        mul_a = y_r;
        mul_b = 16'(32'h8000 - {16'd0, mul_r[31:16]});
      end
      ST_PROD_HI: begin
        mul_a = recip_r;
        mul_b = {8'd0, value_r[23:16]};
      end
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) mul_r <= mul_a * mul_b;

  // ---------------------------------------------------------------------------
  // Leading zeros of the value
  // ---------------------------------------------------------------------------
  logic [4:0] lead;

  always_comb begin
    lead = 5'd23;
    for (int b = 0; b < 24; b++) begin
      if (value_r[b]) lead = 5'(23 - b);
    end
  end

  // ---------------------------------------------------------------------------
  // Rounding check, 2 V N0 against 2^25 -+ N0, as 26-bit compares
  // ---------------------------------------------------------------------------
  logic fits_upper;
  logic fits_lower;

  assign twice      = {prod_hi_r, low_r[15:0], 1'b0};
  assign fits_upper = (twice[42:26] == '0) && (twice[25:0] <= upper_r);
  assign fits_lower = (twice[42:26] == '0) && (twice[25:0] <= lower_r);

  // ---------------------------------------------------------------------------
  // Seed, Newton steps, scale, then exact rounding by unit steps
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= ST_IDLE;
      value_r   <= '0;
      shift_r   <= '0;
      mant_r    <= '0;
      y_r       <= '0;
      recip_r   <= '0;
      result_r  <= '0;
      iter_r    <= '0;
      steps_r   <= '0;
      low_r     <= '0;
      upper_r   <= '0;
      lower_r   <= '0;
      prod_hi_r <= '0;
      done_r    <= 1'b0;
    end else begin
      done_r <= 1'b0;
      case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            value_r <= i_value;
            state_r <= ST_NORM;
          end
        end
        ST_NORM: begin
          if (value_r <= 24'd256) begin
            recip_r <= 16'hFFFF;
            state_r <= ST_DONE;
          end else begin
            shift_r <= lead;
            mant_r  <= 16'((value_r << lead) >> 8);
            state_r <= ST_SEED;
          end
        end
        ST_SEED: begin
          upper_r <= TARGET + 26'(value_r);
          lower_r <= TARGET - 26'(value_r);
          state_r <= ST_SEED_DONE;
        end
        ST_SEED_DONE: begin
          y_r     <= SEED_OFFSET - mul_r[31:16];
          iter_r  <= '0;
          state_r <= ST_MY;
        end
        ST_MY:      state_r <= ST_YE;
        ST_YE:      state_r <= ST_YE_DONE;
        ST_YE_DONE: begin
          y_r <= 16'(mul_r >> 14);
          if (iter_r == 2'(ITERATIONS - 1)) begin
            state_r <= ST_SCALE;
          end else begin
            iter_r  <= iter_r + 2'd1;
            state_r <= ST_MY;
          end
        end
        ST_SCALE: begin
          logic [31:0] scaled;
          if (shift_r >= 5'd14) scaled = {16'd0, y_r} << (shift_r - 5'd14);
          else scaled = {16'd0, y_r} >> (5'd14 - shift_r);
          recip_r <= (scaled > 32'hFFFF) ? 16'hFFFF : (scaled == 0) ? 16'd1 : scaled[15:0];
          steps_r <= '0;
          state_r <= ST_PROD_LO;
        end
        ST_PROD_LO: state_r <= ST_PROD_HI;
        ST_PROD_HI: begin
          low_r   <= mul_r;
          state_r <= ST_SUM;
        end
        ST_SUM: begin
          prod_hi_r <= 26'(low_r[31:16]) + 26'(mul_r[24:0]);
          state_r   <= ST_CHECK;
        end
        ST_CHECK: begin
          steps_r <= steps_r + 6'd1;
          if (!fits_upper && recip_r > 16'd1 && steps_r < 6'(MAX_STEPS)) begin
            recip_r <= recip_r - 16'd1;
            state_r <= ST_PROD_LO;
          end else if (fits_lower && recip_r < 16'hFFFF && steps_r < 6'(MAX_STEPS)) begin
            recip_r <= recip_r + 16'd1;
            state_r <= ST_PROD_LO;
          end else begin
            state_r <= ST_DONE;
          end
        end
        ST_DONE: begin
          result_r <= recip_r;
          done_r   <= 1'b1;
          state_r  <= ST_IDLE;
        end
        default:    state_r <= ST_IDLE;
      endcase
    end
  end

  assign o_busy  = state_r != ST_IDLE;
  assign o_done  = done_r;
  assign o_recip = result_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_no_start_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);
  a_steps_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) steps_r < 6'(MAX_STEPS));
  a_state_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(state_r));

endmodule
