============
13. Monitors
============

13.1 Design
===========

The monitors watch the frame-sync output and report the state of the link in
operator units. Pilots give the bit-error and EVM counters and the noise
variance N0. Before frame lock, when no pilot is labelled, N0 comes from a
decision-directed estimate on two slots of each polarization in every group of
16 slots, so the reciprocal
that scales the demapper LLRs is valid long before the sequencer reaches
LOCKED. Event counters count slips, phase steps, header losses, singularity
events and dropped beats. One pulse of ``ctrl.latch`` copies every counter
into the status at once, so software reads a coherent set and takes
differences between two latches.

Two sequential engines turn slow state into estimates. The estimate engine
converts the NCO frequency word into kHz and the noise variance into an SNR
in dB. The tap engine reads the 124 taps of the MIMO filter through its read
port and evaluates the 2x2 response at three frequencies, from which it takes
the DGD and the residual chromatic dispersion. Each engine has one multiplier
and starts at a block start when it is idle, and its results are published at
the next block starts.

The snapshot stores 16,384 words of 32 bits in eight single-port RAMs of
2,048 words (64 KiB). After it is armed it writes one word per selected beat of
the MIMO or CPE output until it is full, and then pulses ``snap_done``. The
register port reads it through a two-cycle request and acknowledge.

13.2 Interface
==============

13.2.1 Ports
------------

The table lists the ports. SLOTS is P + 1 and COUNT_W is clog2(P + 2).

=======================  =====  =========================  ===========================================
Port                     Dir    Type                       Description
=======================  =====  =========================  ===========================================
``i_clk``                in     logic                      clock
``i_rst_n``              in     logic                      synchronous reset, active low
``i_sb``                 in     ``sb_t``                   frame-sync output sideband
``i_count``              in     [COUNT_W]                  valid slots of the beat
``i_x``, ``i_y``         in     ``sym_t`` [SLOTS]          frame-sync output symbols
``i_kind``               in     ``slot_kind_e`` [SLOTS]    slot type
``i_ref_x``              in     [SLOTS][2]                 reference QPSK index of pilot slots, X
``i_ref_y``              in     [SLOTS][2]                 the same for Y
``i_radius_in``          in     [RADIUS_W]                 tracked inner radius
``i_radius_out``         in     [RADIUS_W]                 tracked outer radius
``i_bank``               in     ``param_bank_t``           parameter sets, qpsk and disp of bank[set]
``i_mimo_*``             in     sideband, count, symbols   MIMO output, snapshot source 0
``i_cpe_*``              in     sideband, count, symbols   CPE output, snapshot source 1
``i_step_event``         in     logic                      pulse, CPE phase step flagged
``i_slip_detect``        in     logic                      pulse, cycle slip detected
``i_slip_repair``        in     logic                      pulse, cycle slip repaired
``i_slip_unrepaired``    in     logic                      pulse, cycle slip left unrepaired
``i_sing``               in     logic                      pulse, equalizer singularity
``i_hdr_lost``           in     logic                      pulse, frame lock dropped
``i_drop``               in     logic                      pulse, output beat dropped
``i_nco_freq``           in     [32]                       NCO frequency word, 2^-32 turn per symbol
``o_tap_raddr``          out    [7]                        MIMO tap read address, {filter, index}
``i_tap_rdata``          in     ``tap_t``                  tap at the address of the previous cycle
``i_ctrl``               in     ``mon_ctrl_t``             latch, arm, capture point, decimation
``o_status``             out    ``mon_status_t``           counters, N0, estimates, snapshot state
``i_snap_req``           in     logic                      snapshot read request, one cycle
``i_snap_addr``          in     [14]                       snapshot word index
``o_snap_ack``           out    logic                      acknowledge, two cycles after the request
``o_snap_err``           out    logic                      read refused, valid with the acknowledge
``o_snap_rdata``         out    [32]                       read data, valid with the acknowledge
=======================  =====  =========================  ===========================================

The tap read address holds the filter (0 hxx, 1 hxy, 2 hyx, 3 hyy) in bits
6:5 and the tap index (0 to 30) in bits 4:0. The MIMO filter answers with the
tap as it applies it, after the tap-count mask, and with zero for index 31.

13.2.2 Status
-------------

