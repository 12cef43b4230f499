// =============================================================================
// gsv_cdc_delay.sv : fixed delay line for transform lanes
// =============================================================================

module gsv_cdc_delay #(
    parameter int DELAY   = 8,
    parameter int WIDTH   = 64,
    parameter bit USE_RAM = 1'b1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data
);

  localparam int RAM_MIN = 4;

  if (USE_RAM && DELAY >= RAM_MIN) begin : g_ram

    // -------------------------------------------------------------------------
    // Circular buffer of DELAY - 1 rows, the read latency adds the last cycle
    // -------------------------------------------------------------------------
    localparam int ROWS = DELAY - 1;
    localparam int ADDR_W = $clog2(ROWS);

    logic [ADDR_W-1:0] pointer_r;
    logic [ADDR_W-1:0] read_pointer;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) pointer_r <= '0;
      else if (32'(pointer_r) == ROWS - 1) pointer_r <= '0;
      else pointer_r <= pointer_r + 1'b1;
    end

    // Clamp the read address, so that a pointer left outside the rows by the
    // power-up state reads a row and not an unknown value.
    assign read_pointer = (32'(pointer_r) < ROWS) ? pointer_r : ADDR_W'(ROWS - 1);

    gsv_cdc_buffer #(
        .DEPTH  (ROWS),
        .WIDTH  (WIDTH),
        .USE_RAM(1'b1)
    ) u_buffer (
        .i_clk  (i_clk),
        .i_wen  (i_rst_n),
        .i_waddr(pointer_r),
        .i_wdata(i_data),
        .i_ren  (i_rst_n),
        .i_raddr(read_pointer),
        .o_rdata(o_data)
    );

  end else begin : g_shift

    // -------------------------------------------------------------------------
    // Shift register
    // -------------------------------------------------------------------------
    logic [DELAY-1:0][WIDTH-1:0] stage_r;
    /* verilator lint_off UNUSEDSIGNAL */  // data only, nothing to reset
    logic                        unused_reset;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_reset = i_rst_n;

    always_ff @(posedge i_clk) begin
      stage_r[0] <= i_data;
      for (int s = 1; s < DELAY; s++) stage_r[s] <= stage_r[s-1];
    end

    assign o_data = stage_r[DELAY-1];

  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if (USE_RAM && DELAY >= RAM_MIN) begin : g_check
    a_pointer_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(g_ram.pointer_r) < DELAY - 1);
  end

endmodule
