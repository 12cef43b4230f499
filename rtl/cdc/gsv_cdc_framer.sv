// =============================================================================
// gsv_cdc_framer.sv : overlap-save windows from the input half-blocks
// =============================================================================

module gsv_cdc_framer
  import gsv_pkg::*;
  import gsv_cdc_fft_pkg::*;
#(
    parameter int P = 16
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  sb_t             i_sb,
    input  smp_t  [2*P-1:0] i_x,
    input  smp_t  [2*P-1:0] i_y,
    input  logic            i_scan_en,
    input  logic  [    1:0] i_bank_ready,
    output logic            o_in_primed,   // input beat belongs to a primed block
    output logic            o_in_scan,     // input beat belongs to a scanned block
    output logic            o_in_ready,    // bank of the input beat's block was ready at its start
    output logic            o_start,
    output logic            o_set,
    output logic            o_primed,
    output logic            o_scan,
    output logic            o_ready,
    output cplx_t [4*P-1:0] o_x,
    output cplx_t [4*P-1:0] o_y
);

  localparam int FFT_T = NFFT / (4 * P);
  localparam int CYCLE_W = $clog2(FFT_T);
  localparam int ROW_W = CYCLE_W;  // 2 FFT_T beats in two banks of FFT_T rows
  localparam int BEAT_W = 2 * P * 2 * $bits(smp_t);
  localparam bit USE_RAM = FFT_T >= 32;

  // ---------------------------------------------------------------------------
  // Block phase of the input beat
  // ---------------------------------------------------------------------------
  logic [CYCLE_W-1:0] phase_r;
  logic [CYCLE_W-1:0] phase;
  logic               parity_r;
  logic               parity;
  logic               synced_r;
  logic               boundary;
  logic [        1:0] set_r;
  logic [        1:0] primed_r;
  logic [        1:0] scan_r;
  logic [        1:0] ready_r;
  logic               start_primed;
  logic               start_ready;

  // A block also begins where the phase wraps without a start, so that a
  // missing start never lets a block overwrite the one before it.
  assign boundary     = i_sb.blk_start || (synced_r && phase_r == '0);
  assign phase        = i_sb.blk_start ? '0 : phase_r;
  assign parity       = boundary ? !parity_r : parity_r;
  assign start_primed = synced_r && (phase_r == '0);
  assign o_in_primed  = i_sb.blk_start ? start_primed : primed_r[parity_r];
  assign o_in_scan    = i_sb.blk_start ? i_scan_en : scan_r[parity_r];
  assign start_ready  = i_bank_ready[i_sb.set];
  assign o_in_ready   = i_sb.blk_start ? start_ready : ready_r[parity_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r  <= '0;
      parity_r <= 1'b0;
      synced_r <= 1'b0;
      set_r    <= '0;
      primed_r <= '0;
      scan_r   <= '0;
      ready_r  <= '0;
    end else begin
      phase_r  <= phase + 1'b1;
      parity_r <= parity;
      if (i_sb.blk_start) begin
        synced_r         <= 1'b1;
        set_r[parity]    <= i_sb.set;
        primed_r[parity] <= start_primed;
        scan_r[parity]   <= i_scan_en;
        ready_r[parity]  <= start_ready;
      end else if (boundary) begin
        set_r[parity]    <= set_r[parity_r];
        primed_r[parity] <= primed_r[parity_r];
        scan_r[parity]   <= scan_r[parity_r];
        ready_r[parity]  <= ready_r[parity_r];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Beat store, even and odd beats in separate banks
  // ---------------------------------------------------------------------------
  logic [ ROW_W-1:0] write_row;
  logic [BEAT_W-1:0] write_data;
  logic [ ROW_W-1:0] read_row;
  logic              read_en;
  logic [BEAT_W-1:0] even_data;
  logic [BEAT_W-1:0] odd_data;

  assign write_row  = {parity, phase[CYCLE_W-1:1]};
  assign write_data = {i_y, i_x};

  gsv_cdc_buffer #(
      .DEPTH  (FFT_T),
      .WIDTH  (BEAT_W),
      .USE_RAM(USE_RAM)
  ) u_even (
      .i_clk  (i_clk),
      .i_wen  (i_rst_n && !phase[0]),
      .i_waddr(write_row),
      .i_wdata(write_data),
      .i_ren  (read_en),
      .i_raddr(read_row),
      .o_rdata(even_data)
  );

  gsv_cdc_buffer #(
      .DEPTH  (FFT_T),
      .WIDTH  (BEAT_W),
      .USE_RAM(USE_RAM)
  ) u_odd (
      .i_clk  (i_clk),
      .i_wen  (i_rst_n && phase[0]),
      .i_waddr(write_row),
      .i_wdata(write_data),
      .i_ren  (read_en),
      .i_raddr(read_row),
      .o_rdata(odd_data)
  );

  // ---------------------------------------------------------------------------
  // Window reads, one cycle behind the write of beat FFT_T/2 + t
  // ---------------------------------------------------------------------------
  logic [CYCLE_W-1:0] last_phase_r;
  logic               last_parity_r;
  logic               last_synced_r;
  logic               window_parity;
  logic [CYCLE_W-1:0] window_cycle;
  /* verilator lint_off UNUSEDSIGNAL */  // even beat index, row is the upper bits
  logic [  CYCLE_W:0] window_beat;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_phase_r  <= '0;
      last_parity_r <= 1'b0;
      last_synced_r <= 1'b0;
    end else begin
      last_phase_r  <= phase;
      last_parity_r <= parity;
      last_synced_r <= synced_r || i_sb.blk_start;
    end
  end

  // The window of block w opens half a block before it, at beat w FFT_T - FFT_T/2
  assign window_parity = last_phase_r[CYCLE_W-1] ? last_parity_r : !last_parity_r;
  assign window_cycle = last_phase_r - CYCLE_W'(FFT_T / 2);
  assign window_beat   = {window_parity, {CYCLE_W{1'b0}}} - (CYCLE_W + 1)'(FFT_T / 2)
                       + {window_cycle, 1'b0};
  assign read_row = window_beat[CYCLE_W:1];
  assign read_en = last_synced_r;

  // ---------------------------------------------------------------------------
  // Window output
  // ---------------------------------------------------------------------------
  logic start_r;
  logic set_out_r;
  logic primed_out_r;
  logic scan_out_r;
  logic ready_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r      <= 1'b0;
      set_out_r    <= 1'b0;
      primed_out_r <= 1'b0;
      scan_out_r   <= 1'b0;
      ready_out_r  <= 1'b0;
    end else begin
      start_r <= last_synced_r && (window_cycle == '0);
      if (window_cycle == '0) begin
        set_out_r    <= set_r[window_parity];
        primed_out_r <= primed_r[window_parity] && last_synced_r;
        scan_out_r   <= scan_r[window_parity];
        ready_out_r  <= ready_r[window_parity];
      end
    end
  end

  assign o_start  = start_r;
  assign o_set    = set_out_r;
  assign o_primed = primed_out_r;
  assign o_scan   = scan_out_r;
  assign o_ready  = ready_out_r;

  smp_t [2*P-1:0] even_x;
  smp_t [2*P-1:0] even_y;
  smp_t [2*P-1:0] odd_x;
  smp_t [2*P-1:0] odd_y;

  assign {even_y, even_x} = even_data;
  assign {odd_y, odd_x}   = odd_data;

  for (genvar l = 0; l < 2 * P; l++) begin : g_lane
    assign o_x[l].re     = DATA_W'(even_x[l].re) <<< IN_SHIFT;
    assign o_x[l].im     = DATA_W'(even_x[l].im) <<< IN_SHIFT;
    assign o_x[l+2*P].re = DATA_W'(odd_x[l].re) <<< IN_SHIFT;
    assign o_x[l+2*P].im = DATA_W'(odd_x[l].im) <<< IN_SHIFT;
    assign o_y[l].re     = DATA_W'(even_y[l].re) <<< IN_SHIFT;
    assign o_y[l].im     = DATA_W'(even_y[l].im) <<< IN_SHIFT;
    assign o_y[l+2*P].re = DATA_W'(odd_y[l].re) <<< IN_SHIFT;
    assign o_y[l+2*P].im = DATA_W'(odd_y[l].im) <<< IN_SHIFT;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_block_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sb.blk_start && synced_r |-> phase_r == '0);
  a_sideband_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_sb));

endmodule
