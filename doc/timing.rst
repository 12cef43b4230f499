=====================
8. Timing recovery
=====================

Timing recovery (``gsv_tr``) resamples the 2P T/2-spaced samples per
polarization that leave the dispersion compensator onto the symbol clock of
the line signal. A phase accumulator gives every output sample its fractional
delay mu and basepoint, a cubic Farrow interpolator forms the sample, and a
polarization-diverse Gardner detector closes a PI loop on the interpolator
output. An elastic stage packs the interpolated samples into symbols of two
T/2 samples and emits P - 1, P or P + 1 symbols per beat. The unit reads no
shadowed parameter, so it never uses a set on both sides of a block boundary.

8.1 Ports
=========

The table lists the ports of ``gsv_tr``. Widths use SLOTS = P + 1 and
COUNT_W = clog2(P + 2).

==========  ===  ======================  ===============================================
Port        Dir  Width                   Meaning
==========  ===  ======================  ===============================================
i_clk       in   1                       clock
i_rst_n     in   1                       datapath reset, synchronous, active low
i_sb        in   sb_t                    sideband of the input beat
i_x, i_y    in   2P x smp_t              T/2 samples, sample 0 first in time
i_bank      in   param_bank_t            not used
i_ctrl      in   tr_ctrl_t               loop controls (section 8.8)
o_status    out  tr_status_t             loop and elastic status (section 8.8)
o_sb        out  sb_t                    sideband of the output beat
o_count     out  COUNT_W                 valid symbol slots, P - 1, P or P + 1
o_x, o_y    out  SLOTS x 2 x smp_t       symbols, two T/2 samples each
==========  ===  ======================  ===============================================

8.2 Output data order
=====================

Slot s of an output beat holds one symbol per polarization. Sample o_x[s][0]
is the on-time sample of the symbol and o_x[s][1] the half-symbol sample that
follows it by T/2. Symbols are packed into slots 0 to o_count - 1 in stream
order, slot 0 follows the last valid slot of the previous beat, and slots at
or above o_count are don't-care. Taken in the order [0][0], [0][1], [1][0],
and so on, the samples form one continuous T/2 stream.

The pairing follows a running parity of the samples emitted since reset:
sample 0 of a symbol always has an even index in that stream. The detector
locks the sample grid to the T/2 grid of the signal (section 8.5), and its
determinant cannot tell the symbol centres from the transitions. The
frequency measurement therefore also takes the angle of the trace of the
tone matrix, which gives the timing modulo one symbol, and the phase jump
that follows it (section 8.6) places sample 0 on the T/2 phase of higher
power. That is the symbol centre of the mean timing of the two principal
states for a DGD below T/2, and the centre of each principal state for a
DGD near T. At a DGD of T/2 or 3T/2 the trace vanishes and the two phases are
equivalent, one principal state being T/4 early and the other T/4 late in
either, so the choice is free there. A loop closed without a frequency
measurement leaves the half-symbol choice to the MIMO filter.

8.3 Phase accumulator
=====================

Positions are counted in input samples from sample 0 of the current input
beat. The accumulator holds mu_base (POS, 27 bits, 24 fraction bits) and
takes delta (24 bits signed, LSB 2^-24 sample) from the loop. Output sample m
of a beat sits at m + mu_base + m x delta, so its basepoint is
m + floor(mu_base + m x delta) and its fractional delay is
mu_m = frac(mu_base + m x delta), truncated to 10 bits.

The beat carries N output samples, where N is the number of positions below
2P. The table gives the rule, in which the thresholds are computed once per
delta so that the recurrence is one add and a 3:1 select.

=============================  ========  ===================================
Condition                      Samples   Next mu_base
=============================  ========  ===================================
POS >= 1 - (2P - 1) delta      2P - 1    POS + (2P - 1) delta - 1 + c
POS < -2P delta                2P + 1    POS + (2P + 1) delta + 1 + c
otherwise                      2P        POS + 2P delta + c
=============================  ========  ===================================

The term c is the proportional correction of the loop, which is applied to
the step between two beats and never as a jump inside a beat. The step set
holds one correction until an advance consumes it, so the recurrence is a
two-input add, and a correction that arrives while another waits replaces
it. The correction is limited to plus or minus 1/4 sample and delta to plus
or minus 2^-(4 + log2 P) (3,906 ppm at P = 16, 488 ppm at P = 128), so
mu_base stays in [-1/4, 1.4) and every basepoint offset
floor(mu_base + m x delta) is -1, 0 or 1. The running parity advances by N.

From P = 64 up, mu_m is warped before it reaches the interpolator. The cubic
interpolator of section 8.4 delays a tone at a quarter of the sample rate,
where the two band edges that form the clock tone lie, by up to 0.018 sample
less than mu for mu below 1/2 and more for mu above it. The error repeats
with every sample of phase, so a clock offset turns it into a timing wander
that the P = 128 loop is too slow to follow. The warp adds a correction from
a table of 32 entries, indexed by the top 5 bits of mu_m, that makes the
phase delay at a quarter of the sample rate equal mu at the centre of each
bin. The table (gsv_tr_warp_pkg) is written by gen_tr_warp_pkg.py. Its
entries are up to 18 LSB of mu, positive below mu = 1/2 and negative above,
and zero in the first and last bins. The index
is the sum of the top 5 bits of mu_base and m x delta without the carry
from the bits below, so it is the bin of mu_m or the one before, and the
zero end entries keep the warped mu in [0, 1) in both cases. The warp costs
0.4 dB of interpolation error against an ideal interpolator (-31.3 dB
against -31.7 dB on the link of top_los_tready_low). The P = 16 build has no
warp, because its loop updates eight times as often and follows most of the
error itself. With the reset of tr_link_soft_reset moved to five beats from
1,000 to 1,400, the P = 16 wander was 1.06 to 1.40 times that of the model
timing with the warp and 1.11 to 1.32 times without it.

8.4 Interpolator
================

The interpolator is the cubic Lagrange polynomial through the four samples
around the basepoint, in Farrow form. Coefficients are formed once per
basepoint and the 3:1 mux then picks the set of basepoint m - 1, m or m + 1
for output m, so no sample is shifted across the beat. The input window is
the last two samples of the previous beat, the current beat and the first two
samples of the next beat, so a beat is interpolated when the next valid beat
arrives. All widths below are for one real component.