The table lists the status fields. The counters show the values copied by the
last latch pulse. The noise fields and the snapshot state are live, and the
estimates change only in the cycle after a block start (``i_sb.blk_start``).
The register file latches the noise fields with the counters.

===================  ======  =====================================================
Field                Width   Meaning
===================  ======  =====================================================
``ber_errors``       32      pilot bit errors, latched
``ber_bits``         32      pilot bits compared, latched
``evm_sum``          32      pilot error power in units of 256 LSB squared, latched
``evm_count``        32      pilots in ``evm_sum``, latched
``slips``            16      ``i_slip_repair`` pulses, latched
``sing``             16      ``i_sing`` pulses, latched
``hdr_loss``         16      ``i_hdr_lost`` pulses, latched
``drops``            32      ``i_drop`` pulses, latched
``steps``            16      ``i_step_event`` pulses, latched
``slip_detect``      16      ``i_slip_detect`` pulses, latched
``slip_unrepaired``  16      ``i_slip_unrepaired`` pulses, latched
``noise_var``        16      N0 / 4, live
``inv_var``          16      round(2^24 / N0), live, to the demapper
``freq_khz``         32      frequency offset in kHz, signed (section 13.6.1)
``snr``              16      Es / N0 in units of 1/256 dB, signed (section 13.6.2)
``dgd``              16      DGD in units of 0.01 ps (section 13.6.3)
``residual``         16      residual dispersion in ps/nm, signed (section 13.6.3)
``disp``             32      dispersion of bank[set] plus ``residual``, ps/nm, signed
``taps_valid``       1       the last tap analysis had a non-singular response
``snap_busy``        1       capture in progress, live
``snap_done``        1       pulse, the last word of a capture was written
===================  ======  =====================================================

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
2^32. The pilot BER is ``ber_errors`` / ``ber_bits`` over the difference of two
latched sets.

13.4 Noise variance
===================

13.4.1 Terms and windows
------------------------

N0 is the mean squared distance from a received symbol to its constellation
point, in squared LSB of the 12-bit symbol, I and Q together. Every symbol
enters the sums as its term floor(d / 64), so a window of 2^k symbols gives

  N0 = min( floor(S / 2^(k - 6)), 2^24 - 1 )

  ``noise_var`` = min( floor(S / 2^(k - 4)), 65,535 )

with S the sum of the terms of the window. The floors make N0 low by at most
64, which is 1 % of N0 at 20 dB SNR with an outer radius of 1,000 LSB.

13.4.2 Pilot windows
--------------------

Pilots are taken in windows of whole beats, with d from section 13.3.1. A
window ends with the beat at which the number of pilots (X and Y together)
since the previous window first reaches W, and k is log2(W). W is 256 for the
first window after reset or after an ``i_hdr_lost`` pulse, and 1,024 for the
windows that follow it. A window of more than W pilots biases N0 upward by at
most 2 ceil(SLOTS / 32) / W, because no beat holds more pilots than that. An
``i_hdr_lost`` pulse discards the open window, and a window that would end in
the cycle of such a pulse is discarded too.

13.4.3 Blind estimate
---------------------

Every beat with ``i_sb.valid`` high gives T = 4 max(1, P / 16) terms, from
slots 16g and 16g + 1 of both polarizations for every group g of 16 slots
(slots 0 and 1 when P is below 16), whatever their kind and whatever
``i_count``. For a symbol z = x + j y with ax = abs(x) and ay = abs(y), the
nearest outer point lies on the axis of the larger component and the nearest
inner point in the quadrant of z, so

  d_outer = (max(ax, ay) - ro)^2 + min(ax, ay)^2

  d_inner = (ax - rh)^2 + (ay - rh)^2,  rh = floor((ri 46,341 + 32,768) / 65,536)

  d = d_outer in QPSK mode, min(d_outer, d_inner) in 8QAM

with ro = ``i_radius_out``, ri = ``i_radius_in`` and the mode from
``i_bank[i_sb.set].qpsk``, all taken in the cycle the beat enters.

A blind window holds exactly 4,096 / P beats, which span 4,096 symbols per
polarization at every P, and ends with its last beat. Its length is fixed in
symbols rather than in beats, so that the N0 in use when the sequencer reaches
LOCKED was measured on the symbols just before it and not on earlier stages
of acquisition. The table gives the window at the build sizes. The window
length and the slot choice are checked against the reference model by
``mon_blind_p128``, ``mon_stats_p8`` and ``mon_stats_p16``.

