// =============================================================================
// gsv_out.sv : AXI4-Stream LLR output port
// =============================================================================

module gsv_out
  import gsv_pkg::*;
  import gsv_back_pkg::*;
#(
    parameter int P = 16
) (
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    input  logic                                                i_dp_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // block marks and count are not needed here
    input  sb_t                                                 i_sb,
    input  logic      [      $clog2(P + 2)-1:0]                 i_count,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [                    P:0][LLR_SLOT_W-1:0] i_llr,
    input  logic      [                    P:0]                 i_data,
    input  logic      [                    P:0]                 i_sf_last,
    input  logic                                                i_qpsk,
    input  logic                                                i_locked,
    input  out_ctrl_t                                           i_ctrl,
    output logic                                                o_drop,
    output logic                                                o_tvalid,
    input  logic                                                i_tready,
    output logic      [   LLR_SLOT_W*(P+1)-1:0]                 o_tdata,
    output logic      [(P+1)+2+$clog2(P+2)-1:0]                 o_tuser,
    output logic                                                o_tlast
);

  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int PAY_W = 6 * LLR_W;
  localparam int FIFO_DEPTH = 16;
  localparam int ENTRY_W = SLOTS * PAY_W + SLOTS + 2 + COUNT_W + 1;

  typedef struct packed {
    logic                        last;
    logic [COUNT_W-1:0]          split;
    logic                        qpsk;
    logic                        disc;
    logic [SLOTS-1:0]            mask;
    logic [SLOTS-1:0][PAY_W-1:0] payload;
  } entry_t;

  // ---------------------------------------------------------------------------
  // Packer, cleared by either reset
  // ---------------------------------------------------------------------------
  logic                          pack_rst_n;
  logic                          take;
  logic   [SLOTS-1:0][PAY_W-1:0] payload_in;
  logic                          packed_valid;
  entry_t                        packed_entry;

  assign pack_rst_n = i_rst_n && i_dp_rst_n;
  assign take       = i_sb.valid && i_locked && i_ctrl.en && i_dp_rst_n;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) payload_in[s] = i_llr[s][PAY_W-1:0];
  end

  gsv_out_pack #(
      .P    (P),
      .PAY_W(PAY_W)
  ) u_pack (
      .i_clk    (i_clk),
      .i_rst_n  (pack_rst_n),
      .i_take   (take),
      .i_data   (i_data),
      .i_sf_last(i_sf_last),
      .i_payload(payload_in),
      .i_qpsk   (i_qpsk),
      .o_valid  (packed_valid),
      .o_payload(packed_entry.payload),
      .o_mask   (packed_entry.mask),
      .o_disc   (packed_entry.disc),
      .o_qpsk   (packed_entry.qpsk),
      .o_last   (packed_entry.last),
      .o_split  (packed_entry.split)
  );

  // ---------------------------------------------------------------------------
  // FIFO write, drop and discontinuity
  // ---------------------------------------------------------------------------
  logic   write_allowed;
  logic   fifo_full;
  logic   write;
  logic   drop_r;
  logic   disc_pending_r;
  entry_t write_entry;

  assign write_allowed = i_dp_rst_n && i_ctrl.en;
  assign write         = packed_valid && write_allowed && !fifo_full;

  always_comb begin
    write_entry      = packed_entry;
    write_entry.disc = packed_entry.disc || disc_pending_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r         <= 1'b0;
      disc_pending_r <= 1'b0;
    end else begin
      drop_r <= packed_valid && write_allowed && fifo_full;
      if (write) disc_pending_r <= 1'b0;
      else if (packed_valid || !i_dp_rst_n) disc_pending_r <= 1'b1;
    end
  end

  assign o_drop = drop_r;

  // ---------------------------------------------------------------------------
  // Skid FIFO, reset by the block reset only
  // ---------------------------------------------------------------------------
  entry_t head;

  gsv_out_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_depth (i_ctrl.fifo_depth),
      .i_valid (packed_valid && write_allowed),
      .i_entry (write_entry),
      .o_full  (fifo_full),
      .o_tvalid(o_tvalid),
      .i_tready(i_tready),
      .o_entry (head)
  );

  // ---------------------------------------------------------------------------
  // Stream fields
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      o_tdata[LLR_SLOT_W*s+:LLR_SLOT_W] = LLR_SLOT_W'(head.payload[s]);
    end
  end

  assign o_tuser = {head.split, head.qpsk, head.disc, head.mask};
  assign o_tlast = head.last;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_tvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tvalid && !i_tready |=> o_tvalid);
  a_payload_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tvalid && !i_tready |=> $stable(
      o_tdata
  ) && $stable(
      o_tuser
  ) && $stable(
      o_tlast
  ));
  a_split_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tvalid |-> (32'(head.split) <= SLOTS));
  a_mask_full_or_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tvalid |-> ((head.mask & (head.mask + 1'b1)) == '0) && head.mask != '0);
  a_drop_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_drop |-> $past(fifo_full));

endmodule
