============
13. Monitors
============

13.1 Design
===========

The monitors watch the frame-sync output for pilots and count bit errors,
error power and events. From the pilot error power they estimate the noise
variance N0 and its reciprocal, which scales the LLRs of the demapper. Every
counter runs freely and wraps at its width. One pulse of ``ctrl.latch`` copies
all counters into the status at once, so software reads a coherent set and
takes differences between two latches.

The snapshot stores 16,384 words of 32 bits in eight single-port RAMs of
2,048 words (64 KiB). After it is armed it writes one word per selected beat of
the MIMO or CPE output until it is full, and then pulses ``snap_done``. The
register port reads it through a two-cycle request and acknowledge.

The frequency, dispersion and DGD estimates from the taps are not part of this
unit yet.

13.2 Interface
==============

13.2.1 Ports
------------

The table lists the ports. SLOTS is P + 1 and COUNT_W is clog2(P + 2).

==================  =====  =========================  =======================================
Port                Dir    Type                       Description
==================  =====  =========================  =======================================
``i_clk``           in     logic                      clock
``i_rst_n``         in     logic                      synchronous reset, active low
``i_sb``            in     ``sb_t``                   frame-sync output sideband
``i_count``         in     [COUNT_W]                  valid slots of the beat
``i_x``, ``i_y``    in     ``sym_t`` [SLOTS]          frame-sync output symbols
``i_kind``          in     ``slot_kind_e`` [SLOTS]    slot type
``i_ref_x``         in     [SLOTS][2]                 reference QPSK index of pilot slots, X
``i_ref_y``         in     [SLOTS][2]                 the same for Y
``i_radius_in``     in     [RADIUS_W]                 inner radius, not used
``i_radius_out``    in     [RADIUS_W]                 tracked outer radius
``i_bank``          in     ``param_bank_t``           parameter sets, not used
``i_mimo_*``        in     sideband, count, symbols   MIMO output, snapshot source 0
``i_cpe_*``         in     sideband, count, symbols   CPE output, snapshot source 1
``i_slip``          in     logic                      pulse, cycle slip repaired
``i_sing``          in     logic                      pulse, equalizer singularity
``i_hdr_lost``      in     logic                      pulse, frame lock dropped
``i_drop``          in     logic                      pulse, output beat dropped
``i_ctrl``          in     ``mon_ctrl_t``             latch, arm, capture point, decimation
``o_status``        out    ``mon_status_t``           counters, N0, reciprocal, snapshot state
``i_snap_req``      in     logic                      snapshot read request, one cycle
``i_snap_addr``     in     [14]                       snapshot word index
``o_snap_ack``      out    logic                      acknowledge, two cycles after the request
``o_snap_err``      out    logic                      read refused, valid with the acknowledge
``o_snap_rdata``    out    [32]                       read data, valid with the acknowledge
==================  =====  =========================  =======================================

13.2.2 Status
-------------

The table lists the status fields. The counters show the values copied by the
last latch pulse, and the other fields are live.

===============  ======  =====================================================
Field            Width   Meaning
===============  ======  =====================================================
``ber_errors``   32      pilot bit errors, latched
``ber_bits``     32      pilot bits compared, latched
``evm_sum``      32      pilot error power in units of 256 LSB squared, latched
``evm_count``    32      pilots in ``evm_sum``, latched
``slips``        16      ``i_slip`` pulses, latched
``sing``         16      ``i_sing`` pulses, latched
``hdr_loss``     16      ``i_hdr_lost`` pulses, latched
``drops``        32      ``i_drop`` pulses, latched
``noise_var``    16      N0 / 4, live
``inv_var``      16      round(2^24 / N0), live, to the demapper
``snap_busy``    1       capture in progress, live
``snap_done``    1       pulse, the last word of a capture was written
===============  ======  =====================================================

A latch pulse in cycle t updates the latched fields at the end of cycle t, so
they are valid from cycle t + 1. A counter copied in cycle t holds every event
whose pulse arrived before cycle t and every beat that entered ``i_sb`` before
cycle t - 4 - ceil(log2(2 SLOTS)).

13.3 Pilot statistics
=====================

13.3.1 Pilots
-------------

