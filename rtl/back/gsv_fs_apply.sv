// =============================================================================
// gsv_fs_apply.sv : frame sync output, alignment and quadrant removal
// =============================================================================

module gsv_fs_apply
  import gsv_pkg::*;
  import gsv_back_pkg::*;
#(
    parameter int P = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // beat from the label line and its repair
    input sb_t                                      i_sb,
    input logic       [$clog2(P + 2)-1:0]           i_count,
    input logic                                     i_swap,
    input logic                                     i_anchor,
    input logic       [              2:0]           i_delay,
    input sym_t       [              1:0][P:0]      i_sym,
    input logic       [              1:0][P:0][1:0] i_quadrant,
    input slot_kind_e [              P:0]           i_kind,
    input logic       [              1:0][P:0][1:0] i_ref,
    input logic       [              P:0]           i_last,

    // corrected beat
    output sb_t                                 o_sb,
    output logic       [$clog2(P + 2)-1:0]      o_count,
    output sym_t       [              P:0]      o_x,
    output sym_t       [              P:0]      o_y,
    output slot_kind_e [              P:0]      o_kind,
    output logic       [              P:0][1:0] o_ref_x,
    output logic       [              P:0][1:0] o_ref_y,
    output logic       [              P:0]      o_sf_last
);

  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);

  // ---------------------------------------------------------------------------
  // Aligned symbols and applied quadrants
  // ---------------------------------------------------------------------------
  sym_t       [        1:0][SLOTS-1:0]      turn_sym;
  sb_t                                      turn_sb_r;
  logic       [COUNT_W-1:0]                 turn_count_r;
  logic       [        1:0][SLOTS-1:0][1:0] turn_quadrant_r;
  slot_kind_e [  SLOTS-1:0]                 turn_kind_r;
  logic       [        1:0][SLOTS-1:0][1:0] turn_ref_r;
  logic       [  SLOTS-1:0]                 turn_last_r;

  gsv_fs_align #(
      .P(P),
      .W(2 * SYM_W)
  ) u_sym_align (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_sb.valid),
      .i_count (i_count),
      .i_data  (i_sym),
      .i_swap  (i_swap),
      .i_anchor(i_anchor),
      .i_delay (i_delay),
      .o_data  (turn_sym)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_sb_r   <= '0;
      turn_kind_r <= {SLOTS{KIND_NONE}};
      turn_last_r <= '0;
    end else begin
      turn_sb_r   <= i_sb;
      turn_kind_r <= i_kind;
      turn_last_r <= i_last;
    end
  end

  always_ff @(posedge i_clk) begin
    turn_count_r    <= i_count;
    turn_quadrant_r <= i_quadrant;
    turn_ref_r      <= i_ref;
  end

  // ---------------------------------------------------------------------------
  // Corrected symbols
  // ---------------------------------------------------------------------------
  function automatic logic [SYM_W-1:0] negate(logic [SYM_W-1:0] value);
    return (value == {1'b1, {(SYM_W - 1) {1'b0}}}) ? {1'b0, {(SYM_W - 1) {1'b1}}} : -value;
  endfunction

  function automatic sym_t derotate(sym_t z, logic [1:0] turn);
    sym_t out;
    unique case (turn)
      2'd0: out = z;
      2'd1: begin
        out.re = z.im;
        out.im = negate(z.re);
      end
      2'd2: begin
        out.re = negate(z.re);
        out.im = negate(z.im);
      end
      default: begin
        out.re = negate(z.im);
        out.im = z.re;
      end
    endcase
    return out;
  endfunction

  sb_t                                      out_sb_r;
  logic       [COUNT_W-1:0]                 out_count_r;
  sym_t       [        1:0][SLOTS-1:0]      out_sym_r;
  slot_kind_e [  SLOTS-1:0]                 out_kind_r;
  logic       [        1:0][SLOTS-1:0][1:0] out_ref_r;
  logic       [  SLOTS-1:0]                 out_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_sb_r   <= '0;
      out_kind_r <= {SLOTS{KIND_NONE}};
      out_last_r <= '0;
    end else begin
      out_sb_r   <= turn_sb_r;
      out_kind_r <= turn_kind_r;
      out_last_r <= turn_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    out_count_r <= turn_count_r;
    out_ref_r   <= turn_ref_r;
    for (int s = 0; s < SLOTS; s++) begin
      for (int o = 0; o < 2; o++) begin
        out_sym_r[o][s] <= derotate(turn_sym[o][s], turn_quadrant_r[o][s]);
      end
    end
  end

  assign o_sb      = out_sb_r;
  assign o_count   = out_count_r;
  assign o_x       = out_sym_r[0];
  assign o_y       = out_sym_r[1];
  assign o_kind    = out_kind_r;
  assign o_ref_x   = out_ref_r[0];
  assign o_ref_y   = out_ref_r[1];
  assign o_sf_last = out_last_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_sb_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_sb));
  a_one_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_sf_last));

endmodule