===========================================  ===========  =============================
Quantity                                     Width        Note
===========================================  ===========  =============================
a3 = (x2 - xm1) + 3 (x0 - x1)                13           6 x cubic coefficient
a2 = (xm1 + x1) - 2 x0                       12           2 x square coefficient
a1 = 3 (2 x1 - x0) - (2 xm1 + x2)            14           6 x linear coefficient
u = 3 a2 + mu a3                             19           4 guard bits
v = a1 + mu u                                21           4 guard bits
y = x0 + round(v mu / 6)                     10           saturated
===========================================  ===========  =============================

The factor 1/6 is folded into the last product as mu / 6 = round(mu x 5461 /
4096) with 13 fraction bits. Each stage holds one multiply of at most 21 x 11
bits or one add. At roll-off 0.2 and two samples per symbol, the cubic
polynomial itself leaves an error of -36 dB at mu = 0.1 and -27 dB at mu =
0.5 against the ideal band-limited sample. The error is a slowly varying
linear distortion, which the MIMO filter equalizes.

Each real component is interpolated by a module of its own
(``gsv_tr_farrow_component``), and mu and mu / 6 are formed and delayed once
for all four (``gsv_tr_farrow_mu``).

8.5 Detector
============

The detector forms a complex 2x2 clock-tone matrix M over the four
polarization pairs. For every interpolated sample n with neighbours n - 1 and
n + 1 and sign s = (-1)^n taken from the running parity, the in-phase part
sums s r_a[n] r_b*[n] and the quadrature part sums the Gardner cross term
s ((r_a[n-1] - r_a[n+1]) r_b*[n] + r_a[n] (r_b[n-1] - r_b[n+1])*). The
element is M_ab = I_ab + j (TED_GAIN / 256) Q_ab. The reset value
TED_GAIN = 64 balances the two parts at roll-off 0.2. Then arg det M equals
the timing offset in T/2 samples (in turns), and the magnitude of det M does
not depend on the polarization state or the DGD. For a plain Gardner sum, a
DGD of T/2 or 3T/2 with principal states at 45 degrees cancels the tone,
which the determinant does not.

The compensator ahead of the unit applies the receive matched filter (section
7.5.1), which shapes the two band edges that form the clock tone. Every
element of M, and so the trace, is weaker than on the unfiltered line signal,
and more so with a carrier offset, which moves one band edge into the stop
band of the filter. The table gives the tone with the filter against the tone
without it, from the reference detector on noiseless ring 8QAM without DGD.
The determinant, a product of two elements, falls by twice these figures.
They were computed once and are not part of the test suite.

====================  ==========================
Carrier offset, GHz   Tone with the filter, dB
====================  ==========================
0                     -8.1
0.5                   -8.2
1                     -8.7
2                     -10.2
3                     -12.8
====================  ==========================

No constant of the unit depends on the tone magnitude. The sums are
normalized by a common shift, and the lock test, the gear and the frequency
measurement read angles only, so no threshold was rescaled for the filter.
The balance of the two parts does not change either. Over offsets of -0.4 to
0.4 T/2 and 0, 11.7 and 35.2 ps of DGD, the reference detector at TED_GAIN =
64 leaves an RMS angle error of 0.0007 T/2 with the filter and 0.0011 T/2
without it, against 0.006 T/2 or more at 60 and 68. With the filter, the
mean error magnitude over 256-sample windows at 12 dB was 0.020 to 0.022 T/2
against 0.035 to 0.037 T/2 without it with the carrier centred, and 0.039 to
0.040 T/2 against 0.035 to 0.039 T/2 at 3 GHz (DGD of 11.7, 35.2 and 40 ps).

The products use the upper 8 bits of each sample. The terms centred on the
samples of a beat, from the last sample of the previous beat on, are summed by
adder trees, and a sliding sum over WIN beats (WIN = max(1, 128 / P), so
8 at P = 16 and 1 at P = 128) gives at least 256 samples per estimate. The
window is that long because residual dispersion weakens the tone (section
8.6.3). The sums are normalized by a common shift to 15 bits, the determinant
is normalized to 16 bits, and the CORDIC gives its angle in 12 bits of a turn.
The angle is the error, positive when the samples are late. The trace
Mxx + Myy leaves the detector beside the determinant for the frequency
measurement (section 8.6.1).

The detector is divided into modules along its pipeline. ``gsv_tr_ted_front``
holds the sample run and registers the factors. The diagonal terms Ixx, Iyy,
Qxx and Qyy come from four instances of ``gsv_tr_ted_diag`` and the
off-diagonal terms Ixy and Qxy from ``gsv_tr_ted_cross``, with the masked
factor first in every product. The window, the normalization, the matrix and
the determinant are in ``gsv_tr_ted_det``, between the adder trees and the
CORDIC.

8.6 Loop
========

The PI loop updates once per detector output. The proportional term is
c = -e x 2^-KP_SHIFT samples (a KP_SHIFT of 0 acts as 1, which keeps c within
plus or minus 1/4 sample), and the integral term moves delta by
-e x 2^-(KI_SHIFT + 4) / (2P) per update, so that the gains mean the same
per beat in both builds. The integrator keeps 16 bits below the delta LSB
because the update is far smaller than one LSB at the usual KI_SHIFT. The
reset values KP_SHIFT = 6 and KI_SHIFT = 12 are the ones tested.

The loop is geared down once it has locked after a frequency preload on a
noisy detector, that is when the mean error magnitude of the last lock block
(section 8.6.2) is over 1/16 T/2. The proportional gain then drops by
2^-KP_GEAR and the integral gain by 2^-(2 KP_GEAR), which keeps the damping
of the loop. KP_GEAR is 2 at P = 16 and 0 at P = 128, so the bandwidth in
symbols never falls below that of the P = 128 build. At 12 dB with 40 ps of
DGD the P = 16 loop otherwise lets the detector noise through as a timing
wander of 1.57 times that of the reference model (section 8.10). A loop
closed without a preload keeps its gains, because its integrator is still
settling, and after a loss of lock the gains stay up until the next preload,
so that a clock step cannot make LOCKED toggle between the two settings.
With the gear held in after lock, the mean error magnitude per lock block
was about 0.08 T/2 on the minus-edge link at P = 16 (tr_link_edge_minus) and
about 0.03 T/2 at 14 dB with 11.7 ps of DGD (tr_chain_back_to_back). Every
lock block is judged while LOCKED is set, and the first noisy one gears the
loop down until LOCKED next clears.

