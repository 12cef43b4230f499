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
  bit     have_set = 1'b0;
  bit     have_last = 1'b0;
  logic   block_set = 1'b0;
  longint blocks = 0;
  longint flips = 0;
  longint errors = 0;
  longint flip_blocks      [$];

  // Only valid beats carry the set of their data, so a block takes the set of
  // its first valid beat. Checking starts at the first block start after each
  // datapath reset.
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed     <= 1'b0;
      have_set  <= 1'b0;
      have_last <= 1'b0;
    end else begin
      if (i_blk_start === 1'b1) begin
        armed  <= 1'b1;
        blocks <= blocks + 1;
      end
      if ((armed || i_blk_start === 1'b1) && i_valid === 1'b1) begin
        if (i_blk_start === 1'b1 || !have_set) begin
          // block count of each change, this block included
          if (have_last && i_set !== block_set) begin
            flips <= flips + 1;
            flip_blocks.push_back(i_blk_start === 1'b1 ? blocks + 1 : blocks);
          end
          block_set <= i_set;
          have_set  <= 1'b1;
          have_last <= 1'b1;
        end else if (i_set !== block_set) begin
          errors <= errors + 1;
          if (errors < 4)
            $error("%s: beat of set %b inside a block of set %b", NAME, i_set, block_set);
        end
      end else if (i_blk_start === 1'b1) begin
        have_set <= 1'b0;
      end
    end
  end

endmodule
