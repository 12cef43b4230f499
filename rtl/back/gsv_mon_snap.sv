// =============================================================================
// gsv_mon_snap.sv : 64 KiB constellation snapshot
// =============================================================================

module gsv_mon_snap
  import gsv_pkg::*;
  import gsv_back_pkg::*;
#(
    parameter int P = 16
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_arm,
    input  logic                   i_point,
    input  logic [            7:0] i_decim,
    input  logic                   i_mimo_valid,
    input  sym_t [            P:0] i_mimo_x,
    input  sym_t [            P:0] i_mimo_y,
    input  logic                   i_cpe_valid,
    input  sym_t [            P:0] i_cpe_x,
    input  sym_t [            P:0] i_cpe_y,
    input  logic                   i_snap_req,
    input  logic [SNAP_ADDR_W-1:0] i_snap_addr,
    output logic                   o_snap_ack,
    output logic                   o_snap_err,
    output logic [           31:0] o_snap_rdata,
    output logic                   o_busy,
    output logic                   o_done
);

  localparam int BANKS = 8;
  localparam int BANK_DEPTH = 2048;
  localparam int BANK_W = $clog2(BANKS);
  localparam int ROW_W = $clog2(BANK_DEPTH);
  localparam int SLOT_W = $clog2(P + 1);
  localparam int WORDS = BANKS * BANK_DEPTH;

  // ---------------------------------------------------------------------------
  // Capture control
  // ---------------------------------------------------------------------------
  logic busy_r;
  logic point_r;
  logic [7:0] decim_r;
  logic [7:0] skip_r;
  logic [SLOT_W-1:0] slot_r;
  logic [SNAP_ADDR_W-1:0] count_r;
  logic done_r;
  logic wr_en_r;
  logic [SNAP_ADDR_W-1:0] wr_addr_r;
  logic [31:0] wr_data_r;
  logic src_valid;
  sym_t src_x;
  sym_t src_y;
  logic take;
  logic last;

  // Slot mux as a one-hot select, since slot_r never reaches the top slots
  always_comb begin
    src_valid = point_r ? i_cpe_valid : i_mimo_valid;
    src_x     = '0;
    src_y     = '0;
    for (int s = 0; s < P - 1; s++) begin
      if (slot_r == SLOT_W'(s)) begin
        src_x = point_r ? i_cpe_x[s] : i_mimo_x[s];
        src_y = point_r ? i_cpe_y[s] : i_mimo_y[s];
      end
    end
  end

  assign take = busy_r && !i_arm && src_valid && (skip_r == 8'd0);
  assign last = count_r == SNAP_ADDR_W'(WORDS - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      point_r <= 1'b0;
      decim_r <= '0;
      skip_r  <= '0;
      slot_r  <= '0;
      count_r <= '0;
      done_r  <= 1'b0;
      wr_en_r <= 1'b0;
    end else begin
      done_r  <= 1'b0;
      wr_en_r <= take;
      if (i_arm) begin
        busy_r  <= 1'b1;
        point_r <= i_point;
        decim_r <= i_decim;
        skip_r  <= '0;
        slot_r  <= '0;
        count_r <= '0;
      end else if (take) begin
        skip_r  <= decim_r;
        slot_r  <= (slot_r == SLOT_W'(P - 2)) ? '0 : slot_r + SLOT_W'(1);
        count_r <= count_r + SNAP_ADDR_W'(1);
        if (last) begin
          busy_r <= 1'b0;
          done_r <= 1'b1;
        end
      end else if (busy_r && src_valid) begin
        skip_r <= skip_r - 8'd1;
      end
    end
  end

  // Top eight bits of each 12-bit component
  always_ff @(posedge i_clk) begin
    if (take) begin
      wr_addr_r <= count_r;
      wr_data_r <= {
        src_y.im[SYM_W-1-:8], src_y.re[SYM_W-1-:8], src_x.im[SYM_W-1-:8], src_x.re[SYM_W-1-:8]
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Read port, acknowledged two cycles after the request
  // ---------------------------------------------------------------------------
  logic req_r;
  logic req_busy_r;
  logic [SNAP_ADDR_W-1:0] addr_r;
  logic rd_en;
  logic ack_r;
  logic err_r;
  logic [BANK_W-1:0] bank_r;

  // A read is refused while the capture runs in the request cycle or the next,
  // which also keeps the last capture write off the read port.
  assign rd_en = req_r && !busy_r && !req_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r <= 1'b0;
      req_busy_r <= 1'b0;
      addr_r <= '0;
      ack_r <= 1'b0;
      err_r <= 1'b0;
      bank_r <= '0;
    end else begin
      req_r <= i_snap_req;
      req_busy_r <= busy_r;
      addr_r <= i_snap_addr;
      ack_r <= req_r;
      err_r <= req_r && (busy_r || req_busy_r);
      if (rd_en) bank_r <= addr_r[SNAP_ADDR_W-1-:BANK_W];
    end
  end

  // ---------------------------------------------------------------------------
  // RAM banks
  // ---------------------------------------------------------------------------
  logic [BANKS-1:0][31:0] bank_rdata;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic write;
    logic read;
    assign write = wr_en_r && (wr_addr_r[SNAP_ADDR_W-1-:BANK_W] == BANK_W'(b));
    assign read  = rd_en && (addr_r[SNAP_ADDR_W-1-:BANK_W] == BANK_W'(b));

    gsv_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(32)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (write || read),
        .i_we   (write),
        .i_addr (write ? wr_addr_r[ROW_W-1:0] : addr_r[ROW_W-1:0]),
        .i_wdata(wr_data_r),
        .o_rdata(bank_rdata[b])
    );
  end

  assign o_snap_ack   = ack_r;
  assign o_snap_err   = err_r;
  assign o_snap_rdata = (ack_r && !err_r) ? bank_rdata[bank_r] : '0;
  assign o_busy       = busy_r;
  assign o_done       = done_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_ack_two_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snap_req |-> ##2 o_snap_ack);
  a_ack_only_after_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_snap_ack |-> $past(i_snap_req, 2));
  a_no_port_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(wr_en_r && rd_en));
  a_slot_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_r <= SLOT_W'(P - 2));
  a_done_ends_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> !o_busy);

endmodule