The table gives the loop latency in cycles, counted from the beat whose phase
is measured to the first beat whose phase includes the correction. With input
on every cycle a cycle is a beat.

===================================================  =========  ==========
Path                                                 P = 16     P = 128
===================================================  =========  ==========
Accumulator to per-sample mu and basepoint           3          3
Interpolator                                         7          7
Detector products and adder trees                    3 + 6      3 + 9
Sliding sum, normalization, matrix, determinant      11         11
CORDIC                                               13         13
Error register, loop register and correction         5          5
Proportional path, total                             48         51
Integral path, total                                 49         52
Sliding sum, mean extra delay in beats               3.5        0
===================================================  =========  ==========

8.6.1 Acquisition
-----------------

At P = 128 a latency of 50 beats is 6,400 symbols, so the loop alone is too
slow to pull in 200 ppm, and a PI loop of that delay cannot settle a large
phase error within the timing stage of the acquisition budget. A pulse on
FREQ_EST therefore measures the clock frequency and the phase, loads both in
one step and only then hands over to the loop. The loop stops tracking and
the unit sums the determinant and the trace of the tone matrix over each
block of NNEW / (2P) beats (64 at P = 16, 8 at P = 128). It accumulates the
product of each block sum of the determinant with the conjugate of the
previous one over FREQ_BLOCKS products (FREQ_BLOCKS + 1 blocks, 0 counts as
1, reset value 4), and the CORDIC angle r of that sum, in turns per block, is
the clock offset times NNEW. The preload subtracts r / NNEW from delta, which
is unambiguous to 244 ppm. A block here is counted from the first detector
output after FREQ_EST, not from blk_start.

The same CORDIC then gives the angle of the last block sum of the determinant,
which is the timing phase at the centre of that block modulo T/2, and the
angle of its trace, which is the phase modulo one symbol. The determinant
phase is moved by one T/2 sample when the two differ by more than half a
sample (section 8.2), and r times the age of the block, in blocks, carries the
phase forward to the first beat spaced by the new delta. The age is fixed by
the pipeline and given in the table with the other acquisition figures. The
negated phase is the jump, within plus or minus one sample. It is applied in
steps of at most 1/4 sample on successive beats, the first in the cycle that
loads delta. FREQ_DONE pulses when delta is loaded. The loop then drops the
detector outputs of the beats that the jump has not reached (BLANK updates).

The preload carries the error of the measurement, which at P = 128 and 137
ps/nm of residual dispersion was 1.7 to 10.7 ppm in four seeds. The
proportional path holds a steady error of 0.016 T/2 per ppm at P = 128, and
the phase that this offset builds up before the loop closes exceeds what the
lock test accepts, so the loop trims both before it closes. It keeps the loop open for one more block
of NNEW / (2P) updates, whose beats no correction has reached after the
jump, and takes the mean error e of that block. That mean is the phase the
residual offset has built up over the T samples since the measured block.
Delta is trimmed by w x e / T, where the weight w = T^2 / (T^2 + T0^2) with
T0 = 5 NNEW balances the trim against the block measurement. A correction
of -e x G (at most one sample) then removes the phase reached by the time it
lands. Like the jump, it is applied in steps of at most 1/4 sample on
successive beats, and for the next BLANK updates the detector error is taken
with the whole correction added, because those beats precede it. The trim
makes little difference at P = 16, where T is short and the proportional
path holds 0.002 T/2 per ppm. The table gives the constants.

A preload that is 10 ppm or more off at P = 128 carries the phase of the
trim block close to the wrap of the detector at half a sample, where errors
of both signs would cancel in a plain mean. When the first error of the
block lies beyond 1/4 sample, the errors are therefore summed with half a
turn added and the half turn is taken off the mean again.

==========================================  ============  =============
Trim constant                               P = 16        P = 128
==========================================  ============  =============
T, samples from measured block to trim      4,032         18,688
Weight w                                    0.134         0.769
Delta per error LSB (w x 4,096 / T)         0.136         0.169
Step gain G                                 1.096         1.611
==========================================  ============  =============

The landing point of the jump is checked with the loop left open after the
preload, so that the output keeps the phase the jump gave it. With no clock
offset and samples 0.136 T/2 late (ring 8QAM, no noise, P = 128), the jump must
land within 0.025 T/2 of the point that the reference detector gives over the
measured blocks. It landed 0.005 T/2 late of that point in
tr_jump_landing_p128 (seed 43) and 0.007 to 0.017 T/2 late in seeds 44 to 49
of the same case. The trim step moves the phase again later, so the check
reads the output before that step reaches it.

The age of the measured block is counted in beats. The constant age assumes
a beat on every cycle of the span from the last measured beat to the first
beat the jump moves (JUMP_LAT + CORR_LAT - 1 + DET_AGE cycles), and every
idle input cycle in that span, counted over a sliding window of the same
length, takes one beat off. Without that count, 10 % of idle cycles at
P = 128 left delta 8 ppm off after the trim, which read the misplaced jump as
a clock offset, and the loop lost lock again (tr_gaps_p128, run before the
count was built). The window is read a few cycles before the
load, so only gaps in its last cycles are missed. The trim constants below
still assume a beat per cycle, which at 10 % of idle cycles errs by 10 % of a
correction that is itself small. The table lists the fixed acquisition times
with input on every cycle.

===================================================  ============  =============
Step                                                 P = 16        P = 128
===================================================  ============  =============
Measurement, FREQ_BLOCKS + 1 blocks (reset 4)        320 beats     40 beats
Last block to first jump step (JUMP_LAT)             30 cycles     30 cycles
Age of the last block at the first new beat          97 beats      68.5 beats
Jump                                                 1 to 4 beats  1 to 4 beats
Detector outputs dropped after the jump (BLANK)      54            50
Trim block, then trim and step                       64 + 4        8 + 4
Lock detection, LOCK_BLOCKS blocks                   128 beats     16 beats
Determinants skipped after a step (DRAIN)            39            35
===================================================  ============  =============

