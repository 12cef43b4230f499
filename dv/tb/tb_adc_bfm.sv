// =============================================================================
// tb_adc_bfm.sv : ADC lane streamer from sample files
// =============================================================================

module tb_adc_bfm #(
    parameter int P = 16
) (
    input  logic                i_clk,
    output logic                o_valid,
    output logic [2*P-1:0][7:0] o_xi,
    output logic [2*P-1:0][7:0] o_xq,
    output logic [2*P-1:0][7:0] o_yi,
    output logic [2*P-1:0][7:0] o_yq
);

  localparam int LANE_W = 2 * P * 8;

  typedef enum int {
    MODE_IDLE,
    MODE_FILE,
    MODE_NOISE,
    MODE_GAUSS
  } mode_e;

  mode_e  mode = MODE_IDLE;
  int     fd                   [4];
  bit     at_end = 1'b0;
  longint beats_sent = 0;
  longint gap_beats = 0;
  int     gap_left = 0;
  int     gap_permille = 0;
  int     noise_amplitude = 40;
  real    noise_rms = 40.0;
  longint cycle = 0;
  longint window_from = -1;
  longint window_to = -1;
  bit     window_zero = 1'b0;
  longint file_beats = 0;
  longint gap_at               [$];
  int     gap_length           [$];
  int     gap_index = 0;
  string  lane_name            [4] = '{"xi", "xq", "yi", "yq"};

  initial begin
    o_valid = 1'b0;
    o_xi    = '0;
    o_xq    = '0;
    o_yi    = '0;
    o_yq    = '0;
  end

  // ---------------------------------------------------------------------------
  // Control tasks
  // ---------------------------------------------------------------------------
  task automatic open_files(input string folder);
    for (int lane = 0; lane < 4; lane++) begin
      string path = {folder, "/adc_", lane_name[lane], ".hex"};
      fd[lane] = $fopen(path, "r");
      if (fd[lane] == 0) $fatal(1, "ADC: cannot open %s", path);
    end
    at_end = 1'b0;
    mode   = MODE_FILE;
  endtask

  task automatic start_noise(input int amplitude);
    noise_amplitude = amplitude;
    mode            = MODE_NOISE;
  endtask

  task automatic start_gaussian(input real rms);
    noise_rms = rms;
    mode      = MODE_GAUSS;
  endtask

  task automatic stop();
    mode = MODE_IDLE;
  endtask

  // Valid low for the next beats; the file does not advance, so no sample is lost.
  task automatic gap(input int beats);
    gap_left = beats;
  endtask

  task automatic random_gaps(input int permille);
    gap_permille = permille;
  endtask

  // Valid low, or with zero_samples zeros with valid high, in the cycles
  // from to from + beats - 1 as the sink counts them. The file pauses in
  // both, so no sample is lost.
  task automatic window(input longint from, input int beats, input bit zero_samples);
    window_from = from;
    window_to   = from + beats;
    window_zero = zero_samples;
  endtask

  // Gaps ahead of given file beats, one a line: the file beat, then the
  // length in cycles
  task automatic load_gaps(input string path);
    int     gap_fd;
    int     items;
    longint beat;
    int     length;
    gap_fd = $fopen(path, "r");
    if (gap_fd == 0) $fatal(1, "ADC: cannot open %s", path);
    items = $fscanf(gap_fd, "%d %d\n", beat, length);
    while (items == 2) begin
      gap_at.push_back(beat);
      gap_length.push_back(length);
      items = $fscanf(gap_fd, "%d %d\n", beat, length);
    end
    $fclose(gap_fd);
    if (gap_at.size() == 0) $fatal(1, "ADC: no gap in %s", path);
    gap_index = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Drive one beat per cycle
  // ---------------------------------------------------------------------------
  function automatic logic [LANE_W-1:0] noise_word();
    logic [LANE_W-1:0] word;
    for (int k = 0; k < 2 * P; k++) begin
      int value = int'($urandom_range(2 * noise_amplitude)) - noise_amplitude;
      word[8*k+:8] = 8'(value);
    end
    return word;
  endfunction

  // Box-Muller, rounded and clipped to the 8-bit range
  function automatic logic [LANE_W-1:0] gaussian_word();
    logic [LANE_W-1:0] word;
    for (int k = 0; k < 2 * P; k++) begin
      real u1 = (real'($urandom) + 1.0) / 4294967297.0;
      real u2 = real'($urandom) / 4294967296.0;
      real value = noise_rms * $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
      int  level = int'(value);
      if (level > 127) level = 127;
      if (level < -128) level = -128;
      word[8*k+:8] = 8'(level);
    end
    return word;
  endfunction

  always @(posedge i_clk) begin
    logic [LANE_W-1:0] word[4];
    bit send;
    bit zero;
    cycle <= cycle + 1;
    send = (mode != MODE_IDLE) && !(mode == MODE_FILE && at_end);
    zero = 1'b0;
    if (mode == MODE_FILE && gap_index < gap_at.size() && file_beats == gap_at[gap_index]) begin
      gap_left = gap_length[gap_index];
      gap_index++;
    end
    if (send && cycle >= window_from && cycle < window_to) begin
      if (window_zero) zero = 1'b1;
      else send = 1'b0;
    end else if (send && gap_left > 0) begin
      gap_left--;
      send = 1'b0;
    end else if (send && gap_permille > 0 && $urandom_range(999) < gap_permille) begin
      send = 1'b0;
    end
    if (!send && mode != MODE_IDLE) gap_beats++;

    if (zero) begin
      for (int lane = 0; lane < 4; lane++) word[lane] = '0;
    end else if (send && mode == MODE_FILE) begin
      for (int lane = 0; lane < 4; lane++) begin
        if ($fscanf(fd[lane], "%h\n", word[lane]) != 1) begin
          at_end = 1'b1;
          send   = 1'b0;
        end
      end
      if (send) file_beats++;
    end else if (send && mode == MODE_GAUSS) begin
      for (int lane = 0; lane < 4; lane++) word[lane] = gaussian_word();
    end else if (send) begin
      for (int lane = 0; lane < 4; lane++) word[lane] = noise_word();
    end

    o_valid <= send;
    if (send) begin
      o_xi <= word[0];
      o_xq <= word[1];
      o_yi <= word[2];
      o_yq <= word[3];
      beats_sent++;
    end else begin
      o_xi <= '0;
      o_xq <= '0;
      o_yi <= '0;
      o_yq <= '0;
    end
  end

endmodule
