// =============================================================================
// gsv_fs_pilot.sv : pilot quadrant errors and step sums per interval
// =============================================================================

module gsv_fs_pilot #(
    parameter int P = 16,
    parameter int SOFT_W = 5
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic i_restart,
    input logic [P:0] i_pilot,
    input logic [1:0][P:0][1:0] i_ref,
    input logic [1:0][P:0][1:0] i_decision,
    input logic [1:0][P:0][1:0][SOFT_W-1:0] i_distance,
    input logic [1:0][P:0][1:0] i_step,
    output logic o_valid,
    output logic [$clog2((P + 32) / 32 + 1)-1:0] o_count,
    output logic [(P + 32) / 32-1:0][1:0][1:0] o_error,
    output logic [(P + 32) / 32-1:0][1:0][1:0][SOFT_W-1:0] o_distance,
    output logic [(P + 32) / 32-1:0][1:0][1:0] o_net,
    output logic [P:0][$clog2((P + 32) / 32 + 1)-1:0] o_order,
    output logic [1:0][7:0] o_flagged
);

  localparam int SLOTS = P + 1;
  localparam int SEGMENT = 32;
  localparam int SEGMENTS = (SLOTS + SEGMENT - 1) / SEGMENT;
  localparam int ORD_W = $clog2(SEGMENTS + 1);

  // Pilots are at least MIN_PILOT_N = 32 symbols apart and the header is longer,
  // so every 32-slot segment holds at most one pilot and no prefix network is
  // needed to put the pilots of a beat in order.

  // ---------------------------------------------------------------------------
  // Per segment, first stage
  // ---------------------------------------------------------------------------
  logic                                      valid_r;
  logic                                      restart_r;
  logic [SEGMENTS-1:0]                       has_r;
  logic [SEGMENTS-1:0][1:0][1:0]             error_r;
  logic [SEGMENTS-1:0][1:0][1:0][SOFT_W-1:0] distance_r;
  logic [SEGMENTS-1:0][1:0][1:0]             upto_r;
  logic [SEGMENTS-1:0][1:0][1:0]             total_r;
  logic [SEGMENTS-1:0][1:0][5:0]             flagged_r;
  logic [   SLOTS-1:0]                       inclusive_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= 1'b0;
      restart_r <= 1'b0;
      has_r     <= '0;
    end else begin
      valid_r   <= i_valid;
      restart_r <= i_restart;
      for (int g = 0; g < SEGMENTS; g++) begin
        logic any;
        any = 1'b0;
        for (int s = g * SEGMENT; s < (g + 1) * SEGMENT && s < SLOTS; s++) any |= i_pilot[s];
        has_r[g] <= i_valid && any;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < SEGMENTS; g++) begin
      logic                        seen;
      logic [1:0][1:0]             decision;
      logic [1:0][1:0]             reference;
      logic [1:0][1:0][SOFT_W-1:0] distance;
      logic [1:0][1:0]             upto;
      logic [1:0][1:0]             total;
      logic [1:0][5:0]             flagged;
      seen      = 1'b0;
      decision  = '0;
      reference = '0;
      distance  = '0;
      upto      = '0;
      total     = '0;
      flagged   = '0;
      for (int s = g * SEGMENT; s < (g + 1) * SEGMENT && s < SLOTS; s++) begin
        for (int o = 0; o < 2; o++) begin
          if (i_pilot[s]) begin
            decision[o]  = decision[o] | i_decision[o][s];
            reference[o] = reference[o] | i_ref[o][s];
            distance[o]  = distance[o] | i_distance[o][s];
          end
          if (!seen) upto[o] = upto[o] + i_step[o][s];
          total[o]   = total[o] + i_step[o][s];
          flagged[o] = flagged[o] + 6'(i_step[o][s] != 2'd0);
        end
        seen = seen | i_pilot[s];
        inclusive_r[s] <= seen;
      end
      for (int o = 0; o < 2; o++) error_r[g][o] <= decision[o] - reference[o];
      distance_r[g]    <= distance;
      upto_r[g]    <= upto;
      total_r[g]   <= total;
      flagged_r[g] <= flagged;
    end
  end

  // ---------------------------------------------------------------------------
  // Pilots in order, interval step sums
  // ---------------------------------------------------------------------------
  logic [         1:0][      1:0]      carry_r;
  logic [         1:0][      1:0]      carry_nxt;

  // Steps are summed mod 4 from the start of the beat. A pilot in segment g
  // sits at the running sum T_g + upto_g, and the net step of its interval is
  // the difference from the previous pilot, or from the carry for the first.
  logic [SEGMENTS-1:0][ORD_W-1:0]      rank;
  logic [SEGMENTS-1:0][      1:0][1:0] at_pilot;
  logic [SEGMENTS-1:0][      1:0][1:0] pilot_at;
  logic [         1:0][      1:0]      carry_in;
  logic [         1:0][      1:0]      sum_all;
  logic [         1:0][      1:0]      last_at;
  logic                                any_pilot;

  always_comb begin
    logic [1:0][1:0] running;
    logic [ORD_W-1:0] pilots;
    carry_in = restart_r ? '0 : carry_r;
    running = '0;
    pilots = '0;
    last_at = '0;
    any_pilot = 1'b0;
    for (int g = 0; g < SEGMENTS; g++) begin
      rank[g] = pilots;
      for (int o = 0; o < 2; o++) at_pilot[g][o] = running[o] + upto_r[g][o];
      if (has_r[g]) begin
        last_at   = at_pilot[g];
        any_pilot = 1'b1;
      end
      for (int o = 0; o < 2; o++) running[o] = running[o] + total_r[g][o];
      pilots = pilots + ORD_W'(has_r[g]);
      for (int q = g * SEGMENT; q < (g + 1) * SEGMENT && q < SLOTS; q++) begin
        o_order[q] = rank[g] + ORD_W'(inclusive_r[q]);
      end
    end
    sum_all = running;
    o_count = pilots;
  end

  // Pilot j of the beat, selected by its rank
  always_comb begin
    for (int j = 0; j < SEGMENTS; j++) begin
      o_error[j] = '0;
      o_distance[j] = '0;
      pilot_at[j] = '0;
      for (int g = 0; g < SEGMENTS; g++) begin
        if (has_r[g] && rank[g] == ORD_W'(j)) begin
          o_error[j] = error_r[g];
          o_distance[j] = distance_r[g];
          pilot_at[j] = at_pilot[g];
        end
      end
    end
  end

  always_comb begin
    for (int j = 0; j < SEGMENTS; j++) begin
      for (int o = 0; o < 2; o++) begin
        if (ORD_W'(j) >= o_count) o_net[j][o] = '0;
        else if (j == 0) o_net[j][o] = carry_in[o] + pilot_at[j][o];
        else o_net[j][o] = pilot_at[j][o] - pilot_at[j-1][o];
      end
    end
    for (int o = 0; o < 2; o++) begin
      carry_nxt[o] = any_pilot ? sum_all[o] - last_at[o] : carry_in[o] + sum_all[o];
    end
  end

  always_comb begin
    for (int o = 0; o < 2; o++) begin
      o_flagged[o] = '0;
      for (int g = 0; g < SEGMENTS; g++) o_flagged[o] = o_flagged[o] + 8'(flagged_r[g][o]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) carry_r <= '0;
    else if (valid_r) carry_r <= carry_nxt;
  end

  assign o_valid = valid_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  for (genvar g = 0; g < SEGMENTS; g++) begin : g_check
    localparam int FIRST = g * SEGMENT;
    localparam int LAST = (FIRST + SEGMENT < SLOTS) ? FIRST + SEGMENT - 1 : SLOTS - 1;
    a_one_pilot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_pilot[LAST:FIRST]));
  end
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(o_count) <= SEGMENTS);
  a_idle_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !valid_r |-> has_r == '0);

endmodule