Slot s of a beat is a pilot of X (and of Y) when ``i_sb.valid`` is high, s is
below ``i_count`` and ``i_kind[s]`` is ``KIND_PILOT``. Each pilot has a
received symbol z (12-bit I and Q) and a reference index q from ``i_ref_x`` or
``i_ref_y``. Its reference point lies on the outer ring at the tracked radius
r = ``i_radius_out`` (unsigned) and angle q pi/2, so the error is
e = z - r for q = 0, z - j r for q = 1, z + r for q = 2 and z + j r for q = 3.
Its error power is d = Re(e)^2 + Im(e)^2, an exact integer.

13.3.2 Bit errors and EVM
-------------------------

The hard decision of a pilot is the QPSK index of the nearest axis: 0 or 2
from the sign of Re(z) when abs(Re(z)) is at least abs(Im(z)), and 1 or 3 from
the sign of Im(z) otherwise (a zero counts as positive). Decision and reference
are labelled q XOR (q >> 1), and the pilot contributes the number of differing
label bits to ``ber_errors`` and 2 to ``ber_bits``. Each pilot adds
floor(d / 256) to ``evm_sum`` and 1 to ``evm_count``. All four counters wrap at
2^32.

13.3.3 Noise variance
---------------------

The pilots are taken in windows of whole beats. A window ends with the beat at
which the number of pilots (X and Y together) since the previous window first
reaches 1,024 or more. With S the sum of d over the window,

  N0 = min( floor(S / 1024), 2^24 - 1 )

  ``noise_var`` = min( floor(S / 4096), 65,535 )

A window of more than 1,024 pilots biases N0 upward by at most
2 SLOTS / 1024. Both fields are 0 after reset.

13.3.4 Reciprocal
-----------------

``inv_var`` is V = round(2^24 / N0) with halves rounded up, saturated to
65,535 (so N0 at or below 256, including 0, gives 65,535). This is the format
the demapper expects: N0 is the mean error power in squared LSB of the 12-bit
symbol, I and Q together. ``inv_var`` is 0 after reset until the first window
has been processed, and the demapper then sends zero LLRs.

The reciprocal is computed by a sequential engine with one 16 x 16 multiplier.
It normalizes N0 to a mantissa m in [1/2, 1), seeds y = 48/17 - 32/17 m, runs
two Newton steps y = y (2 - m y) at 14 fraction bits, scales by the
normalization shift, and then steps V by one until
(2V - 1) N0 <= 2^25 < (2V + 1) N0. It takes up to 32 correction steps of 4
cycles (about 20 cycles in practice) and takes the next N0 as soon as it is
idle. ``inv_var`` changes in the cycle after the engine finishes.

13.4 Snapshot
=============

13.4.1 Capture
--------------

A pulse of ``ctrl.snap_arm`` starts a capture. It samples ``snap_point``
(0 MIMO output, 1 CPE output) and ``snap_decim`` (D), sets ``snap_busy`` and
restarts at word 0, also when a capture is already running. While busy, every
beat of the selected source with ``valid`` high is a candidate. The first
candidate is written, and after each written beat the next D candidates are
skipped. A candidate in the cycle of an arm pulse belongs to no capture. The word of a written beat is taken from one slot, which starts at 0
for every capture and advances by one per written word, wrapping after slot
P - 2, so it is always below the beat's count. Word w of a capture is written at
address w. After word 16,383 the capture stops, ``snap_busy`` falls and
``snap_done`` pulses once.

The table gives the word format. Each field is the top eight bits of the
12-bit component (floor(v / 16)).

=========  ========================
Bits       Field
=========  ========================
7:0        X real
15:8       X imaginary
23:16      Y real
31:24      Y imaginary
=========  ========================

13.4.2 Read port
----------------

A one-cycle ``i_snap_req`` with the word index in ``i_snap_addr`` is answered
exactly two cycles later by a one-cycle ``o_snap_ack`` with ``o_snap_rdata``
and ``o_snap_err``. The read is refused (``o_snap_err`` high, data 0) when
``snap_busy`` is high in the request cycle or in the cycle after it. Requests
may be issued in consecutive cycles. The RAM contents are not reset, so a read
before the first capture returns undefined data.

13.5 Reset
==========

``i_rst_n`` clears every counter and latched field, N0, ``noise_var``,
``inv_var``, the noise window and the reciprocal engine, and stops a capture
without a ``snap_done`` pulse. The RAM contents are kept.

13.6 Assertions
===============

The module checks that every request is acknowledged exactly two cycles later
and no acknowledge comes without a request, that a capture write never meets a
read in one cycle, that the snapshot slot stays below P - 1, that the noise
window stays below 1,024 pilots between beats, and that the reciprocal engine
is never started while busy and converges within its step bound.
