================
14. Common cells
================

14.1 Design
===========

The common cells are written once and shared by every unit: two RAM wrappers,
a vectoring CORDIC, a pipelined adder tree, a parallel prefix network in a
whole and a split form, a split adder and a slot window. Cells with state take ``i_rst_n`` (synchronous, active low).
Every cell that has a pipeline exports its depth as the localparam
``LATENCY``, which callers read through the instance (for example
``u_sum.LATENCY``) instead of repeating the number.

14.2 RAM wrappers
=================

14.2.1 Behaviour
----------------

``gsv_ram_sp #(DEPTH, WIDTH)`` is a single-port RAM. A read (``i_en`` high,
``i_we`` low) returns the word on ``o_rdata`` in the next cycle, and a write
stores the whole word, since the macros have no write mask. ``o_rdata`` holds
its value until the next read, and a write leaves it unchanged.

``gsv_ram_1r1w #(DEPTH, WIDTH)`` has one write port and one read port.
``o_rdata`` follows ``i_ren`` by one cycle and holds between reads. A read of
the address being written in the same cycle returns the old word.

Neither wrapper resets its contents.

14.2.2 Mapping
--------------

An array of at most 4,096 bits stays in flops. A larger array is tiled from
the ASAP7 macros in the table, with rows selected by the upper address bits
and columns padded with zeros. The table lists the macros and when each is
chosen.

=======================  ============  =================================================
Macro                    Words x bits  Chosen for
=======================  ============  =================================================
``fakeram7_2048x39``     2048 x 39     single port, DEPTH of 1,024 or more
``fakeram7_256x256``     256 x 256     single port, DEPTH 128 to 1,023, WIDTH 64 or more
``fakeram7_256x32``      256 x 32      single port, DEPTH 128 to 1,023, WIDTH below 64
``fakeram7_64x256``      64 x 256      single port, DEPTH below 128
``fakeregfile_128x64``   128 x 64      1R1W, DEPTH above 64
``fakeregfile_64x64``    64 x 64       1R1W, DEPTH 33 to 64
``fakeregfile_32x46``    32 x 46       1R1W, DEPTH of 32 or less
=======================  ============  =================================================

The simulation models of these macros are part of the common cells and carry
the macro names. They implement the behaviour of section 14.2.1 (an enabled write
leaves the read output unchanged on the single-port macros). Synthesis must
treat the macros as black boxes with the platform's Liberty and LEF views, so
the model files are left out of the synthesis file list. The register-file
macros are written with every mask bit set.

14.3 CORDIC
===========

``gsv_cordic #(IN_W, ANGLE_W, MAG_W)`` converts a complex input to its angle
and magnitude. ``o_angle`` is a signed fraction of one turn in
[-1/2, 1/2), rounded to ANGLE_W bits, and ``o_mag`` is not gain compensated.
A vector in the left half plane is first rotated by half a turn, followed by
ANGLE_W - 1 micro-rotations. ``o_valid`` follows ``i_valid`` after
LATENCY = ANGLE_W + 1 cycles.

The internal I and Q carry F = max(2, ANGLE_W - IN_W + 4) fraction bits. The
table gives the outputs and their accuracy, with K = 1.64676.

===========  ==========================================  ========================================
Output       Value                                        Error bound
===========  ==========================================  ========================================
``o_angle``  atan2(im, re) / 2 pi x 2^ANGLE_W            2 LSB + (ANGLE_W - 1) 2^-F / abs(z) rad
``o_mag``    floor(K abs(z) 2^(MAG_W - IN_W - 1))         2 LSB
===========  ==========================================  ========================================

The angle table is a generated constant package, written by the script beside
it.

14.4 Adder tree
===============

``gsv_adder_tree #(N, IN_W, OUT_W)`` adds N signed inputs with a register
after every level of pairs, so LATENCY = ceil(log2 N) (0 for N = 1). The sum is
exact inside IN_W + LATENCY bits. It is sign extended to a wider OUT_W and
wraps modulo 2^OUT_W for a narrower one. Inputs beyond N up to the next power
of two are zero.

14.5 Prefix network
===================

``gsv_prefix #(N, W)`` is a Kogge-Stone network of W-bit modular sums.
``o_prefix[i]`` is in[0] + ... + in[i] modulo 2^W. Each of its
LATENCY = ceil(log2 N) levels adds the element 2^l places lower and is
registered.

``gsv_prefix_split #(N, W)`` gives the same sums for wide W. Every level adds
the low W/2 bits and registers their carry, and the high bits add their own
operands and that carry one cycle later, so no add is wider than W - W/2 bits.
The low halves are delayed by one register at the output, which gives
LATENCY = ceil(log2 N) + 1.

14.6 Split adder
================

``gsv_add_split #(W, SUBTRACT)`` forms i_a + i_b, or i_a - i_b when SUBTRACT
is set, modulo 2^W with LATENCY = 2. The low W/2 bits are added in the first
cycle with the carry registered, and the high bits in the second. The
subtraction adds the complement of i_b with a carry into the low half.

14.7 Slot window
================

``gsv_slot_window #(P, H, W)`` holds the last H valid symbols of the stream.
``o_window[0]`` to ``o_window[H-1]`` are that history, oldest first, and
``o_window[H + s]`` is ``i_data[s]`` of the current beat, combinationally
(LATENCY = 0). On a beat with ``i_valid`` high the history takes the last H
entries of the first H + ``i_count`` window entries. ``i_count`` must be
P - 1, P or P + 1 on a valid beat, because each history symbol is a 3:1 mux by
count. Reset clears the history to zero.

14.8 Assertions
===============

The RAM wrappers check that addresses are known and in range when used. The
CORDIC checks that ``o_valid`` is never unknown and the magnitude never
negative. The slot window checks the count of every valid beat. The split
adder checks its result against the whole-width sum or difference, and both
prefix forms check that known inputs give known outputs and that the first
output equals the first input.
