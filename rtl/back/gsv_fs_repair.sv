// =============================================================================
// gsv_fs_repair.sv : pilot error queue and applied quadrant per slot
// =============================================================================

module gsv_fs_repair #(
    parameter int P = 16,
    parameter int DEPTH = 32,
    parameter int SOFT_W = 6,
    parameter int AMPLITUDE_RESET = 704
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
    output logic o_detect,
    output logic [1:0][$clog2((P + 32) / 32 + 1)-1:0] o_unmatched
);

  localparam int SLOTS = P + 1;
  localparam int SEGMENTS = (SLOTS + 31) / 32;
  localparam int ORD_W = $clog2(SEGMENTS + 1);
  localparam int ADDR_W = $clog2(DEPTH);

  localparam int PROJ_W = SOFT_W + 1;
  localparam int SAMPLE_W = SOFT_W + 1;
  localparam int AMP_W = SOFT_W + 6;
  localparam int THRESH_W = AMP_W - 5;
  localparam int WINDOW_W = SOFT_W + 5;

  typedef struct packed {
    logic [1:0][1:0][PROJ_W-1:0] projection;
    logic [1:0][1:0][PROJ_W:0]   head;
    logic [1:0][1:0]             net;
  } entry_t;

  // ---------------------------------------------------------------------------
  // Pilot projections
  // ---------------------------------------------------------------------------
  // The boundary distances of a pilot are taken in its own decision region.
  // Turned by its quadrant error e they give Re v - Im v and Re v + Im v of the
  // pilot v with its reference removed, as signed steps.
  logic [SEGMENTS-1:0][1:0][1:0][PROJ_W-1:0] push_projection;

  always_comb begin
    for (int k = 0; k < SEGMENTS; k++) begin
      for (int o = 0; o < 2; o++) begin
        logic [PROJ_W-1:0] first;
        logic [PROJ_W-1:0] second;
        first  = PROJ_W'(i_push_distance[k][o][0]);
        second = PROJ_W'(i_push_distance[k][o][1]);
        case (i_push_error[k][o])
          2'd0:    push_projection[k][o] = {second, first};
          2'd1:    push_projection[k][o] = {first, PROJ_W'(-second)};
          2'd2:    push_projection[k][o] = {PROJ_W'(-second), PROJ_W'(-first)};
          default: push_projection[k][o] = {PROJ_W'(-first), second};
        endcase
      end
    end
  end

  // Each entry also keeps its sum with the pilot pushed before it, so that a
  // window of three needs one more add when it is read.
  logic [         1:0][1:0][PROJ_W-1:0]           last_r;
  logic [SEGMENTS-1:0][1:0][       1:0][PROJ_W:0] push_head;

  always_comb begin
    for (int k = 0; k < SEGMENTS; k++) begin
      for (int o = 0; o < 2; o++) begin
        for (int side = 0; side < 2; side++) begin
          logic [PROJ_W-1:0] previous;
          previous = (k == 0) ? last_r[o][side] : push_projection[k-1][o][side];
          push_head[k][o][side] = (PROJ_W + 1)'($signed(previous)) +
              (PROJ_W + 1)'($signed(push_projection[k][o][side]));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SEGMENTS; k++) begin
      if (ORD_W'(k + 1) == i_push_count) last_r <= push_projection[k];
    end
  end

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
            projection: push_projection[k],
            head: push_head[k],
            net: i_push_net[k]
        };
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pilot amplitude
  // ---------------------------------------------------------------------------
  // A leaky sum of the two distances of the first pilot pushed on each beat
  // tracks 32 times the pilot amplitude in steps. Half of the amplitude, in
  // half steps, is the margin of the window sums. The reset value stands for
  // 22 steps (704 codes) until the first pilots arrive.
  logic                     sample_valid_r;
  logic                     leak_valid_r;
  logic [1:0][SAMPLE_W-1:0] sample_r;
  logic [1:0][     AMP_W:0] leak_r;
  logic [1:0][   AMP_W-1:0] amplitude_r;
  logic [1:0][THRESH_W-1:0] threshold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_valid_r <= 1'b0;
      leak_valid_r   <= 1'b0;
      amplitude_r    <= {2{AMP_W'(AMPLITUDE_RESET)}};
      threshold_r    <= {2{THRESH_W'(AMPLITUDE_RESET >> 5)}};
    end else begin
      sample_valid_r <= i_push_count != '0;
      leak_valid_r   <= sample_valid_r;
      for (int o = 0; o < 2; o++) begin
        if (leak_valid_r) amplitude_r[o] <= amplitude_r[o] + leak_r[o][AMP_W-1:0];
        threshold_r[o] <= THRESH_W'(amplitude_r[o] >> 5);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int o = 0; o < 2; o++) begin
      sample_r[o] <= SAMPLE_W'(i_push_distance[0][o][0]) + SAMPLE_W'(i_push_distance[0][o][1]);
      leak_r[o]   <= (AMP_W + 1)'(sample_r[o]) - (AMP_W + 1)'(amplitude_r[o] >> 4);
    end
  end

  // ---------------------------------------------------------------------------
  // Window sums of three successive pilots
  // ---------------------------------------------------------------------------
  // Slot order of toward, sign and lean: quadrant 0 moving to 1, 1 to 2, 2 to 3
  // and 3 to 0, so with applied quadrant A, slot A calls for A + 1 and slot
  // A + 1 for A - 1. Toward holds the window sums past the margin m, sign the
  // window sums past zero, and lean the sum of the first two pilots of the
  // window past zero. None depends on A, so all are formed for every window of
  // the beat.
  logic [1:0][SEGMENTS-1:0][3:0] toward;
  logic [1:0][SEGMENTS-1:0][3:0] sign;
  logic [1:0][SEGMENTS-1:0][3:0] lean;

  always_comb begin
    for (int o = 0; o < 2; o++) begin
      for (int k = 0; k < SEGMENTS; k++) begin
        logic signed [WINDOW_W-1:0] total  [2];
        logic signed [WINDOW_W-1:0] pair   [2];
        logic signed [WINDOW_W-1:0] margin;
        margin = WINDOW_W'(threshold_r[o]);
        for (int side = 0; side < 2; side++) begin
          pair[side] = WINDOW_W'($signed(queue_r[ADDR_W'(read_r+(ADDR_W+1)'(k+1))].head[o][side]));
          total[side] =
              WINDOW_W'($signed(queue_r[ADDR_W'(read_r+(ADDR_W+1)'(k))].projection[o][side])) +
              WINDOW_W'($signed(queue_r[ADDR_W'(read_r+(ADDR_W+1)'(k+2))].head[o][side]));
          toward[o][k][side] = (total[side] <<< 1) + margin < 0;
          toward[o][k][side+2] = (total[side] <<< 1) > margin;
          sign[o][k][side] = total[side] < 0;
          sign[o][k][side+2] = total[side] > 0;
          lean[o][k][side] = pair[side] < 0;
          lean[o][k][side+2] = pair[side] > 0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rule, pilot by pilot
  // ---------------------------------------------------------------------------
  logic [1:0][         1:0]      applied_r;
  logic [1:0][  SEGMENTS:0][1:0] stage;
  logic [1:0][SEGMENTS-1:0]      repair;
  logic [1:0][SEGMENTS-1:0]      detect;
  logic [1:0][SEGMENTS-1:0]      unmatched;
  logic [1:0]                    reload_change;

  always_comb begin
    for (int o = 0; o < 2; o++) begin
      stage[o][0] = i_reload[o] ? i_reload_quadrant[o] : applied_r[o];
      reload_change[o] = i_valid && i_reload[o] && !i_lock &&
                         (i_reload_quadrant[o] != applied_r[o]);
      for (int k = 0; k < SEGMENTS; k++) begin
        logic [1:0] net;
        logic [1:0] next_net;
        logic [1:0] target;
        logic [1:0] delta;
        logic live;
        logic window;
        logic up;
        logic down;
        logic up_sign;
        logic down_sign;
        logic place_up;
        logic place_down;
        logic found;
        net        = queue_r[ADDR_W'(read_r+(ADDR_W+1)'(k))].net[o];
        next_net   = queue_r[ADDR_W'(read_r+(ADDR_W+1)'(k+1))].net[o];
        live       = i_valid && (ORD_W'(k) < i_pop_count);
        window     = live && ((ADDR_W + 1)'(k + 2) < fill);
        up         = toward[o][k][stage[o][k]];
        down       = toward[o][k][stage[o][k]+2'd1];
        up_sign    = sign[o][k][stage[o][k]];
        down_sign  = sign[o][k][stage[o][k]+2'd1];
        place_up   = lean[o][k][stage[o][k]];
        place_down = lean[o][k][stage[o][k]+2'd1];

        // A flagged step before pilot k places the slip and needs only the sign
        // of the window sum. Without one, the pair of pilots k and k + 1 places
        // it, and a window whose slip a flag places one pilot later waits.
        found      = 1'b0;
        target     = stage[o][k];
        if (net == 2'd3 && up_sign && !down) begin
          found  = 1'b1;
          target = stage[o][k] + 2'd1;
        end else if (net == 2'd1 && down_sign && !up) begin
          found  = 1'b1;
          target = stage[o][k] + 2'd3;
        end else if (net == 2'd2 && up_sign && down_sign) begin
          found  = 1'b1;
          target = stage[o][k] + 2'd2;
        end else if (up && !down && place(net, next_net, 2'd1, place_up)) begin
          found  = 1'b1;
          target = stage[o][k] + 2'd1;
        end else if (down && !up && place(net, next_net, 2'd3, place_down)) begin
          found  = 1'b1;
          target = stage[o][k] + 2'd3;
        end else if (up && down && place(net, next_net, 2'd2, place_up && place_down)) begin
          found  = 1'b1;
          target = stage[o][k] + 2'd2;
        end

        detect[o][k] = window && found;
        repair[o][k] = detect[o][k] && i_repair_en;
        stage[o][k+1] = repair[o][k] ? target : stage[o][k];
        delta = stage[o][k+1] - stage[o][k];
        // A step of +1 turns the symbols back by a quarter, so it is matched by a delta of 3
        unmatched[o][k] = live && (net != 2'd0) && (delta + net != 2'd0);
      end
    end
  end

  function automatic logic place(logic [1:0] net, logic [1:0] next_net, logic [1:0] delta,
                                 logic leaning);
    if (net != 2'd0 && net + delta == 2'd0) return 1'b1;
    if (next_net != 2'd0 && next_net + delta == 2'd0) return 1'b0;
    return leaning;
  endfunction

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

  assign o_applied = applied_r;
  assign o_slip    = (|repair) || (|reload_change);
  assign o_detect  = |detect;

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
  for (genvar o = 0; o < 2; o++) begin : g_check
    a_amplitude_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        amplitude_r[o] <= AMP_W'(32 * ((1 << SOFT_W) - 1)));
    a_one_direction :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (ADDR_W + 1)'(2) < fill |->
        !(toward[o][0][0] && toward[o][0][2]) && !(toward[o][0][1] && toward[o][0][3]));
  end
  a_repair_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |repair |-> i_repair_en);

endmodule