The table gives the time from FREQ_EST to LOCKED at 12 dB against the 20,480
symbols of the timing stage of the acquisition budget. Each test named
reports the figure and fails above the budget.

=====  ==================  ========================================================
P      Symbols to LOCKED   Tests
=====  ==================  ========================================================
16     9,728 to 9,744      tr_lock_qpsk_12db, tr_lock_8qam_12db, tr_centre,
                           tr_lock_residual_cd, tr_lock_residual_cd_268
128    19,712 to 20,096    tr_lock_qpsk_12db_p128, tr_lock_8qam_12db_p128,
                           tr_centre_p128, tr_lock_residual_cd_p128
=====  ==================  ========================================================

At P = 128 the margin is 3 to 6 beats, so a loop that misses its first
two lock blocks exceeds the budget. With a random 10 % of idle input cycles
(tr_gaps, tr_gaps_p128) the loop locked after 9,648 and 19,968 symbols,
counted in input beats. On the link of the minus edge through the model
channel the loop at P = 128 locks after 19,968 symbols
(tr_link_edge_minus_p128, section 8.11).

FREQ_EST can be pulsed at any time, and every pulse restarts the measurement
from its first block. A measurement in progress is dropped together with the
angles still in the CORDIC, and its preload is not made, not even in the
cycle of the pulse, so a dropped measurement gives no FREQ_DONE. A jump,
blank, trim or trim step that an earlier preload started is aborted. The
steps not yet issued are dropped, the trim is not loaded and delta keeps its
value. Steps already issued still travel to the detector, so the new
measurement skips the DRAIN determinants that follow each step
(CORR_LAT + DET_AGE + WIN - 2) and sums only beats that every step has
reached. Each pulse therefore ends in one preload, one FREQ_DONE and a lock,
unless a later pulse comes before its preload. A pulse while HOLD is set is
ignored. The status shows FREQ_DONE two cycles after its load, so a FREQ_DONE
can still appear in the cycle after a pulse, for a load made before it.

A pulse that meets a step on its way to the detector locks up to DRAIN beats
later than a single pulse. The table gives the cycles from the second of two
pulses to LOCKED at P = 128 (ring 8QAM, 20 dB, 40 ppm, FREQ_BLOCKS = 1), where
a single pulse locks after 130 to 133 cycles and the timing stage allows 160.
The pairs come from tr_freq_pairs_12_51_p128, tr_freq_pairs_52_91_p128 and
tr_freq_pairs_92_170_p128 (every second gap from 92).

=================  =============================================  =================
Gap, cycles        First measurement at the second pulse          Cycles to LOCKED
=================  =============================================  =================
12 to 45           blocks or angle read, no preload yet           130 to 132
46 to 51           jump steps issued, not yet at the detector     161 to 165
52 to 80           blank, jump steps not yet at the detector      131 to 159
81 to 108          rest of the blank, trim block                  130 to 133
110 to 112         trim step issued, not yet at the detector      162 to 164
114 to 144         trim step not yet at the detector              131 to 160
146 to 170         after the trim step                            130
=================  =============================================  =================

Pulses right after the preload or the trim step therefore exceed the timing
stage by up to 5 beats (21,120 symbols after the last pulse). With
FREQ_BLOCKS at its reset value of 4 a single pulse leaves only 3 to 6 beats
of margin, so there any pulse that meets a step in flight can exceed it.
Pulses every 15 cycles never let a measurement of 16 beats finish, and the
loop locked 130 cycles after the last of twelve. At P = 16 the budget holds
1,280 beats, and pairs 12 to 425 cycles apart locked 414 to 452 cycles after
the second pulse (tr_freq_pairs_p16).

8.6.2 Lock
----------

LOCKED is judged over blocks of NNEW / (2P) loop updates from the error e, in
T/2 samples. A block is good when the mean of e and the mean magnitude of e
are both under 1/8, and a run of good blocks is steady when the mean of e
moves by less than 3/32 from one block to the next. LOCKED sets at the end of
a run of steady good blocks. It clears at the end of the second block in a row
in which the mean of e or its mean magnitude is over 3/16, because at 12 dB
the loop wanders by up to about 0.1 T/2 between blocks at P = 16 and a single
block can cross that bound. The mean of e alone is small in some blocks of a
loop that slips cycles, and the mean magnitude alone depends on the noise and
the residual dispersion, which is why the two are combined.

The run is LOCK_BLOCKS = 2 blocks long after a frequency preload and
OPEN_BLOCKS = 8 blocks otherwise. After the preload the residual offset is far
inside what the proportional path holds, so the loop cannot slip. A loop
closed on an unmeasured offset just beyond that range (near 60 ppm at P = 128)
passes zero error slowly once per slip, and such a passage meets the tests of
two blocks but not of eight. The mean error magnitude of each block, against 1/16
T/2, also decides the loop gear (section 8.6). A preload counts until LOOP_EN next falls. LOCKED
is clear while LOOP_EN is low, during a frequency measurement, the jump, the
dropped updates and the trim that follow it, and after reset. The detector
is the module gsv_tr_lock. The frequency measurement and the phase-jump value
are in gsv_tr_freq, and the jump, the trim and the step compensation in
gsv_tr_jump, both below gsv_tr_loop.

HOLD freezes delta, the integrator, the frequency measurement, the jump and
the trim, and no correction is made while it is set. The accumulator keeps running at
the held delta, so the output stream continues.

8.6.3 Residual dispersion
-------------------------

The detector sees the dispersion that the compensator leaves, because the
MIMO filter follows timing recovery. Residual dispersion turns the two
spectral edges that form the clock tone against each other, so the tone and
the determinant shrink and the error of each detector window grows. The table
gives the detector of the reference model over 128-sample windows at 12 dB,
ring 8QAM, 40 ps of DGD at 45 degrees and no clock offset. These figures were
computed once and are not part of the test suite.

=====================  =======================  =====================
Residual, ps/nm        abs det M, relative      Mean abs error, T/2
=====================  =======================  =====================
0                      1.00                     0.094
137                    0.78                     0.105
200                    0.61                     0.143
268                    0.49                     0.184
=====================  =======================  =====================

