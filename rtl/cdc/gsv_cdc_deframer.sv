// =============================================================================
// gsv_cdc_deframer.sv : kept half of the inverse output back to 2P per cycle
// =============================================================================

module gsv_cdc_deframer
  import gsv_pkg::*;
  import gsv_cdc_fft_pkg::*;
#(
    parameter int P = 16
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_start,
    input  cplx_t [4*P-1:0] i_x,
    input  cplx_t [4*P-1:0] i_y,
    output smp_t  [2*P-1:0] o_x,
    output smp_t  [2*P-1:0] o_y
);

  localparam int FFT_T = NFFT / (4 * P);
  localparam int CYCLE_W = $clog2(FFT_T);
  localparam int ROWS = FFT_T / 2;
  localparam int ROW_W = $clog2(ROWS);
  localparam int HALF_W = 2 * P * 2 * $bits(smp_t);
  localparam bit USE_RAM = FFT_T >= 32;
  localparam logic signed [DATA_W-1:0] ROUND = DATA_W'(1) <<< (IN_SHIFT - 1);
  localparam logic signed [DATA_W-1:0] SMP_MAX = DATA_W'(2 ** (SMP_W - 1) - 1);
  localparam logic signed [DATA_W-1:0] SMP_MIN = -DATA_W'(2 ** (SMP_W - 1));

  // Round to the sample width and saturate
  function automatic logic signed [SMP_W-1:0] to_sample(input logic signed [DATA_W-1:0] value);
    logic signed [DATA_W:0] rounded;
    rounded = ((DATA_W + 1)'(value) + (DATA_W + 1)'(ROUND)) >>> IN_SHIFT;
    if (rounded > (DATA_W + 1)'(SMP_MAX)) return SMP_MAX[SMP_W-1:0];
    if (rounded < (DATA_W + 1)'(SMP_MIN)) return SMP_MIN[SMP_W-1:0];
    return rounded[SMP_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Input register, rounded to samples
  // ---------------------------------------------------------------------------
  // The rounded bus and the start are registered before the register files,
  // because a port wired straight to their write pins needs a hold buffer on
  // every bit at the fast corner.
  smp_t [4*P-1:0] row_x;
  smp_t [4*P-1:0] row_y;

  for (genvar l = 0; l < 4 * P; l++) begin : g_round
    assign row_x[l].re = to_sample(i_x[l].re);
    assign row_x[l].im = to_sample(i_x[l].im);
    assign row_y[l].re = to_sample(i_y[l].re);
    assign row_y[l].im = to_sample(i_y[l].im);
  end

  logic [2*HALF_W-1:0] write_data_r;
  logic                start_r;

  always_ff @(posedge i_clk) begin
    write_data_r <= {row_y[4*P-1:2*P], row_x[4*P-1:2*P], row_y[2*P-1:0], row_x[2*P-1:0]};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) start_r <= 1'b0;
    else start_r <= i_start;
  end

  // ---------------------------------------------------------------------------
  // Inverse output cycle, second half kept
  // ---------------------------------------------------------------------------
  logic [CYCLE_W-1:0] cycle_r;
  logic [CYCLE_W-1:0] cycle;
  logic               running_r;
  logic               keep;

  assign cycle = start_r ? '0 : cycle_r;
  assign keep  = (running_r || start_r) && cycle[CYCLE_W-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r   <= '0;
      running_r <= 1'b0;
    end else begin
      cycle_r <= cycle + 1'b1;
      if (start_r) running_r <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Row store
  // ---------------------------------------------------------------------------
  logic [2*HALF_W-1:0] read_data;
  logic [   ROW_W-1:0] read_row;
  logic                read_en;

  gsv_cdc_buffer #(
      .DEPTH  (ROWS),
      .WIDTH  (2 * HALF_W),
      .USE_RAM(USE_RAM)
  ) u_rows (
      .i_clk  (i_clk),
      .i_wen  (keep),
      .i_waddr(cycle[ROW_W-1:0]),
      .i_wdata(write_data_r),
      .i_ren  (read_en),
      .i_raddr(read_row),
      .o_rdata(read_data)
  );

  // ---------------------------------------------------------------------------
  // Output beats, starting one cycle after the first kept row
  // ---------------------------------------------------------------------------
  logic [CYCLE_W-1:0] beat_r;
  logic               beat_run_r;
  logic               read_pending_r;
  logic [ HALF_W-1:0] upper_r;
  logic [ HALF_W-1:0] out_r;

  assign read_en  = beat_run_r && !beat_r[0];
  assign read_row = beat_r[CYCLE_W-1:1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r         <= '0;
      beat_run_r     <= 1'b0;
      read_pending_r <= 1'b0;
    end else begin
      if (keep && cycle[ROW_W-1:0] == '0) begin
        beat_r     <= '0;
        beat_run_r <= 1'b1;
      end else begin
        beat_r <= beat_r + 1'b1;
      end
      read_pending_r <= read_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_pending_r) begin
      out_r   <= read_data[HALF_W-1:0];
      upper_r <= read_data[2*HALF_W-1:HALF_W];
    end else begin
      out_r <= upper_r;
    end
  end

  assign {o_y, o_x} = out_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_start_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_start));
  a_start_on_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_r && running_r |-> cycle_r == '0);

endmodule
