// =============================================================================
// gsv_out_fifo.sv : output skid FIFO with AXI4-Stream head
// =============================================================================

module gsv_out_fifo #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 16
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic [$clog2(DEPTH)-1:0] i_depth,
    input  logic                     i_valid,
    input  logic [        WIDTH-1:0] i_entry,
    output logic                     o_full,
    output logic                     o_tvalid,
    input  logic                     i_tready,
    output logic [        WIDTH-1:0] o_entry
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int OCC_W = $clog2(DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Occupancy, the presented beat included
  // ---------------------------------------------------------------------------
  logic [OCC_W-1:0] occupancy_r;
  logic [OCC_W-1:0] limit;
  logic             write;
  logic             pop;

  assign limit  = (i_depth == '0) ? OCC_W'(DEPTH) : OCC_W'(i_depth);
  assign o_full = occupancy_r >= limit;
  assign write  = i_valid && !o_full;
  assign pop    = o_tvalid && i_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) occupancy_r <= '0;
    else occupancy_r <= occupancy_r + OCC_W'(write) - OCC_W'(pop);
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  logic [ADDR_W-1:0] waddr_r;
  logic [ADDR_W-1:0] raddr_r;
  logic [ OCC_W-1:0] stored_r;
  logic              read;
  logic              inflight_r;
  logic [ WIDTH-1:0] rdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waddr_r    <= '0;
      raddr_r    <= '0;
      stored_r   <= '0;
      inflight_r <= 1'b0;
    end else begin
      if (write) waddr_r <= waddr_r + 1'b1;
      if (read) raddr_r <= raddr_r + 1'b1;
      stored_r   <= stored_r + OCC_W'(write) - OCC_W'(read);
      inflight_r <= read;
    end
  end

  gsv_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_wen  (write),
      .i_waddr(waddr_r),
      .i_wdata(i_entry),
      .i_ren  (read),
      .i_raddr(raddr_r),
      .o_rdata(rdata)
  );

  // ---------------------------------------------------------------------------
  // Two-entry head
  // ---------------------------------------------------------------------------
  // A read is issued only when its data will find a free head entry, counting
  // the read in flight and the beat leaving this cycle.
  logic [      1:0] held_r;
  logic [WIDTH-1:0] head_r;
  logic [WIDTH-1:0] next_r;

  assign read = (stored_r != '0) && ((2'(held_r) + 2'(inflight_r) - 2'(pop)) <= 2'd1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) held_r <= '0;
    else held_r <= held_r + 2'(inflight_r) - 2'(pop);
  end

  always_ff @(posedge i_clk) begin
    case (held_r)
      2'd0: if (inflight_r) head_r <= rdata;
      2'd1: begin
        if (pop && inflight_r) head_r <= rdata;
        else if (inflight_r) next_r <= rdata;
      end
      default: begin
        if (pop) head_r <= next_r;
        if (pop && inflight_r) next_r <= rdata;
      end
    endcase
  end

  assign o_tvalid = held_r != '0;
  assign o_entry  = head_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occupancy_r <= OCC_W'(DEPTH));
  a_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      occupancy_r == stored_r + OCC_W'(inflight_r) + OCC_W'(held_r));
  a_head_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(held_r == 2'd2 && inflight_r && !pop));
  a_held_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r <= 2'd2);
  a_tvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tvalid && !i_tready |=> o_tvalid);
  a_entry_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tvalid && !i_tready |=> $stable(
      o_entry
  ));

endmodule
