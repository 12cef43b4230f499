// =============================================================================
// gsv_carrier_delay.sv : fixed delay in flops or a circular RAM
// =============================================================================

module gsv_carrier_delay #(
    parameter int W     = 1,
    parameter int N     = 1,
    parameter bit RESET = 1'b0
) (
    input  logic         i_clk,
    /* verilator lint_off UNUSEDSIGNAL */  // used only with RESET or the RAM
    input  logic         i_rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [W-1:0] i_data,
    output logic [W-1:0] o_data
);

  // Long, wide delays hold more than 4,096 bits, so they run as a circular
  // buffer in the 1R1W wrapper. Reset delays carry control bits and stay short.
  localparam bit USE_RAM = !RESET && N >= 8 && W * N > 4096;

  if (N == 0) begin : g_wire
    assign o_data = i_data;

  end else if (USE_RAM) begin : g_ram
    localparam int DEPTH = 1 << $clog2(N);
    localparam int ADDR_W = $clog2(DEPTH);

    logic [ADDR_W-1:0] waddr_r;
    logic [ADDR_W-1:0] raddr;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) waddr_r <= '0;
      else waddr_r <= waddr_r + ADDR_W'(1);
    end

    assign raddr = waddr_r - ADDR_W'(N - 1);

    gsv_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_wen  (i_rst_n),
        .i_waddr(waddr_r),
        .i_wdata(i_data),
        .i_ren  (i_rst_n),
        .i_raddr(raddr),
        .o_rdata(o_data)
    );

    a_depth :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) waddr_r - raddr == ADDR_W'(N - 1));

  end else begin : g_pipe
    // Packed, because layout synthesis counts an unpacked line as an array
    // against its limit of 4,096 bits.
    logic [N-1:0][W-1:0] pipe_r;

    if (RESET) begin : g_reset
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          pipe_r <= '0;
        end else begin
          pipe_r[0] <= i_data;
          for (int k = 1; k < N; k++) pipe_r[k] <= pipe_r[k-1];
        end
      end
    end else begin : g_plain
      always_ff @(posedge i_clk) begin
        pipe_r[0] <= i_data;
        for (int k = 1; k < N; k++) pipe_r[k] <= pipe_r[k-1];
      end
    end

    assign o_data = pipe_r[N-1];
  end

endmodule
