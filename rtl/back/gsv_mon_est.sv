// =============================================================================
// gsv_mon_est.sv : frequency offset and SNR in operator units
// =============================================================================

module gsv_mon_est
  import gsv_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_start,
    input  logic        [   NCO_W-1:0] i_freq,
    input  logic        [        23:0] i_noise,
    input  logic        [RADIUS_W-1:0] i_radius_in,
    input  logic        [RADIUS_W-1:0] i_radius_out,
    input  logic                       i_qpsk,
    output logic                       o_busy,
    output logic                       o_done,
    output logic signed [        31:0] o_freq_khz,
    output logic signed [        15:0] o_snr
);

  localparam logic [15:0] KHZ_PER_WORD = 16'd41667;  // symbol rate / 1 kHz / 2^32, Q22
  localparam logic [15:0] DB_PER_OCTAVE = 16'd24660;  // 10 log10(2), Q13
  localparam int LOG_FRAC = 8;
  localparam int MANT_W = 16;
  localparam int ENERGY_W = 25;
  localparam logic signed [15:0] SNR_MAX = 16'sh7FFF;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_FREQ_HI,
    ST_FREQ_LO,
    ST_FREQ_SUM,
    ST_FREQ_ROUND,
    ST_FREQ_SIGN,
    ST_RADII,
    ST_ENERGY,
    ST_NORM,
    ST_LEAD,
    ST_SHIFT,
    ST_SQUARE,
    ST_BIT,
    ST_DIFF,
    ST_SCALE,
    ST_ROUND,
    ST_DONE
  } state_e;

  state_e state_r;

  // ---------------------------------------------------------------------------
  // Shared unsigned multiplier
  // ---------------------------------------------------------------------------
  logic [15:0] mul_a;
  logic [15:0] mul_b;
  logic [31:0] mul_r;

  always_ff @(posedge i_clk) mul_r <= mul_a * mul_b;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic [31:0] magnitude_r;
  logic negative_r;
  logic [31:0] high_r;
  logic [31:0] freq_sum_r;
  logic signed [31:0] freq_r;
  logic signed [31:0] freq_khz_r;
  logic [ENERGY_W-1:0] energy_r;
  logic [ENERGY_W-1:0] outer_sq_r;
  logic [ENERGY_W-1:0] noise_r;
  logic qpsk_r;
  logic [RADIUS_W-1:0] radius_in_r;
  logic [RADIUS_W-1:0] radius_out_r;
  logic which_r;
  logic [MANT_W-1:0] mant_r;
  logic [LOG_FRAC+4:0] log_r;
  logic [LOG_FRAC+4:0] log_energy_r;
  logic [3:0] bit_r;
  logic signed [LOG_FRAC+5:0] diff_r;
  logic signed [15:0] snr_r;
  logic [31:0] rounded_r;
  logic done_r;

  // ---------------------------------------------------------------------------
  // Leading one of a power
  // ---------------------------------------------------------------------------
  logic [ENERGY_W-1:0] log_in;
  logic [4:0] lead;
  logic [4:0] lead_r;

  assign log_in = which_r ? noise_r : energy_r;

  always_comb begin
    lead = '0;
    for (int b = 0; b < ENERGY_W; b++) if (log_in[b]) lead = 5'(b);
  end

  // ---------------------------------------------------------------------------
  // Multiplier operands
  // ---------------------------------------------------------------------------
  always_comb begin
    mul_a = '0;
    mul_b = '0;
    case (state_r)
      ST_FREQ_HI: begin
        mul_a = magnitude_r[31:16];
        mul_b = KHZ_PER_WORD;
      end
      ST_FREQ_LO: begin
        mul_a = magnitude_r[15:0];
        mul_b = KHZ_PER_WORD;
      end
      ST_RADII: begin
        mul_a = 16'(radius_out_r);
        mul_b = 16'(radius_out_r);
      end
      ST_ENERGY: begin
        mul_a = 16'(radius_in_r);
        mul_b = 16'(radius_in_r);
      end
      ST_SQUARE: begin
        mul_a = mant_r;
        mul_b = mant_r;
      end
      ST_SCALE: begin
        mul_a = diff_r[LOG_FRAC+5] ? 16'(-diff_r) : 16'(diff_r);
        mul_b = DB_PER_OCTAVE;
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_IDLE;
      magnitude_r  <= '0;
      negative_r   <= 1'b0;
      high_r       <= '0;
      freq_sum_r   <= '0;
      freq_r       <= '0;
      freq_khz_r   <= '0;
      energy_r     <= '0;
      outer_sq_r   <= '0;
      noise_r      <= '0;
      qpsk_r       <= 1'b0;
      radius_in_r  <= '0;
      radius_out_r <= '0;
      which_r      <= 1'b0;
      mant_r       <= '0;
      log_r        <= '0;
      log_energy_r <= '0;
      bit_r        <= '0;
      lead_r       <= '0;
      diff_r       <= '0;
      snr_r        <= '0;
      rounded_r    <= '0;
      done_r       <= 1'b0;
    end else begin
      done_r <= 1'b0;
      case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            negative_r   <= i_freq[NCO_W-1];
            magnitude_r  <= i_freq[NCO_W-1] ? -i_freq : i_freq;
            noise_r      <= ENERGY_W'(i_noise);
            qpsk_r       <= i_qpsk;
            radius_in_r  <= i_radius_in;
            radius_out_r <= i_radius_out;
            state_r      <= ST_FREQ_HI;
          end
        end

        // f = (|word| K) >> 22 as two partial products
        ST_FREQ_HI: state_r <= ST_FREQ_LO;
        ST_FREQ_LO: begin
          high_r  <= mul_r;
          state_r <= ST_FREQ_SUM;
        end
        ST_FREQ_SUM: begin
          freq_sum_r <= high_r + 32'(mul_r[31:16]);
          state_r    <= ST_FREQ_ROUND;
        end
        ST_FREQ_ROUND: begin
          rounded_r <= (freq_sum_r + 32'd32) >> 6;
          state_r   <= ST_FREQ_SIGN;
        end
        ST_FREQ_SIGN: begin
          freq_r  <= negative_r ? -$signed(rounded_r) : $signed(rounded_r);
          state_r <= ST_RADII;
        end

        // Es = ro^2 in QPSK, (ri^2 + ro^2) / 2 in 8QAM
        ST_RADII: state_r <= ST_ENERGY;
        ST_ENERGY: begin
          outer_sq_r <= ENERGY_W'(mul_r);
          state_r    <= ST_NORM;
          which_r    <= 1'b0;
        end
        ST_NORM: begin
          energy_r <= qpsk_r ? outer_sq_r :
              ENERGY_W'(((ENERGY_W + 1)'(outer_sq_r) + (ENERGY_W + 1)'(mul_r)) >> 1);
          state_r <= ST_LEAD;
        end

        // log2 by repeated squaring of the mantissa, one fraction bit per square
        ST_LEAD: begin
          lead_r  <= lead;
          state_r <= ST_SHIFT;
        end
        ST_SHIFT: begin
          if (lead_r >= 5'd15) mant_r <= MANT_W'(log_in >> (lead_r - 5'd15));
          else mant_r <= MANT_W'(log_in << (5'd15 - lead_r));
          log_r   <= (LOG_FRAC + 5)'({lead_r, {LOG_FRAC{1'b0}}});
          bit_r   <= 4'(LOG_FRAC - 1);
          state_r <= ST_SQUARE;
        end
        ST_SQUARE: state_r <= ST_BIT;
        ST_BIT: begin
          if (mul_r[31]) begin
            mant_r <= mul_r[31:16];
            log_r  <= log_r | (LOG_FRAC + 5)'(1 << bit_r);
          end else begin
            mant_r <= mul_r[30:15];
          end
          if (bit_r == 4'd0) begin
            if (!which_r) begin
              log_energy_r <= log_r | (mul_r[31] ? (LOG_FRAC + 5)'(1) : '0);
              which_r      <= 1'b1;
              state_r      <= ST_LEAD;
            end else begin
              state_r <= ST_DIFF;
            end
          end else begin
            bit_r   <= bit_r - 4'd1;
            state_r <= ST_SQUARE;
          end
        end
        ST_DIFF: begin
          diff_r  <= $signed({1'b0, log_energy_r}) - $signed({1'b0, log_r});
          state_r <= ST_SCALE;
        end
        ST_SCALE:  state_r <= ST_ROUND;
        ST_ROUND: begin
          rounded_r <= (mul_r + 32'd4096) >> 13;
          state_r   <= ST_DONE;
        end

        // The frequency waits here for the SNR, so that a block start never
        // publishes the two of different runs.
        ST_DONE: begin
          freq_khz_r <= freq_r;
          if (noise_r == '0 || energy_r == '0) snr_r <= (noise_r == '0) ? SNR_MAX : -SNR_MAX;
          else snr_r <= diff_r[LOG_FRAC+5] ? -$signed(16'(rounded_r)) : $signed(16'(rounded_r));
          done_r  <= 1'b1;
          state_r <= ST_IDLE;
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  assign o_busy     = state_r != ST_IDLE;
  assign o_done     = done_r;
  assign o_freq_khz = freq_khz_r;
  assign o_snr      = snr_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);
  a_state_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(state_r));
  a_mantissa_normal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_BIT && log_in != '0 |-> mant_r[MANT_W-1]);
  a_published_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !done_r |-> $stable(
      {freq_khz_r, snr_r}
  ));

endmodule
