// =============================================================================
// gsv_cdc_fft_pkg.sv : transform widths, complex type and twiddles
// =============================================================================

package gsv_cdc_fft_pkg;

  import gsv_pkg::*;
  import gsv_cdc_sine_pkg::*;

  // ---------------------------------------------------------------------------
  // Widths and scaling
  // ---------------------------------------------------------------------------
  localparam int FFT_BITS = 12;  // log2(NFFT)
  localparam int DATA_W = 16;  // transform data, I and Q
  localparam int COEF_W = 16;  // twiddles and filter coefficients
  localparam int COEF_FRAC = 14;  // 1.0 = 16384
  localparam int IN_SHIFT = 4;  // input sample to transform data
  localparam int PHASE_W = 36;  // generator phase, turns
  localparam int INDEX_W = 12;  // sine table index, 1/4096 turn
  localparam int SCAN_TAG_W = 4;  // scan flags carried through the inverse

  typedef struct packed {
    logic signed [DATA_W-1:0] re;
    logic signed [DATA_W-1:0] im;
  } cplx_t;

  // ---------------------------------------------------------------------------
  // Pipeline latencies in cycles
  // ---------------------------------------------------------------------------
  localparam int MUL_LATENCY = 2;

  // Temporal stage s runs delay POINTS/2^(s+1) forward and 2^s inverse, and
  // every stage with a delay above one has a twiddle multiply.
  function automatic int temporal_latency(input int points);
    int sum;
    sum = 0;
    for (int delay = 1; delay < points; delay *= 2)
    sum += delay + 1 + ((delay > 2) ? MUL_LATENCY : (delay == 2) ? 1 : 0);
    return sum;
  endfunction

  function automatic int spatial_latency(input int lanes);
    int sum;
    sum = 0;
    for (int span = 1; span < lanes; span *= 2) sum += 1 + ((span > 2) ? MUL_LATENCY : 0);
    return sum;
  endfunction

  function automatic int fft_latency(input int p);
    return temporal_latency(NFFT / (4 * p)) + MUL_LATENCY + spatial_latency(4 * p);
  endfunction

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic int bit_reverse(input int value, input int width);
    int result;
    result = 0;
    for (int b = 0; b < width; b++) begin
      if (((value >> b) & 1) == 1) result = result | (1 << (width - 1 - b));
    end
    return result;
  endfunction

  // Quarter-wave offsets of a twiddle index into the sine table
  function automatic int near_offset(input int index);
    return index % 1024;
  endfunction

  function automatic int far_offset(input int index);
    return 1024 - (index % 1024);
  endfunction

  function automatic logic [1:0] quadrant_of(input int index);
    return 2'(index / 1024);
  endfunction

  // exp(-j 2 pi index / 4096) in Q14 from the two table values of its offsets
  function automatic cplx_t twiddle_of(input logic [1:0] quadrant,
                                       input logic signed [DATA_W-1:0] near,
                                       input logic signed [DATA_W-1:0] far);
    cplx_t result;
    case (quadrant)
      2'd0: begin
        result.re = far;
        result.im = -near;
      end
      2'd1: begin
        result.re = -near;
        result.im = -far;
      end
      2'd2: begin
        result.re = -far;
        result.im = near;
      end
      default: begin
        result.re = near;
        result.im = far;
      end
    endcase
    return result;
  endfunction

  // Table read at run time, through the banks of the sine package. Constant
  // factors index SINE where they are declared and call twiddle_of, because a
  // constant function that reads the table costs the elaboration a copy of it
  // on every call.
  function automatic cplx_t twiddle(input logic [INDEX_W-1:0] index);
    logic [9:0] offset;
    offset = index[9:0];
    return twiddle_of(
        index[11:10], sine_read({1'b0, offset}), sine_read(11'd1024 - {1'b0, offset})
    );
  endfunction

  // Saturate a wide signed value to DATA_W
  localparam logic signed [DATA_W+1:0] WIDE_MAX = (DATA_W + 2)'(2 ** (DATA_W - 1) - 1);
  localparam logic signed [DATA_W+1:0] WIDE_MIN = -(DATA_W + 2)'(2 ** (DATA_W - 1));

  // Halve with ties to even, so that stage rounding adds no bias to DC
  function automatic logic signed [DATA_W+1:0] halve(input logic signed [DATA_W+1:0] value);
    logic signed [DATA_W+1:0] result;
    result = value >>> 1;
    if (value[0] && result[0]) result = result + 1'b1;
    return result;
  endfunction

  function automatic logic signed [DATA_W-1:0] saturate(input logic signed [DATA_W+1:0] value);
    if (value > WIDE_MAX) return WIDE_MAX[DATA_W-1:0];
    if (value < WIDE_MIN) return WIDE_MIN[DATA_W-1:0];
    return value[DATA_W-1:0];
  endfunction

endpackage