The lock test needs a mean error magnitude under 1/8 T/2, and the frequency
measurement loses accuracy as the tone weakens. At 12 dB, +200 ppm and 40 ps
of DGD, a P = 16 build with 128-sample windows locked in 8,576 to 9,600
symbols up to 240 ps/nm and never at 268 ps/nm (two seeds), where the mean
error magnitude per lock block was 0.10 to 0.20 T/2. With the 256-sample
windows of section 8.5 it locked in 8,640 symbols at 137 and 268 ps/nm (two
seeds at 268 ps/nm). The scanned dispersion is the centre of its candidate
(section 7.7.1), so the residual is at most half a candidate (137 ps/nm).

At P = 128 and 137 ps/nm the block measurement alone left the preload 1.7 to
10.7 ppm off in seeds 42 and 44 to 46, and before the trim of section 8.6.1
the loop locked after 30,336 and 38,528 symbols in two of them (5.7 and 10.7
ppm off). Longer measurements do
not fit the budget (FREQ_BLOCKS at 6 locked after 20,224 symbols with a good
preload). With the trim the loop locked after 19,712 to 19,840 symbols in
seeds 42 to 49 of the case of tr_lock_residual_cd_p128, which runs seed 42.
At 268 ps/nm it locked after 19,840 symbols in seed 43 and after 41,472 in
seed 42.

8.7 Elastic stage
=================

The elastic stage keeps a fill F of 0 to 4 samples, that is F / 2 whole
symbols and, when F is odd, the odd sample waiting for its partner. A beat of
N samples (2P - 1, 2P or 2P + 1) is appended to the fill and the stage emits
P - 1 + floor(F / 2) symbols. The new fill is (F mod 2) + N - 2P + 2, so it
stays in 1 to 4 samples whatever the sequence of N, and every buffered sample
leaves in the next beat. The output mux per sample is 6:1 by F and the
leftover mux is 2:1 by F mod 2.

The odd-sample state follows the running parity of the accumulator, and an
assertion checks that the parity of every beat entering the stage equals
that state. A beat with N outside 2P - 1 to 2P + 1 is an elastic error:
the stage drops the beat and its fill, raises ELASTIC_ERR for one cycle and
restarts from an empty fill. The accumulator never produces such a beat (an
assertion checks it), so ELASTIC_ERR marks a fault, never a clock offset.
Control keeps it sticky.

The stage is proved to lose, duplicate and reorder no sample (section 8.10).

8.8 Controls and status
=======================

The table lists the fields of tr_ctrl_t and tr_status_t.

=================  =====  ===========================================================
Field              Bits   Meaning
=================  =====  ===========================================================
hold               1      freeze delta, integrator and measurement
loop_en            1      close the PI loop
freq_est           1      pulse, measure the clock frequency and preload delta,
                          restarting any measurement in progress
kp_shift           4      proportional gain 2^-kp_shift
ki_shift           4      integral gain 2^-(ki_shift + 4) per beat
freq_blocks        8      block products in the measurement
ted_gain           8      quadrature weight of the detector, value / 256
freq_done          1      pulse, delta preloaded and phase jump started
locked             1      loop locked (section 8.6.2)
delta              24     loop frequency, 2^-24 sample per sample
fill               8      elastic fill in samples, 0 to 4
elastic_err        1      pulse, beat with an illegal sample count
det_valid          1      pulse, a detector output over a full window
det_set            1      set tag of the oldest beat in that window
=================  =====  ===========================================================

The set tag of every beat travels beside the interpolator and the detector,
so det_set changes only once the whole detector window of WIN beats holds
beats of the new set. From P = 64 up the sequencer ends a dispersion commit
on it before it raises FREQ_EST (control datasheet, section 5.5). The tag of
the output beat, which the sequencer takes at P = 16, is not enough there. At P = 128 FREQ_EST then came 17 cycles
after the first beat of the new set entered the unit, while the detector
output that holds a beat follows it by 1 + DET_AGE cycles (34 at P = 128, and
38 at P = 16 with the rest of the window). The first two of the five measured
blocks then held samples of the previous set, as described in section 8.11.

8.9 Block boundaries
====================

Every interpolated sample carries the set tag of the input beat in which it
lies. Output sample 0 of a beat lies in the previous input beat when mu_base
is negative. The first interpolated sample at or after sample 0 of a
blk_start input beat marks the block start. The block starts at the first
symbol whose on-time sample is at or after that mark, and the first output
beat whose slot 0 is at or after that symbol carries blk_start and the new
set tag. A block start inside a beat therefore moves to the next beat, and
every block after the elastic stage is a whole number of beats. Until the
first block start after reset, the tag follows slot 0 of each beat.

8.10 Verification
=================

The tests run from NumPy stimulus made by the timing part of the reference
model (roll-off 0.2 RRC, two samples per symbol, a clock offset by resampling,
a unitary polarization rotation with DGD between principal states, and ASE
noise at a given Es/N0) and check against the ideal samples of the same
channel and against the NumPy detector. These streams carry no matched filter,
so at zero carrier offset their detector noise is that of the unfiltered
signal, above what the compensator now delivers (section 8.5). The link tests
instead take the link of a top-level case through the channel of the reference
model, remove its dispersion and apply the matched filter of the compensator
in the model, scale the samples to the level that the compensator delivers,
and compare the unit with the timing recovery of the reference receiver on the
same input. Where the link is lost or the unit is reset, only the output after
the last lock is judged, and the reference timing runs on the link without the
loss. Every testbench has a cycle watchdog and runs with the assertions on,
including the check that the parity of every beat entering the elastic stage
equals its odd-sample state. With noise the RMS bound is the input noise power
plus -24 dB. The symbols to lock are counted in input beats from FREQ_EST to
LOCKED and held to the 20,480 symbols of the timing stage of the acquisition
budget (section 5.7). The table lists the tests and the results measured.

=============================  ==========================================================  ===================================
Test                           Checks                                                      Result
=============================  ==========================================================  ===================================
tr_ted_scurve                  mean angle at offsets -0.3 to 0.3 T/2 for 8 states, DGD     all 56 cases within bounds
                               0 to 40 ps (11.7 and 35.2 ps at 45 degrees), random
                               2P - 1, 2P, 2P + 1 beats. Bound: correct sign, slope
                               0.6 to 1.4, within 0.03 T/2 of the NumPy detector
