// =============================================================================
// tb_set_check.sv : one parameter set per block on a stream
// =============================================================================

module tb_set_check #(
    parameter string NAME = "stream"
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic i_blk_start,
    input logic i_set
);

  bit     armed = 1'b0;
  logic   block_set = 1'b0;
  longint blocks = 0;
  longint flips = 0;
  longint errors = 0;

  // Armed by the first valid block start after each datapath reset, because
  // the sideband of the beats ahead of it may still hold reset values.
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed <= 1'b0;
    end else if (i_blk_start === 1'b1 && (armed || i_valid === 1'b1)) begin
      if (armed && i_set !== block_set) flips <= flips + 1;
      armed     <= 1'b1;
      block_set <= i_set;
      blocks    <= blocks + 1;
    end else if (armed && i_valid === 1'b1 && i_set !== block_set) begin
      errors <= errors + 1;
      if (errors < 4) $error("%s: beat of set %b inside a block of set %b", NAME, i_set, block_set);
    end
  end

endmodule
