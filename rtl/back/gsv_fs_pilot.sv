// =============================================================================
// gsv_fs_pilot.sv : pilot quadrant errors and step sums per interval
// =============================================================================

module gsv_fs_pilot #(
    parameter int P = 16
) (
    input  logic                                                                     i_clk,
    input  logic                                                                     i_rst_n,
    input  logic                                                                     i_valid,
    input  logic                                                                     i_restart,
    input  logic [                          P:0]                                     i_pilot,
    input  logic [                          1:0][                          P:0][1:0] i_ref,
    input  logic [                          1:0][                          P:0][1:0] i_decision,
    input  logic [                          1:0][                          P:0][1:0] i_step,
    output logic                                                                     o_valid,
    output logic [$clog2((P + 32) / 32 + 1)-1:0]                                     o_count,
    output logic [            (P + 32) / 32-1:0][                          1:0][1:0] o_error,
    output logic [            (P + 32) / 32-1:0][                          1:0][1:0] o_net,
    output logic [                          P:0][$clog2((P + 32) / 32 + 1)-1:0]      o_order,
    output logic [                          1:0][                          7:0]      o_flagged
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
  logic                          valid_r;
  logic                          restart_r;
  logic [SEGMENTS-1:0]           has_r;
  logic [SEGMENTS-1:0][1:0][1:0] error_r;
  logic [SEGMENTS-1:0][1:0][1:0] upto_r;
  logic [SEGMENTS-1:0][1:0][1:0] total_r;
  logic [SEGMENTS-1:0][1:0][5:0] flagged_r;
  logic [   SLOTS-1:0]           inclusive_r;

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
      logic            seen;
      logic [1:0][1:0] decision;
      logic [1:0][1:0] reference;
      logic [1:0][1:0] upto;
      logic [1:0][1:0] total;
      logic [1:0][5:0] flagged;
      seen      = 1'b0;
      decision  = '0;
      reference = '0;
      upto      = '0;
      total     = '0;
      flagged   = '0;
      for (int s = g * SEGMENT; s < (g + 1) * SEGMENT && s < SLOTS; s++) begin
        for (int o = 0; o < 2; o++) begin
          if (i_pilot[s]) begin
            decision[o]  = decision[o] | i_decision[o][s];
            reference[o] = reference[o] | i_ref[o][s];
          end
          if (!seen) upto[o] = upto[o] + i_step[o][s];
          total[o]   = total[o] + i_step[o][s];
          flagged[o] = flagged[o] + 6'(i_step[o][s] != 2'd0);
        end
        seen = seen | i_pilot[s];
        inclusive_r[s] <= seen;
      end
      for (int o = 0; o < 2; o++) error_r[g][o] <= decision[o] - reference[o];
      upto_r[g]    <= upto;
      total_r[g]   <= total;
      flagged_r[g] <= flagged;
    end
  end

  // ---------------------------------------------------------------------------
  // Pilots in order, interval step sums
  // ---------------------------------------------------------------------------
  logic [1:0][1:0] carry_r;
  logic [1:0][1:0] carry_nxt;

  always_comb begin
    logic [ORD_W-1:0] k;
    logic [1:0][1:0] carry;
    carry   = restart_r ? '0 : carry_r;
    k       = '0;
    o_error = '0;
    o_net   = '0;
    for (int g = 0; g < SEGMENTS; g++) begin
      for (int s = g * SEGMENT; s < (g + 1) * SEGMENT && s < SLOTS; s++) begin
        o_order[s] = k + ORD_W'(inclusive_r[s]);
      end
      if (has_r[g]) begin
        for (int o = 0; o < 2; o++) begin
          o_error[k][o] = error_r[g][o];
          o_net[k][o]   = carry[o] + upto_r[g][o];
          carry[o]      = total_r[g][o] - upto_r[g][o];
        end
        k = k + ORD_W'(1);
      end else begin
        for (int o = 0; o < 2; o++) carry[o] = carry[o] + total_r[g][o];
      end
    end
    o_count   = k;
    carry_nxt = carry;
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
