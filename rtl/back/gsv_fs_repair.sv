// =============================================================================
// gsv_fs_repair.sv : pilot error queue and applied quadrant per slot
// =============================================================================

module gsv_fs_repair #(
    parameter int P = 16,
    parameter int DEPTH = 32,
    parameter int SOFT_W = 5,
    parameter int MARGIN = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_repair_en,
    input logic [$clog2((P + 32) / 32 + 1)-1:0] i_push_count,
    input logic [(P + 32) / 32-1:0][1:0][1:0] i_push_error,
    input logic [(P + 32) / 32-1:0][1:0][1:0][SOFT_W-1:0] i_push_distance,
    input logic [(P + 32) / 32-1:0][1:0][1:0] i_push_net,
    input logic i_valid,
    input logic [$clog2((P + 32) / 32 + 1)-1:0] i_pop_count,
    input logic [P:0][$clog2((P + 32) / 32 + 1)-1:0] i_order,
    input logic i_lock,
    input logic [1:0] i_reload,
    input logic [1:0][1:0] i_reload_quadrant,
    output logic [1:0][P:0][1:0] o_quadrant,
    output logic [1:0][1:0] o_applied,
    output logic o_slip,
    output logic o_pair_error,
    output logic [1:0][$clog2((P + 32) / 32 + 1)-1:0] o_unmatched
);

  localparam int SLOTS = P + 1;
  localparam int SEGMENTS = (SLOTS + 31) / 32;
  localparam int ORD_W = $clog2(SEGMENTS + 1);
  localparam int ADDR_W = $clog2(DEPTH);

  typedef struct packed {
    logic [1:0][1:0]             error;
    logic [1:0][1:0][SOFT_W-1:0] distance;
    logic [1:0][1:0]             net;
  } entry_t;

  // ---------------------------------------------------------------------------
  // Queue
  // ---------------------------------------------------------------------------
  entry_t [DEPTH-1:0] queue_r;
  logic   [ ADDR_W:0] write_r;
  logic   [ ADDR_W:0] read_r;
  logic   [ ADDR_W:0] fill;

  assign fill = write_r - read_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SEGMENTS; k++) begin
      if (ORD_W'(k) < i_push_count) begin
        queue_r[ADDR_W'(write_r+(ADDR_W+1)'(k))] <= '{
            error: i_push_error[k],
            distance: i_push_distance[k],
            net: i_push_net[k]
        };
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Soft margins of each pair
  // ---------------------------------------------------------------------------
  // The pair sum of the distances to the boundary toward A must exceed MARGIN
  // before a pair may move A. Two noisy pilots that both just cross the boundary
  // decide the same wrong quadrant far more often than they clear the margin.
  logic [1:0][SEGMENTS-1:0][1:0] clear;

  always_comb begin
    for (int o = 0; o < 2; o++) begin
      for (int k = 0; k < SEGMENTS; k++) begin
        logic [1:0][SOFT_W-1:0] first;
        logic [1:0][SOFT_W-1:0] second;
        first  = queue_r[ADDR_W'(read_r+(ADDR_W+1)'(k))].distance[o];
        second = queue_r[ADDR_W'(read_r+(ADDR_W+1)'(k+1))].distance[o];
        for (int side = 0; side < 2; side++) begin
          clear[o][k][side] = (SOFT_W + 1)'(first[side]) + (SOFT_W + 1)'(second[side]) >
                              (SOFT_W + 1)'(MARGIN);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pairs of successive pilots
  // ---------------------------------------------------------------------------
  logic [1:0][         1:0]      applied_r;
  logic [1:0][  SEGMENTS:0][1:0] stage;
  logic [1:0][SEGMENTS-1:0]      repair;
  logic [1:0][SEGMENTS-1:0]      pair_error;
  logic [1:0][SEGMENTS-1:0]      unmatched;
  logic [1:0]                    reload_change;

  always_comb begin
    for (int o = 0; o < 2; o++) begin
      stage[o][0] = i_reload[o] ? i_reload_quadrant[o] : applied_r[o];
      reload_change[o] = i_valid && i_reload[o] && !i_lock &&
                         (i_reload_quadrant[o] != applied_r[o]);
      for (int k = 0; k < SEGMENTS; k++) begin
        logic [1:0] error;
        logic [1:0] net;
        logic [1:0] next_error;
        logic live;
        logic pair;
        logic [1:0] delta;
        logic [1:0] away;
        logic confident;
        error = queue_r[ADDR_W'(read_r+(ADDR_W+1)'(k))].error[o];
        net = queue_r[ADDR_W'(read_r+(ADDR_W+1)'(k))].net[o];
        next_error = queue_r[ADDR_W'(read_r+(ADDR_W+1)'(k+1))].error[o];
        live = i_valid && (ORD_W'(k) < i_pop_count);
        pair = live && ((ADDR_W + 1)'(k + 1) < fill) && (error == next_error);
        away = stage[o][k] - error;
        case (away)
          2'd1:    confident = clear[o][k][0];
          2'd3:    confident = clear[o][k][1];
          default: confident = &clear[o][k];
        endcase
        pair_error[o][k] = pair && (error != stage[o][k]) && confident;
        repair[o][k] = pair_error[o][k] && i_repair_en;
        stage[o][k+1] = repair[o][k] ? error : stage[o][k];
        delta = stage[o][k+1] - stage[o][k];
        // A step of +1 turns the symbols back by a quarter, so it is matched by a delta of 3
        unmatched[o][k] = live && (net != 2'd0) && (delta + net != 2'd0);
      end
    end
  end

  always_comb begin
    for (int o = 0; o < 2; o++) begin
      for (int s = 0; s < SLOTS; s++) o_quadrant[o][s] = stage[o][i_order[s]];
      o_unmatched[o] = '0;
      for (int k = 0; k < SEGMENTS; k++) o_unmatched[o] = o_unmatched[o] + ORD_W'(unmatched[o][k]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r   <= '0;
      read_r    <= '0;
      applied_r <= '0;
    end else begin
      write_r <= write_r + (ADDR_W + 1)'(i_push_count);
      if (i_valid) begin
        read_r <= read_r + (ADDR_W + 1)'(i_pop_count);
        for (int o = 0; o < 2; o++) applied_r[o] <= stage[o][i_pop_count];
      end
    end
  end

  assign o_applied    = applied_r;
  assign o_slip       = (|repair) || (|reload_change);
  assign o_pair_error = |pair_error;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill + (ADDR_W + 1)'(i_push_count) <= (ADDR_W + 1)'(DEPTH));
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (ADDR_W + 1)'(i_pop_count) <= fill);
  if ((1 << ORD_W) - 1 > SEGMENTS) begin : g_count_check
    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(i_push_count) <= SEGMENTS && 32'(i_pop_count) <= SEGMENTS);
  end
  a_repair_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |repair |-> i_repair_en);

endmodule