tr_ted_scurve_p128             the same at P = 128 (sliding sum of one beat)               all 56 cases within bounds
tr_ted_cross                   offsets -0.45, -0.4, 0.4, 0.45 T/2, DGD 11.7 and 35.2 ps,   all 8 cases within bounds
                               principal states at 0, output rotated 45 degrees with a
                               quarter-turn phase, so that the XY cross term dominates.
                               Same bounds
tr_ted_cross_p128              the same at P = 128                                         all 8 cases within bounds
tr_elastic                     sequence-tagged samples, random counts and gaps, back to    pass, over 1,100 back-to-back
                               back P - 1 and P + 1, illegal count, reset                  P - 1 / P + 1 beats
tr_elastic_p128                the same at P = 128                                         pass
tr_elastic_proof               SymbiYosys k-induction at P = 2 and P = 4 (depth 8)         proved, unbounded
tr_ppm_plus                    +200 ppm, 11.7 ps DGD at 45 degrees, after lock: RMS        -29.5 dB, preload 3,353 of 3,355,
                               error under -24 dB against ideal samples, block tags        8,640 symbols to lock
tr_ppm_minus                   -200 ppm, 35.2 ps DGD at 45 degrees, same checks            -29.5 dB, preload -3,361
tr_ppm_plus_dither             +200 ppm with KP_SHIFT = 1, so that the phase crosses the   pass, back-to-back beats seen,
                               wrap back and forth: counts, parity assertion, no           no assertion fails
                               elastic error, back-to-back P - 1 / P + 1 beats
tr_ppm_minus_dither            the same at -200 ppm                                        pass
tr_reset_mid_traffic           reset in mid-traffic from a random state, re-acquisition,   -28.9 dB after re-lock, 8,608
                               same checks after the second lock                           symbols to the second lock
tr_p128_ppm_minus              P = 128, -200 ppm, 35.2 ps DGD at 45 degrees                -28.9 dB, preload -3,375,
                                                                                           18,176 symbols to lock
tr_chain_back_to_back          0.3 ppm, 14 dB, phase set so that the loop settles at the   2 pairs back to back in 4,000
                               wrap, reset gains: back-to-back P - 1 / P + 1 beats         beats, -14.0 dB (bound -13.6 dB)
                               through the whole unit, parity assertion, RMS, tags
tr_lock_qpsk_12db              QPSK, 12 dB, +200 ppm, 11.7 ps DGD at 45 degrees: lock      8,640 symbols, -13.0 dB, offset
                               within the budget, RMS, mean timing offset under 0.1 T/2    -0.0033 T/2
tr_lock_8qam_12db              ring 8QAM, 12 dB, -200 ppm, 35.2 ps at 45 degrees, same     8,640 symbols, -13.0 dB
tr_lock_qpsk_12db_p128         P = 128, QPSK, 12 dB, -200 ppm, 35.2 ps at 45 degrees       18,048 symbols, -12.8 dB, offset
                                                                                           -0.056 T/2
tr_lock_8qam_12db_p128         P = 128, ring 8QAM, 12 dB, +200 ppm, 11.7 ps at 45          18,304 symbols, -13.0 dB
                               degrees
tr_lock_clears_on_loss         12 dB, +150 ppm, signal removed after lock, noise kept:     set before, clear from 4 blocks
                               LOCKED set before, clear 4 blocks after and then on         after the loss
tr_lock_clears_on_loss_p128    the same at P = 128, -150 ppm                               set before, clear after
tr_lock_open_loop_p128         P = 128, +200 ppm, 12 dB, loop closed from reset without    never set in 800 beats
                               the frequency measurement: LOCKED never set
tr_lock_slow_slip_p128         P = 128, +60 ppm, 12 dB, loop closed from reset without     never set in 800 beats
                               the frequency measurement, so that it slips slowly:
                               LOCKED never set
tr_lock_loop_only              +100 ppm, 12 dB, loop closed from reset without the         locked from output beat 1,571,
                               frequency measurement: the loop pulls in and LOCKED sets    -12.9 dB
tr_centre                      12 dB, +100 ppm, no DGD, signal T/2 off the sample grid:    sample 0 on the centres, 8,624
                               sample 0 of every symbol on the symbol centre               symbols to lock
tr_centre_p128                 P = 128, 12 dB, -100 ppm, 40 ps DGD at 30 degrees, same     sample 0 on the centres, 18,432
                                                                                           symbols to lock
tr_lock_residual_cd            12 dB, +200 ppm, 40 ps DGD at 30 degrees, 137 ps/nm of      8,640 symbols, -12.9 dB, offset
                               residual dispersion: lock within the budget, RMS against    +0.020 T/2
                               the dispersed ideal samples, mean timing offset
tr_lock_residual_cd_268        the same at 268 ps/nm                                       8,640 symbols, -12.8 dB, offset
                                                                                           +0.022 T/2
tr_lock_residual_cd_p128       P = 128, the same at 137 ps/nm                              19,712 symbols, -12.6 dB, offset
                                                                                           -0.009 T/2
tr_link_edge_minus             link of top_edge_minus through the model channel, its       9,696 symbols, wander 0.061 T/2
                               dispersion removed in the model (40 ps, -3 GHz, 300 kHz,    (model 0.055), 11.32 and 11.36 dB
                               -200 ppm, 12 dB): lock within the budget, wander of the     (model timing 11.38 and 11.42 dB)
                               determinant phase over 2,048-sample blocks at most 1.25
                               times that of the model timing on the same input, model
                               receiver SNR on the unit output within 0.25 dB of the
                               same receiver on the model timing
tr_link_edge_minus_p128        the same at P = 128 (section 8.11)                          19,968 symbols, wander 0.060 T/2
                                                                                           (model 0.062), 11.41 and 11.39 dB
                                                                                           (model timing 11.44 and 11.42 dB)
tr_link_16db                   link of top_los_tready_low through the model channel (20    9,744 symbols, wander 0.034 T/2
                               ps, 1 GHz, 300 kHz, 100 ppm, 16 dB), same checks (known     (model 0.022), 15.66 and 15.65 dB
                               issue, section 8.11)                                        (model timing 15.74 and 15.75 dB)