====  =====  ================  ==============  ==
P     Beats  Terms per beat T  Terms, 2^k      k
====  =====  ================  ==============  ==
8     512    4                 2,048           11
16    256    4                 1,024           10
128   32     32                1,024           10
====  =====  ================  ==============  ==

Because a symbol that has crossed a decision boundary is measured to the
wrong point, the blind N0 is low at low SNR. On ring 8QAM of ratio 2 it is
1 % low at 13 dB and 10 % low at 10 dB Es/N0, and within 0.2 % at 20 dB
(``model_blind_bias``).

The blind N0 sets the LLR scale from the first blind window until the first
pilot window after frame lock closes, which at a pilot interval of 64 takes
about 512 beats at P = 16 and 64 beats at P = 128. At 10 dB the LLRs of that
time are therefore about 10 % too large. Their signs do not change.

13.4.4 Which window sets N0
---------------------------

The pilot estimate takes over as soon as a pilot window has closed since reset
or the last ``i_hdr_lost``. Until then every blind window sets N0, and after
it only pilot windows do. A pilot window that ends with the beat entering in
cycle c sets N0 and ``noise_var`` from cycle c + 6 + ceil(log2(2 SLOTS)). A
blind window that ends with the beat entering in cycle c sets them from cycle
c + 8 + log2(T), which is c + 10 up to P = 16 and c + 13 at P = 128. The
log2(T) cycles are the levels of the pipelined adder tree that sums the terms
of a beat. After reset, N0 and ``noise_var`` are 0 until the first blind
window has closed. At every build size this is far shorter than the
acquisition stages ahead of LOCKED, so ``inv_var`` is valid when the sequencer
reaches LOCKED.

13.4.5 Reciprocal
-----------------

``inv_var`` is V = round(2^24 / N0) with halves rounded up, saturated to
65,535 (so N0 at or below 256, including 0, gives 65,535). This is the format
the demapper expects. ``inv_var`` is 0 after reset until the first window has
been processed, and the demapper sends zero LLRs in that time only.

The reciprocal is computed by a sequential engine with one 16 x 16 multiplier.
It normalizes N0 to a mantissa m in [1/2, 1), seeds y = 48/17 - 32/17 m, runs
two Newton steps y = y (2 - m y) at 14 fraction bits, scales by the
normalization shift, and then steps V by one until
(2V - 1) N0 <= 2^25 < (2V + 1) N0. It takes up to 32 correction steps of 4
cycles (about 20 cycles in practice) and takes the next N0 as soon as it is
idle. ``inv_var`` changes in the cycle after the engine finishes, at most 150
cycles after N0.

13.5 Event counters
===================

Each event input is a one-cycle pulse and adds one to its counter in the next
cycle. The counters run freely, wrap at their width and are copied by the
latch pulse with the pilot counters. The table lists them with their sources
in the top level.

=====================  ==========================  =====================================
Counter                Input                       Source
=====================  ==========================  =====================================
``slips``              ``i_slip_repair``           frame sync, slip repaired
``slip_detect``        ``i_slip_detect``           frame sync, slip detected
``slip_unrepaired``    ``i_slip_unrepaired``       frame sync, slip found and not repaired
``steps``              ``i_step_event``            frame sync, CPE phase step flagged
``hdr_loss``           ``i_hdr_lost``              frame sync, lock dropped
``sing``               ``i_sing``                  adaptation, singularity reinitialization
``drops``              ``i_drop``                  output port, beat dropped
=====================  ==========================  =====================================

13.6 Estimates
==============

Both engines start in the cycle of a block start in which they are idle. The
estimate engine takes about 50 cycles and the tap engine 1,151, so each runs
again at the first block start after it finishes. Each engine writes all its
results in the last cycle of its run, so one block start publishes the
frequency and SNR of one run, and the DGD, residual and ``taps_valid`` of one
run, whichever cycle of a run it falls in (``mon_taps_publish``, ``mon_est``).
At P = 16, where a block is 64 cycles, the frequency and SNR change at every
block start and the tap analysis at about every eighteenth. The table gives
the format, resolution and accuracy of each estimate, with the test that
measured the accuracy.

