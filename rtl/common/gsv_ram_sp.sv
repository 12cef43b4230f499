// =============================================================================
// gsv_ram_sp.sv : single-port RAM wrapper
// =============================================================================

module gsv_ram_sp #(
    parameter int DEPTH = 2048,
    parameter int WIDTH = 32
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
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
  localparam int MACRO_SEL = (BITS <= 4096) ? 0 :
                             (DEPTH >= 1024) ? 1 :
                             (DEPTH >= 128 && WIDTH >= 64) ? 2 :
                             (DEPTH >= 128) ? 3 : 4;
  localparam int MACRO_DEPTH = (MACRO_SEL == 1) ? 2048 :
                               (MACRO_SEL == 2) ? 256 :
                               (MACRO_SEL == 3) ? 256 : 64;
  localparam int MACRO_WIDTH = (MACRO_SEL == 1) ? 39 :
                               (MACRO_SEL == 2) ? 256 :
                               (MACRO_SEL == 3) ? 32 : 256;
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
      if (i_en && i_we) mem_r[i_addr] <= i_wdata;
    end

    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) rdata_r <= mem_r[i_addr];
    end

    assign o_rdata = rdata_r;

  end else begin : g_macro

    // -------------------------------------------------------------------------
    // Macro tiles
    // -------------------------------------------------------------------------
    logic [PAD_W-1:0] wdata_pad;
    logic [ROWS-1:0][PAD_W-1:0] rdata_row;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] row_r;
    logic [MACRO_ADDR_W-1:0] macro_addr;

    assign wdata_pad = PAD_W'(i_wdata);

    if (ROWS > 1) begin : g_rows
      assign row = ROW_W'(i_addr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign row = '0;
    end

    if (ADDR_W >= MACRO_ADDR_W) begin : g_addr_full
      assign macro_addr = i_addr[MACRO_ADDR_W-1:0];
    end else begin : g_addr_short
      assign macro_addr = MACRO_ADDR_W'(i_addr);
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic ce;
      assign ce = i_en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (MACRO_SEL == 1) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_SEL == 2) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_SEL == 3) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // Row select for the read mux, held between reads like the macros
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) row_r <= row;
    end

    /* verilator lint_off UNUSEDSIGNAL */  // padding columns are never read
    logic [PAD_W-1:0] rdata_sel;
    /* verilator lint_on UNUSEDSIGNAL */
    always_comb begin
      rdata_sel = rdata_row[0];
      for (int r = 1; r < ROWS; r++) begin
        if (row_r == ROW_W'(r)) rdata_sel = rdata_row[r];
      end
    end
    assign o_rdata = rdata_sel[WIDTH-1:0];

  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_addr_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, i_addr}));
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH));

endmodule
