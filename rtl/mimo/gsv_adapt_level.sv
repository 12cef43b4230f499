// =============================================================================
// gsv_adapt_level.sv : input level of the blind steps
// =============================================================================

module gsv_adapt_level
  import gsv_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic       i_valid,
    input smp_t [1:0] i_sample, // first sample of the beat, X and Y

    output logic [1:0] o_level  // halvings of the blind steps
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int LEVEL_BEATS = 32;
  localparam int LEVEL_RMS = 200;
  localparam int LEVEL_STEPS = 3;
  localparam int COUNT_W = $clog2(LEVEL_BEATS);
  localparam int SQ_W = 2 * SMP_W;
  localparam int SUM_W = SQ_W + 2;
  localparam int ACC_W = SUM_W + COUNT_W;
  localparam logic [ACC_W-1:0] LIMIT = ACC_W'(2 * LEVEL_RMS * LEVEL_RMS * LEVEL_BEATS);

  // ---------------------------------------------------------------------------
  // Power of the beat, X and Y
  // ---------------------------------------------------------------------------
  logic [      3:0][ SQ_W-1:0] sq_r;
  logic [      1:0][SUM_W-1:0] pol_r;
  logic [SUM_W-1:0]            beat_r;
  logic [      2:0]            valid_r;

  always_ff @(posedge i_clk) begin
    for (int a = 0; a < 2; a++) begin
      sq_r[2*a]   <= SQ_W'($signed(i_sample[a].re) * $signed(i_sample[a].re));
      sq_r[2*a+1] <= SQ_W'($signed(i_sample[a].im) * $signed(i_sample[a].im));
      pol_r[a]    <= SUM_W'(sq_r[2*a]) + SUM_W'(sq_r[2*a+1]);
    end
    beat_r <= pol_r[0] + pol_r[1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[1:0], i_valid};
  end

  // ---------------------------------------------------------------------------
  // Block sum and limits, one per doubling of the power
  // ---------------------------------------------------------------------------
  logic [  ACC_W-1:0] acc_r;
  logic [COUNT_W-1:0] count_r;
  logic               done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r   <= '0;
      count_r <= '0;
      done_r  <= 1'b0;
    end else begin
      done_r <= 1'b0;
      if (valid_r[2]) begin
        if (count_r == '0) acc_r <= ACC_W'(beat_r);
        else acc_r <= acc_r + ACC_W'(beat_r);
        count_r <= count_r + 1'b1;
        done_r  <= (count_r == COUNT_W'(LEVEL_BEATS - 1));
      end
    end
  end

  logic [1:0] level;

  always_comb begin
    level = '0;
    for (int m = 0; m < LEVEL_STEPS; m++) begin
      if (acc_r >= (LIMIT << m)) level = 2'(m + 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_level <= '0;
    else if (done_r) o_level <= level;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_level_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(o_level) |-> $past(done_r));

endmodule
