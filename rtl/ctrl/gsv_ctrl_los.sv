// =============================================================================
// gsv_ctrl_los.sv : loss-of-signal detector
// =============================================================================

module gsv_ctrl_los
  import gsv_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic               i_blk_start,
    input logic               i_power_valid,
    input logic [POWER_W-1:0] i_power_x,
    input logic [POWER_W-1:0] i_power_y,
    input logic               i_adc_gap,
    input logic [POWER_W-1:0] i_thresh,
    input logic [        7:0] i_blocks,

    output logic o_los,
    output logic o_enter,
    output logic o_exit
);

  logic       low_block;
  logic [7:0] low_count_r;
  logic [7:0] gap_count_r;
  logic       gap_all_r;
  logic       started_r;
  logic       los_r;
  logic       enter_r;
  logic       exit_r;
  logic       los_nxt;

  assign low_block = (i_power_x < i_thresh) && (i_power_y < i_thresh);

  // ---------------------------------------------------------------------------
  // Low-power and gap blocks in a row
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_count_r <= '0;
    end else if (i_power_valid) begin
      if (!low_block) begin
        low_count_r <= '0;
      end else if (low_count_r != '1) begin
        low_count_r <= low_count_r + 1'b1;
      end
    end
  end

  // adc_gap trails its beat by one cycle, so the last beat of a block is read
  // with the next block start. The first block after reset starts with
  // gap_all_r low and never counts.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r   <= 1'b0;
      gap_all_r   <= 1'b0;
      gap_count_r <= '0;
    end else if (i_blk_start) begin
      started_r <= 1'b1;
      gap_all_r <= started_r;
      if (!(gap_all_r && i_adc_gap)) begin
        gap_count_r <= '0;
      end else if (gap_count_r != '1) begin
        gap_count_r <= gap_count_r + 1'b1;
      end
    end else begin
      gap_all_r <= gap_all_r && i_adc_gap;
    end
  end

  // ---------------------------------------------------------------------------
  // LOS state
  // ---------------------------------------------------------------------------
  always_comb begin
    los_nxt = los_r;
    if (i_blocks == '0) begin
      los_nxt = 1'b0;
    end else if (!los_r) begin
      los_nxt = (low_count_r >= i_blocks) || (gap_count_r >= i_blocks);
    end else begin
      los_nxt = (low_count_r != '0) || (gap_count_r != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      los_r   <= 1'b0;
      enter_r <= 1'b0;
      exit_r  <= 1'b0;
    end else begin
      los_r   <= los_nxt;
      enter_r <= los_nxt && !los_r;
      exit_r  <= !los_nxt && los_r;
    end
  end

  assign o_los   = los_r;
  assign o_enter = enter_r;
  assign o_exit  = exit_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_enter_exit_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_enter && o_exit));

  a_enter_on_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_enter |-> o_los);

  a_exit_on_fall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_exit |-> !o_los);
`endif

endmodule
