// =============================================================================
// gsv_mon_taps_resp.sv : MIMO tap response at three frequencies
// =============================================================================

module gsv_mon_taps_resp
  import gsv_pkg::*;
  import gsv_back_pkg::*;
  import gsv_mon_taps_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_start,
    output logic      [MON_TAP_ADDR_W-1:0] o_tap_raddr,
    input  tap_t                           i_tap_rdata,
    output val_t                           o_mul_a,
    output val_t                           o_mul_b,
    input  acc_t                           i_mul_r,
    output logic                           o_done,
    output response_t                      o_response
);

  localparam int PASSES = 2;
  localparam int STEPS = PASSES * FILTERS * MAX_TAPS * 4;
  localparam int DRAIN = 3;

  typedef enum logic [1:0] {
    RS_IDLE,
    RS_TAPS,
    RS_NORM,
    RS_SHIFT
  } state_e;

  // ---------------------------------------------------------------------------
  // Twiddles, cos and sin of pi k / 8 in Q14
  // ---------------------------------------------------------------------------
  function automatic val_t cos_eighth(logic [3:0] k);
    case (k)
      4'd0: return 16'sd16384;
      4'd1, 4'd15: return 16'sd15137;
      4'd2, 4'd14: return 16'sd11585;
      4'd3, 4'd13: return 16'sd6270;
      4'd4, 4'd12: return 16'sd0;
      4'd5, 4'd11: return -16'sd6270;
      4'd6, 4'd10: return -16'sd11585;
      4'd7, 4'd9: return -16'sd15137;
      default: return -16'sd16384;
    endcase
  endfunction

  function automatic val_t sin_eighth(logic [3:0] k);
    return cos_eighth(k - 4'd4);
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  state_e                                  state_r;
  logic      [        9:0]                 step_r;
  logic      [        1:0]                 filter_r;
  logic      [        4:0]                 index_r;
  logic      [        1:0]                 part_r;
  logic                                    pass_r;
  logic      [        4:0]                 shift_r;
  acc_t      [FILTERS-1:0][FREQS-1:0][1:0] h_acc_r;
  response_t                               h_r;

  // Pipeline tags, one and two cycles behind the counters
  logic      [        1:0]                 filter_d1_r;
  logic      [        1:0]                 filter_d2_r;
  logic      [        1:0]                 part_d1_r;
  logic      [        1:0]                 part_d2_r;
  logic      [        3:0]                 twiddle_d1_r;
  logic                                    step_valid_d1_r;
  logic                                    step_valid_d2_r;

  // ---------------------------------------------------------------------------
  // Tap read address and multiplier operands
  // ---------------------------------------------------------------------------
  assign o_tap_raddr = {filter_r, index_r};

  always_comb begin
    o_mul_a = (part_d1_r == 2'd0 || part_d1_r == 2'd3) ? val_t'(i_tap_rdata.re) :
        val_t'(i_tap_rdata.im);
    o_mul_b = (part_d1_r == 2'd0 || part_d1_r == 2'd2) ? cos_eighth(twiddle_d1_r) :
        sin_eighth(twiddle_d1_r);
  end

  // ---------------------------------------------------------------------------
  // Block exponent
  // ---------------------------------------------------------------------------
  logic [ACC_W-1:0] h_bits;

  always_comb begin
    h_bits = '0;
    for (int f = 0; f < FILTERS; f++)
    for (int q = 0; q < FREQS; q++)
    for (int p = 0; p < 2; p++) h_bits |= ones_mag(h_acc_r[f][q][p]);
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= RS_IDLE;
      step_r          <= '0;
      filter_r        <= '0;
      index_r         <= '0;
      part_r          <= '0;
      pass_r          <= 1'b0;
      shift_r         <= '0;
      step_valid_d1_r <= 1'b0;
      step_valid_d2_r <= 1'b0;
    end else begin
      step_valid_d1_r <= 1'b0;
      step_valid_d2_r <= step_valid_d1_r;
      case (state_r)
        RS_IDLE: begin
          if (i_start) begin
            filter_r <= '0;
            index_r  <= '0;
            part_r   <= '0;
            pass_r   <= 1'b0;
            step_r   <= '0;
            state_r  <= RS_TAPS;
          end
        end

        // Four products per tap, the address held for all four. The taps are
        // read index by index, all four filters together, and then again in
        // reverse order. Both passes add into H, so that a tap set that moves
        // steadily during the read gives the response at the middle of it.
        RS_TAPS: begin
          step_valid_d1_r <= step_r < 10'(STEPS);
          part_r <= part_r + 2'd1;
          if (part_r == 2'd3) begin
            if (!pass_r) begin
              if (filter_r != 2'(FILTERS - 1)) filter_r <= filter_r + 2'd1;
              else if (index_r != 5'(MAX_TAPS - 1)) begin
                filter_r <= '0;
                index_r  <= index_r + 5'd1;
              end else pass_r <= 1'b1;
            end else begin
              if (filter_r != 2'd0) filter_r <= filter_r - 2'd1;
              else if (index_r != 5'd0) begin
                filter_r <= 2'(FILTERS - 1);
                index_r  <= index_r - 5'd1;
              end
            end
          end
          step_r <= step_r + 10'd1;
          if (step_r == 10'(STEPS + DRAIN)) state_r <= RS_NORM;
        end

        // every H component at most 2^14 in magnitude
        RS_NORM: begin
          shift_r <= (lead_one(h_bits) > 5'd13) ? lead_one(h_bits) - 5'd13 : 5'd0;
          state_r <= RS_SHIFT;
        end

        default: state_r <= RS_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulators
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    filter_d1_r  <= filter_r;
    filter_d2_r  <= filter_d1_r;
    part_d1_r    <= part_r;
    part_d2_r    <= part_d1_r;
    twiddle_d1_r <= index_r[3:0];

    case (state_r)
      RS_IDLE: h_acc_r <= '0;

      // H(+) takes e^-j theta and H(-) e^+j theta, with theta = pi i / 8. Each
      // pass adds less than 2^30, so two passes fit the accumulator.
      RS_TAPS: begin
        if (step_valid_d2_r) begin
          case (part_d2_r)
            2'd0: begin
              h_acc_r[filter_d2_r][F_PLUS][0] <= h_acc_r[filter_d2_r][F_PLUS][0] + (i_mul_r >>> 3);
              h_acc_r[filter_d2_r][F_MINUS][0] <= h_acc_r[filter_d2_r][F_MINUS][0] + (i_mul_r >>> 3);
            end
            2'd1: begin
              h_acc_r[filter_d2_r][F_PLUS][0] <= h_acc_r[filter_d2_r][F_PLUS][0] + (i_mul_r >>> 3);
              h_acc_r[filter_d2_r][F_MINUS][0] <= h_acc_r[filter_d2_r][F_MINUS][0] - (i_mul_r >>> 3);
            end
            2'd2: begin
              h_acc_r[filter_d2_r][F_PLUS][1] <= h_acc_r[filter_d2_r][F_PLUS][1] + (i_mul_r >>> 3);
              h_acc_r[filter_d2_r][F_MINUS][1] <= h_acc_r[filter_d2_r][F_MINUS][1] + (i_mul_r >>> 3);
            end
            default: begin
              h_acc_r[filter_d2_r][F_PLUS][1] <= h_acc_r[filter_d2_r][F_PLUS][1] - (i_mul_r >>> 3);
              h_acc_r[filter_d2_r][F_MINUS][1] <= h_acc_r[filter_d2_r][F_MINUS][1] + (i_mul_r >>> 3);
            end
          endcase
        end
        if (step_valid_d1_r && part_d1_r == 2'd0) begin
          h_acc_r[filter_d1_r][F_ZERO][0] <= h_acc_r[filter_d1_r][F_ZERO][0] +
              (acc_t'(i_tap_rdata.re) <<< 11);
          h_acc_r[filter_d1_r][F_ZERO][1] <= h_acc_r[filter_d1_r][F_ZERO][1] +
              (acc_t'(i_tap_rdata.im) <<< 11);
        end
      end

      RS_SHIFT: begin
        for (int f = 0; f < FILTERS; f++)
        for (int q = 0; q < FREQS; q++)
        for (int p = 0; p < 2; p++) h_r[f][q][p] <= val_t'(h_acc_r[f][q][p] >>> shift_r);
      end

      default: ;
    endcase
  end

  // The response is written at the end of the done cycle
  assign o_done     = state_r == RS_SHIFT;
  assign o_response = h_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic [ACC_W-1:0] h_top;

  assign h_top = h_bits >> shift_r;

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == RS_IDLE);
  a_h_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == RS_SHIFT |-> h_top < ACC_W'(1 << 14));

endmodule
