// =============================================================================
// tb_axis_sink.sv : FEC sink with TREADY patterns and stream checks
// =============================================================================

module tb_axis_sink #(
    parameter int P = 16
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_tvalid,
    output logic                           o_tready,
    input  logic [           40*(P+1)-1:0] i_tdata,
    input  logic [(P+1)+2+$clog2(P+2)-1:0] i_tuser,
    input  logic                           i_tlast
);

  localparam int SLOTS = P + 1;
  localparam int COUNT_W = $clog2(P + 2);

  typedef enum int {
    READY_HIGH,
    READY_LOW,
    READY_RANDOM,
    READY_SCRIPT
  } ready_mode_e;

  // ---------------------------------------------------------------------------
  // Settings and results
  // ---------------------------------------------------------------------------
  ready_mode_e ready_mode = READY_HIGH;
  int          ready_percent = 100;
  string       script = "1";
  int          script_pos = 0;

  int          log_fd = 0;
  int          frame_symbols = 0;  // data symbols per superframe, 0 skips the count
  bit          expect_qpsk = 1'b0;
  bit          check_qpsk = 1'b1;
  // An ADC gap flags disc and loses no data symbol, so a case with ADC gaps
  // counts on across disc beats.
  bit          count_across_disc = 1'b0;

  longint      beats = 0;
  longint      symbols = 0;
  longint      frames_checked = 0;
  longint      disc_beats = 0;
  longint      qpsk_beats = 0;
  longint      flushed_beats = 0;
  longint      errors = 0;
  longint      stall_cycles = 0;
  longint      last_beat_cycle = 0;
  longint      cycle = 0;

  // superframe count state
  bit          counting = 1'b0;
  longint      run = 0;

  initial o_tready = 1'b0;

  task automatic open_log(input string path);
    log_fd = $fopen(path, "w");
    if (log_fd == 0) $fatal(1, "sink: cannot open %s", path);
  endtask

  task automatic close_log();
    if (log_fd != 0) $fclose(log_fd);
    log_fd = 0;
  endtask

  task automatic set_ready(input ready_mode_e mode, input int percent = 100,
                           input string pattern = "1");
    ready_mode    = mode;
    ready_percent = percent;
    script        = pattern;
    script_pos    = 0;
  endtask

  // ---------------------------------------------------------------------------
  // TREADY
  // ---------------------------------------------------------------------------
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    case (ready_mode)
      READY_HIGH:   o_tready <= 1'b1;
      READY_LOW:    o_tready <= 1'b0;
      READY_RANDOM: o_tready <= ($urandom_range(99) < ready_percent);
      READY_SCRIPT: begin
        o_tready   <= (script.getc(script_pos) == "1");
        script_pos <= (script_pos + 1) % script.len();
      end
      default:      o_tready <= 1'b1;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Beat fields
  // ---------------------------------------------------------------------------
  wire [  SLOTS-1:0] mask = i_tuser[SLOTS-1:0];
  wire               disc = i_tuser[SLOTS];
  wire               qpsk = i_tuser[SLOTS+1];
  wire [COUNT_W-1:0] split = i_tuser[SLOTS+2+:COUNT_W];

  function automatic int ones(input logic [SLOTS-1:0] bits);
    int total = 0;
    for (int s = 0; s < SLOTS; s++) total += int'(bits[s]);
    return total;
  endfunction

  task automatic fail(input string what);
    errors++;
    $error("sink: %s (beat %0d)", what, beats);
  endtask

  // ---------------------------------------------------------------------------
  // Collect accepted beats
  // ---------------------------------------------------------------------------
  always @(posedge i_clk) begin
    if (i_rst_n && i_tvalid === 1'b1 && !o_tready) stall_cycles++;
    if (i_rst_n && i_tvalid === 1'b1 && o_tready) begin
      int valid_slots;
      valid_slots = ones(mask);

      // mask is a prefix of ones, full unless flushed
      for (int s = 0; s < SLOTS; s++) begin
        if (mask[s] !== (s < valid_slots)) begin
          fail($sformatf("mask %h is not a prefix", mask));
          break;
        end
      end
      if (valid_slots == 0) fail("beat with an empty mask");
      if (valid_slots != SLOTS) flushed_beats++;
      if (!i_tlast && int'(split) != valid_slots)
        fail($sformatf("split %0d without TLAST, %0d slots", split, valid_slots));
      if (i_tlast && int'(split) > valid_slots)
        fail($sformatf("split %0d past %0d slots", split, valid_slots));
      if (check_qpsk && qpsk !== expect_qpsk) fail($sformatf("qpsk flag %b", qpsk));
      if (qpsk) qpsk_beats++;

      // slot contents
      for (int s = 0; s < SLOTS; s++) begin
        logic [39:0] word;
        word = i_tdata[40*s+:40];
        if (s >= valid_slots && word !== 40'h0) fail($sformatf("unused slot %0d not zero", s));
        if (word[39:36] !== 4'h0) fail($sformatf("slot %0d pad bits %h", s, word[39:36]));
        if (qpsk && (word[17:12] !== 6'h0 || word[35:30] !== 6'h0))
          fail($sformatf("QPSK slot %0d has b2", s));
        for (int k = 0; k < 6; k++) begin
          if (word[6*k+:6] === 6'h20) fail($sformatf("slot %0d LLR code -32", s));
        end
      end

      // superframe symbol count between TLAST splits
      if (disc) begin
        disc_beats++;
        if (!count_across_disc) counting = 1'b0;
      end
      if (counting) run += i_tlast ? int'(split) : valid_slots;
      if (i_tlast) begin
        if (counting && frame_symbols > 0) begin
          frames_checked++;
          if (run != frame_symbols)
            fail($sformatf("superframe of %0d data symbols, expected %0d", run, frame_symbols));
        end
        counting = 1'b1;
        run      = valid_slots - int'(split);
      end

      if (log_fd != 0)
        $fwrite(
            log_fd, "%0d %0d %0d %0d %0d %h %h\n", cycle, i_tlast, disc, qpsk, split, mask, i_tdata
        );
      beats++;
      symbols += valid_slots;
      last_beat_cycle = cycle;
    end
  end

  // ---------------------------------------------------------------------------
  // AXI4-Stream rules
  // ---------------------------------------------------------------------------
  a_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tvalid && !o_tready |=> i_tvalid);

  a_payload_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tvalid && !o_tready |=> $stable(
      i_tdata
  ) && $stable(
      i_tuser
  ) && $stable(
      i_tlast
  ));

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_tvalid));

  a_payload_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tvalid |-> !$isunknown(
      i_tuser
  ) && !$isunknown(
      i_tlast
  ) && !$isunknown(
      i_tdata
  ));

  a_valid_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n && $past(!i_rst_n) |-> !i_tvalid);

endmodule
