// =============================================================================
// gsv_cdc_scan.sv : blind dispersion scan, products and pooled metric
// =============================================================================

module gsv_cdc_scan
  import gsv_pkg::*;
  import gsv_cdc_pkg::*;
  import gsv_cdc_fft_pkg::*;
#(
    parameter int P = 16
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic  [            7:0] i_scan_blocks,
    input  logic                    i_start,        // first cycle of a block, spectrum side
    input  logic                    i_scan,
    input  logic                    i_primed,
    input  cplx_t [        4*P-1:0] i_x,            // one cycle behind i_start
    input  cplx_t [        4*P-1:0] i_y,
    output logic                    o_select,
    output logic  [ SCAN_TAG_W-1:0] o_tag,
    output cplx_t [        4*P-1:0] o_x,
    output cplx_t [        4*P-1:0] o_y,
    input  logic                    i_time_start,
    input  logic  [ SCAN_TAG_W-1:0] i_time_tag,
    input  cplx_t [        4*P-1:0] i_time_x,
    input  cplx_t [        4*P-1:0] i_time_y,
    output logic                    o_done,
    output logic  [SCAN_ADDR_W-1:0] o_peak,
    output logic  [     SCAN_W-1:0] o_peak_metric,
    input  logic  [SCAN_ADDR_W-1:0] i_raddr,
    output logic  [     SCAN_W-1:0] o_rdata
);

  localparam int FFT_W = 4 * P;
  localparam int FFT_T = NFFT / FFT_W;
  localparam int ROW_W = $clog2(FFT_T);
  localparam int POOL = NFFT / SCAN_CAND;
  localparam int ROW_CAND = FFT_W / POOL;
  localparam int COLUMN_W = (ROW_CAND > 1) ? $clog2(ROW_CAND) : 1;
  localparam int METRIC_SHIFT = 8;
  localparam int PRODUCT_SHIFT = 12;
  localparam int LANE_POWER_W = 2 * DATA_W + 1 - METRIC_SHIFT;
  localparam int POOL_IN = 2 * POOL;
  localparam int POOL_W = LANE_POWER_W + $clog2(POOL_IN);
  localparam int POOL_LATENCY = $clog2(POOL_IN);
  localparam int TREE_LEVELS = tree_levels(ROW_CAND);
  localparam bit USE_RAM = FFT_T >= 32;

  // Tag bits carried with the block through the inverse transform
  localparam int TAG_ACTIVE = 3;
  localparam int TAG_FIRST = 2;
  localparam int TAG_LAST = 1;
  localparam int TAG_PAIR = 0;

  // Peak tree, four candidates a level while four remain, else two
  function automatic int level_radix(input int count);
    return (count >= 4) ? 4 : 2;
  endfunction

  function automatic int tree_levels(input int count);
    int levels;
    levels = 0;
    for (int remaining = count; remaining > 1; remaining /= level_radix(remaining)) begin
      levels++;
    end
    return levels;
  endfunction

  function automatic int level_count(input int level);
    int count;
    count = ROW_CAND;
    for (int l = 0; l < level; l++) count /= level_radix(count);
    return count;
  endfunction

  typedef enum logic [1:0] {
    SCAN_IDLE,
    SCAN_RUN,
    SCAN_HOLD
  } scan_state_e;

  // ===========================================================================
  // Spectrum side
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Block count of the scan
  // ---------------------------------------------------------------------------
  scan_state_e                  state_r;
  logic        [           7:0] index_r;
  logic        [SCAN_TAG_W-1:0] block_tag_r;
  logic        [SCAN_TAG_W-1:0] block_tag;
  logic        [           7:0] last_index;
  logic                         counted;

  assign last_index = (i_scan_blocks == '0) ? 8'd0 : i_scan_blocks - 1'b1;
  assign counted    = i_scan && i_primed && (state_r != SCAN_HOLD);

  always_comb begin
    block_tag = block_tag_r;
    if (i_start) begin
      block_tag = '0;
      block_tag[TAG_ACTIVE] = counted;
      block_tag[TAG_FIRST] = counted && (state_r == SCAN_IDLE);
      block_tag[TAG_LAST]   = counted && ((state_r == SCAN_IDLE) ? (last_index == '0)
                                                                 : (index_r == last_index));
      block_tag[TAG_PAIR] = (state_r == SCAN_IDLE) ? 1'b0 : index_r[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= SCAN_IDLE;
      index_r     <= '0;
      block_tag_r <= '0;
    end else begin
      block_tag_r <= block_tag;
      if (i_start) begin
        if (!i_scan) begin
          state_r <= SCAN_IDLE;
        end else if (counted) begin
          if (block_tag[TAG_LAST]) state_r <= SCAN_HOLD;
          else state_r <= SCAN_RUN;
          index_r <= (state_r == SCAN_IDLE) ? 8'd1 : index_r + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Products c_ab[k] = X_a[k] X_b*[k + NFFT/2], lower lanes only
  // ---------------------------------------------------------------------------
  logic [SCAN_TAG_W-1:0] aligned_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) aligned_tag_r <= '0;
    else aligned_tag_r <= block_tag;
  end

  // The lower bin is conjugated, which reverses the candidate order against
  // X_a[k] X_b*[k + NFFT/2] so that candidate m grows with the dispersion.
  for (genvar l = 0; l < FFT_W / 2; l++) begin : g_product
    cplx_t conj_x;
    cplx_t conj_y;
    cplx_t upper_x;
    cplx_t upper_y;

    assign conj_x.re = i_x[l].re;
    assign conj_x.im = saturate(-(DATA_W + 2)'(i_x[l].im));
    assign conj_y.re = i_y[l].re;
    assign conj_y.im = saturate(-(DATA_W + 2)'(i_y[l].im));
    assign upper_x   = aligned_tag_r[TAG_PAIR] ? i_y[l+FFT_W/2] : i_x[l+FFT_W/2];
    assign upper_y   = aligned_tag_r[TAG_PAIR] ? i_x[l+FFT_W/2] : i_y[l+FFT_W/2];

    gsv_cdc_cmul #(
        .SHIFT(PRODUCT_SHIFT)
    ) u_product_x (
        .i_clk    (i_clk),
        .i_data   (upper_x),
        .i_coef_re(conj_x.re),
        .i_coef_im(conj_x.im),
        .o_data   (o_x[l])
    );

    gsv_cdc_cmul #(
        .SHIFT(PRODUCT_SHIFT)
    ) u_product_y (
        .i_clk    (i_clk),
        .i_data   (upper_y),
        .i_coef_re(conj_y.re),
        .i_coef_im(conj_y.im),
        .o_data   (o_y[l])
    );

    assign o_x[l+FFT_W/2] = '0;
    assign o_y[l+FFT_W/2] = '0;
  end

  // Select and tag in step with the products
  logic [MUL_LATENCY-1:0][SCAN_TAG_W-1:0] product_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) product_tag_r <= '0;
    else product_tag_r <= {product_tag_r[MUL_LATENCY-2:0], aligned_tag_r};
  end

  assign o_tag    = product_tag_r[MUL_LATENCY-1];
  assign o_select = o_tag[TAG_ACTIVE];

  // ===========================================================================
  // Time side
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Candidate row and tag of each inverse output cycle
  // ---------------------------------------------------------------------------
  logic [ROW_W-1:0] time_row_r;
  logic [ROW_W-1:0] time_row;
  logic             time_run_r;

  assign time_row = i_time_start ? '0 : time_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_row_r <= '0;
      time_run_r <= 1'b0;
    end else begin
      time_row_r <= time_row + 1'b1;
      if (i_time_start) time_run_r <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Power per lane, both outputs
  // ---------------------------------------------------------------------------
  logic [FFT_W-1:0][2*DATA_W-1:0] square_re_x_r;
  logic [FFT_W-1:0][2*DATA_W-1:0] square_im_x_r;
  logic [FFT_W-1:0][2*DATA_W-1:0] square_re_y_r;
  logic [FFT_W-1:0][2*DATA_W-1:0] square_im_y_r;
  logic [FFT_W-1:0][LANE_POWER_W-1:0] power_x_r;
  logic [FFT_W-1:0][LANE_POWER_W-1:0] power_y_r;

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < FFT_W; l++) begin
      logic [2*DATA_W:0] sum_x;
      logic [2*DATA_W:0] sum_y;
      square_re_x_r[l] <= (2 * DATA_W)'(i_time_x[l].re * i_time_x[l].re);
      square_im_x_r[l] <= (2 * DATA_W)'(i_time_x[l].im * i_time_x[l].im);
      square_re_y_r[l] <= (2 * DATA_W)'(i_time_y[l].re * i_time_y[l].re);
      square_im_y_r[l] <= (2 * DATA_W)'(i_time_y[l].im * i_time_y[l].im);
      sum_x = (2 * DATA_W + 1)'(square_re_x_r[l]) + (2 * DATA_W + 1)'(square_im_x_r[l]);
      sum_y = (2 * DATA_W + 1)'(square_re_y_r[l]) + (2 * DATA_W + 1)'(square_im_y_r[l]);
      power_x_r[l] <= LANE_POWER_W'(sum_x >> METRIC_SHIFT);
      power_y_r[l] <= LANE_POWER_W'(sum_y >> METRIC_SHIFT);
    end
  end

  // ---------------------------------------------------------------------------
  // Pool eight outputs of both transforms into one candidate
  // ---------------------------------------------------------------------------
  logic [ROW_CAND-1:0][POOL_W-1:0] pooled;

  for (genvar c = 0; c < ROW_CAND; c++) begin : g_pool
    logic [POOL_IN-1:0][POOL_W-1:0] terms;
    /* verilator lint_off UNUSEDSIGNAL */  // sign bit of a sum of powers
    logic [   POOL_W:0]             sum;
    /* verilator lint_on UNUSEDSIGNAL */

    for (genvar i = 0; i < POOL; i++) begin : g_term
      assign terms[i]      = POOL_W'(power_x_r[c*POOL+i]);
      assign terms[POOL+i] = POOL_W'(power_y_r[c*POOL+i]);
    end

    gsv_adder_tree #(
        .N    (POOL_IN),
        .IN_W (POOL_W),
        .OUT_W(POOL_W + 1)
    ) u_tree (
        .i_clk(i_clk),
        .i_in (terms),
        .o_sum(sum)
    );

    assign pooled[c] = sum[POOL_W-1:0];
  end

  // Row and tag beside the power pipeline
  localparam int TIME_LATENCY = 2 + POOL_LATENCY;

  logic [TIME_LATENCY-1:0][SCAN_TAG_W-1:0] time_tag_r;
  logic [TIME_LATENCY-1:0][     ROW_W-1:0] time_row_pipe_r;
  logic [TIME_LATENCY-1:0]                 time_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_tag_r      <= '0;
      time_row_pipe_r <= '0;
      time_valid_r    <= '0;
    end else begin
      time_tag_r      <= {time_tag_r[TIME_LATENCY-2:0], i_time_tag};
      time_row_pipe_r <= {time_row_pipe_r[TIME_LATENCY-2:0], time_row};
      time_valid_r    <= {time_valid_r[TIME_LATENCY-2:0], time_run_r || i_time_start};
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulate in the metric rows, read one cycle ahead
  // ---------------------------------------------------------------------------
  logic [SCAN_TAG_W-1:0] early_tag;
  logic [     ROW_W-1:0] early_row;
  logic                  early_active;
  logic [SCAN_TAG_W-1:0] acc_tag;
  logic [     ROW_W-1:0] acc_row;
  logic                  acc_active;

  assign early_tag    = time_tag_r[TIME_LATENCY-2];
  assign early_row    = time_row_pipe_r[TIME_LATENCY-2];
  assign early_active = time_valid_r[TIME_LATENCY-2] && early_tag[TAG_ACTIVE];
  assign acc_tag      = time_tag_r[TIME_LATENCY-1];
  assign acc_row      = time_row_pipe_r[TIME_LATENCY-1];
  assign acc_active   = time_valid_r[TIME_LATENCY-1] && acc_tag[TAG_ACTIVE];

  logic [ROW_CAND-1:0][SCAN_W-1:0] stored;
  logic [ROW_CAND-1:0][SCAN_W-1:0] updated;
  logic [   ROW_W-1:0]             read_row;
  logic [COLUMN_W-1:0]             read_column_r;

  always_comb begin
    for (int c = 0; c < ROW_CAND; c++) begin
      logic [SCAN_W:0] sum;
      sum = (SCAN_W + 1)'(pooled[c]) + (acc_tag[TAG_FIRST] ? '0 : (SCAN_W + 1)'(stored[c]));
      updated[c] = sum[SCAN_W] ? '1 : sum[SCAN_W-1:0];
    end
  end

  // Software reads share the port, and are served only while no scan runs
  if (ROW_CAND > 1) begin : g_read_split
    assign read_row = early_active ? early_row : i_raddr[SCAN_ADDR_W-1:COLUMN_W];
    always_ff @(posedge i_clk) read_column_r <= i_raddr[COLUMN_W-1:0];
  end else begin : g_read_row
    assign read_row = early_active ? early_row : i_raddr;
    always_ff @(posedge i_clk) read_column_r <= '0;
  end

  gsv_cdc_buffer #(
      .DEPTH  (FFT_T),
      .WIDTH  (ROW_CAND * SCAN_W),
      .USE_RAM(USE_RAM)
  ) u_metric (
      .i_clk  (i_clk),
      .i_wen  (acc_active),
      .i_waddr(acc_row),
      .i_wdata(updated),
      .i_ren  (i_rst_n),
      .i_raddr(read_row),
      .o_rdata(stored)
  );

  assign o_rdata = stored[read_column_r];

  // ---------------------------------------------------------------------------
  // Peak of the last block, pipelined maximum over the row
  // ---------------------------------------------------------------------------
  // The accumulated row is registered ahead of the first compare, so that the
  // accumulate add and the compare sit in separate stages.
  logic [ROW_CAND-1:0][SCAN_W-1:0] updated_r;
  logic [   ROW_W-1:0]             updated_row_r;
  logic                            updated_valid_r;

  always_ff @(posedge i_clk) begin
    updated_r     <= updated;
    updated_row_r <= acc_row;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) updated_valid_r <= 1'b0;
    else updated_valid_r <= acc_active && acc_tag[TAG_LAST];
  end

  typedef struct packed {
    logic [SCAN_W-1:0]      metric;
    logic [SCAN_ADDR_W-1:0] index;
  } peak_t;

  for (genvar level = 0; level <= TREE_LEVELS; level++) begin : g_level
    localparam int COUNT = level_count(level);
    peak_t [COUNT-1:0] node;
    logic              valid;
    logic              last_row;

    if (level == 0) begin : g_leaf
      for (genvar c = 0; c < ROW_CAND; c++) begin : g_cand
        assign node[c].metric = updated_r[c];
        assign node[c].index  = SCAN_ADDR_W'(int'(updated_row_r) * ROW_CAND + c);
      end
      assign valid    = updated_valid_r;
      assign last_row = updated_row_r == ROW_W'(FFT_T - 1);
    end else begin : g_node
      peak_t [COUNT-1:0] node_r;
      logic              valid_r;
      logic              last_row_r;

      localparam int RADIX = level_count(level - 1) / COUNT;

      // All pairs are compared side by side, so a level holds one compare
      // deep. A later candidate wins only when it is strictly larger.
      always_ff @(posedge i_clk) begin
        for (int c = 0; c < COUNT; c++) begin
          logic [RADIX-1:0][RADIX-1:0] larger;
          logic [RADIX-1:0]            wins;
          for (int k = 0; k < RADIX; k++) begin
            for (int j = 0; j < RADIX; j++) begin
              larger[k][j] = g_level[level-1].node[RADIX*c+k].metric >
                             g_level[level-1].node[RADIX*c+j].metric;
            end
          end
          for (int k = 0; k < RADIX; k++) begin
            wins[k] = 1'b1;
            for (int j = 0; j < RADIX; j++) begin
              if (j < k && !larger[k][j]) wins[k] = 1'b0;
              if (j > k && larger[j][k]) wins[k] = 1'b0;
            end
          end
          node_r[c] <= g_level[level-1].node[RADIX*c];
          for (int k = 1; k < RADIX; k++) begin
            if (wins[k]) node_r[c] <= g_level[level-1].node[RADIX*c+k];
          end
        end
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          valid_r    <= 1'b0;
          last_row_r <= 1'b0;
        end else begin
          valid_r    <= g_level[level-1].valid;
          last_row_r <= g_level[level-1].last_row;
        end
      end

      assign node     = node_r;
      assign valid    = valid_r;
      assign last_row = last_row_r;
    end
  end

  // The first row of the last block restarts the running maximum
  function automatic logic first_row(input logic [SCAN_ADDR_W-1:0] index);
    return index < SCAN_ADDR_W'(ROW_CAND);
  endfunction

  peak_t best_r;
  logic  done_r;
  peak_t row_best;
  logic  row_valid;
  logic  row_last;

  assign row_best  = g_level[TREE_LEVELS].node[0];
  assign row_valid = g_level[TREE_LEVELS].valid;
  assign row_last  = g_level[TREE_LEVELS].last_row;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      best_r <= '0;
      done_r <= 1'b0;
    end else begin
      done_r <= row_valid && row_last;
      if (row_valid && (row_best.metric > best_r.metric || first_row(row_best.index))) begin
        best_r <= row_best;
      end
    end
  end

  assign o_done        = done_r;
  assign o_peak        = best_r.index;
  assign o_peak_metric = best_r.metric;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_candidates_fill_rows :
  assert property (@(posedge i_clk) ROW_CAND * FFT_T == SCAN_CAND);
  a_tag_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_tag, o_done}));
  a_done_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> $past(row_valid));

endmodule
