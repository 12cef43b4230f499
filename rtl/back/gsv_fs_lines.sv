// =============================================================================
// gsv_fs_lines.sv : frame-sync block tick and delay lines
// =============================================================================

module gsv_fs_lines #(
    parameter int DEC_W     = 544,
    parameter int DEC_DEPTH = 16,
    parameter int DEC_DELAY = 12,
    parameter int SYM_ROW_W = 816,
    parameter int SYM_DEPTH = 64,
    parameter int SYM_DELAY = 54,
    parameter int ROW_W     = 157,
    parameter int ROW_DEPTH = 64,
    parameter int ROW_DELAY = 40
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic [    DEC_W-1:0] i_dec,
    input  logic [SYM_ROW_W-1:0] i_sym,
    input  logic [    ROW_W-1:0] i_row,
    output logic [    DEC_W-1:0] o_dec,
    output logic [SYM_ROW_W-1:0] o_sym,
    output logic [    ROW_W-1:0] o_row,
    output logic                 o_primed
);

  localparam int TICK_W = 8;

  // ---------------------------------------------------------------------------
  // Cycle count for the delay lines
  // ---------------------------------------------------------------------------
  logic [TICK_W-1:0] tick_r;
  logic              primed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_r   <= '0;
      primed_r <= 1'b0;
    end else begin
      tick_r <= tick_r + TICK_W'(1);
      if (tick_r == TICK_W'(SYM_DELAY)) primed_r <= 1'b1;
    end
  end

  assign o_primed = primed_r;

  // ---------------------------------------------------------------------------
  // Delay lines, each read DELAY - 1 writes back
  // ---------------------------------------------------------------------------
  gsv_ram_1r1w #(
      .DEPTH(DEC_DEPTH),
      .WIDTH(DEC_W)
  ) u_decision_line (
      .i_clk  (i_clk),
      .i_wen  (i_rst_n),
      .i_waddr($clog2(DEC_DEPTH)'(tick_r)),
      .i_wdata(i_dec),
      .i_ren  (i_rst_n),
      .i_raddr($clog2(DEC_DEPTH)'(tick_r - TICK_W'(DEC_DELAY - 1))),
      .o_rdata(o_dec)
  );

  gsv_ram_1r1w #(
      .DEPTH(SYM_DEPTH),
      .WIDTH(SYM_ROW_W)
  ) u_symbol_line (
      .i_clk  (i_clk),
      .i_wen  (i_rst_n),
      .i_waddr($clog2(SYM_DEPTH)'(tick_r)),
      .i_wdata(i_sym),
      .i_ren  (i_rst_n),
      .i_raddr($clog2(SYM_DEPTH)'(tick_r - TICK_W'(SYM_DELAY - 1))),
      .o_rdata(o_sym)
  );

  gsv_ram_1r1w #(
      .DEPTH(ROW_DEPTH),
      .WIDTH(ROW_W)
  ) u_label_line (
      .i_clk  (i_clk),
      .i_wen  (i_rst_n),
      .i_waddr($clog2(ROW_DEPTH)'(tick_r)),
      .i_wdata(i_row),
      .i_ren  (i_rst_n),
      .i_raddr($clog2(ROW_DEPTH)'(tick_r - TICK_W'(ROW_DELAY - 1))),
      .o_rdata(o_row)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_ram_latency :
  assert property (@(posedge i_clk) u_symbol_line.LATENCY == 1 && u_label_line.LATENCY == 1);
  a_depths :
  assert property (@(posedge i_clk)
      DEC_DELAY < DEC_DEPTH && SYM_DELAY < SYM_DEPTH && ROW_DELAY < ROW_DEPTH);

endmodule
