// =============================================================================
// gsv_mon_pilot.sv : per-beat pilot error and bit statistics
// =============================================================================

module gsv_mon_pilot
  import gsv_pkg::*;
  import gsv_back_pkg::*;
#(
    parameter int P = 16
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_valid,
    input  logic       [    $clog2(P + 2)-1:0]      i_count,
    input  sym_t       [                  P:0]      i_x,
    input  sym_t       [                  P:0]      i_y,
    input  slot_kind_e [                  P:0]      i_kind,
    input  logic       [                  P:0][1:0] i_ref_x,
    input  logic       [                  P:0][1:0] i_ref_y,
    input  logic       [         RADIUS_W-1:0]      i_radius_out,
    output logic                                    o_valid,
    output logic       [$clog2(2 * P + 3)-1:0]      o_pilots,
    output logic       [$clog2(4 * P + 5)-1:0]      o_errors,
    output logic       [                 31:0]      o_err_sum,
    output logic       [                 31:0]      o_evm_sum
);

  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int N = 2 * SLOTS;
  localparam int TREE = $clog2(N);
  localparam int ERR_W = SYM_W + 2;
  localparam int D2_W = 2 * ERR_W;
  localparam int SUM_W = 32;
  localparam int NOISE_DROP = 6;
  localparam int NOISE_W = D2_W + 1 - NOISE_DROP;
  localparam int PILOTS_W = $clog2(2 * P + 3);
  localparam int ERRORS_W = $clog2(4 * P + 5);
  /* verilator lint_off UNUSEDPARAM */  // read by the monitor top
  localparam int LATENCY = 4 + TREE;
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Inputs, both polarizations side by side
  // ---------------------------------------------------------------------------
  logic signed [SYM_W-1:0] z_re_r[N];
  logic signed [SYM_W-1:0] z_im_r[N];
  logic [N-1:0][1:0] ref_r;
  logic [N-1:0] pilot_r;
  logic [RADIUS_W-1:0] radius_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pilot_r <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        pilot_r[s] <= i_valid && (COUNT_W'(s) < i_count) && (i_kind[s] == KIND_PILOT);
        pilot_r[SLOTS+s] <= i_valid && (COUNT_W'(s) < i_count) && (i_kind[s] == KIND_PILOT);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    radius_r <= i_radius_out;
    for (int s = 0; s < SLOTS; s++) begin
      z_re_r[s] <= i_x[s].re;
      z_im_r[s] <= i_x[s].im;
      z_re_r[SLOTS+s] <= i_y[s].re;
      z_im_r[SLOTS+s] <= i_y[s].im;
      ref_r[s] <= i_ref_x[s];
      ref_r[SLOTS+s] <= i_ref_y[s];
    end
  end

  // ---------------------------------------------------------------------------
  // Error against the outer-ring reference, hard decision
  // ---------------------------------------------------------------------------
  logic signed [ERR_W-1:0] err_re_r[N];
  logic signed [ERR_W-1:0] err_im_r[N];
  logic [N-1:0][1:0] bit_err_r;
  logic [N-1:0] pilot_d1_r;

  function automatic logic [1:0] gray(logic [1:0] q);
    return {q[1], q[1] ^ q[0]};
  endfunction

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < N; n++) begin
      logic signed [ERR_W-1:0] re;
      logic signed [ERR_W-1:0] im;
      logic signed [ERR_W-1:0] radius;
      logic [ERR_W-1:0] mag_re;
      logic [ERR_W-1:0] mag_im;
      logic [1:0] decided;
      re = ERR_W'(z_re_r[n]);
      im = ERR_W'(z_im_r[n]);
      radius = ERR_W'({1'b0, radius_r});
      case (ref_r[n])
        2'd0: begin
          err_re_r[n] <= re - radius;
          err_im_r[n] <= im;
        end
        2'd1: begin
          err_re_r[n] <= re;
          err_im_r[n] <= im - radius;
        end
        2'd2: begin
          err_re_r[n] <= re + radius;
          err_im_r[n] <= im;
        end
        default: begin
          err_re_r[n] <= re;
          err_im_r[n] <= im + radius;
        end
      endcase
      mag_re = re[ERR_W-1] ? -re : re;
      mag_im = im[ERR_W-1] ? -im : im;
      if (mag_re >= mag_im) decided = re[ERR_W-1] ? 2'd2 : 2'd0;
      else decided = im[ERR_W-1] ? 2'd3 : 2'd1;
      bit_err_r[n] <= pilot_r[n] ? gray(decided) ^ gray(ref_r[n]) : 2'b00;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pilot_d1_r <= '0;
    else pilot_d1_r <= pilot_r;
  end

  // ---------------------------------------------------------------------------
  // Squared error, masked to pilots
  // ---------------------------------------------------------------------------
  logic [N-1:0][D2_W-1:0] re2_r;
  logic [N-1:0][D2_W-1:0] im2_r;
  logic [N-1:0] pilot_d2_r;
  logic [N-1:0][1:0] bit_err_d2_r;

  // Operands are cast to the product width, because one simulator dropped the
  // sign extension of mixed-width signed products
  always_ff @(posedge i_clk) begin
    for (int n = 0; n < N; n++) begin
      re2_r[n] <= D2_W'(err_re_r[n]) * D2_W'(err_re_r[n]);
      im2_r[n] <= D2_W'(err_im_r[n]) * D2_W'(err_im_r[n]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pilot_d2_r   <= '0;
      bit_err_d2_r <= '0;
    end else begin
      pilot_d2_r   <= pilot_d1_r;
      bit_err_d2_r <= bit_err_r;
    end
  end

  logic [N-1:0][NOISE_W-1:0] d2_r;
  logic [N-1:0][D2_W-7:0] evm_r;
  logic [N-1:0][1:0] pilot_in;
  logic [N-1:0][2:0] bits_in;

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < N; n++) begin
      /* verilator lint_off UNUSEDSIGNAL */  // bits below the noise and EVM terms
      logic [D2_W:0] total;
      /* verilator lint_on UNUSEDSIGNAL */
      total = (D2_W + 1)'(re2_r[n]) + (D2_W + 1)'(im2_r[n]);
      d2_r[n]  <= pilot_d2_r[n] ? total[D2_W:NOISE_DROP] : '0;
      evm_r[n] <= pilot_d2_r[n] ? (D2_W - 6)'(total[D2_W:8]) : '0;
    end
  end

  // Counts are registered beside d2 so that all four trees line up
  logic [N-1:0] pilot_d3_r;
  logic [N-1:0][1:0] bit_err_d3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pilot_d3_r   <= '0;
      bit_err_d3_r <= '0;
    end else begin
      pilot_d3_r   <= pilot_d2_r;
      bit_err_d3_r <= bit_err_d2_r;
    end
  end

  always_comb begin
    for (int n = 0; n < N; n++) begin
      pilot_in[n] = {1'b0, pilot_d3_r[n]};
      bits_in[n] = {
        1'b0, bit_err_d3_r[n][1] & bit_err_d3_r[n][0], bit_err_d3_r[n][1] ^ bit_err_d3_r[n][0]
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Sums over the beat
  // ---------------------------------------------------------------------------
  logic [ SUM_W-1:0] err_sum;
  logic [ SUM_W-1:0] evm_sum;
  logic [PILOTS_W:0] pilots;
  logic [ERRORS_W:0] errors;

  gsv_adder_tree #(
      .N    (N),
      .IN_W (NOISE_W),
      .OUT_W(SUM_W)
  ) u_err (
      .i_clk(i_clk),
      .i_in (d2_r),
      .o_sum(err_sum)
  );

  gsv_adder_tree #(
      .N    (N),
      .IN_W (D2_W - 6),
      .OUT_W(SUM_W)
  ) u_evm (
      .i_clk(i_clk),
      .i_in (evm_r),
      .o_sum(evm_sum)
  );

  gsv_adder_tree #(
      .N    (N),
      .IN_W (2),
      .OUT_W(PILOTS_W + 1)
  ) u_pilots (
      .i_clk(i_clk),
      .i_in (pilot_in),
      .o_sum(pilots)
  );

  gsv_adder_tree #(
      .N    (N),
      .IN_W (3),
      .OUT_W(ERRORS_W + 1)
  ) u_errors (
      .i_clk(i_clk),
      .i_in (bits_in),
      .o_sum(errors)
  );

  // ---------------------------------------------------------------------------
  // Beat valid, aligned with the sums
  // ---------------------------------------------------------------------------
  logic [3+TREE:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[2+TREE:0], i_valid};
  end

  assign o_valid   = valid_r[3+TREE];
  assign o_pilots  = pilots[PILOTS_W-1:0];
  assign o_errors  = errors[ERRORS_W-1:0];
  assign o_err_sum = err_sum;
  assign o_evm_sum = evm_sum;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_count <= COUNT_W'(SLOTS));
  a_noise_headroom :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      d2_r[0][NOISE_W-1-:2] == 2'b00 && d2_r[N-1][NOISE_W-1-:2] == 2'b00);
  a_sums_signless :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> !pilots[PILOTS_W] && !errors[ERRORS_W]);

endmodule