tr_link_los                    the same link, signal replaced by noise of equal power      9,744 and 9,696 symbols, wander
                               and HOLD set for 300 beats, then LOOP_EN low and a new      0.031 T/2 (model 0.027), 15.60 and
                               FREQ_EST: lock budget at both acquisitions, wander and      15.62 dB (model timing 15.75 and
                               SNR judged from the second lock on                          15.73 dB)
tr_link_soft_reset             the same link with a reset after beat 1,200 and a new       9,744 and 9,728 symbols, wander
                               acquisition, judged from the second lock on                 0.029 T/2 (model 0.026), 15.62 and
                                                                                           15.62 dB (model timing 15.77 and
                                                                                           15.72 dB)
tr_link_los_p128               the loss of tr_link_los at P = 128, HOLD for 40 beats       19,712 and 19,712 symbols, wander
                                                                                           0.021 T/2 (model 0.018), 15.69 and
                                                                                           15.72 dB (model timing 15.76 and
                                                                                           15.76 dB)
tr_link_soft_reset_p128        the reset of tr_link_soft_reset at P = 128, after beat      19,712 and 20,096 symbols, wander
                               340 (known issue, section 8.11)                             0.025 T/2 (model 0.016), 15.68 and
                                                                                           15.70 dB (model timing 15.75 and
                                                                                           15.75 dB)
tr_freq_pair_50_p128           P = 128, ring 8QAM, 20 dB, +40 ppm, FREQ_BLOCKS = 1,        162 cycles to LOCKED, preload
                               LOOP_EN kept set: after a lock, two FREQ_EST pulses 50      38.1 ppm (known issue)
                               cycles apart, assertions on. After the last pulse exactly
                               one preload, no sooner than FREQ_BLOCKS + 1 blocks and
                               within the worst error of the model's block measurement
                               over every window of the stream, then LOCKED within the
                               timing stage
tr_freq_pair_51_p128           the same, 51 cycles apart                                   160 cycles, 43.5 ppm
tr_freq_pair_52_p128           the same, 52 cycles apart                                   159 cycles, 36.3 ppm
tr_freq_pairs_12_51_p128       the same for pairs 12 to 51 cycles apart, each after the    130 to 165 cycles (known issue)
                               lock of the one before
tr_freq_pairs_52_91_p128       pairs 52 to 91 cycles apart                                 130 to 159 cycles
tr_freq_pairs_92_170_p128      pairs 92 to 170 cycles apart, every second gap              130 to 164 cycles (known issue)
tr_freq_every_15_p128          twelve pulses 15 cycles apart                               130 cycles
tr_freq_pairs_p16              P = 16, pairs 12 to 425 cycles apart in steps of 7          414 to 452 cycles
tr_freq_every_15_p16           P = 16, thirty pulses 15 cycles apart                       414 cycles
tr_gaps                        12 dB, -200 ppm, 35.2 ps at 45 degrees, a random 10 % of    9,648 symbols, -13.0 dB, offset
                               idle input cycles, some in runs of 4 to 11: lock within     -0.003 T/2
                               the budget counted in input beats, RMS, tags, mean timing
                               offset
tr_gaps_p128                   P = 128, +200 ppm, 11.7 ps at 45 degrees, the same          19,968 symbols, -12.9 dB, offset
                                                                                           -0.053 T/2
=============================  ==========================================================  ===================================

The proof drives samples numbered in sequence, assumes only legal counts and
proves that the outputs carry consecutive numbers, that the pending count
equals the fill, and that the fill and the output count stay in range.

The interpolator carries assertions that every basepoint code is -1, 0 or
+1, that the mu / 6 factor is within 2/3 LSB of its exact value, and that at
mu = 0 every output equals its basepoint sample exactly.

8.11 Not built
==============

At P = 128 the link of the minus edge (40 ps of DGD at a random state,
-200 ppm, 300 kHz, 12 dB, through the model channel) locked after 20,992
symbols against the 20,480 of the timing stage (tr_link_edge_minus_p128),
and after 19,968 symbols once mu was warped (section 8.3). It took 24,320
symbols before the compensator applied the matched filter.
The same link locks in 9,696 symbols at P = 16. The frequency measurement
left delta 14 ppm off (3,116 against 3,356 after settling) without the
matched filter and 4 ppm off (3,286) with it. The error is
not a bias of the determinant at large DGD. The carrier phase noise of the
link enters after the fibre, so removing its 60,000 ps/nm of dispersion
turns it into a slow wander of the clock tone. The NumPy detector over the
same five blocks, on this link with the case seed and 11 further seeds,
gave errors of +4.4 ppm on average with a standard deviation of 10.5 ppm.
Without the phase noise the deviation was 5.2 ppm, and without the DGD it
was 6.8 ppm. These figures were computed once and are not part of the
test suite. Before the trim took its mean across the wrap (section 8.6.1),
this preload carried the phase to the wrap and the loop locked after 32,128
symbols.

The same wander limits the lock test on this link. The errors within a lock
block mostly share one sign, so the block mean moves by up to 0.19 T/2 from
one block to the next and the steady test of section 8.6.2 fails in some
blocks even after a good preload. In seeds 13 to 15 of the case, each run
once outside the suite, the loop locked after 20,096, 23,040 and 20,096
symbols (preloads 2.7 ppm, 5 ppm and 0.1 ppm off), and in seed 15 the wander
was 1.32 times that of the model timing. A preload over more blocks has not
been built into the reset values, because each block costs 1,024 symbols of
the budget.

At the top level at P = 128 the sequencer used to raise FREQ_EST 17 cycles
after the first beat of the scanned dispersion entered the unit, so the first
two of the five measured blocks held samples of the set before the scan
(section 8.8). On top_acq_corner_minus and top_edge_plus the preload was then
39 and 29 ppm off. The trim block of section 8.6.1 stays within half a sample
only up to 27 ppm (0.5 T/2 over the 18,688 samples of T), so the loop settled
about 50 ppm off the clock with LOCKED toggling, and acquisition timed out in
CMA on the corner and in FREQ on the edge. The unit test links start FREQ_EST
on a stream that has been compensated from its first beat, which is why they
did not show it. Once the sequencer waited for det_set, FREQ_EST came 39
cycles after that beat, the preloads were 1.4 and 6.6 ppm off, and the loop
locked 172 and 157 cycles after FREQ_EST (22,016 and 20,096 symbols) and
stayed within 2 ppm of the clock. The check of top_freq_window_p128 holds the
sequencer to this.

