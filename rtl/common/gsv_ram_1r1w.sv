// =============================================================================
// gsv_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module gsv_ram_1r1w #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64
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
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int BITS = DEPTH * WIDTH;

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------
  localparam int MACRO_SEL = (BITS <= 4096) ? 0 : (DEPTH > 64) ? 1 : (DEPTH > 32) ? 2 : 3;
  localparam int MACRO_DEPTH = (MACRO_SEL == 1) ? 128 : (MACRO_SEL == 2) ? 64 : 32;
  localparam int MACRO_WIDTH = (MACRO_SEL == 3) ? 46 : 64;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PAD_W = COLS * MACRO_WIDTH;

  if (MACRO_SEL == 0) begin : g_flops

    // -------------------------------------------------------------------------
    // Flop array
    // -------------------------------------------------------------------------
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_wen) mem_r[i_waddr] <= i_wdata;
    end

    always_ff @(posedge i_clk) begin
      if (i_ren) rdata_r <= mem_r[i_raddr];
    end

    assign o_rdata = rdata_r;

  end else begin : g_macro

    // -------------------------------------------------------------------------
    // Macro tiles
    // -------------------------------------------------------------------------
    logic [PAD_W-1:0] wdata_pad;
    logic [ROWS-1:0][PAD_W-1:0] rdata_row;
    logic [ROW_W-1:0] wrow;
    logic [ROW_W-1:0] rrow;
    logic [ROW_W-1:0] rrow_r;
    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [MACRO_ADDR_W-1:0] macro_raddr;

    assign wdata_pad = PAD_W'(i_wdata);

    if (ROWS > 1) begin : g_rows
      assign wrow = ROW_W'(i_waddr >> MACRO_ADDR_W);
      assign rrow = ROW_W'(i_raddr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign wrow = '0;
      assign rrow = '0;
    end

    if (ADDR_W >= MACRO_ADDR_W) begin : g_addr_full
      assign macro_waddr = i_waddr[MACRO_ADDR_W-1:0];
      assign macro_raddr = i_raddr[MACRO_ADDR_W-1:0];
    end else begin : g_addr_short
      assign macro_waddr = MACRO_ADDR_W'(i_waddr);
      assign macro_raddr = MACRO_ADDR_W'(i_raddr);
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic wen;
      logic ren;
      assign wen = i_wen && (wrow == ROW_W'(r));
      assign ren = i_ren && (rrow == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (MACRO_SEL == 1) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (i_clk),
              .wen_in   (wen),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (i_clk),
              .ren_in   (ren),
              .raddr_in (macro_raddr),
              .rdata_out(rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_SEL == 2) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (i_clk),
              .wen_in   (wen),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (i_clk),
              .ren_in   (ren),
              .raddr_in (macro_raddr),
              .rdata_out(rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (i_clk),
              .wen_in   (wen),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (i_clk),
              .ren_in   (ren),
              .raddr_in (macro_raddr),
              .rdata_out(rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // Row select for the read mux, held between reads like the macros
    always_ff @(posedge i_clk) begin
      if (i_ren) rrow_r <= rrow;
    end

    /* verilator lint_off UNUSEDSIGNAL */  // padding columns are never read
    logic [PAD_W-1:0] rdata_sel;
    /* verilator lint_on UNUSEDSIGNAL */
    always_comb begin
      rdata_sel = rdata_row[0];
      for (int r = 1; r < ROWS; r++) begin
        if (rrow_r == ROW_W'(r)) rdata_sel = rdata_row[r];
      end
    end
    assign o_rdata = rdata_sel[WIDTH-1:0];

  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_waddr_known :
  assert property (@(posedge i_clk) i_wen |-> !$isunknown(i_waddr));
  a_raddr_known :
  assert property (@(posedge i_clk) i_ren |-> !$isunknown(i_raddr));
  a_waddr_range :
  assert property (@(posedge i_clk) i_wen |-> (32'(i_waddr) < DEPTH));
  a_raddr_range :
  assert property (@(posedge i_clk) i_ren |-> (32'(i_raddr) < DEPTH));

endmodule
