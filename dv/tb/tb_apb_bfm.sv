// =============================================================================
// tb_apb_bfm.sv : APB4 requester with read and write tasks
// =============================================================================

module tb_apb_bfm (
    input  logic        i_clk,
    input  logic        i_rst_n,
    output logic        o_psel,
    output logic        o_penable,
    output logic        o_pwrite,
    output logic [17:0] o_paddr,
    output logic [31:0] o_pwdata,
    output logic [ 3:0] o_pstrb,
    output logic [ 2:0] o_pprot,
    input  logic [31:0] i_prdata,
    input  logic        i_pready,
    input  logic        i_pslverr
);

  int unsigned timeout_cycles = 64;
  int unsigned transfers = 0;
  int unsigned errors = 0;
  int          last_waits = 0;

  initial begin
    o_psel    = 1'b0;
    o_penable = 1'b0;
    o_pwrite  = 1'b0;
    o_paddr   = '0;
    o_pwdata  = '0;
    o_pstrb   = '0;
    o_pprot   = '0;
  end

  // ---------------------------------------------------------------------------
  // One transfer
  // ---------------------------------------------------------------------------
  // With now set, the setup phase is driven at the current edge instead of
  // the next one, so a caller that has just released a reset at this edge
  // gets its transfer into the first cycle after the release.
  task automatic transfer(input logic write, input logic [17:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output logic err,
                          input bit now = 1'b0);
    int waits;
    if (!now) @(posedge i_clk);
    o_psel    <= 1'b1;
    o_penable <= 1'b0;
    o_pwrite  <= write;
    o_paddr   <= addr;
    o_pwdata  <= write ? wdata : 32'h0;
    o_pstrb   <= write ? strb : 4'h0;
    o_pprot   <= 3'b010;
    @(posedge i_clk);
    o_penable <= 1'b1;
    waits = 0;
    forever begin
      @(posedge i_clk);
      if (i_pready === 1'b1) break;
      if (i_pready !== 1'b0) begin
        $error("APB: PREADY unknown at %05h", addr);
        errors++;
      end
      waits++;
      if (waits > int'(timeout_cycles))
        $fatal(1, "APB: no PREADY after %0d cycles at %05h", waits, addr);
    end
    rdata = i_prdata;
    err   = i_pslverr;
    if ($isunknown(i_pslverr) || (!write && $isunknown(i_prdata))) begin
      $error("APB: unknown PSLVERR or PRDATA at %05h", addr);
      errors++;
    end
    if ((err || write) && i_prdata !== 32'h0) begin
      $error("APB: PRDATA %08h not zero on %s at %05h", i_prdata, err ? "an error" : "a write",
             addr);
      errors++;
    end
    last_waits = waits;
    transfers++;
    o_psel    <= 1'b0;
    o_penable <= 1'b0;
  endtask

  task automatic apb_write(input logic [17:0] addr, input logic [31:0] data, output logic err,
                           input logic [3:0] strb = 4'hF, input bit now = 1'b0);
    logic [31:0] unused;
    transfer(1'b1, addr, data, strb, unused, err, now);
  endtask

  task automatic apb_read(input logic [17:0] addr, output logic [31:0] data, output logic err,
                          input bit now = 1'b0);
    transfer(1'b0, addr, 32'h0, 4'h0, data, err, now);
  endtask

  // ---------------------------------------------------------------------------
  // Protocol checks
  // ---------------------------------------------------------------------------
  property p_stable_request;
    @(posedge i_clk) o_psel && !(o_penable && i_pready) |=> $stable(
        o_paddr
    ) && $stable(
        o_pwrite
    ) && $stable(
        o_pwdata
    ) && $stable(
        o_pstrb
    );
  endproperty
  a_stable_request :
  assert property (p_stable_request);

  a_enable_after_setup :
  assert property (@(posedge i_clk) $rose(o_penable) |-> $past(o_psel) && !$past(o_penable));

  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n && $past(!i_rst_n) |-> !i_pready);

endmodule
