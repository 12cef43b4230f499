// =============================================================================
// gsv_fs_soft.sv : distance of each symbol to its decision boundaries
// =============================================================================

module gsv_fs_soft
  import gsv_pkg::*;
#(
    parameter int P      = 16,
    parameter int SOFT_W = 5,
    parameter int SHIFT  = 5
) (
    input  sym_t [P:0]                  i_sym,
    input  logic [P:0][1:0]             i_decision,
    output logic [P:0][1:0][SOFT_W-1:0] o_distance
);

  localparam int SLOTS = P + 1;
  localparam int SUM_W = SYM_W + 2;
  localparam int TOP = (1 << SOFT_W) - 1;

  // Side 0 faces decision + 1 and side 1 faces decision - 1. With u the symbol
  // turned back by its own decision, they are Re u - Im u and Re u + Im u, both
  // never negative, and saturate at the top code.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      logic signed [SUM_W-1:0] u_re;
      logic signed [SUM_W-1:0] u_im;
      logic signed [SUM_W-1:0] side [2];
      case (i_decision[s])
        2'd0: begin
          u_re = SUM_W'($signed(i_sym[s].re));
          u_im = SUM_W'($signed(i_sym[s].im));
        end
        2'd1: begin
          u_re = SUM_W'($signed(i_sym[s].im));
          u_im = -SUM_W'($signed(i_sym[s].re));
        end
        2'd2: begin
          u_re = -SUM_W'($signed(i_sym[s].re));
          u_im = -SUM_W'($signed(i_sym[s].im));
        end
        default: begin
          u_re = -SUM_W'($signed(i_sym[s].im));
          u_im = SUM_W'($signed(i_sym[s].re));
        end
      endcase
      side[0] = u_re - u_im;
      side[1] = u_re + u_im;
      for (int k = 0; k < 2; k++) begin
        logic [SUM_W-1:0] scaled;
        scaled = SUM_W'(side[k] >>> SHIFT);
        if (scaled > SUM_W'(TOP)) o_distance[s][k] = SOFT_W'(TOP);
        else o_distance[s][k] = SOFT_W'(scaled);
      end
    end
  end

endmodule
