// =============================================================================
// gsv_ctrl_apb.sv : APB4 slave with fixed wait states per window
// =============================================================================

module gsv_ctrl_apb
  import gsv_ctrl_pkg::*;
  import gsv_cdc_pkg::*;
  import gsv_back_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  addr_t       i_paddr,
    input  word_t       i_pwdata,
    input  logic  [3:0] i_pstrb,
    output word_t       o_prdata,
    output logic        o_pready,
    output logic        o_pslverr,

    // datapath in soft reset
    input logic i_dp_busy,

    output logic              o_reg_valid,
    output logic              o_reg_write,
    output logic  [REG_W-1:0] o_reg_index,
    output word_t             o_reg_wdata,
    output logic  [      3:0] o_reg_strb,
    input  word_t             i_reg_rdata,
    input  logic              i_reg_err,

    output logic [SCAN_ADDR_W-1:0] o_scan_raddr,
    input  logic [     SCAN_W-1:0] i_scan_rdata,

    output logic                    o_snap_req,
    output logic  [SNAP_ADDR_W-1:0] o_snap_addr,
    input  logic                    i_snap_ack,
    input  logic                    i_snap_err,
    input  word_t                   i_snap_rdata
);

  typedef enum logic [1:0] {
    APB_IDLE = 2'd0,
    APB_WAIT = 2'd1,
    APB_DONE = 2'd2
  } apb_state_e;

  typedef enum logic [1:0] {
    WIN_REG  = 2'd0,
    WIN_SCAN = 2'd1,
    WIN_SNAP = 2'd2,
    WIN_NONE = 2'd3
  } window_e;

  localparam int COUNT_W = 2;

  apb_state_e                   state_r;
  apb_state_e                   state_nxt;
  window_e                      window_r;
  window_e                      window_nxt;
  logic       [    COUNT_W-1:0] count_r;
  logic       [    COUNT_W-1:0] count_nxt;
  word_t                        rdata_r;
  word_t                        rdata_nxt;
  logic                         err_r;
  logic                         err_nxt;
  logic       [SCAN_ADDR_W-1:0] scan_raddr_r;
  logic       [SCAN_ADDR_W-1:0] scan_raddr_nxt;
  logic                         snap_req_r;
  logic                         snap_req_nxt;
  logic       [SNAP_ADDR_W-1:0] snap_addr_r;
  logic       [SNAP_ADDR_W-1:0] snap_addr_nxt;

  logic                         access;
  window_e                      window;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  assign access = i_psel && i_penable && (state_r == APB_IDLE);

  always_comb begin
    if (i_paddr[17:16] == 2'b01) begin
      window = WIN_SNAP;
    end else if (i_paddr[17:12] != '0) begin
      window = WIN_NONE;
    end else if (i_paddr[11]) begin
      window = WIN_SCAN;
    end else begin
      window = WIN_REG;
    end
  end

  assign o_reg_valid = access && (window == WIN_REG);
  assign o_reg_write = i_pwrite;
  assign o_reg_index = i_paddr[REG_W+1:2];
  assign o_reg_wdata = i_pwdata;
  assign o_reg_strb  = i_pstrb;

  // ---------------------------------------------------------------------------
  // Transfer state
  // ---------------------------------------------------------------------------
  always_comb begin
    state_nxt      = state_r;
    window_nxt     = window_r;
    count_nxt      = count_r;
    rdata_nxt      = rdata_r;
    err_nxt        = err_r;
    scan_raddr_nxt = scan_raddr_r;
    snap_req_nxt   = 1'b0;
    snap_addr_nxt  = snap_addr_r;

    case (state_r)
      APB_IDLE: begin
        rdata_nxt = '0;
        err_nxt   = 1'b0;
        if (access) begin
          window_nxt = window;
          case (window)
            WIN_REG: begin
              state_nxt = APB_DONE;
              err_nxt   = i_reg_err;
              rdata_nxt = (i_pwrite || i_reg_err) ? '0 : i_reg_rdata;
            end
            WIN_SCAN: begin
              state_nxt      = APB_WAIT;
              count_nxt      = COUNT_W'(SCAN_WAIT - 2);
              err_nxt        = i_pwrite || i_dp_busy;
              scan_raddr_nxt = i_paddr[SCAN_ADDR_W+1:2];
            end
            WIN_SNAP: begin
              state_nxt     = APB_WAIT;
              count_nxt     = COUNT_W'(SNAP_WAIT - 2);
              err_nxt       = i_pwrite || i_dp_busy;
              snap_req_nxt  = !i_pwrite && !i_dp_busy;
              snap_addr_nxt = i_paddr[SNAP_ADDR_W+1:2];
            end
            default: begin
              state_nxt = APB_DONE;
              err_nxt   = 1'b1;
            end
          endcase
        end
      end

      APB_WAIT: begin
        err_nxt   = err_r || i_dp_busy;
        count_nxt = count_r - 1'b1;
        if (count_r == '0) begin
          state_nxt = APB_DONE;
          if (window_r == WIN_SNAP) begin
            err_nxt   = err_nxt || !i_snap_ack || i_snap_err;
            rdata_nxt = err_nxt ? '0 : i_snap_rdata;
          end else begin
            rdata_nxt = err_nxt ? '0 : word_t'(i_scan_rdata);
          end
        end
      end

      default: begin
        state_nxt = APB_IDLE;
        rdata_nxt = '0;
        err_nxt   = 1'b0;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= APB_IDLE;
      window_r     <= WIN_REG;
      count_r      <= '0;
      rdata_r      <= '0;
      err_r        <= 1'b0;
      scan_raddr_r <= '0;
      snap_req_r   <= 1'b0;
      snap_addr_r  <= '0;
    end else begin
      state_r      <= state_nxt;
      window_r     <= window_nxt;
      count_r      <= count_nxt;
      rdata_r      <= rdata_nxt;
      err_r        <= err_nxt;
      scan_raddr_r <= scan_raddr_nxt;
      snap_req_r   <= snap_req_nxt;
      snap_addr_r  <= snap_addr_nxt;
    end
  end

  assign o_pready     = (state_r == APB_DONE);
  assign o_pslverr    = (state_r == APB_DONE) && err_r;
  assign o_prdata     = rdata_r;
  assign o_scan_raddr = scan_raddr_r;
  assign o_snap_req   = snap_req_r;
  assign o_snap_addr  = snap_addr_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // master holds the transfer until ready
  a_hold_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && i_penable && !o_pready |=> i_psel && i_penable && $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ));

  a_setup_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(i_psel) |-> !i_penable);

  a_ready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable);

  a_ready_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |=> !o_pready);

  a_error_no_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_prdata == '0);

  a_snap_req_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_snap_req |=> !o_snap_req);

  a_snap_not_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(o_snap_req) |-> $past(!i_dp_busy));

  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r inside {APB_IDLE, APB_WAIT, APB_DONE});
`endif

endmodule