=================  ===================  ==============  =====================================  =====================
Estimate           Format               Resolution      Accuracy                               Measured by
=================  ===================  ==============  =====================================  =====================
Frequency offset   32-bit signed, kHz   1 kHz           1.2e-5 of the offset plus 0.5 kHz      ``mon_est``
SNR                16-bit signed        1/256 dB        5/256 dB against 10 log10(Es / N0)     ``mon_est``
Pilot BER          two 32-bit counters  1 bit error     exact                                  ``mon_stats_p16``
DGD                16-bit, 0.01 ps      0.01 ps         0.3 ps against the analysis            ``mon_taps``
Residual CD        16-bit signed        1 ps/nm         3 ps/nm against the analysis           ``mon_taps``
Total CD           32-bit signed        1 ps/nm         that of the residual                   ``mon_stats_p16``
=================  ===================  ==============  =====================================  =====================

The worst errors seen by ``mon_est`` are 254 kHz at 17 GHz and 3/256 dB, and
by ``mon_taps`` 0.01 ps and 1 ps/nm. How closely the analysis of the taps
reports the link depends on how well 31 taps invert it. On ideal inverses of
200 random links of the channel model with residual dispersion within
plus or minus 600 ps/nm and DGD up to 44 ps, truncated to 31 taps, the analysis
is within 3.1 ps and 49 ps/nm of the link (``model_taps_truth``). An adapted
equalizer need not be such an inverse, because it can leave its two outputs a
symbol apart, which frame sync removes as skew. At the corners of the range,
with 40 ps of DGD, MON_DGD read 43.47 ps on the minus-corner link and 11.09 ps
at the impairment corner (``top_estimates_corner_minus``,
``top_estimates_corner``), and the analysis of the reference model's own
adapted taps, whose outputs were a symbol apart on both links, read 43.60 and
18.53 ps (``model_taps_corner``). No accuracy against the link is stated for
such tap sets.

13.6.1 Frequency offset
-----------------------

The NCO word w (signed, 2^-32 turn per symbol) is sampled when the engine
starts. A positive word removes a positive offset, since the rotator turns
the symbols by exp(-j 2 pi phase). One LSB is 42.67 GBd / 2^32 = 9.934 Hz, and the register is

  ``freq_khz`` = sign(w) floor( (abs(w) 41,667 + 2^21) / 2^22 )

which spans plus or minus 21.3 GHz, four times the unambiguous range of the
frequency estimator. The constant 41,667 / 2^22 is the LSB in kHz rounded to
16 bits, which gives the relative error of the table.

13.6.2 SNR
----------

The SNR is Es / N0 per polarization, with Es the mean energy of the
constellation at the tracked radii, ro^2 in QPSK mode and
floor((ri^2 + ro^2) / 2) in 8QAM, and N0 of section 13.4. The radii and the
mode are sampled when the engine starts. The engine takes log2 of Es and of N0
as the leading-one position plus 8 fraction bits, found by squaring the 16-bit
mantissa eight times, and scales the difference by 10 log10(2) as
24,660 / 2^13, rounded to 1/256 dB. When N0 is 0 the SNR reads 32,767, and
when Es is 0 it reads -32,767. The same SNR can be formed by software from
the latched EVM counters, with N0 = 256 ``evm_sum`` / ``evm_count``.

N0 is measured at the frame-sync output, so the SNR is that of the symbols
the demapper receives and includes every loss of the chain ahead of it. It
equals the channel Es/N0 only where that loss is small. On the clean link at
20 dB it reads 19.82 dB (``top_estimates_clean``), and on the rotation link at
16 dB it reads 14.89 dB (``top_estimates``). At 12 dB it reads 10.71 dB on the
minus-corner link and 11.36 dB at the impairment corner
(``top_estimates_corner_minus``, ``top_estimates_corner``).

13.6.3 DGD and residual dispersion
----------------------------------

The tap engine evaluates the response of the four filters (tap i at time
i T/2) at f = 0 and f = plus or minus Rs / 8,

  H(f) = [hxx(f) hxy(f); hyx(f) hyy(f)],  h(f) = sum over i of h[i] e^(-j pi i f / (Rs / 2))

