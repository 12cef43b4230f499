// =============================================================================
// gsv_cdc_coef.sv : dispersion coefficient generator and its two banks
// =============================================================================

module gsv_cdc_coef
  import gsv_pkg::*;
  import gsv_cdc_pkg::*;
  import gsv_cdc_fft_pkg::*;
#(
    parameter int P = 16
) (
    input  logic                                 i_clk,
    input  logic                                 i_hard_rst_n,
    input  logic                                 i_rst_n,
    input  logic                                 i_gen_start,
    input  logic                                 i_gen_bank,
    input  logic signed [            DISP_W-1:0] i_gen_disp,
    input  logic        [                  15:0] i_gen_scale,
    output logic                                 o_gen_busy,
    output logic                                 o_gen_done,
    output logic        [                   1:0] o_bank_ready,
    input  logic                                 i_read_en,
    input  logic                                 i_read_live,   // the block being read is valid
    input  logic                                 i_read_bank,
    input  logic        [$clog2(NFFT/(4*P))-1:0] i_read_row,
    output cplx_t       [               4*P-1:0] o_coef
);

  localparam int FFT_W = 4 * P;
  localparam int FFT_T = NFFT / FFT_W;
  localparam int T_BITS = $clog2(FFT_T);
  localparam int W_BITS = $clog2(FFT_W);
  localparam int GROUPS = (FFT_W > 256) ? FFT_W / 256 : 1;
  localparam int GROUP_LANES = FFT_W / GROUPS;
  localparam int GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int ROW_BITS = FFT_W * 2 * DATA_W;
  localparam int PRODUCT_W = 16 + DISP_W + 1;
  localparam int SCALE_DROP = 40 - PHASE_W;  // scale LSB is 2^-40 turn
  localparam int ADD_LATENCY = 2;
  localparam int PREFIX_LATENCY = W_BITS + 1;
  localparam int SCALE_CYCLES = ADD_LATENCY + 2;
  localparam int INIT_CYCLES = 2 * PREFIX_LATENCY + 2 * ADD_LATENCY + 1;
  localparam int COUNT_W = $clog2(INIT_CYCLES + 1);
  localparam bit USE_RAM = FFT_T >= 32;

  localparam int LOW_W = PHASE_W / 2;
  localparam int HIGH_W = PHASE_W - LOW_W;

  typedef logic [PHASE_W-1:0] phase_t;
  typedef logic [LOW_W-1:0] low_t;
  typedef logic [HIGH_W-1:0] high_t;

  typedef enum logic [2:0] {
    GEN_IDLE,
    GEN_SCALE,
    GEN_INIT,
    GEN_ROWS,
    GEN_FLUSH
  } gen_state_e;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  gen_state_e               state_r;
  logic       [COUNT_W-1:0] count_r;
  logic       [ T_BITS-1:0] row_r;
  logic       [GROUP_W-1:0] group_r;
  logic                     bank_r;
  logic                     row_step;
  logic                     done_r;

  assign row_step = (state_r == GEN_ROWS) && (group_r == GROUP_W'(GROUPS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= GEN_IDLE;
      count_r <= '0;
      row_r   <= '0;
      group_r <= '0;
      bank_r  <= 1'b0;
      done_r  <= 1'b0;
    end else begin
      done_r <= 1'b0;
      case (state_r)
        GEN_IDLE: begin
          if (i_gen_start) begin
            state_r <= GEN_SCALE;
            bank_r  <= i_gen_bank;
            count_r <= '0;
          end
        end
        GEN_SCALE: begin
          count_r <= count_r + 1'b1;
          if (count_r == COUNT_W'(SCALE_CYCLES - 1)) begin
            state_r <= GEN_INIT;
            count_r <= '0;
          end
        end
        GEN_INIT: begin
          count_r <= count_r + 1'b1;
          if (count_r == COUNT_W'(INIT_CYCLES - 1)) begin
            state_r <= GEN_ROWS;
            count_r <= '0;
            row_r   <= '0;
            group_r <= '0;
          end
        end
        GEN_ROWS: begin
          group_r <= row_step ? '0 : group_r + 1'b1;
          if (row_step) begin
            row_r <= row_r + 1'b1;
            if (row_r == T_BITS'(FFT_T - 1)) state_r <= GEN_FLUSH;
          end
        end
        GEN_FLUSH: begin
          count_r <= count_r + 1'b1;
          if (count_r == COUNT_W'(2)) begin
            state_r <= GEN_IDLE;
            done_r  <= 1'b1;
          end
        end
        default: state_r <= GEN_IDLE;
      endcase
    end
  end

  assign o_gen_busy = state_r != GEN_IDLE;

  // Cycles since the start, for the budget assertion
  localparam int BUDGET = 8 * FFT_T;
  logic [$clog2(BUDGET+2)-1:0] busy_cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == GEN_IDLE) busy_cycles_r <= '0;
    else if (32'(busy_cycles_r) <= BUDGET) busy_cycles_r <= busy_cycles_r + 1'b1;
  end
  assign o_gen_done = done_r;

  // Bank ready flags
  // The datapath reset keeps them, as it keeps the banks. A generation that it
  // aborts has already cleared the flag of its bank.
  logic [1:0] bank_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_hard_rst_n) begin
      bank_ready_r <= '0;
    end else if (i_rst_n) begin
      if (i_gen_start && state_r == GEN_IDLE) bank_ready_r[i_gen_bank] <= 1'b0;
      if (done_r) bank_ready_r[bank_r] <= 1'b1;
    end
  end

  assign o_bank_ready = bank_ready_r;

  // ---------------------------------------------------------------------------
  // Phase step per bin squared, in 2^-36 turn
  // ---------------------------------------------------------------------------
  // Every add of the start values wider than 18 bits is split into two halves
  // with the carry registered between them (gsv_add_split, gsv_prefix_split).
  logic signed [   DISP_W-1:0] disp_r;
  logic        [         15:0] scale_r;
  logic signed [PRODUCT_W-1:0] product_r;
  phase_t                      rounded;
  phase_t                      step;
  phase_t                      step_double_r;
  phase_t                      offset;

  always_ff @(posedge i_clk) begin
    if (i_gen_start && state_r == GEN_IDLE) begin
      disp_r  <= i_gen_disp;
      scale_r <= i_gen_scale;
    end
    product_r <= $signed({1'b0, scale_r}) * disp_r;
  end

  gsv_add_split #(
      .W       (PHASE_W),
      .SUBTRACT(1'b0)
  ) u_round (
      .i_clk(i_clk),
      .i_a  (PHASE_W'(product_r)),
      .i_b  (PHASE_W'(1 << (SCALE_DROP - 1))),
      .o_sum(rounded)
  );

  assign step = PHASE_W'($signed(rounded) >>> SCALE_DROP);

  always_ff @(posedge i_clk) step_double_r <= step << 1;

  gsv_add_split #(
      .W       (PHASE_W),
      .SUBTRACT(1'b0)
  ) u_offset (
      .i_clk(i_clk),
      .i_a  (step << T_BITS),
      .i_b  (step << (2 * T_BITS)),
      .o_sum(offset)
  );

  // ---------------------------------------------------------------------------
  // Per-lane start values as prefix sums over the signed lane index
  // ---------------------------------------------------------------------------
  logic   [FFT_W-1:0][PHASE_W-1:0] slope_in;
  logic   [FFT_W-1:0][PHASE_W-1:0] slope;
  logic   [FFT_W-1:0][PHASE_W-1:0] phase_in;
  logic   [FFT_W-1:0][PHASE_W-1:0] phase_start;
  phase_t                          slope_rest_r;
  phase_t                          slope_rest_delay_r;
  phase_t                          phase_first_r;
  phase_t                          phase_first_delay_r;

  gsv_add_split #(
      .W       (PHASE_W),
      .SUBTRACT(1'b1)
  ) u_slope_first (
      .i_clk(i_clk),
      .i_a  (step),
      .i_b  (step << FFT_BITS),
      .o_sum(slope_in[0])
  );

  // Shifts only, delayed to line up with the split adds
  always_ff @(posedge i_clk) begin
    slope_rest_r        <= step << (T_BITS + 1);
    slope_rest_delay_r  <= slope_rest_r;
    phase_first_r       <= step << (2 * FFT_BITS - 2);
    phase_first_delay_r <= phase_first_r;
  end

  for (genvar i = 1; i < FFT_W; i++) begin : g_slope_rest
    assign slope_in[i] = slope_rest_delay_r;
  end

  gsv_prefix_split #(
      .N(FFT_W),
      .W(PHASE_W)
  ) u_slope (
      .i_clk   (i_clk),
      .i_in    (slope_in),
      .o_prefix(slope)
  );

  // The slope is registered again before the subtraction, because a prefix
  // output kept as a black box is timed as a late input in unit synthesis
  logic [FFT_W-1:0][PHASE_W-1:0] slope_r;

  always_ff @(posedge i_clk) slope_r <= slope;

  assign phase_in[0] = phase_first_delay_r;

  for (genvar i = 1; i < FFT_W; i++) begin : g_phase_in
    gsv_add_split #(
        .W       (PHASE_W),
        .SUBTRACT(1'b1)
    ) u_subtract (
        .i_clk(i_clk),
        .i_a  (slope_r[i] << T_BITS),
        .i_b  (offset),
        .o_sum(phase_in[i])
    );
  end

  gsv_prefix_split #(
      .N(FFT_W),
      .W(PHASE_W)
  ) u_phase (
      .i_clk   (i_clk),
      .i_in    (phase_in),
      .o_prefix(phase_start)
  );

  // ---------------------------------------------------------------------------
  // Per-lane second-order recurrence over the rows
  // ---------------------------------------------------------------------------
  // Both accumulators are split into a low and a high part with the carry
  // registered between them, to keep each add short. The low parts run one row
  // ahead (the load already adds the first step into them), so the high part of
  // the phase holds the row being looked up and the index needs nothing else.
  logic [FFT_W-1:0][ LOW_W-1:0] phase_low_r;
  logic [FFT_W-1:0][HIGH_W-1:0] phase_high_r;
  logic [FFT_W-1:0]             phase_carry_r;
  logic [FFT_W-1:0][ LOW_W-1:0] delta_low_r;
  logic [FFT_W-1:0][HIGH_W-1:0] delta_high_r;
  logic [FFT_W-1:0]             delta_carry_r;
  logic                         load_r;
  logic                         lane_step;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) load_r <= 1'b0;
    else load_r <= (state_r == GEN_INIT) && (count_r == COUNT_W'(INIT_CYCLES - 2));
  end

  assign lane_step = load_r || row_step;

  always_ff @(posedge i_clk) begin
    for (int k2 = 0; k2 < FFT_W; k2++) begin
      int   source;
      low_t phase_base;
      low_t delta_base;
      source     = (k2 + FFT_W / 2) % FFT_W;
      phase_base = load_r ? phase_start[source][LOW_W-1:0] : phase_low_r[k2];
      delta_base = load_r ? slope_r[source][LOW_W-1:0] : delta_low_r[k2];

      if (lane_step) begin
        {phase_carry_r[k2], phase_low_r[k2]} <= (LOW_W + 1)'(phase_base) + delta_base;
        {delta_carry_r[k2], delta_low_r[k2]} <= (LOW_W + 1)'(delta_base) + step_double_r[LOW_W-1:0];
      end

      if (load_r) begin
        phase_high_r[k2] <= phase_start[source][PHASE_W-1:LOW_W];
        delta_high_r[k2] <= slope_r[source][PHASE_W-1:LOW_W];
      end else if (row_step) begin
        phase_high_r[k2] <= phase_high_r[k2] + delta_high_r[k2] + HIGH_W'(phase_carry_r[k2]);
        delta_high_r[k2] <= delta_high_r[k2] + step_double_r[PHASE_W-1:LOW_W]
                          + HIGH_W'(delta_carry_r[k2]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Table lookups, one group of lanes per cycle
  // ---------------------------------------------------------------------------
  logic  [GROUP_LANES-1:0][INDEX_W-1:0] index_r;
  logic                                 index_valid_r;
  logic  [    GROUP_W-1:0]              index_group_r;
  logic  [     T_BITS-1:0]              index_row_r;
  cplx_t [GROUP_LANES-1:0]              lookup;
  logic                                 lookup_valid_r;
  logic  [    GROUP_W-1:0]              lookup_group_r;
  logic  [     T_BITS-1:0]              lookup_row_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < GROUP_LANES; i++) begin
      high_t phase;
      phase = phase_high_r[int'(group_r)*GROUP_LANES+i];
      index_r[i] <= phase[HIGH_W-1-:INDEX_W] + INDEX_W'(phase[HIGH_W-INDEX_W-1])
                  + {row_r[1:0], {(INDEX_W - 2) {1'b0}}};
    end
    index_group_r  <= group_r;
    index_row_r    <= row_r;
    lookup_group_r <= index_group_r;
    lookup_row_r   <= index_row_r;
  end

  // Eight lanes per lookup module, so that each can be laid out alone
  localparam int LOOKUP_LANES = (GROUP_LANES < 8) ? GROUP_LANES : 8;

  for (genvar g = 0; g < GROUP_LANES / LOOKUP_LANES; g++) begin : g_lookup
    gsv_cdc_coef_lookup #(
        .LANES(LOOKUP_LANES)
    ) u_lookup (
        .i_clk   (i_clk),
        .i_index (index_r[g*LOOKUP_LANES+:LOOKUP_LANES]),
        .o_lookup(lookup[g*LOOKUP_LANES+:LOOKUP_LANES])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_valid_r  <= 1'b0;
      lookup_valid_r <= 1'b0;
    end else begin
      index_valid_r  <= state_r == GEN_ROWS;
      lookup_valid_r <= index_valid_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Matched-filter gain of every lane and row
  // ---------------------------------------------------------------------------
  localparam int GAIN_W = gsv_cdc_rrc_pkg::RRC_W;
  localparam int GAIN_FRAC = gsv_cdc_rrc_pkg::RRC_FRAC;
  localparam int SLOTS = GROUPS * FFT_T;
  localparam int SHAPED_W = DATA_W + GAIN_W + 1;

  typedef logic [GAIN_W-1:0] gain_t;
  typedef logic signed [SHAPED_W-1:0] shaped_t;

  gain_t [GROUP_LANES-1:0][SLOTS-1:0] lane_gain;

  // Slot g FFT_T + k1 of lookup position i is lane g GROUP_LANES + i in row k1
  for (genvar i = 0; i < GROUP_LANES; i++) begin : g_gain_lane
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_gain_slot
      localparam int LANE = (slot / FFT_T) * GROUP_LANES + i;
      localparam int SIGNED_LANE = (LANE < FFT_W / 2) ? LANE : LANE - FFT_W;
      localparam int BIN = slot % FFT_T + FFT_T * SIGNED_LANE;
      localparam int DISTANCE = (BIN < 0) ? -BIN : BIN;
      assign lane_gain[i][slot] = gsv_cdc_rrc_pkg::RRC[DISTANCE];
    end
  end

  localparam int SLOT_W = $clog2(SLOTS);

  gain_t [GROUP_LANES-1:0] gain_r;
  logic  [     SLOT_W-1:0] gain_slot;

  assign gain_slot = SLOT_W'(int'(index_group_r) * FFT_T + int'(index_row_r));

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < GROUP_LANES; i++) gain_r[i] <= lane_gain[i][gain_slot];
  end

  // ---------------------------------------------------------------------------
  // Coefficient times gain, rounded on the way into the bank
  // ---------------------------------------------------------------------------
  shaped_t [GROUP_LANES-1:0] product_re_r;
  shaped_t [GROUP_LANES-1:0] product_im_r;
  logic                      product_valid_r;
  logic    [    GROUP_W-1:0] product_group_r;
  logic    [     T_BITS-1:0] product_row_r;
  cplx_t   [GROUP_LANES-1:0] shaped;

  localparam shaped_t HALF = shaped_t'(1) <<< (GAIN_FRAC - 1);

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < GROUP_LANES; i++) begin
      product_re_r[i] <= shaped_t'(lookup[i].re) * shaped_t'({1'b0, gain_r[i]});
      product_im_r[i] <= shaped_t'(lookup[i].im) * shaped_t'({1'b0, gain_r[i]});
    end
    product_group_r <= lookup_group_r;
    product_row_r   <= lookup_row_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) product_valid_r <= 1'b0;
    else product_valid_r <= lookup_valid_r;
  end

  // The gain is at most 1.0 and the coefficient within the unit square, so the
  // rounded product needs no saturation
  always_comb begin
    for (int i = 0; i < GROUP_LANES; i++) begin
      shaped[i].re = DATA_W'((product_re_r[i] + HALF) >>> GAIN_FRAC);
      shaped[i].im = DATA_W'((product_im_r[i] + HALF) >>> GAIN_FRAC);
    end
  end

  // ---------------------------------------------------------------------------
  // Row assembly, written whole at the bit-reversed row
  // ---------------------------------------------------------------------------
  logic [ROW_BITS-1:0] write_data;
  logic [  T_BITS-1:0] write_row;
  logic                write_en;

  // Earlier groups wait in flops, the last one goes straight to the bank
  if (GROUPS > 1) begin : g_assembly
    cplx_t [GROUPS-2:0][GROUP_LANES-1:0] assembly_r;

    always_ff @(posedge i_clk) begin
      if (product_valid_r && product_group_r != GROUP_W'(GROUPS - 1))
        assembly_r[product_group_r] <= shaped;
    end

    assign write_data = {shaped, assembly_r};
  end else begin : g_direct
    assign write_data = shaped;
  end

  assign write_en = product_valid_r && (product_group_r == GROUP_W'(GROUPS - 1));

  for (genvar b = 0; b < T_BITS; b++) begin : g_reverse
    assign write_row[b] = product_row_r[T_BITS-1-b];
  end

  // ---------------------------------------------------------------------------
  // Banks, one per parameter set
  // ---------------------------------------------------------------------------
  logic [1:0][ROW_BITS-1:0] bank_data;
  logic                     read_bank_r;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic bank_write;
    logic bank_read;
    assign bank_write = write_en && (bank_r == 1'(b));
    assign bank_read  = i_read_en && (i_read_bank == 1'(b)) && !bank_write;

    if (USE_RAM) begin : g_ram
      gsv_ram_sp #(
          .DEPTH(FFT_T),
          .WIDTH(ROW_BITS)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (bank_write || bank_read),
          .i_we   (bank_write),
          .i_addr (bank_write ? write_row : i_read_row),
          .i_wdata(write_data),
          .o_rdata(bank_data[b])
      );
    end else begin : g_flops
      gsv_cdc_buffer #(
          .DEPTH  (FFT_T),
          .WIDTH  (ROW_BITS),
          .USE_RAM(1'b0)
      ) u_rows (
          .i_clk  (i_clk),
          .i_wen  (bank_write),
          .i_waddr(write_row),
          .i_wdata(write_data),
          .i_ren  (bank_read),
          .i_raddr(i_read_row),
          .o_rdata(bank_data[b])
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_read_en) read_bank_r <= i_read_bank;
  end

  assign o_coef = bank_data[read_bank_r];

  // Coefficients read for a live block of a ready bank lie on the unit circle
  localparam logic signed [DATA_W-1:0] UNIT = DATA_W'(1 << COEF_FRAC);

  function automatic logic on_circle(input cplx_t [FFT_W-1:0] row);
    logic result;
    result = 1'b1;
    for (int l = 0; l < FFT_W; l++) begin
      if (row[l].re > UNIT || row[l].re < -UNIT || row[l].im > UNIT || row[l].im < -UNIT)
        result = 1'b0;
    end
    return result;
  endfunction

  logic read_live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) read_live_r <= 1'b0;
    else read_live_r <= i_read_en && i_read_live;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_bank_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_en && i_read_en && i_read_live |-> bank_r != i_read_bank);
  a_busy_bank_not_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_gen_busy |-> !bank_ready_r[bank_r]);
  a_coef_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_live_r |-> on_circle(o_coef));
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_gen_start |-> state_r == GEN_IDLE);
  a_bank_within_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(busy_cycles_r) <= BUDGET);

  if (HIGH_W <= INDEX_W) begin : g_high_size
    $error("the high phase part must hold the table index and its rounding bit");
  end

endmodule
