// =============================================================================
// tb_bfm_selftest.sv : BFMs against small reference responders
// =============================================================================

module tb_bfm_selftest #(
    parameter int P = 16
);

  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);
  localparam int USER_W = SLOTS + 2 + COUNT_W;
  localparam int LANE_W = 2 * P * 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  int checks = 0;
  int failures = 0;
  string case_dir = "build/dv/selftest";

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      $error("%s", what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // APB responder: 16 words, wait states by window, errors past 0x1000
  // ---------------------------------------------------------------------------
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [17:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic [31:0] regs_r  [16];
  int          wait_r;

  tb_apb_bfm apb (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .o_pstrb  (pstrb),
      .o_pprot  (pprot),
      .i_prdata (prdata),
      .i_pready (pready),
      .i_pslverr(pslverr)
  );

  function automatic int waits_for(input logic [17:0] addr);
    return (addr >= 18'h800 && addr < 18'h1000) ? 3 : 1;
  endfunction

  always @(posedge clk) begin
    pready  <= 1'b0;
    pslverr <= 1'b0;
    prdata  <= '0;
    if (!rst_n) begin
      wait_r <= 0;
      foreach (regs_r[k]) regs_r[k] <= 32'(k) * 32'h0101_0101;
    end else if (psel && penable && !pready) begin
      if (wait_r + 1 < waits_for(paddr)) begin
        wait_r <= wait_r + 1;
      end else begin
        wait_r <= 0;
        pready <= 1'b1;
        if (paddr >= 18'h1000) begin
          pslverr <= 1'b1;
        end else if (pwrite) begin
          for (int b = 0; b < 4; b++) if (pstrb[b]) regs_r[paddr[5:2]][8*b+:8] <= pwdata[8*b+:8];
        end else begin
          prdata <= regs_r[paddr[5:2]];
        end
      end
    end
  end

  task automatic test_apb();
    logic [31:0] data;
    logic err;
    apb.apb_read(18'h8, data, err);
    check(!err && data == 32'h0202_0202 && apb.last_waits == 1, $sformatf(
          "APB read %08h waits %0d", data, apb.last_waits));
    apb.apb_write(18'h8, 32'hDEAD_BEEF, err, 4'b0101);
    apb.apb_read(18'h8, data, err);
    check(data == 32'h02AD_02EF, $sformatf("APB strobes gave %08h", data));
    apb.apb_read(18'h804, data, err);
    check(!err && apb.last_waits == 3, $sformatf("APB slow window waits %0d", apb.last_waits));
    apb.apb_write(18'h2000, 32'h1, err);
    check(err && apb.last_waits == 1, "APB error not reported");
    apb.apb_write(18'h3C, 32'h5A5A_5A5A, err);
    apb.apb_read(18'h3C, data, err, 1'b1);
    check(data == 32'h5A5A_5A5A, "APB back-to-back read");
  endtask

  // ---------------------------------------------------------------------------
  // ADC streamer against an independent reader of the same files
  // ---------------------------------------------------------------------------
  logic                  adc_valid;
  logic   [2*P-1:0][7:0] adc_lane      [4];
  int                    ref_fd        [4];
  longint                adc_beats = 0;
  longint                adc_gaps = 0;
  bit                    adc_on = 1'b0;

  tb_adc_bfm #(
      .P(P)
  ) adc (
      .i_clk  (clk),
      .o_valid(adc_valid),
      .o_xi   (adc_lane[0]),
      .o_xq   (adc_lane[1]),
      .o_yi   (adc_lane[2]),
      .o_yq   (adc_lane[3])
  );

  always @(posedge clk) begin
    if (adc_on && adc_valid) begin
      for (int lane = 0; lane < 4; lane++) begin
        logic [LANE_W-1:0] want;
        if ($fscanf(ref_fd[lane], "%h\n", want) == 1) begin
          if (adc_lane[lane] !== want) begin
            failures++;
            $error("ADC lane %0d beat %0d differs", lane, adc_beats);
          end
        end
      end
      adc_beats++;
    end else if (adc_on) begin
      adc_gaps++;
      if (adc_lane[0] !== '0) begin
        failures++;
        $error("ADC lane not zero in a gap");
      end
    end
  end

  task automatic test_adc();
    string names[4] = '{"xi", "xq", "yi", "yq"};
    for (int lane = 0; lane < 4; lane++)
      ref_fd[lane] = $fopen({case_dir, "/adc_", names[lane], ".hex"}, "r");
    adc.open_files(case_dir);
    @(posedge clk);
    adc_on = 1'b1;
    repeat (50) @(posedge clk);
    adc.gap(7);
    repeat (50) @(posedge clk);
    adc.random_gaps(100);
    repeat (300) @(posedge clk);
    adc.random_gaps(0);
    repeat (10) @(posedge clk);
    check(adc_beats > 300 && adc_gaps >= 7, $sformatf("ADC beats %0d gaps %0d", adc_beats, adc_gaps
          ));
    check(adc.gap_beats == adc_gaps, "ADC gap count");
  endtask

  // ---------------------------------------------------------------------------
  // AXI4-Stream source with superframes, into the sink
  // ---------------------------------------------------------------------------
  localparam int FRAME_SYMBOLS = 8 * 31;

  logic                  tvalid = 1'b0;
  logic                  tready;
  logic   [40*SLOTS-1:0] tdata = '0;
  logic   [  USER_W-1:0] tuser = '0;
  logic                  tlast = 1'b0;
  longint                sent_symbols = 0;
  bit                    source_on = 1'b0;
  bit                    first_beat = 1'b1;
  int                    frame_pos = 0;

  tb_axis_sink #(
      .P(P)
  ) sink (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_tvalid(tvalid),
      .o_tready(tready),
      .i_tdata (tdata),
      .i_tuser (tuser),
      .i_tlast (tlast)
  );

  always @(posedge clk) begin
    if (tvalid && tready) begin
      tvalid <= 1'b0;
      tlast  <= 1'b0;
    end
    if (source_on && (!tvalid || tready) && $urandom_range(3) != 0) begin
      int left;
      logic [40*SLOTS-1:0] data;
      left = FRAME_SYMBOLS - frame_pos;
      data = '0;
      for (int s = 0; s < SLOTS; s++) data[40*s+:36] = {$urandom, $urandom} & 36'h7DF7DF7DF;
      tvalid <= 1'b1;
      tdata  <= data;
      if (left <= SLOTS) begin
        tlast     <= 1'b1;
        tuser     <= {COUNT_W'(left), 1'b0, first_beat, {SLOTS{1'b1}}};
        frame_pos <= SLOTS - left;
      end else begin
        tlast     <= 1'b0;
        tuser     <= {COUNT_W'(SLOTS), 1'b0, first_beat, {SLOTS{1'b1}}};
        frame_pos <= frame_pos + SLOTS;
      end
      first_beat = 1'b0;
      sent_symbols += SLOTS;
    end
  end

  task automatic test_axis();
    sink.frame_symbols = FRAME_SYMBOLS;
    sink.set_ready(sink.READY_RANDOM, 70);
    source_on = 1'b1;
    repeat (1500) @(posedge clk);
    sink.set_ready(sink.READY_SCRIPT, 0, "1100010");
    repeat (1500) @(posedge clk);
    sink.set_ready(sink.READY_LOW);
    repeat (50) @(posedge clk);
    source_on = 1'b0;
    sink.set_ready(sink.READY_HIGH);
    repeat (20) @(posedge clk);
    check(sink.symbols == sent_symbols, $sformatf(
          "sink %0d symbols, source %0d", sink.symbols, sent_symbols));
    check(sink.frames_checked > 20, $sformatf("only %0d superframes checked", sink.frames_checked));
    check(sink.stall_cycles > 50, "no stalls");
    check(sink.errors == 0, "sink reported errors");
  endtask

  tb_watchdog watchdog (.i_clk(clk));

  initial begin
    void'($value$plusargs("CASE=%s", case_dir));
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    test_apb();
    test_adc();
    test_axis();
    failures += int'(apb.errors);
    if (failures == 0 && checks > 0) $display("TEST PASSED: %0d checks", checks);
    else $error("TEST FAILED: %0d failures in %0d checks", failures, checks);
    $finish;
  end

endmodule
