// =============================================================================
// gsv_fs_pos.sv : per-beat superframe position, pilot phase and index
// =============================================================================

module gsv_fs_pos
  import gsv_pkg::*;
#(
    parameter int P = 16
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_load,
    input  logic [             14:0] i_load_pos,
    input  logic                     i_advance,
    input  logic [$clog2(P + 2)-1:0] i_count,
    input  logic [             14:0] i_len,
    input  logic [              8:0] i_pilot_n,
    output logic [             14:0] o_pos,
    output logic [              8:0] o_phase,
    output logic [              6:0] o_index
);

  localparam int COUNT_W = $clog2(P + 2);
  localparam int LEN_W = 15;
  localparam int N_W = 9;
  localparam int PILOT_W = 7;
  localparam int MULTIPLES = 5;
  localparam int S_W = LEN_W + 2;

  typedef logic signed [S_W-1:0] value_t;

  // ---------------------------------------------------------------------------
  // Constants per count, one cycle behind the parameters
  // ---------------------------------------------------------------------------
  // For each count c in P - 1 .. P + 1 and each number of pilot crossings k,
  // the addends and thresholds are registered, so the loop below is one add
  // and a compare in parallel, then a select.
  value_t [2:0]              wrap_thr_r;
  value_t [2:0]              step_r;
  value_t [2:0]              step_wrap_r;
  value_t [2:0][MULTIPLES:0] phase_add_r;
  value_t [2:0][MULTIPLES:0] header_add_r;
  value_t [2:0][MULTIPLES:0] wrap_add_r;

  always_ff @(posedge i_clk) begin
    for (int ci = 0; ci < 3; ci++) begin
      value_t count;
      value_t len;
      count = value_t'(P - 1 + ci);
      len   = value_t'(i_len);
      wrap_thr_r[ci]  <= len - count;
      step_r[ci]      <= count;
      step_wrap_r[ci] <= count - len;
      for (int k = 0; k <= MULTIPLES; k++) begin
        value_t multiple;
        multiple = value_t'(k) * value_t'(i_pilot_n);
        phase_add_r[ci][k]  <= count - multiple;
        header_add_r[ci][k] <= count - value_t'(HDR_LEN) - multiple;
        wrap_add_r[ci][k]   <= count - len - value_t'(HDR_LEN) - multiple;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // State of the current beat
  // ---------------------------------------------------------------------------
  logic [  LEN_W-1:0] pos_r;
  logic [    N_W-1:0] phase_r;
  logic [PILOT_W-1:0] index_r;
  logic [  LEN_W-1:0] pos;
  logic [    N_W-1:0] phase;
  logic [PILOT_W-1:0] index;

  assign pos   = i_load ? i_load_pos : pos_r;
  assign phase = i_load ? '0 : phase_r;
  assign index = i_load ? '0 : index_r;

  // ---------------------------------------------------------------------------
  // Candidates
  // ---------------------------------------------------------------------------
  logic   [        1:0] select;
  value_t               pos_value;
  value_t               phase_value;
  logic                 wrap;
  logic                 from_header;
  /* verilator lint_off UNUSEDSIGNAL */  // the selected sum is below len, top bits are zero
  value_t               pos_plain;
  value_t               pos_wrapped;
  /* verilator lint_on UNUSEDSIGNAL */
  value_t [MULTIPLES:0] phase_cand;
  value_t [MULTIPLES:0] header_cand;
  value_t [MULTIPLES:0] wrap_cand;
  logic   [MULTIPLES:0] phase_hit;
  logic   [MULTIPLES:0] reload_hit;
  logic   [  LEN_W-1:0] pos_nxt;
  logic   [    N_W-1:0] phase_nxt;
  logic   [PILOT_W-1:0] index_nxt;

  // A count outside P - 1 .. P + 1 comes only without an advance, and takes the
  // constants of P + 1 rather than a read past the end of the rows
  logic   [        1:0] offset;

  assign offset      = 2'(i_count - COUNT_W'(P - 1));
  assign select      = (offset == 2'd3) ? 2'd2 : offset;
  assign pos_value   = value_t'(pos);
  assign phase_value = value_t'(phase);
  assign wrap        = pos_value >= wrap_thr_r[select];
  assign from_header = pos < LEN_W'(HDR_LEN);
  assign pos_plain   = pos_value + step_r[select];
  assign pos_wrapped = pos_value + step_wrap_r[select];

  always_comb begin
    for (int k = 0; k <= MULTIPLES; k++) begin
      phase_cand[k]  = phase_value + phase_add_r[select][k];
      header_cand[k] = pos_value + header_add_r[select][k];
      wrap_cand[k]   = pos_value + wrap_add_r[select][k];
      phase_hit[k]   = !phase_cand[k][S_W-1];
      reload_hit[k]  = wrap ? !wrap_cand[k][S_W-1] : !header_cand[k][S_W-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Select
  // ---------------------------------------------------------------------------
  always_comb begin
    pos_nxt = wrap ? LEN_W'(pos_wrapped) : LEN_W'(pos_plain);
    if (wrap || from_header) begin
      phase_nxt = wrap ? N_W'(wrap_cand[0]) : N_W'(header_cand[0]);
      index_nxt = '0;
      for (int k = 1; k <= MULTIPLES; k++) begin
        if (reload_hit[k]) begin
          phase_nxt = wrap ? N_W'(wrap_cand[k]) : N_W'(header_cand[k]);
          index_nxt = PILOT_W'(k);
        end
      end
    end else begin
      phase_nxt = N_W'(phase_cand[0]);
      index_nxt = index;
      for (int k = 1; k <= MULTIPLES; k++) begin
        if (phase_hit[k]) begin
          phase_nxt = N_W'(phase_cand[k]);
          index_nxt = index + PILOT_W'(k);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r   <= '0;
      phase_r <= '0;
      index_r <= '0;
    end else if (i_advance) begin
      pos_r   <= pos_nxt;
      phase_r <= phase_nxt;
      index_r <= index_nxt;
    end
  end

  assign o_pos   = pos;
  assign o_phase = phase;
  assign o_index = index;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_advance |-> (i_count >= COUNT_W'(P - 1)) && (i_count <= COUNT_W'(P + 1)));
  a_pos_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_advance |-> pos_nxt < i_len);
  a_phase_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_advance && !wrap && !from_header |-> phase_nxt < i_pilot_n);

endmodule