With timing locked, none of the three P = 128 corner cases locks within the
budget, and the loss now lies in the equalizer. The stage error tool
(dv/tb/stage_error.py) was run on each of them once, after CMA, outside the
suite. The table gives the output SNR against the transmitted symbols with a
genie phase, for X and Y, over the cycles named. The block equalizer of the
model on the timing output of the RTL is within 0.3 dB of the model chain,
and the receiver's adaptation, run in double precision on the same output
with the mode changes of the RTL, is as far below as the RTL itself.

======================  ===========  ==============  ==================  ===============  ==============
Case, P = 128           Cycles       Model chain     Block equalizer on  Adaptation on    MIMO output of
                                                     the RTL timing      the RTL timing   the RTL
======================  ===========  ==============  ==================  ===============  ==============
top_acq_corner_minus    1,100-1,630  12.1 dB (Y)     11.9, 11.9 dB       -6.0, -2.5 dB    -1.8 dB (Y)
top_acq_corner_plus     1,492-2,050  11.7, 11.5 dB   11.5, 11.5 dB       8.4, 7.7 dB      8.4, 5.3 dB
top_edge_plus           1,364-1,750  11.8, 11.8 dB   11.6, 11.6 dB       2.2, 4.8 dB      5.7, 3.7 dB
======================  ===========  ==============  ==================  ===============  ==============

In the same windows the timing output wandered by 0.078 to 0.084 T/2 against
0.068 to 0.074 T/2 for the model timing, within 1.15 times of it. The
minus corner times out in CMA, the plus corner spends 888 cycles in CMA and
reaches DD at cycle 1,804, and the plus edge spends 760 cycles in CMA and
times out in FREQ, against a CMA allowance of 512 cycles. The equalizer
datasheet (section 9.9) gives the error slots at P = 128, with which the
model does not acquire the impairment corner either.

The measurement itself remains the weak point at this corner. The unit was
run again on the compensator output recorded at the top of
top_acq_corner_minus, with FREQ_EST moved over 165 cycles after the new set
was in the window. The preloads were 0.1 to 33 ppm off, and from 33 ppm the
loop did not pull in. A block FFT estimate of the tone determinant over the
same five blocks gave errors of 1 to 27 ppm, so the spread comes from the
link (phase noise and 40 ps of DGD at 12 dB) and not from the unit. These
figures were computed once and are not part of the test suite.

On the 16 dB link of top_los_tready_low at P = 128 the preload after a reset
was 4.6 ppm off, and the second lock took 21,120 symbols, and 20,096 symbols
with the warp (tr_link_soft_reset_p128).

The matched filter lowers the wander of the model timing on the link of
top_los_tready_low far more than that of the unit. The model's wander fell
from 0.024 to 0.018 T/2 in tr_link_los_p128, while the unit's fell only from
0.029 to 0.027 T/2. Neither TED_GAIN of 48 to 80 (0.026 to 0.027 T/2) nor
halved loop gains (KP_SHIFT 7, KI_SHIFT 14, 0.0245 T/2) brought the unit
within 1.25 times the model. The excess is the delay error of the cubic
interpolator at the band edges (section 8.3), which the filter does not
reduce. On the samples of tr_link_16db at P = 16, the model timing through a
cubic interpolator in place of its own gave a wander of 0.0277 T/2 against
0.0216 T/2, and 0.0221 T/2 with the warped mu. With the warp the P = 128
unit reads 0.021 T/2 in tr_link_los_p128, which passes, and 0.025 T/2
against the model's 0.016 in tr_link_soft_reset_p128, which still fails.
These figures outside the suite were computed once.

At P = 16, a gear threshold of 1/32 T/2 in place of 1/16 T/2 brought
tr_link_16db to 0.027 T/2 (1.24 times the model) and tr_link_los to 0.026 T/2,
but tr_chain_back_to_back then saw no back-to-back P - 1 and P + 1 beats, so
the threshold was kept. The P = 128 build has no gear.

The two-block lock run after a preload relies on the measurement being
within its range of plus or minus 244 ppm. A gap in the input stream delays
the last beat before it until the next valid beat, because the interpolator
needs two samples of lookahead. The idle count of the jump (section 8.6.1)
misses gaps in the last few cycles before the load and in the CORR_LAT
cycles after it, and the trim constants assume a beat on every cycle.

The gear of section 8.6 is set by a single noisy lock block, so a link whose
detector noise sits near 1/16 T/2 can take either setting. On
the link of top_los_tready_low (16 dB) the gear stays off and the wander is
1.26 times that of the model timing (tr_link_16db). Gearing down on every
preloaded lock gave 1.15 times on that link, but then tr_chain_back_to_back
saw no back-to-back P - 1 and P + 1 beats. The mean error magnitude of the
lock blocks was 0.28 to 1.6 times 1/16 T/2 on both links, so no threshold
separates them.

The gear removes the excess timing wander of the minus edge but does not make
that link acquire. top_edge_minus still times out in FREQ at every attempt.
In one attempt before the gear, the equalizer of the reference model on the
timing output of the RTL reached 11.47 dB against 11.69 dB for the model
chain, while the RTL equalizer output stayed below 1 dB, so the remaining
fault lies after timing recovery. On the plus edge the gear changes the
course of acquisition: top_edge_plus locks after 101,120 symbols at the first
attempt but repairs 6 slips, where the same tree without the gear locks
after 183,680 symbols at the second attempt with no slip and decodes at BER
1.75e-2 against a bound of 1.19e-2.

Back-to-back P - 1 and P + 1 beats need the loop phase to cross the wrap and
return in consecutive beats, which only detector noise does once the loop
has settled. On the link of top_short_long through the model channel (20,000
ps/nm removed in the model, 20 ps, 1 GHz, 300 kHz, 14 dB) at P = 16, none
occurred at 1 ppm in 12,000 beats, at 30 ppm in 3,000 beats, at 30 ppm with
a sinusoidal jitter of 0.25 symbol at 1 MHz, or with a clock step from +30 to
-30 ppm. They do occur when the loop settles with its phase at the wrap near
zero offset (tr_chain_back_to_back), a phase that a top-level case cannot
set.
