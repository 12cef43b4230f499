// =============================================================================
// tb_gsv_fe.sv : front end against the NumPy model
// =============================================================================

module tb_gsv_fe
  import gsv_pkg::*;
  import gsv_fe_pkg::*;
#(
    parameter int P = 16
);

  localparam int N = 2 * P;
  localparam int MAX_CYCLES = 9000;
  localparam int STIM_W = 128;
  localparam int EXP_W = 2 + 4 * N * 10;

  logic clk = 0;
  always #2 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                           rst_n;
  logic                           adc_valid;
  logic        [N-1:0][ADC_W-1:0] adc       [4];
  logic                           blk_start;
  logic                           set;
  param_bank_t                    bank;
  fe_ctrl_t                       ctrl;
  fe_status_t                     status;
  sb_t                            sb;
  smp_t        [N-1:0]            out_x;
  smp_t        [N-1:0]            out_y;

  gsv_fe #(
      .P(P)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_adc_valid(adc_valid),
      .i_adc_xi   (adc[0]),
      .i_adc_xq   (adc[1]),
      .i_adc_yi   (adc[2]),
      .i_adc_yq   (adc[3]),
      .i_blk_start(blk_start),
      .i_set      (set),
      .i_bank     (bank),
      .i_ctrl     (ctrl),
      .o_status   (status),
      .o_sb       (sb),
      .o_x        (out_x),
      .o_y        (out_y)
  );

  // ---------------------------------------------------------------------------
  // ADC lanes
  // ---------------------------------------------------------------------------
  tb_adc_bfm #(
      .P(P)
  ) u_adc (
      .i_clk  (clk),
      .o_valid(adc_valid),
      .o_xi   (adc[0]),
      .o_xq   (adc[1]),
      .o_yi   (adc[2]),
      .o_yq   (adc[3])
  );

  // ---------------------------------------------------------------------------
  // Files from the model
  // ---------------------------------------------------------------------------
  logic [STIM_W-1:0] stim[MAX_CYCLES];
  logic [EXP_W-1:0] expect_mem[MAX_CYCLES];
  logic [31:0] power_mem[MAX_CYCLES];
  logic [32:0] gain_mem[MAX_CYCLES];
  string dir;
  int cycles;
  int beats;
  int powers;
  int gaps;

  int errors = 0;
  int checks = 0;
  int beat_index = 0;
  int power_index = 0;
  int gap_count = 0;

  logic [STIM_W-1:0] samples;
  logic [EXP_W-1:0] expected;

  task automatic apply(input logic [STIM_W-1:0] row, input int cycle);
    rst_n = row[0];
    if (cycle >= 0 && adc_valid !== row[1]) begin
      errors++;
      $error("cycle %0d: ADC valid %b, the schedule has %b", cycle, adc_valid, row[1]);
    end
    blk_start = row[2];
    set = row[3];
    ctrl = '0;
    ctrl.hold = row[4];
    ctrl.dc_en = row[5];
    ctrl.gsop_en = row[6];
    ctrl.agc_en = row[7];
    ctrl.gsop_shift = row[11:8];
    ctrl.agc_shift = row[15:12];
    // Fields are peeled off by shifts, because variable part-selects of wide words
    // were mis-evaluated by one simulator
    bank = '0;
    samples = row >> 16;
    for (int s = 0; s < 2; s++) begin
      for (int lane = 0; lane < 4; lane++) begin
        bank[s].skew[lane] = samples[8:0];
        samples = samples >> 9;
      end
      bank[s].dc_shift = samples[3:0];
      bank[s].agc_target = samples[19:4];
      samples = samples >> 20;
    end
  endtask

  // The streamer decides a beat one cycle ahead of the row that the DUT
  // samples with it, so a gap is requested while the row before is applied.
  task automatic schedule_gap(input int cycle);
    if (cycle < cycles && !stim[cycle][1]) u_adc.gap(1);
  endtask

  function automatic logic [9:0] got_sample(int lane, int i);
    case (lane)
      0: return out_x[i].re;
      1: return out_x[i].im;
      2: return out_y[i].re;
      default: return out_y[i].im;
    endcase
  endfunction

  task automatic check_outputs(input int cycle);
    int bad;
    if (sb.valid) begin
      if (beat_index >= beats) begin
        errors++;
        $error("cycle %0d: unexpected valid beat", cycle);
      end else begin
        bad = 0;
        expected = expect_mem[beat_index] >> 2;
        for (int lane = 0; lane < 4; lane++) begin
          for (int i = 0; i < N; i++) begin
            logic [9:0] want;
            logic [9:0] got;
            want = expected[9:0];
            expected = expected >> 10;
            got = got_sample(lane, i);
            if (got !== want) begin
              if (bad < 8)
                $display(
                    "  lane %0d sample %0d: %0d expected %0d", lane, i, $signed(got), $signed(want)
                );
              bad++;
            end
          end
        end
        if ({sb.set, sb.blk_start} !== expect_mem[beat_index][1:0]) begin
          $display("  sideband %b expected %b", {sb.set, sb.blk_start},
                   expect_mem[beat_index][1:0]);
          bad++;
        end
        checks++;
        if (bad != 0) begin
          errors++;
          $error("cycle %0d: beat %0d differs from the model in %0d fields", cycle, beat_index,
                 bad);
        end
      end
      beat_index++;
    end
    if (status.power_valid) begin
      checks++;
      if (power_index >= powers || {status.power_y, status.power_x} !== power_mem[power_index]) begin
        errors++;
        $error("cycle %0d: block power %0d %0d expected %h", cycle, status.power_x, status.power_y,
               power_mem[power_index]);
      end
      power_index++;
    end
    if (status.adc_gap) gap_count++;
    if (cycle > 0 && gain_mem[cycle-1][32]) begin
      checks++;
      if ({status.agc_gain_y, status.agc_gain_x} !== gain_mem[cycle-1][31:0]) begin
        errors++;
        $error("cycle %0d: AGC gain %h %h expected %h", cycle, status.agc_gain_x,
               status.agc_gain_y, gain_mem[cycle-1][31:0]);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    int fd;
    if (!$value$plusargs("DIR=%s", dir)) $fatal(1, "+DIR missing");
    fd = $fopen({dir, "/counts.txt"}, "r");
    if (fd == 0) $fatal(1, "no counts file in %s", dir);
    if ($fscanf(fd, "%d %d %d %d", cycles, beats, powers, gaps) != 4) $fatal(1, "bad counts");
    $fclose(fd);
    if (cycles > MAX_CYCLES) $fatal(1, "too many cycles");
    $readmemh({dir, "/stim.hex"}, stim);
    $readmemh({dir, "/expect.hex"}, expect_mem);
    if (powers > 0) $readmemh({dir, "/power.hex"}, power_mem);
    $readmemh({dir, "/gain.hex"}, gain_mem);

    apply('0, -1);
    u_adc.open_files(dir);
    schedule_gap(0);
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      check_outputs(c);
      apply(stim[c], c);
      schedule_gap(c + 1);
    end
    @(negedge clk);
    check_outputs(cycles);

    if (beat_index != beats) begin
      errors++;
      $error("%0d output beats, model has %0d", beat_index, beats);
    end
    if (power_index != powers) begin
      errors++;
      $error("%0d block powers, model has %0d", power_index, powers);
    end
    if (gap_count != gaps) begin
      errors++;
      $error("%0d gap pulses, model has %0d", gap_count, gaps);
    end
    if (errors == 0 && checks > 0) $display("TEST PASSED: %0d checks", checks);
    else $error("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

  initial begin
    repeat (MAX_CYCLES + 100) @(posedge clk);
    $fatal(1, "watchdog");
  end

endmodule
