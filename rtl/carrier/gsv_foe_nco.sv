// =============================================================================
// gsv_foe_nco.sv : NCO and per-slot phase
// =============================================================================

module gsv_foe_nco
  import gsv_pkg::*;
#(
    parameter int P       = 16,
    parameter int PHASE_W = 16
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_valid,
    input  logic [$clog2(P + 2)-1:0]              i_count,
    input  logic [        NCO_W-1:0]              i_freq,
    output logic [              P:0][PHASE_W-1:0] o_phase
);

  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int LOG_P = $clog2(P);
  localparam int INDEX_W = $clog2(SLOTS);
  localparam int TERMS = INDEX_W + 1;
  localparam int LEVELS = $clog2(TERMS);
  localparam int LEAVES = 1 << LEVELS;
  /* verilator lint_off UNUSEDPARAM */  // documented latency
  localparam int LATENCY = LEVELS;
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Frequency and beat steps
  // ---------------------------------------------------------------------------
  // The word and the three beat steps are registered together, so every beat
  // advances and spreads its phase with one and the same frequency.
  logic [NCO_W-1:0] freq_r;
  logic [NCO_W-1:0] step_short_r;
  logic [NCO_W-1:0] step_mid_r;
  logic [NCO_W-1:0] step_long_r;
  logic [NCO_W-1:0] freq_beat;

  assign freq_beat = i_freq << LOG_P;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freq_r       <= '0;
      step_short_r <= '0;
      step_mid_r   <= '0;
      step_long_r  <= '0;
    end else begin
      freq_r       <= i_freq;
      step_short_r <= freq_beat - i_freq;
      step_mid_r   <= freq_beat;
      step_long_r  <= freq_beat + i_freq;
    end
  end

  // ---------------------------------------------------------------------------
  // Phase of slot 0
  // ---------------------------------------------------------------------------
  logic [NCO_W-1:0] base_r;
  logic [NCO_W-1:0] step;

  always_comb begin
    case (i_count)
      COUNT_W'(P - 1): step = step_short_r;
      COUNT_W'(P + 1): step = step_long_r;
      default:         step = step_mid_r;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) base_r <= '0;
    else if (i_valid) base_r <= base_r + step;
  end

  // ---------------------------------------------------------------------------
  // Slot phases, base plus slot x freq as a tree of shifted words
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l <= LEVELS; l++) begin : g_level
    localparam int NODES = LEAVES >> l;
    logic [SLOTS-1:0][NODES-1:0][NCO_W-1:0] node_r;

    if (l == 0) begin : g_leaf
      always_comb begin
        for (int i = 0; i < SLOTS; i++) begin
          for (int j = 0; j < LEAVES; j++) begin
            if (j < INDEX_W && ((i >> j) & 1) == 1) node_r[i][j] = freq_r << j;
            else if (j == INDEX_W) node_r[i][j] = base_r;
            else node_r[i][j] = '0;
          end
        end
      end
    end else begin : g_add
      always_ff @(posedge i_clk) begin
        for (int i = 0; i < SLOTS; i++) begin
          for (int n = 0; n < NODES; n++) begin
            node_r[i][n] <= g_level[l-1].node_r[i][2*n] + g_level[l-1].node_r[i][2*n+1];
          end
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < SLOTS; i++) o_phase[i] = g_level[LEVELS].node_r[i][0][NCO_W-1-:PHASE_W];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (i_count >= COUNT_W'(P - 1) && i_count <= COUNT_W'(P + 1)));

endmodule