with twiddles in Q14. DGD is the eigen-phase difference of
M = H(+Rs/8) adj(H(-Rs/8)). With t = M00 + M11 and the traceless part
w = ((M00 - M11) / 2)^2 + M01 M10, the half difference is
phi = atan2(sqrt(abs(w)), abs(t) / 2), which avoids the cancellation of
the trace against the determinant at small DGD, and

  DGD = phi / (2 pi Rs / 8) = phi (turns) x 187.5 ps

for 0 to 46.87 ps, beyond which the DGD folds back. The residual dispersion is
the curvature of arg det H, with each first difference taken modulo one turn,

  c = wrap(arg det H(+Rs/8) - arg det H(0)) - wrap(arg det H(0) - arg det H(-Rs/8))

  residual = -c (turns) x 2,193.5 ps/nm

at 1,550 nm, and saturates at plus or minus 1,097 ps/nm. The sign is that of
the link, so a link with more dispersion than the programmed value reads a
positive residual. A common phase, a delay of the tap window and the state of
polarization cancel in both. The reference computation of this section in
double precision is the one of the reference model.

The engine reads the taps one per four cycles while the adaptation goes on
updating them. It reads them index by index, the four filters of one index
together, from index 0 to 30, and then again from 30 back to 0, 992 cycles in
all. Both passes add into the same sums, so the response of a tap set that
changes at a steady rate is that of the set at the middle of the read, and
only the curvature of the change remains. With the output polarization
turning at 0.5 rad/us, as on the rotation link, the estimates are within
0.6 ps and 8 ps/nm of the analysis of the tap set at the middle of the read
(``mon_taps_moving``, worst seen 0.16 ps and 3 ps/nm). Faster rotation has
not been tested.

The engine scales each group of values by a power of two so that the largest
fills 14 to 16 bits, and evaluates the three arctangents, the magnitudes and
the final angle with one 15-stage CORDIC. The square root is taken bit by bit
with the multiplier. When M is zero or all three determinants are zero, as
for all-zero taps or a singular response, ``taps_valid`` is 0 and both
estimates read 0. ``disp`` is the dispersion of bank[``i_sb.set``] at the
block start plus the residual.

13.7 Snapshot
=============

13.7.1 Capture
--------------

A pulse of ``ctrl.snap_arm`` starts a capture. It samples ``snap_point``
(0 MIMO output, 1 CPE output) and ``snap_decim`` (D), sets ``snap_busy`` and
restarts at word 0, also when a capture is already running. While busy, every
beat of the selected source with ``valid`` high is a candidate. The first
candidate is written, and after each written beat the next D candidates are
skipped. A candidate in the cycle of an arm pulse belongs to no capture. The
word of a written beat is taken from one slot, which starts at 0 for every
capture and advances by one per written word, wrapping after slot P - 2, so
it is always below the beat's count. Word w of a capture is written at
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

13.7.2 Read port
----------------

A one-cycle ``i_snap_req`` with the word index in ``i_snap_addr`` is answered
exactly two cycles later by a one-cycle ``o_snap_ack`` with ``o_snap_rdata``
and ``o_snap_err``. Requests may be issued in consecutive cycles.

A read during a capture is refused and returns no data: ``o_snap_err`` is
high and ``o_snap_rdata`` is 0 when ``snap_busy`` is high in the request cycle
or in the cycle after it, and the register port ends such a transfer with
PSLVERR and read data 0. A read that is accepted returns the word last
written at its address, so after a completed capture every word holds that
capture. The RAM
contents are not reset, so a read before the first capture returns undefined
data.

13.8 Reset
==========

``i_rst_n`` clears every counter and latched field, N0, ``noise_var``,
``inv_var``, the noise windows and the pilot-window state, both estimate
engines and their published estimates, and the reciprocal engine, and stops a
capture without a ``snap_done`` pulse. The RAM contents are kept.

13.9 Assertions
===============

The monitors check that every snapshot request is acknowledged exactly two
cycles later and no acknowledge comes without a request, that a capture write
never meets a read in one cycle, that the snapshot slot stays below P - 1,
that the pilot window stays below 1,024 pilots between beats, that the
per-pilot terms leave headroom in the beat sums, that the reciprocal engine is
never started while busy and converges within its step bound, and that the
estimate engines are never started while busy, keep their normalized values
within the multiplier width and return an angle within a quarter turn.
