// =============================================================================
// gsv_cdc_buffer.sv : 1R1W row buffer, RAM or flops by depth
// =============================================================================

module gsv_cdc_buffer #(
    parameter int DEPTH   = 64,
    parameter int WIDTH   = 64,
    parameter bit USE_RAM = 1'b1
) (
    input  logic                     i_clk,
    input  logic                     i_wen,
    input  logic [$clog2(DEPTH)-1:0] i_waddr,
    input  logic [        WIDTH-1:0] i_wdata,
    input  logic                     i_ren,
    input  logic [$clog2(DEPTH)-1:0] i_raddr,
    output logic [        WIDTH-1:0] o_rdata
);

  /* verilator lint_off UNUSEDPARAM */  // read by callers
  localparam int LATENCY = 1;
  /* verilator lint_on UNUSEDPARAM */

  if (USE_RAM) begin : g_ram

    gsv_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_wen  (i_wen),
        .i_waddr(i_waddr),
        .i_wdata(i_wdata),
        .i_ren  (i_ren),
        .i_raddr(i_raddr),
        .o_rdata(o_rdata)
    );

  end else begin : g_flops

    // Rows are separate registers so that synthesis sees no memory array
    logic [DEPTH-1:0][WIDTH-1:0] row_r;
    logic [WIDTH-1:0]            rdata_r;

    for (genvar r = 0; r < DEPTH; r++) begin : g_row
      always_ff @(posedge i_clk) begin
        if (i_wen && (32'(i_waddr) == r)) row_r[r] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_ren) rdata_r <= row_r[i_raddr];
    end

    assign o_rdata = rdata_r;

  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_waddr_range :
  assert property (@(posedge i_clk) i_wen |-> (32'(i_waddr) < DEPTH));
  a_raddr_range :
  assert property (@(posedge i_clk) i_ren |-> (32'(i_raddr) < DEPTH));

endmodule
