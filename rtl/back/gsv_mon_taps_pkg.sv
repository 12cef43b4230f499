// =============================================================================
// gsv_mon_taps_pkg.sv : types and helpers of the tap analysis
// =============================================================================

package gsv_mon_taps_pkg;

  localparam int ACC_W = 32;
  localparam int VAL_W = 16;
  localparam int FILTERS = 4;
  localparam int FREQS = 3;

  // Frequencies, in the order of the H registers
  localparam int F_PLUS = 0;
  localparam int F_MINUS = 1;
  localparam int F_ZERO = 2;

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [VAL_W-1:0] val_t;

  // H of the four filters at the three frequencies, real and imaginary
  typedef val_t [FILTERS-1:0][FREQS-1:0][1:0] response_t;

  // ---------------------------------------------------------------------------
  // Leading one of a ones-complement magnitude
  // ---------------------------------------------------------------------------
  function automatic logic [4:0] lead_one(logic [ACC_W-1:0] bits);
    logic [4:0] position;
    position = '0;
    for (int b = 0; b < ACC_W; b++) if (bits[b]) position = 5'(b);
    return position;
  endfunction

  function automatic logic [ACC_W-1:0] ones_mag(acc_t value);
    return value ^ {ACC_W{value[ACC_W-1]}};
  endfunction

endpackage
