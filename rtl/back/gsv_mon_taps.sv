// =============================================================================
// gsv_mon_taps.sv : DGD and residual dispersion from the MIMO taps
// =============================================================================

module gsv_mon_taps
  import gsv_pkg::*;
  import gsv_back_pkg::*;
  import gsv_mon_taps_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_start,
    output logic        [MON_TAP_ADDR_W-1:0] o_tap_raddr,
    input  tap_t                             i_tap_rdata,
    output logic                             o_busy,
    output logic                             o_done,
    output logic                             o_valid,
    output logic        [              15:0] o_dgd,
    output logic signed [              15:0] o_residual
);

  localparam int PRODUCTS = 14;
  localparam int TABLE_ROWS = 16;
  localparam int M_STEPS = 4 * PRODUCTS;
  localparam int W_STEPS = 7;
  localparam int SQRT_BITS = 15;
  localparam int ANGLE_W = 16;
  localparam int CORDIC_IN_W = 18;
  localparam int MAG_W = CORDIC_IN_W + 1;
  localparam int ISSUES = 5;
  localparam int DRAIN = 3;
  localparam logic signed [VAL_W-1:0] SQRT_GAIN = 16'sd21026;  // sqrt(1.64676) in Q14
  localparam logic signed [VAL_W-1:0] DGD_SCALE = 16'sd18750;  // 187.5 ps x 100 / 2^16
  localparam logic signed [VAL_W-1:0] CD_SCALE = 16'sd17548;  // 2193.5 ps/nm per turn, Q19

  localparam logic signed [ANGLE_W:0] CURVE_MAX = (ANGLE_W + 1)'(32767);

  // Complex accumulators of the matrix step
  localparam int T_M00 = 0;
  localparam int T_M11 = 1;
  localparam int T_M01 = 2;
  localparam int T_M10 = 3;
  localparam int T_DET_PLUS = 4;
  localparam int T_DET_MINUS = 5;
  localparam int T_DET_ZERO = 6;
  localparam int TARGETS = 7;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_RESP,
    ST_MATRIX,
    ST_M_NORM,
    ST_M_SHIFT,
    ST_W,
    ST_W_NORM,
    ST_W_SHIFT,
    ST_CORDIC,
    ST_SQRT_MUL,
    ST_SQRT_CMP,
    ST_GAIN_MUL,
    ST_GAIN,
    ST_F_NORM,
    ST_F_SHIFT,
    ST_F_CORDIC,
    ST_SCALE_MUL,
    ST_SCALE,
    ST_ROUND,
    ST_DONE
  } state_e;

  state_e state_r;

  // ---------------------------------------------------------------------------
  // Product table of the matrix step, X times Y into a target with a sign
  // ---------------------------------------------------------------------------
  // M = H(+) adj(H(-)) with H = [a b; c d], then det H at the three frequencies
  typedef struct packed {
    logic [1:0] x_filter;
    logic [1:0] x_freq;
    logic [1:0] y_filter;
    logic [1:0] y_freq;
    logic [2:0] target;
    logic       negate;
  } product_t;

  localparam logic [1:0] A = 2'd0;
  localparam logic [1:0] B = 2'd1;
  localparam logic [1:0] C = 2'd2;
  localparam logic [1:0] D = 2'd3;
  localparam logic [1:0] FP = 2'(F_PLUS);
  localparam logic [1:0] FM = 2'(F_MINUS);
  localparam logic [1:0] FZ = 2'(F_ZERO);

  // The last two rows pad the table to a power of two and are never used
  localparam product_t PRODUCT_TABLE[TABLE_ROWS] = '{
      '{A, FP, D, FM, 3'(T_M00), 1'b0},
      '{B, FP, C, FM, 3'(T_M00), 1'b1},
      '{D, FP, A, FM, 3'(T_M11), 1'b0},
      '{C, FP, B, FM, 3'(T_M11), 1'b1},
      '{B, FP, A, FM, 3'(T_M01), 1'b0},
      '{A, FP, B, FM, 3'(T_M01), 1'b1},
      '{C, FP, D, FM, 3'(T_M10), 1'b0},
      '{D, FP, C, FM, 3'(T_M10), 1'b1},
      '{A, FP, D, FP, 3'(T_DET_PLUS), 1'b0},
      '{B, FP, C, FP, 3'(T_DET_PLUS), 1'b1},
      '{A, FM, D, FM, 3'(T_DET_MINUS), 1'b0},
      '{B, FM, C, FM, 3'(T_DET_MINUS), 1'b1},
      '{A, FZ, D, FZ, 3'(T_DET_ZERO), 1'b0},
      '{B, FZ, C, FZ, 3'(T_DET_ZERO), 1'b1},
      '{A, FZ, A, FZ, 3'(T_DET_ZERO), 1'b0},
      '{A, FZ, A, FZ, 3'(T_DET_ZERO), 1'b0}
  };

  // ---------------------------------------------------------------------------
  // Shared multiplier
  // ---------------------------------------------------------------------------
  val_t mul_a;
  val_t mul_b;
  acc_t mul_r;

  always_ff @(posedge i_clk) mul_r <= mul_a * mul_b;

  // ---------------------------------------------------------------------------
  // Tap response
  // ---------------------------------------------------------------------------
  val_t resp_mul_a;
  val_t resp_mul_b;
  logic resp_done;
  response_t h_r;

  gsv_mon_taps_resp u_resp (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (i_start && state_r == ST_IDLE),
      .o_tap_raddr(o_tap_raddr),
      .i_tap_rdata(i_tap_rdata),
      .o_mul_a    (resp_mul_a),
      .o_mul_b    (resp_mul_b),
      .i_mul_r    (mul_r),
      .o_done     (resp_done),
      .o_response (h_r)
  );

  // ---------------------------------------------------------------------------
  // Shared CORDIC
  // ---------------------------------------------------------------------------
  logic cordic_in_valid;
  logic signed [CORDIC_IN_W-1:0] cordic_re;
  logic signed [CORDIC_IN_W-1:0] cordic_im;
  logic cordic_out_valid;
  logic [ANGLE_W-1:0] cordic_angle;
  logic [MAG_W-1:0] cordic_mag;

  gsv_cordic #(
      .IN_W   (CORDIC_IN_W),
      .ANGLE_W(ANGLE_W),
      .MAG_W  (MAG_W)
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cordic_in_valid),
      .i_re   (cordic_re),
      .i_im   (cordic_im),
      .o_valid(cordic_out_valid),
      .o_angle(cordic_angle),
      .o_mag  (cordic_mag)
  );

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic [9:0] step_r;
  logic [2:0] issue_r;
  logic [2:0] capture_r;
  logic [4:0] shift_r;
  logic [3:0] half_shift_r;
  logic [4:0] bit_r;

  acc_t [TARGETS-1:0][1:0] m_acc_r;
  val_t [3:0][1:0] m_r;
  val_t [2:0][1:0] det_r;
  logic signed [VAL_W:0] trace_re_r;
  logic signed [VAL_W:0] trace_im_r;
  val_t diff_re_r;
  val_t diff_im_r;
  acc_t [1:0] w_acc_r;
  val_t [1:0] w_r;
  logic [ANGLE_W-1:0] angle_r[ISSUES];
  logic [MAG_W-1:0] mag_r[ISSUES];
  val_t root_r;
  logic [ACC_W-1:0] radicand_r;
  logic [ACC_W-1:0] sine_r;
  logic [ACC_W-1:0] cosine_r;
  logic signed [CORDIC_IN_W-1:0] final_re_r;
  logic signed [CORDIC_IN_W-1:0] final_im_r;
  logic [ANGLE_W-1:0] phi_r;
  logic signed [ANGLE_W:0] curvature_r;
  logic [15:0] scaled_dgd_r;
  logic [15:0] dgd_r;
  logic signed [15:0] residual_r;
  logic signed [15:0] rounded_r;
  logic signed [ANGLE_W-1:0] rise_r;
  logic signed [ANGLE_W-1:0] fall_r;
  logic signed [ANGLE_W:0] second_r;
  logic valid_r;
  logic result_valid_r;
  logic done_r;

  // Pipeline tags, one and two cycles behind the counters
  logic [5:0] mstep_d1_r;
  logic [5:0] mstep_d2_r;
  logic mstep_valid_d1_r;
  logic mstep_valid_d2_r;
  logic [2:0] wstep_d1_r;
  logic [2:0] wstep_d2_r;
  logic wstep_valid_d1_r;
  logic wstep_valid_d2_r;
  logic [4:0] det_shift_r;

  // ---------------------------------------------------------------------------
  // Multiplier operands
  // ---------------------------------------------------------------------------
  // The operand stage reads the sources of a product and the accumulate
  // stage its target, so each leaves the other fields unused.
  /* verilator lint_off UNUSEDSIGNAL */
  product_t product;
  product_t product_d2;
  /* verilator lint_on UNUSEDSIGNAL */
  val_t x_re;
  val_t x_im;
  val_t y_re;
  val_t y_im;

  assign product    = PRODUCT_TABLE[mstep_d1_r[5:2]];
  assign product_d2 = PRODUCT_TABLE[mstep_d2_r[5:2]];

  // Matrix accumulate: the real part takes Xr Yr - Xi Yi, the imaginary part
  // Xr Yi + Xi Yr, each negated for the subtracted products of the table
  logic m_part;
  logic m_subtract;
  acc_t m_sel;
  acc_t m_sum;

  assign m_part = mstep_d2_r[1];
  assign m_subtract = product_d2.negate ^ (mstep_d2_r[1:0] == 2'd1);

  always_comb begin
    m_sel = '0;
    for (int t = 0; t < TARGETS; t++) begin
      if (product_d2.target == 3'(t)) m_sel = m_acc_r[t][m_part];
    end
    m_sum = m_subtract ? m_sel - mul_r : m_sel + mul_r;
  end

  // Frequency code 3 never occurs, and reads as zero
  always_comb begin
    x_re = '0;
    x_im = '0;
    y_re = '0;
    y_im = '0;
    for (int q = 0; q < FREQS; q++) begin
      if (product.x_freq == 2'(q)) begin
        x_re = h_r[product.x_filter][q][0];
        x_im = h_r[product.x_filter][q][1];
      end
      if (product.y_freq == 2'(q)) begin
        y_re = h_r[product.y_filter][q][0];
        y_im = h_r[product.y_filter][q][1];
      end
    end
  end

  always_comb begin
    mul_a = '0;
    mul_b = '0;
    case (state_r)
      ST_RESP: begin
        mul_a = resp_mul_a;
        mul_b = resp_mul_b;
      end
      ST_MATRIX: begin
        case (mstep_d1_r[1:0])
          2'd0: begin
            mul_a = x_re;
            mul_b = y_re;
          end
          2'd1: begin
            mul_a = x_im;
            mul_b = y_im;
          end
          2'd2: begin
            mul_a = x_re;
            mul_b = y_im;
          end
          default: begin
            mul_a = x_im;
            mul_b = y_re;
          end
        endcase
      end
      ST_W: begin
        case (wstep_d1_r)
          3'd0: begin
            mul_a = diff_re_r;
            mul_b = diff_re_r;
          end
          3'd1: begin
            mul_a = diff_im_r;
            mul_b = diff_im_r;
          end
          3'd2: begin
            mul_a = m_r[2][0];
            mul_b = m_r[3][0];
          end
          3'd3: begin
            mul_a = m_r[2][1];
            mul_b = m_r[3][1];
          end
          3'd4: begin
            mul_a = diff_re_r;
            mul_b = diff_im_r;
          end
          3'd5: begin
            mul_a = m_r[2][0];
            mul_b = m_r[3][1];
          end
          default: begin
            mul_a = m_r[2][1];
            mul_b = m_r[3][0];
          end
        endcase
      end
      ST_SQRT_MUL: begin
        mul_a = root_r | val_t'(1 << bit_r);
        mul_b = root_r | val_t'(1 << bit_r);
      end
      ST_GAIN_MUL: begin
        mul_a = root_r;
        mul_b = SQRT_GAIN;
      end
      ST_SCALE_MUL: begin
        mul_a = val_t'(phi_r);
        mul_b = DGD_SCALE;
      end
      ST_SCALE: begin
        mul_a = curvature_r[ANGLE_W] ? val_t'(-curvature_r) : val_t'(curvature_r);
        mul_b = CD_SCALE;
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // CORDIC inputs: trace, w, the three determinants, then the final pair
  // ---------------------------------------------------------------------------
  always_comb begin
    cordic_in_valid = 1'b0;
    cordic_re = '0;
    cordic_im = '0;
    if (state_r == ST_CORDIC && issue_r < 3'(ISSUES)) begin
      cordic_in_valid = 1'b1;
      case (issue_r)
        3'd0: begin
          cordic_re = CORDIC_IN_W'(trace_re_r);
          cordic_im = CORDIC_IN_W'(trace_im_r);
        end
        3'd1: begin
          cordic_re = CORDIC_IN_W'(w_r[0]);
          cordic_im = CORDIC_IN_W'(w_r[1]);
        end
        3'd2: begin
          cordic_re = CORDIC_IN_W'(det_r[0][0]);
          cordic_im = CORDIC_IN_W'(det_r[0][1]);
        end
        3'd3: begin
          cordic_re = CORDIC_IN_W'(det_r[1][0]);
          cordic_im = CORDIC_IN_W'(det_r[1][1]);
        end
        default: begin
          cordic_re = CORDIC_IN_W'(det_r[2][0]);
          cordic_im = CORDIC_IN_W'(det_r[2][1]);
        end
      endcase
    end else if (state_r == ST_F_CORDIC && issue_r == 3'd0) begin
      cordic_in_valid = 1'b1;
      cordic_re = final_re_r;
      cordic_im = final_im_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Block exponents
  // ---------------------------------------------------------------------------
  logic [ACC_W-1:0] m_bits;
  logic [ACC_W-1:0] det_bits;
  logic [ACC_W-1:0] w_bits;
  logic [ACC_W-1:0] final_bits;

  always_comb begin
    m_bits = '0;
    for (int t = 0; t < 4; t++) m_bits |= ones_mag(m_acc_r[t][0]) | ones_mag(m_acc_r[t][1]);
    det_bits = '0;
    for (int t = T_DET_PLUS; t < TARGETS; t++)
    det_bits |= ones_mag(m_acc_r[t][0]) | ones_mag(m_acc_r[t][1]);
    w_bits = ones_mag(w_acc_r[0]) | ones_mag(w_acc_r[1]);
    final_bits = sine_r | cosine_r;
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= ST_IDLE;
      step_r           <= '0;
      issue_r          <= '0;
      capture_r        <= '0;
      shift_r          <= '0;
      half_shift_r     <= '0;
      bit_r            <= '0;
      mstep_valid_d1_r <= 1'b0;
      mstep_valid_d2_r <= 1'b0;
      wstep_valid_d1_r <= 1'b0;
      wstep_valid_d2_r <= 1'b0;
      det_shift_r      <= '0;
      valid_r          <= 1'b0;
      result_valid_r   <= 1'b0;
      dgd_r            <= '0;
      residual_r       <= '0;
      done_r           <= 1'b0;
    end else begin
      done_r           <= 1'b0;
      mstep_valid_d1_r <= 1'b0;
      wstep_valid_d1_r <= 1'b0;
      mstep_valid_d2_r <= mstep_valid_d1_r;
      wstep_valid_d2_r <= wstep_valid_d1_r;
      case (state_r)
        ST_IDLE: if (i_start) state_r <= ST_RESP;

        ST_RESP: begin
          if (resp_done) begin
            step_r  <= '0;
            state_r <= ST_MATRIX;
          end
        end

        ST_MATRIX: begin
          mstep_valid_d1_r <= step_r < 10'(M_STEPS);
          step_r <= step_r + 10'd1;
          if (step_r == 10'(M_STEPS + DRAIN)) state_r <= ST_M_NORM;
        end

        // M at most 2^13, so that its trace and difference stay within 2^14
        ST_M_NORM: begin
          shift_r     <= (lead_one(m_bits) > 5'd12) ? lead_one(m_bits) - 5'd12 : 5'd0;
          det_shift_r <= (lead_one(det_bits) > 5'd12) ? lead_one(det_bits) - 5'd12 : 5'd0;
          valid_r     <= (m_bits != '0) && (det_bits != '0);
          state_r     <= ST_M_SHIFT;
        end
        ST_M_SHIFT: begin
          step_r  <= '0;
          state_r <= ST_W;
        end

        ST_W: begin
          wstep_valid_d1_r <= step_r < 10'(W_STEPS);
          step_r <= step_r + 10'd1;
          if (step_r == 10'(W_STEPS + DRAIN)) state_r <= ST_W_NORM;
        end

        // w is shifted by an even amount 2e, so that its root shifts by e
        ST_W_NORM: begin
          half_shift_r <= (lead_one(w_bits) > 5'd12) ? 4'((lead_one(w_bits) - 5'd11) >> 1) : 4'd0;
          state_r <= ST_W_SHIFT;
        end
        ST_W_SHIFT: begin
          issue_r   <= '0;
          capture_r <= '0;
          state_r   <= ST_CORDIC;
        end

        ST_CORDIC: begin
          if (issue_r < 3'(ISSUES)) issue_r <= issue_r + 3'd1;
          if (cordic_out_valid) begin
            capture_r <= capture_r + 3'd1;
            if (capture_r == 3'(ISSUES - 1)) begin
              bit_r   <= 5'(SQRT_BITS - 1);
              state_r <= ST_SQRT_MUL;
            end
          end
        end

        // root of mag(w) 2^14, one bit per two cycles
        ST_SQRT_MUL: state_r <= ST_SQRT_CMP;
        ST_SQRT_CMP: begin
          bit_r   <= bit_r - 5'd1;
          state_r <= (bit_r == 5'd0) ? ST_GAIN_MUL : ST_SQRT_MUL;
        end

        ST_GAIN_MUL: state_r <= ST_GAIN;
        ST_GAIN: state_r <= ST_F_NORM;

        ST_F_NORM: begin
          shift_r <= (lead_one(final_bits) > 5'd15) ? lead_one(final_bits) - 5'd15 : 5'd0;
          state_r <= ST_F_SHIFT;
        end
        ST_F_SHIFT: begin
          issue_r   <= '0;
          capture_r <= '0;
          state_r   <= ST_F_CORDIC;
        end
        ST_F_CORDIC: begin
          issue_r <= 3'd1;
          if (cordic_out_valid) state_r <= ST_SCALE_MUL;
        end

        ST_SCALE_MUL: state_r <= ST_SCALE;
        ST_SCALE: begin
          scaled_dgd_r <= 16'((mul_r + 32'sd32768) >>> 16);
          state_r      <= ST_ROUND;
        end
        ST_ROUND: begin
          rounded_r <= 16'((mul_r + 32'sd262144) >>> 19);
          state_r   <= ST_DONE;
        end

        // The DGD waits here for the residual, so that a block start never
        // publishes the two of different runs.
        ST_DONE: begin
          if (!valid_r) begin
            dgd_r      <= '0;
            residual_r <= '0;
          end else begin
            dgd_r      <= scaled_dgd_r;
            residual_r <= curvature_r[ANGLE_W] ? rounded_r : -rounded_r;
          end
          result_valid_r <= valid_r;
          done_r         <= 1'b1;
          state_r        <= ST_IDLE;
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Datapath registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    mstep_d1_r <= step_r[5:0];
    mstep_d2_r <= mstep_d1_r;
    wstep_d1_r <= step_r[2:0];
    wstep_d2_r <= wstep_d1_r;

    case (state_r)
      ST_IDLE: begin
        m_acc_r <= '0;
        w_acc_r <= '0;
      end

      ST_MATRIX: begin
        for (int t = 0; t < TARGETS; t++) begin
          if (mstep_valid_d2_r && product_d2.target == 3'(t)) m_acc_r[t][m_part] <= m_sum;
        end
      end

      ST_M_SHIFT: begin
        for (int t = 0; t < 4; t++) begin
          m_r[t][0] <= val_t'(m_acc_r[t][0] >>> shift_r);
          m_r[t][1] <= val_t'(m_acc_r[t][1] >>> shift_r);
        end
        for (int t = 0; t < 3; t++) begin
          det_r[t][0] <= val_t'(m_acc_r[T_DET_PLUS+t][0] >>> det_shift_r);
          det_r[t][1] <= val_t'(m_acc_r[T_DET_PLUS+t][1] >>> det_shift_r);
        end
      end

      // w = ((M00 - M11) / 2)^2 + M01 M10, the traceless part squared
      ST_W: begin
        if (step_r == 10'd0) begin
          trace_re_r <= (VAL_W + 1)'(m_r[0][0]) + (VAL_W + 1)'(m_r[1][0]);
          trace_im_r <= (VAL_W + 1)'(m_r[0][1]) + (VAL_W + 1)'(m_r[1][1]);
          diff_re_r  <= m_r[0][0] - m_r[1][0];
          diff_im_r  <= m_r[0][1] - m_r[1][1];
        end
        if (wstep_valid_d2_r) begin
          case (wstep_d2_r)
            3'd0: w_acc_r[0] <= w_acc_r[0] + (mul_r >>> 2);
            3'd1: w_acc_r[0] <= w_acc_r[0] - (mul_r >>> 2);
            3'd2: w_acc_r[0] <= w_acc_r[0] + mul_r;
            3'd3: w_acc_r[0] <= w_acc_r[0] - mul_r;
            3'd4: w_acc_r[1] <= w_acc_r[1] + (mul_r >>> 1);
            default: w_acc_r[1] <= w_acc_r[1] + mul_r;
          endcase
        end
      end

      ST_W_SHIFT: begin
        w_r[0] <= val_t'(w_acc_r[0] >>> {half_shift_r, 1'b0});
        w_r[1] <= val_t'(w_acc_r[1] >>> {half_shift_r, 1'b0});
      end

      ST_CORDIC: begin
        if (cordic_out_valid) begin
          angle_r[capture_r] <= cordic_angle;
          mag_r[capture_r]   <= cordic_mag;
        end
        root_r     <= '0;
        radicand_r <= ACC_W'(mag_r[1]) << 14;
      end

      ST_SQRT_CMP: begin
        if (mul_r <= acc_t'(radicand_r)) root_r <= root_r | val_t'(1 << bit_r);
      end

      // sine side K 2^(7-e) sqrt|w|, cosine side K 2^(6-e) |t|
      ST_GAIN: begin
        sine_r <= ACC_W'(mul_r >>> 14);
        if (half_shift_r <= 4'd6) cosine_r <= ACC_W'(mag_r[0]) << (4'd6 - half_shift_r);
        else cosine_r <= ACC_W'(mag_r[0]) >> (half_shift_r - 4'd6);
      end

      ST_F_SHIFT: begin
        final_re_r <= CORDIC_IN_W'(cosine_r >> shift_r);
        final_im_r <= CORDIC_IN_W'(sine_r >> shift_r);
      end

      // curvature of arg det H, first differences wrapped to half a turn
      ST_F_NORM: begin
        rise_r <= $signed(angle_r[2] - angle_r[4]);
        fall_r <= $signed(angle_r[4] - angle_r[3]);
      end

      ST_F_CORDIC: begin
        if (issue_r == 3'd0) second_r <= (ANGLE_W + 1)'(rise_r) - (ANGLE_W + 1)'(fall_r);
        if (cordic_out_valid) begin
          phi_r <= cordic_angle;
          if (second_r > CURVE_MAX) curvature_r <= CURVE_MAX;
          else if (second_r < -CURVE_MAX) curvature_r <= -CURVE_MAX;
          else curvature_r <= second_r;
        end
      end

      default: ;
    endcase
  end

  assign o_busy     = state_r != ST_IDLE;
  assign o_done     = done_r;
  assign o_valid    = result_valid_r;
  assign o_dgd      = dgd_r;
  assign o_residual = residual_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic [ACC_W-1:0] m_top;

  assign m_top = m_bits >> shift_r;

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);
  a_state_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(state_r));
  a_m_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_M_SHIFT |-> m_top < ACC_W'(1 << 13));
  a_magnitudes_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_SQRT_MUL |-> mag_r[0] < MAG_W'(1 << 16) && mag_r[1] < MAG_W'(1 << 15));
  a_angle_quarter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_SCALE_MUL && valid_r |-> phi_r <= ANGLE_W'(1 << (ANGLE_W - 2)));
  a_published_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !done_r |-> $stable(
      {result_valid_r, dgd_r, residual_r}
  ));

endmodule
