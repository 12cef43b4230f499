==============================
9. MIMO filter and adaptation
==============================

The MIMO filter (``gsv_mimo``) is a 2x2 butterfly of complex T/2-spaced FIR
filters that turns the two received polarizations into two separated symbol
streams at one sample per symbol. It computes every valid slot of every beat,
so it needs no clock enable and never stalls. The equalizer adaptation
(``gsv_adapt``) sits beside it. It picks a few error slots per beat, keeps the
MIMO input windows of those slots in a delay line, forms CMA, RDE or DD
errors, accumulates the gradient of all four filters over a block of beats,
updates tap accumulators with 16 bits below the tap LSB and writes the
rounded tap set, which the filter takes on a beat boundary. Between updates
it keeps the taps centred in the window and rebuilds the Y output when both
outputs lock to one polarization, after which that output adapts blind
until it has settled again.

9.1 Filter ports
================

The table lists the filter ports. Widths use SLOTS = P + 1 and
COUNT_W = clog2(P + 2).

=============  ===  ========================  ================================================
Port           Dir  Width                     Meaning
=============  ===  ========================  ================================================
i_clk          in   1                         clock
i_rst_n        in   1                         datapath reset, synchronous, active low
i_sb           in   sb_t                      sideband of the input beat
i_count        in   COUNT_W                   valid slots of the input beat
i_x, i_y       in   SLOTS x 2 x smp_t         two T/2 samples per slot, 10-bit signed I and Q
i_seq          in   SEQ_W                     beat sequence tag from the adaptation
i_err          in   SLOTS                     error-slot marks from the adaptation
i_bank         in   param_bank_t              parameter banks, num_taps read at bank[i_sb.set]
i_taps         in   tap_set_t                 tap set to load
i_tap_load     in   1                         load i_taps and i_offset (section 9.6)
i_offset       in   OFFSET_W                  window offset c in symbols, signed
o_sb           out  sb_t                      sideband, delayed
o_count        out  COUNT_W                   valid slots, delayed
o_x, o_y       out  SLOTS x sym_t             filter outputs, 12-bit signed I and Q
o_seq          out  SEQ_W                     sequence tag, delayed
o_err          out  SLOTS                     error-slot marks, delayed
=============  ===  ========================  ================================================

Every output is the input delayed by exactly 12 cycles (LATENCY in the
module), and o_sb, o_count, o_seq and o_err are the inputs of the same beat
unchanged.

9.2 Sample numbering
====================

Only valid beats (i_sb.valid high) carry symbols. The symbols of valid beats
are numbered n = 0, 1, 2, ... in stream order over slots 0 to count - 1, and
slot 0 of a beat follows slot count - 1 of the previous valid beat. Slot s of
a beat carries the two T/2 samples of its symbol. Sample index 0 of the slot
is the earlier one in time:

.. code-block:: text

   x[2n]     = i_x[s][0]         y[2n]     = i_y[s][0]
   x[2n + 1] = i_x[s][1]         y[2n + 1] = i_y[s][1]

Samples before the first valid beat after reset are zero. A beat with
i_sb.valid low adds no samples and leaves the history as it was, although its
outputs are still computed. Outputs of slots at or above count are don't-care.

9.3 Filter definition
=====================

Tap i (i = 0 to 30) of each filter multiplies the sample 2n - 7 + 2c - i, so
tap 0 takes the newest sample and tap 30 the oldest. For the symbol n in
slot s of a beat, with c the window offset in force for that beat:

.. code-block:: text

   m      = 2n - 7 + 2c
   accx   = sum over i of  hxx[i] * x[m - i]  +  hxy[i] * y[m - i]
   accy   = sum over i of  hyx[i] * x[m - i]  +  hyy[i] * y[m - i]

The filters are held in tap_set_t in the order FILT_XX, FILT_XY, FILT_YX,
FILT_YY, and row f holds tap i at index i. At c = 0 the centre tap (i = 15)
takes sample 2n - 22, which is sample 0 of symbol n - 11, so the filter
delays the stream by 11 symbols and a centre spike passes sample 0 of each
slot. The newest sample used is 2n + 1 at c = +4, and the oldest 2n - 45 at
c = -4, which is sample 1 of symbol n - 23. The filter therefore keeps 23
symbols of history, which covers the 31 taps and the 8 symbols of offset
slack.

9.4 Fixed-point arithmetic
==========================

Every product and sum is exact. The table gives the formats.

=========================  ===========================  ======================================
Quantity                   Format                       Note
=========================  ===========================  ======================================
sample x, y                10-bit signed I and Q        integer LSB
tap h                      14-bit signed I and Q        12 fraction bits, 4096 is unity
product h x                25-bit signed I and Q        complex product, exact
accumulator                32-bit signed I and Q        62 products, cannot overflow
output                     12-bit signed I and Q        rounded and saturated
=========================  ===========================  ======================================

Each complex product is formed as

.. code-block:: text

   re = h.re * s.re - h.im * s.im
   im = h.re * s.im + h.im * s.re

and the 62 products of an output are added in full precision. The output is
rounded half up and saturated on each of I and Q separately:

.. code-block:: text

   v   = (acc + 512) >> 10           arithmetic shift (floor division by 1024)
   out = min(max(v, -2048), 2047)

A unit centre spike therefore gives a gain of 4 from the 10-bit input to the
12-bit output.

9.5 Tap count
=============

The tap count L is bank[set].num_taps of the beat (i_bank[i_sb.set]) and
takes the odd values 7 to 31. Taps with ``|i - 15| > (L - 1) / 2`` are treated
as zero for that beat, whatever i_taps held, so the active taps stay centred
on tap 15. Values outside the range are not supported (an assertion flags
them), and an even value behaves like the next higher odd value.

9.6 Tap loads and the window offset
===================================

The filter holds one active tap set and one window offset. When i_tap_load is
high in the cycle of input beat t, i_taps and i_offset are captured, and they
apply to beat t and every later beat. Beat t - 1 and earlier beats are
computed entirely with the previous set, so no beat mixes two tap sets, and
loads in consecutive cycles are allowed. A load in the cycle of an invalid
beat works in the same way. i_offset must lie in -4 to +4.

After reset the active set is the centre spike (hxx[15] = hyy[15] = 4096,
every other tap zero) and the offset is zero. The adaptation starts from its
own start set (section 9.13.2), which the filter takes with the first load.

9.7 Filter pipeline
===================

The table lists the pipeline stages. The offset is applied once per beat
to the whole window rather than per slot, so each slot reads fixed positions
of the shifted window.

=======  ===================================================================
Cycle    Stage
=======  ===================================================================
1        slot window, history update, tap capture on load
2        window shifted by the offset, taps masked by the tap count
3        real products, four per complex product
4        complex products
5 - 10   adder tree over the 62 products of each output
11       rounding
12       saturation, outputs registered
=======  ===================================================================

The sideband registers are reset, so a reset in cycle r drops the beats that
entered in cycles r - 11 to r. The data registers are not reset.

9.8 Adaptation ports
====================

The table lists the adaptation ports. ERR_SLOTS is 4 at P = 16 and 8 at P = 128.

================  ===  ===================  ==================================================
Port              Dir  Width                Meaning
================  ===  ===================  ==================================================
i_clk             in   1                    clock
i_rst_n           in   1                    datapath reset, synchronous, active low
i_in_sb           in   sb_t                 sideband of the filter input beat
i_in_count        in   COUNT_W              valid slots of the filter input beat
i_in_x            in   SLOTS x 2 x smp_t    filter input samples, X
i_in_y            in   SLOTS x 2 x smp_t    filter input samples, Y
o_in_seq          out  SEQ_W                sequence tag of the filter input beat
o_in_err          out  SLOTS                error slots of the filter input beat
i_out_sb          in   sb_t                 sideband of the filter output beat
i_out_count       in   COUNT_W              valid slots of the filter output beat
i_out_x           in   SLOTS x sym_t        filter outputs, X
i_out_y           in   SLOTS x sym_t        filter outputs, Y
i_out_seq         in   SEQ_W                sequence tag of the filter output beat
i_out_err         in   SLOTS                error slots of the filter output beat
i_dd_valid        in   ERR_SLOTS            DD error j present
i_dd_seq          in   SEQ_W                tag of the beat the DD errors belong to
i_dd_slot         in   ERR_SLOTS x COUNT_W  slot of DD error j
i_dd_err_x        in   ERR_SLOTS x sym_t    DD error d - z of X, in the filter output frame
i_dd_err_y        in   ERR_SLOTS x sym_t    DD error d - z of Y, in the filter output frame
i_bank            in   param_bank_t         parameter banks, num_taps, qpsk, ring_ratio
i_ctrl            in   adapt_ctrl_t         mode and controls (section 9.14)
o_status          out  adapt_status_t       status (section 9.14)
o_taps            out  tap_set_t            tap set, to the filter's i_taps
o_tap_load        out  1                    load pulse, to the filter's i_tap_load
o_offset          out  OFFSET_W             window offset, to the filter's i_offset
================  ===  ===================  ==================================================

o_in_seq and o_in_err belong to the beat on i_in_* in the same cycle and are
wired to the filter's i_seq and i_err. o_offset changes only in a cycle in
which o_tap_load is high, so it is always the offset the filter applies to
the beat on i_in_*.

9.9 Error slots
===============

Slot j x S + r is error slot j (j = 0 to ERR_SLOTS - 1) of a valid beat,
where the stride S is 4 at P = 16 and 16 at P = 128, and r counts 0 to S - 1
and steps by one after every valid beat. Both polarizations use the same
error slots. A slot at or above count is not an error slot, so the last error
slot is dropped in a beat of P - 1 symbols when r = S - 1. Invalid beats have
no error slots. The sequence tag o_in_seq counts
valid beats modulo 256. Both counters start at zero after reset.

The stride and ERR_SLOTS are set in one place, by err_stride and err_slots
of the MIMO package, so every width that depends on them follows. The model
acquires the impairment corner within 1.0 dB of genie detection at P = 16
only with four slots per beat (Verification, section 15.2). P = 128 keeps a
stride of 16, because 32 error slots per beat did not reach FREQ in the model
at the corner and would make the delay line and the gradient four times as
large.

9.10 Delay line and error alignment
===================================

For each valid beat the adaptation forms the window of every error slot from
its own copy of the slot window, with the offset in force for that beat, and
writes it two cycles later to row seq mod 256 of a 1R1W RAM of 256 rows. The
window of the symbol n holds the 16 symbols n - 19 + c to n - 4 + c of both
polarizations, which contain the 31 samples that its taps used. The row also
holds the sequence tag, the offset, and the slot and a valid bit for each
error slot. The row is 5,156 bits wide at P = 16 and 10,324 bits at P = 128.

A CMA or RDE error is formed from the filter output at the error slot and is
ready 7 cycles after the beat leaves the filter. A DD error comes from the
carrier-phase estimator on i_dd_* with i_dd_seq, the tag of the beat it
belongs to, and i_dd_valid high for one cycle. DD error j belongs to error
slot j of its beat. The row is read in the cycle the error is ready, with the
tag as the address, and the error and the row meet one cycle later.

The stored tag must equal the error's tag, which an assertion checks, and
for DD the stored slot must equal i_dd_slot. A row whose tag differs is not
used. A row written under another offset than the one now in force is not
used either, because its taps were aligned differently.

A row is rewritten when the beat 256 valid beats later enters the filter.
With every beat valid, a DD error must therefore be presented at most 246
cycles after its beat left the filter. Invalid beats add to this margin. In
the whole chain at P = 16 a DD error returns about 135 beats after its beat
left the filter, which the 128 rows of the plan could not hold, so the line
has 256 rows in both builds.

9.11 Errors
===========

The error of each polarization is formed from the filter output y of that
polarization at the error slot. The table gives the three forms, with
``|y|^2`` = y.re^2 + y.im^2 in LSB^2 of the 12-bit output.

======  ==========================  =============================================================
Mode    Error                       R
======  ==========================  =============================================================
CMA     e = y (R^2 - ``|y|^2``)     1024
RDE     e = y (R^2 - ``|y|^2``)     Ro if ``|y|^2`` > Rt^2, else Ri
DD      e = 8 d                     d = i_dd_err, the decision error d - z
======  ==========================  =============================================================

The RDE radii are fixed levels, not the radii the ring tracker reports. CMA
converges where E``|y|^4`` = R^2 E``|y|^2``, so for a ring ratio r the rings
settle at

.. code-block:: text

   Ri^2 = R^2 (1 + r^2) / (1 + r^4)      Ro^2 = r^2 Ri^2      Rt^2 = ((1 + r) / 2)^2 Ri^2

and RDE keeps them there. The tracker averages ``|z|``, which lies above the
ring radius in noise, so RDE against the tracked radii would shrink the
signal a little at every pass through the loop. r is ring_ratio / 64 of the
output beat's set, taken as 1 below 64 and in QPSK, where all three radii are
R. The squares come from a constant table of 256 entries
(gsv_adapt_rom_pkg, written by gen_adapt_rom.py). At ratio 2 the radii are
555 and 1111, at 1.5 they are 750 and 1125, and at 3 they are 358 and 1073.

The DD decisions of the phase estimator use the same programmed levels, not
the tracked radii. An outer decision lies at Ro on the nearer axis, an inner
one at Ri on the nearer diagonal with each component floor(Ri 46341 / 2^16),
and in QPSK every decision lies at R on the nearer axis. Ri and Ro are the
square roots of the exact levels rounded to integers, held in the same table
(inner and outer). Only the choice of ring comes from the ring tracker's
threshold. Every mode therefore refers the output to the CMA modulus, and
leakage cannot make the level sink.

For CMA and RDE the radius difference is scaled to 16 bits before the
product and the product is scaled back to 16 bits:

.. code-block:: text

   q = sat16((R^2 - |y|^2) >> 10)
   e = sat16((y * q) >> 8)            on I and Q

The DD error is scaled by 8 to keep resolution in the 16-bit error once the
loop has converged. Every error carries the mode it was formed in. An error
whose mode differs from the current mode of its output (section 9.13.1) is
not used, so after a mode change no error of the old mode reaches the
gradient.

9.12 Gradient and update
========================

For every error slot the gradient of each filter ab (output a, input b) at
tap i is e_a conj(b[m - i]), with b[m - i] the sample that tap i used for
that symbol. The error, the row and the slot flags of a beat are registered
on entry to the gradient, because each error word drives 124 multipliers.
Products are exact (27 bits), the error slots of one beat are added, and the
sum is accumulated in 32-bit accumulators that saturate. The accumulators
hold the gradient of a beat 4 + log2(ERR_SLOTS) cycles after its error and
row meet (6 at P = 16, 7 at P = 128). A block ends with the acc_beats-th
accumulated beat, and an acc_beats value of zero is taken as one. The
accumulators are read and restarted in the same cycle, so accumulation
never pauses and every error is used. A block can end in every cycle, so
acc_beats = 1 gives one update per beat with errors.

The products, slot sums and accumulators of each filter are held by four
modules of at most eight taps (``gsv_adapt_grad_taps``, taps 0 to 7, 8 to 15,
16 to 23 and 24 to 30), so that each can be laid out alone. The parent keeps
the input registers, the tap samples and the block beat.

9.12.1 Tap accumulators
-----------------------

Each tap of the four filters is held in an accumulator A of 30 bits on I and
Q, the 14-bit tap with 16 fraction bits below its LSB. The filter reads the
rounded tap

.. code-block:: text

   t = min((A + 2^15) >> 16, 8191)          arithmetic shift, on I and Q

which is the tap set o_taps carries. A lies in -2^29 to 2^29 - 1, so t never
falls below -8192.

The fraction width follows from the DD error. A DD error is 8 d, so the
smallest gradient of one error is 8 (d of one LSB on a sample of one LSB).
At the reset DD step of 10 the shift k below is 18 at P = 16 and 19 at
P = 128, so that gradient moves a tap by 2^-15 or 2^-16 of its LSB, and 16
fraction bits hold it exactly in both builds. A one-LSB decision error on a
sample at the input RMS of 150 moves a tap by about 2^-8 LSB at P = 16, which
a 14-bit tap alone would round away at every update of one beat. The 30 bits
keep every add of the update within 32 bits.

9.12.2 Update
-------------

For output a (X for the filters XX and XY, Y for YX and YY) block n updates
the accumulators as

.. code-block:: text

   k = 8 + B + step_a + n_a - gear - f_a
   s = k - 16
   D = (G + 2^(s-1)) >> s                   if s > 0
   D = G << -s                              if s <= 0
   D = min(max(D, -2^30), 2^30 - 1)
   A = min(max(A + D - (A' >> L), -2^29), 2^29 - 1)

G is the block sum of the tap, and the shifts are arithmetic. step_a is the
step of the mode that output a adapts in (cma_step, rde_step or dd_step).
That is the mode of the adaptation, except for an output rebuilt in RDE or DD
(section 9.13.1), and in ADAPT_DD both outputs take dd_step. gear is the gear
in force, B = floor(log2(ERR_SLOTS) / 2) (1 at both sizes), n_a is the input
level (below) while output a adapts in CMA or RDE, 0 in DD, and f_a is the CMA
flag of the ring-level table (below) while output a adapts in CMA outside
ADAPT_DD at P = 128, 0 otherwise. k lies in 4 to 24. L is
leak_shift, and the leak term A' >> L is zero when L is 0. A' and L are
taken in the cycle before the add. A' equals A unless the previous
update was added in that cycle, which happens only with updates in
successive cycles (acc_beats = 1 and every beat valid), and then A' is the
value before the previous update. The tap count (below) travels with its
update. Accumulators of taps outside the tap count
of section 9.5 (bank[set] of the beat on i_in_* at the block end) are set to
zero after the add.

A beat at P = 128 sums eight error slots and one at P = 16 four, so B is 1 at
both sizes. The reset CMA_STEP is 7 at P = 16 and 8 at P = 128, because the
loop delay at P = 128 is eight times as many symbols and bounds the step
there. The other reset steps are the same at both sizes. G is a sum over the
errors of the block, so the step per error is 2^-k whatever acc_beats is.
Fewer beats per update therefore leave the adaptation per symbol as it was
and shorten the loop by the beats the block no longer waits for. The gear and
the leak act per update, so at acc_beats = 1 the gear steps eight times as
fast as at 8, and L must be three larger for the same leak per symbol.

The CMA flag doubles the CMA step where the constellation allows it. With
unit-power rings of kurtosis k = E``|s|^4`` (also the CMA modulus), CMA pulls
the taps in proportion to 2 - k and is disturbed by the error floor
F = E ``|s|^2`` (k - ``|s|^2``)^2 that remains at the ideal taps. The flag is set
where (2 - k) / F is at least twice its value at ratio 2, which holds for
ring_ratio codes up to 100 (ratio 1.56) and for QPSK (F = 0). The table gives
the figure at a few ratios.

=========  ==========  ======  ====
Ratio      (2 - k)/F   Code    f
=========  ==========  ======  ====
QPSK, 1    infinite    64      1
1.5        6.76        96      1
1.6        5.21        102     0
2          2.78        128     0
3          1.56        192     0
=========  ==========  ======  ====

At ratio 1.5 the reset steps left the outputs mixed after the 32 CMA blocks,
and at ratio 3 a doubled step does so (section 9.17), which is why the step
depends on the ratio rather than on the register alone. The flag comes from
the set of the output beat, like the RDE levels. It is applied at P = 128
only. At P = 16 four error slots give CMA that speed already, and with the
flag QPSK at the level of the reset AGC target went past the stability
bound below.

The loop gain of a blind update grows with the input power, so the CMA and
RDE steps follow the input level. With the reset steps of P = 16 the model
equalizer stayed stable in QPSK at input RMS 181 and diverged at 256 and 300.
The adaptation squares the first sample of X and Y of every valid beat and
sums them over blocks of 32 valid beats. The input level n (0 to 3) is the
number of the limits 2 x 200^2 x 32 x 2^m (m = 0, 1, 2) that the sum
reaches, so every doubling of the input power from RMS 200 halves the blind
steps. n is 0 after reset and at the reset AGC target, and it changes one cycle
after the end of a block. The step with n added saturates at 15, so k stays
within 4 to 24.

9.12.3 Leakage
--------------

Every update takes A' >> L from each accumulator of the four filters, a
decay of 2^-L per update, in every mode. No update is made in hold, in
ADAPT_OFF and during a flush, so no leak is made there either. The floor
shift leaks a positive tap only from 2^(L - 16) LSB up and takes one
accumulator LSB (2^-16 of a tap LSB) from every negative tap at large L,
which has no measurable effect.

Leakage bounds taps that no error drives, such as the taps above the signal
band, whose gradient is noise alone. In DD and RDE the error pulls the
output back to the programmed levels of section 9.11, so leakage leaves only
a small gain deficit g. For a white input of power Px (LSB^2 per
polarization) and N errors per update, DD settles where

.. code-block:: text

   g = 2^(k + 7 - L) / (N Px)

which at the reset DD step, acc_beats of 8 and an input RMS of 150 at P = 16
is 2^(7.5 - L), or 7.2e-4 (0.006 dB) at L = 18. Without the error the same
leak would lower the level by 2^-L per update, 3 % per million symbols at
P = 16 and L = 18. The leak drift test of section 9.17 checks the output
level against the programmed radius over a long DD run.

The table gives the output RMS over the programmed level in the last window
of 65,536 symbols of that run (mimo_adapt_leak_drift, seed 1, input RMS 181,
20 dB) at three shifts, beside the deficit the formula gives for that input,
and the out-of-band tap energy (above 0.35 cycles per sample, against the
band below 0.25) at the end of the run. It fell from -18.6 dB at the first
update in every run. The runs at L = 0 and 14 were made with the same case
and a leak_shift plusarg.

=====  ====================  ===============  ===================
L      Level, X and Y        Formula, g       Out-of-band energy
=====  ====================  ===============  ===================
0      0.9966, 0.9972        0                -29.54 dB
14     0.9925, 0.9933        7.8e-3           -30.90 dB
18     0.9963, 0.9970        4.9e-4           -29.80 dB
=====  ====================  ===============  ===================

The measured deficit is about half of the formula's, because the input is not
white, and it scales with 2^-L as the formula does. At L = 18 it is 0.0002 to
0.0003 (0.002 dB), and the level slope stays under 0.0003 per million symbols
at every shift. On this link the out-of-band energy falls nearly as fast
without leakage, so the run shows no drift that a stronger leak would have to
stop. L = 18 is the proposed setting for acc_beats of 8, with a decay time of
2^18 updates (about 33 million symbols at P = 16), and L = 21 gives the same
leak per symbol at acc_beats of 1.

9.12.4 Pipeline and loop delay
------------------------------

The rounding add is registered in the cycle of the block end, and the shift
and clamp, the leak term and the accumulator add (with the choice of section
9.13) take the next three cycles. The rounded taps are formed from the
accumulator register without a register of their own, so the load follows
the add by one cycle, and status.update and sing_event pulse with the load.
The tap tests read the rounded taps through one register. A new block can
end in every cycle, and the add closes its loop on the accumulator register
in one cycle. A mode change or REINIT clears the gradient accumulators, drops
every update in progress (also one in its last stage) and holds the gradient
cleared for 8 cycles, so the first update after the change is computed only
from errors of the new mode.

The table gives the loop delay, in beats with every beat valid, from a beat
entering the filter to the first beat filtered with an update that its
errors closed, counted from the registers of each path. A block of acc_beats beats adds acc_beats - 1 beats for its
first beat. The DD rows add the return of the DD error through the frequency
estimator, the phase estimator and its DD stage (10, 112 and 13 cycles at
P = 16 and 11, 117 and 16 at P = 128, frequency and phase recovery
datasheet, latency section) to the 12 cycles of the filter.

======  ===========  ===========  ==============================================
Mode    P = 16       P = 128      Path
======  ===========  ===========  ==============================================
CMA     30           31           filter 12, error 7, row 1, gradient 4 + log2(ERR_SLOTS), update 4
RDE     30           31           as CMA
DD      158          168          filter 12, DD return 135 or 144, row 1, gradient, update 4
======  ===========  ===========  ==============================================

At P = 128 a block of 8 beats spans 1,024 symbols, so DD at acc_beats = 8 is
bound by its delay of 168 beats, and acc_beats = 1 takes 7 beats off the
delay of every error.

After a mode change or REINIT the gear starts at the programmed gear and
drops by one after every gear_updates updates, so each mode begins with a
step 2^gear larger and ends at its own step.

9.13 Centering and singularity
==============================

At every block end the energy profile of the rounded taps t is checked before
the update is applied. The tests see a tap load 16 cycles later, so for 16
cycles after a load no move and no rebuild is made. With E_i = (sum over the
four filters of ``|t_ab[i]|^2``) >> 12, the centroid test is done without a
divide:

.. code-block:: text

   M = sum over i of (i - 15) E_i       T = sum over i of E_i
   late  : M >  2 T          early : M < -2 T

If the taps are late (energy on old samples), every accumulator moves two
positions towards tap 0 and c decreases by one. If they are early, every
accumulator moves two positions towards tap 30 and c increases by one. The
two accumulators shifted in are zero, and the filter output is unchanged
apart from the taps shifted out. The gradient of that block is discarded,
and the gradient accumulators are cleared and held for 8 cycles, as after a
rebuild. A move that would take c past plus or minus 4 is not made, and
center_limit is set while c sits at either limit.

The singularity test uses the DC response of the rounded taps. With
S_ab = (sum over i of t_ab[i]) >> 3,

.. code-block:: text

   det = S_xx S_yy - S_xy S_yx
   D   = (sat16(det.re >> 4)^2 + sat16(det.im >> 4)^2) >> 4
   Q   = min(T, 65535)^2
   singular : D < Q >> sing_shift

so the test is about ``|det|^2`` < 2^-sing_shift (sum ``|h|^2``)^2. A unit centre
spike has a ratio of 1/4 and the start set a ratio of 0.68. When singular,
the X accumulators take the update, the Y accumulators are rebuilt from the
X accumulators as they stood before it, and sing_event pulses:

.. code-block:: text

   Ayy[i] =  conj(Axx[30 - i])
   Ayx[i] = -conj(Axy[30 - i])             -(-2^29) is taken as 2^29 - 1

The test is then skipped for the next 16 updates. Without this pause a CMA
transient whose X taps have a low DC gain would rebuild the Y taps at every
block and keep them from converging. The test is also skipped while an
output recovers from a rebuild (section 9.13.1) and for the 16 updates after
the recovery ends. Centering takes priority over the
singularity test at the same block end.

9.13.1 Recovery after a rebuild
-------------------------------

The rebuild conjugates the common phase of the X filters, so a residual
dispersion r in the X taps appears as 2 r on the rebuilt output, and DD
cannot converge from there. A rebuild in ADAPT_CMA needs no mode of its own,
because both outputs go on in CMA. The sequencer could still end CMA at
CMA_BLOCKS before the rebuilt output has converged again, so error_power is
held at 65,535 for the next 32,768 / P beats with errors, the span of the
CMA part below. On top_acq_corner_minus (12 dB, 40 ps of DGD) Y was rebuilt
1,126 cycles before CMA_BLOCKS ran out, and without the hold the link entered
DD with Y unconverged and locked with Y still deciding wrong. A mode change,
a reinit and a reset end the hold. A rebuild in ADAPT_RDE or ADAPT_DD keeps every tap
and sends the Y output alone back to the blind modes, while X stays in the
mode of the adaptation. The Y output then adapts

1. by CMA for 32,768 / P beats with errors (32,768 symbols, 2,048 beats at
   P = 16 and 256 at P = 128),
2. then by RDE until 8 successive windows of 16 beats with errors each have
   a Y error power sum of at most 131,072 (a mean of 8,192),

and returns to the mode of the adaptation after that. The Y error power of a
beat is p_y >> 8, saturated to 16 bits, with p_y the RDE value of error slot
0 of the Y output in section 9.14, so a window mean equals what error_power
would read with both outputs alike. The windows are counted only in the RDE
part, and the count starts again at any window above the limit.

While Y recovers, its errors are formed from the Y filter output as in
section 9.11, in its own mode, and the gear in force applies. In ADAPT_RDE
both errors come from the filter output, and Y takes cma_step with the CMA
flag and then rde_step. In ADAPT_DD the X error comes from the phase
estimator, and the Y error of the same beat is kept in an error line of 256
rows, written by tag when it is formed and read with the DD error's tag, so
both errors of a beat reach the gradient together. The DD error of Y is not
used. Both errors then return with the DD loop delay, so Y takes dd_step
without the CMA flag in both parts. Near the CMA level a CMA or RDE error is
about as large as a DD error (both about 8 times the radius error), so this
keeps the loop gain of DD. With the CMA step the rebuilt output of the
rebuild test (section 9.17) diverged and was rebuilt 30 times. An error of Y
formed in another mode than the one Y is now in is replaced by zero. The
change from the CMA part to the RDE part, and the return, clear and hold the
gradient accumulators for 8 cycles like a mode change, but restart neither
the gear, the error power nor the coupling check.

The rebuilt output carries the filter output of its adapting taps, which is
not decodable until it has separated, and the stages after the filter see it
as before. The sequencer sees the sing_event pulse and an error_power of
65,535 at every update of the recovery, so neither the RDE nor the DD
criterion can pass until Y is back in the mode of the adaptation. A change
of the adaptation mode to ADAPT_CMA or ADAPT_OFF, a REINIT and a reset end
the recovery. A change between ADAPT_RDE and ADAPT_DD does not.

No rebuild is made while Y recovers, and none in the 16 updates after the
recovery ends, so every recovery runs to its end and is followed by 16
updates in which the RDE and DD criteria can be met. A rebuild during the
recovery would start it again from the CMA part. At a sing_shift of 0 or 1
the test finds even a separated pair singular (the start set has a ratio of
0.68), so a rebuild follows every 17 updates, and with each rebuild
restarting the recovery error_power stayed at 65,535 for good. This held the
forced bring-up of ``top_bringup``, which runs with sing_shift 0, in the RDE
part of CMA for its whole stage limit. With the pause the stage was met after
8,744 cycles, and the test passes.

9.13.2 Start taps
-----------------

The adaptation starts hxx and hyy from a low-pass of 15 taps on taps 8 to 22,
with hxy and hyx zero. The table gives the start taps, which
gen_adapt_rom.py writes into gsv_adapt_rom_pkg as a Hann-windowed sinc with
its cut-off at 0.33 cycles per sample and a DC gain of exactly 4096. Reset and
reinit load this set into the accumulators (the tap value times 2^16) with
c = 0.

==========  ======================================================
Taps        Value
==========  ======================================================
15          2702
14, 16      1100
13, 17      -470
12, 18      -19
11, 19      148
10, 20      -65
9, 21       -4
8, 22       7
==========  ======================================================

The signal ends at 0.3 cycles per sample (roll-off 0.2), and the noise at the
filter input is white up to 0.5. The errors drive the taps above the signal
band only through that noise, so those taps change about SNR times more
slowly than the rest. Without leakage a centre spike keeps its part above
the band for the whole run and passes the noise there. On the
``top_qpsk`` link the spike start decoded at a BER of 6.2e-4 and the low-pass
start at 2.36e-4. The same part also held the centroid of a drifting tap set
near the old centre (section 9.18).

9.14 Control and status
=======================

The table lists the fields of i_ctrl. Each field is read in the cycle it
acts in.

============  ======  ===========================================================
Field         Width   Meaning
============  ======  ===========================================================
mode          2       ADAPT_OFF, ADAPT_CMA, ADAPT_RDE or ADAPT_DD
hold          1       taps frozen and gradient discarded
cma_step      4       CMA step, 2^-(8 + B + cma_step + n - f) per error
rde_step      4       RDE step, 2^-(8 + B + rde_step + n) per error
dd_step       4       DD step, 2^-(8 + B + dd_step) per error
gear          2       step 2^gear larger at a mode entry
gear_updates  8       updates per gear
acc_beats     8       error beats per update, 0 taken as 1
center_en     1       centering enabled
sing_en       1       singularity test enabled
sing_shift    4       singularity threshold 2^-sing_shift
reinit        1       pulse, load the start set with c = 0
leak_shift    5       tap leakage 2^-leak_shift per update, 0 off
============  ======  ===========================================================

With mode ADAPT_OFF or hold high, no update is made and the gradient is
cleared. A reinit pulse loads the start set and c = 0 in any mode, clears
the gradient, restarts the gear, ends a recovery and ends an update in
progress. The table lists the status fields.

============  ======  ===========================================================
Field         Width   Meaning
============  ======  ===========================================================
update        1       pulse with every load from an update
offset        4       window offset c in force
center_limit  1       c is at plus or minus 4
sing_event    1       pulse, Y taps rebuilt
uneven        1       in DD the outputs more than 3 dB apart, taken at the last update
error_power   16      normalized error power, taken at the last update
============  ======  ===========================================================

The error power compares the error of the current mode with the mean symbol
power P = (Ri^2 + Ro^2) / 2 at the levels of section 9.11, so that one
threshold serves every modulation and ring ratio. It is formed from error
slot 0 of every beat whose errors enter the gradient. For CMA and RDE, with q
the 16-bit radius difference of section 9.11, and for DD, with d the 12-bit
decision error, each polarization gives

.. code-block:: text

   CMA, RDE   v = sat16((q * rde_norm) >> 12)              p = v^2
   DD         v = sat16((d.re * dd_norm) >> 12), likewise w of d.im   p = v^2 + w^2

   rde_norm = round(2^16 / (4 sqrt(2) c))     dd_norm = round(2^14 / sqrt(c))
   c        = P / 1024^2 = (1 + r^2)^2 / (2 (1 + r^4))

so p / 256 is 65,536 (R^2 - ``|y|^2``)^2 / (2 P^2) or 65,536 ``|d|^2`` / P.
The beat value of each polarization is p >> 8, saturated to 16 bits, and each
is smoothed over its last 16 beat values as a window sum s. The first beat
after a mode change or reinit fills all 16 places. The table gives what
error_power takes at every update pulse, truncated to an integer.

==========  =====================================================================
Mode        error_power
==========  =====================================================================
CMA, RDE    (s_x + s_y) >> 5, the mean of both polarizations
DD          max(s_x, s_y) >> 4, the worse polarization
==========  =====================================================================

In DD, uneven is taken at the same update and is set while max(s_x, s_y) >> 4
is above twice min(s_x, s_y) >> 4 and above 256. It is 0 in the other modes.

The means have the lag (7.5 beats) and about the noise bandwidth of a
first-order average with a gain of 1/8. Each running sum is kept with one add
per cycle, because the difference between the newest and the oldest value is
formed in the cycle before (assertions a_pow_sum_x and a_pow_sum_y). The
selection and the flag are registered twice, so an update takes the windows
of two cycles before. A converged RDE or DD loop therefore reads about 65,536 / SNR. CMA on
ring 8QAM keeps a floor from the two rings, about 16,000 at ratio 2, so CMA is
never judged by this value.

DD is judged on each output, because the two outputs need not settle
together, and a DD_THRESH that passes a settled output at the lowest SNR of
the range cannot refuse an output that still decides wrong at a high SNR.
Two settled outputs see the same noise, so uneven marks an output that lags
the other by more than 3 dB, and the sequencer does not count such an update
in DD. The floor of 256 (24 dB) keeps two outputs that both decide right from
being judged by the ratio of their small errors. The noise of windows of 16
samples alone sets it in about 5 % of the updates of a settled pair (43 of the
last 800 updates of mimo_adapt_leak_drift). The radius error stays on the mean of both
outputs for the reason given in section 9.15. The figures of the ring 8QAM
link that showed this are in the section on lock criteria (control datasheet,
section 5.2).

While the output check of section 9.15 finds the outputs coupled, error_power
is taken as 65,535 at every update instead of the mean, so no threshold can
pass a mixed pair. The sequencer also reads this value to run CMA past
CMA_BLOCKS until the outputs are no longer coupled.

While an output recovers from a rebuild, and while a rebuild in ADAPT_CMA
holds it (section 9.13.1), error_power is likewise 65,535 at every update.

9.15 Output coupling check
==========================

The radius error does not tell a mixed pair from a separated one. At 12 dB
and a DGD of 1.5 T with the principal states at 45 degrees, RDE on outputs
that still hold 0.37 and 0.40 of the other source reads 3,341 as a mean and
3,761 on the worse polarization, below the 65,536 / SNR (4,135) of a settled
equalizer at that SNR. Judging the worse polarization alone is therefore no
cure, and it also kept the QPSK link of top_qpsk_switch (9 dB, where a
settled equalizer reads about 8,250 against RDE_THRESH of 8,192) from meeting
the RDE criterion on both attempts. The plain cross-correlation of the outputs does not see this pair
either (at most 0.035 of the power product over 25 lags), because the overall
response is nearly paraunitary. The powers of the two outputs still covary.
With a = ``|x[n]|^2`` and b = ``|y[n+k]|^2`` the check forms at each lag

.. code-block:: text

   c(k)    = mean(a b) - mean(a) mean(b)                                  k = -4 .. 4
   fall(k) = -c(k) / (mean(a) mean(b))
   rise(k) = (c(k) - min(var(a) / 4, 7/32 d^2 mean(a) mean(b))) / (mean(a) mean(b))
   d       = (r^2 - 1) / (r^2 + 1)          r the programmed ring ratio, 0 in QPSK

and reports the pair coupled when fall(k) or rise(k) exceeds 2^-4 at any lag.

A pair that mixes the two sources lowers c(k). Its fourth-order cumulant is
that of the sources, which are sub-Gaussian in QPSK and ring 8QAM alike,
weighted by the squared tap magnitudes of both outputs, so c(k) falls at every
lag at which both outputs hold a share of one source. A pair that carries one
source on both outputs raises c(k) at the lag between them by the whole
variance of a. Headers and pilots raise c(k) too, because they are outer-ring
points on both polarizations in the same symbol, and the check runs before
frame lock, so it cannot tell where they are. Their rise is bounded, however.
With a share f of the samples of a window on them, it is f (1 - f) d^2
mean(a) mean(b), and it is at most f / (1 + f) var(a) when both outputs are at
one level. The takes below put at most (64 + 4 K) / (64 + K N) of the samples
on the frame, which is 0.3 at N = 32 and K = 8 and less elsewhere in the
range, so a frame stays within both terms of the allowance, and a rise counts
only beyond the smaller of them. The variance term serves outputs whose powers
hardly vary, such as QPSK symbols received in ring 8QAM mode, and the d term
serves noisy or mixed outputs, whose variance is large. The blind modes hold
both outputs at one level. A Y output at twice the power of X would let the
worst frame (N = 32, K = 8, ratio 3) rise 0.04 past the variance term, still
under the threshold. In QPSK the rings coincide, so d = 0, no allowance is
made and both signs count as before.

X is taken at slots 16 g + 4, 6, 8 and 10 of each group g of 16 slots (P / 16
groups) and Y at the nine slots around each of them, 16 g to 16 g + 14, which
hold a symbol in every valid beat. A window of 2,048 samples is therefore
512 beats at P = 16 and 64 at P = 128. Below P = 16, a size that is only laid
out, a beat gives one sample at slot 4. The four takes halve the spread of
the estimate, whose standard deviation is about var(a) / (mean(a)^2 sqrt(n))
per lag, 0.028 at ratio 3 with 512 samples and 0.014 with 2,048.

The squares are cut to 16 bits (>> 8), each product a b and a a is divided
by 2,048 before it is summed, and the sums of the takes and groups pass
through a tree of registered adds. At the end of a window the sums are copied,
the variance mean(a a) - mean(a)^2 is formed, and the nine lags are judged
one per cycle. The factor 7/32 d^2 is read from a table of the ratio code with
16 fractional bits and multiplies the upper 16 bits of mean(a) mean(b). The
check starts coupled after reset, a mode change or a reinit, so a criterion is
met no earlier than one window after the mode is entered.

The statistic was chosen among those in the table below, each computed on the
filter outputs of the model's superframe sampled as the check samples them
(``coupling_study.py`` in the model folder). The separated outputs are those of
12 frames from N = 32, K = 8 to N = 256, K = 64, at 12, 22 and 25 dB and
without noise, 12 windows of 512 beats each at every ratio, with the beats
locked to the frame. The mixed pair is the output of mimo_adapt_mixed, whose
radii RDE has settled, in its 15 windows.

=========================================  ===========================  =========  ==================
Statistic                                  Separated windows coupled,   Largest    mimo_adapt_mixed
                                           ratio 2.0, 2.45 and 3.0      value      (12 dB)
=========================================  ===========================  =========  ==================
Previous check, abs(c) of one take         16.7 %, 54.2 %, 71.7 %       0.141      0.117 to 0.252
Same, less the expected frame term         0.3 %, 5.4 %, 16.0 %         0.106      not judged
Covariance of the distances to the rings   none                         0.018      0.016 to 0.043
Covariance of the steps of a and b         22.7 %, 57.3 %, 75.7 %       0.205      0.255 to 0.504
abs(mean((x y*)^2))                        99.1 %, 99.5 %, 99.5 %       0.582      0.160 to 0.292
This check                                 none                         0.043      0.127 to 0.223
=========================================  ===========================  =========  ==================

Subtracting the expected frame term fails because the pilots fall on the
sampled slots in some windows and not in others. The distances to the rings
ignore the frame, but RDE has also made them small on the mixed pair, which
reads 0.016 to 0.043, far below 2^-4 and close to the 0.018 of separated
outputs. Steps of the powers cancel the 64-symbol header but double the
spread and keep the pilots. The phase product is left at zero by the frame on
average, but the header and the pilots repeat every frame and the estimate
has a spread of (1 + var(a)) / sqrt(n). This check reads separated outputs at
most at 0.013 at ratio 1.5 and at 0.014 in QPSK at 9 and 25 dB. On frames of
N = 32, 64 and 256 mixed by a unitary response at 22 dB, it reads coupled in
every window up to ratio 2.45 at a crosstalk of 0.37, and in 78 % of the
windows at ratio 3, where the fall of a mix is smallest (d^2 = 0.64). The
previous check read 97 % there, most of it from the frame. At a crosstalk of
0.5 every window is coupled at every ratio. At 0.3 the check sees 58 % of the
windows at ratio 2.45 and 31 % at ratio 3.

The coupling excess of a window is its largest fall(k) or rise(k), which is
negative when the covariance rises by less than the allowance at every lag.
The table gives it in the unit runs that measure it, at P = 16, from the
output dump in beats of 16 symbols (mimo_adapt_mixed and mimo_adapt_rde, the
latter from the start of RDE) and from the model in mimo_xcorr_frame (seed 1),
which drives the check alone.

============================================================  ==================  ==================
Run                                                           Coupling excess,    Crosstalk, X and Y
                                                              lowest to highest
============================================================  ==================  ==================
mimo_adapt_mixed (12 dB)                                      0.127 to 0.223      0.65, 0.42
mimo_adapt_rde (25 dB)                                        0.006 to 0.019      0.06, 0.05
mimo_xcorr_frame, N = 32, K = 8, ratio 157/64, 22 dB          -0.031 to -0.003    0
mimo_xcorr_frame, N = 32, K = 14, ratio 3, 22 dB              -0.032 to -0.006    0
mimo_xcorr_frame, QPSK, N = 32, K = 8, 9 dB                   0.006 to 0.011      0
mimo_xcorr_frame, ratio 157/64, mixed by a unitary response   0.198 to 0.227      0.5
mimo_xcorr_frame, ratio 3, the X source on both outputs       0.353 to 0.410      1
============================================================  ==================  ==================

The check delays the RDE and DD criteria by the window that it needs after
every mode change, and it holds CMA past CMA_BLOCKS while it reads coupled.
The table gives the symbols per polarization to LOCKED at P = 16 (seed 1)
with this check, beside those with the previous one.

=================  ===================  ==============  ==========
Test               Counted from         Previous check  This check
=================  ===================  ==============  ==========
top_clean          reset                100,992         100,992
top_rotation       reset                100,992         100,992
top_fifo_full      reset                100,992         100,992
top_ratio_1p5      reset                98,432          98,432
top_ratio_3p0      reset                164,544         131,648
top_acq_dgd_35p2   reset                117,888         109,440
top_qpsk_switch    the switch to QPSK   105,664         105,664
top_interrupts     the sequencer start  99,200          99,200
=================  ===================  ==============  ==========

Every case locks at its first attempt. The CMA stage of the sequencer, which
ends with RDE, lasts 3,188 cycles on top_ratio_3p0 against 5,228 with the
previous check, and 3,192 on top_acq_dgd_35p2 against 3,688. The other cases
differ by at most 20 cycles in that stage. At P = 128, top_clean_p128 locks
after 162,304 symbols.

9.16 Modules and assertions
===========================

The table lists the modules behind the two units.

=====================  =============================================================
Module                 Contents
=====================  =============================================================
gsv_mimo               slot window, tap capture, offset shift, tap count mask
gsv_mimo_slice         the four filters and two outputs of one slot
gsv_mimo_fir           products and adder tree of one filter, real or imaginary part
gsv_mimo_out           sum of two filters, rounding and saturation of one output
gsv_adapt              error slots, windows, delay line, Y error line, error choice
gsv_adapt_error        CMA and RDE errors, in the mode of each output
gsv_adapt_grad         input registers, tap samples and block beat of the gradient
gsv_adapt_grad_taps    gradient products and block accumulators of eight taps
gsv_adapt_power        normalized error power
gsv_adapt_recover      blind recovery of a rebuilt Y output
gsv_adapt_level        input level of the blind steps
gsv_adapt_update       block control, tap accumulators and leakage, centering and rebuild
gsv_adapt_center       energy profile and centroid test
gsv_adapt_sing         DC determinant test
gsv_adapt_xcorr        output power covariance over the tap span
gsv_adapt_rom_pkg      ring levels and error power scales per ratio
=====================  =============================================================

The table lists the concurrent assertions at the end of the modules.

=======================  ===================  ====================================================
Assertion                Module               Check
=======================  ===================  ====================================================
a_offset_range           gsv_mimo             a loaded offset lies in -4 to +4
a_count_range            gsv_mimo             a valid beat has P - 1, P or P + 1 symbols
a_num_taps               gsv_mimo             the tap count of a valid beat is odd and at least 7
a_err_below_count        gsv_mimo             no error mark at or above count at the input
a_sb_known               gsv_mimo             the output sideband is never unknown
a_out_err_below_count    gsv_mimo             no error mark at or above count at the output
a_known_in_known_out     gsv_mimo_slice       known inputs give known outputs 10 cycles later
a_sum_width              gsv_mimo_fir         the tree sum is wide enough not to wrap
a_sum_range              gsv_mimo_out         the rounded sum stays within 21 bits
a_fill_width             gsv_mimo_out         the reset fill count fits its counter
a_row_tag                gsv_adapt            the delay-line row belongs to the error's beat
a_dd_slot                gsv_adapt            a DD error sits on a stored error slot
a_pow_sum                gsv_adapt_power      the running error-power sum equals its window
a_err_count              gsv_adapt            at most ERR_SLOTS marks, all below count
a_out_err_count          gsv_adapt            no returned error mark at or above count
a_one_slot_each          gsv_adapt_error      at most ERR_SLOTS error marks per beat
a_clear                  gsv_adapt_grad       a clear empties the accumulators
a_beat_enabled           gsv_adapt_grad       a beat is counted only while enabled
a_clear                  gsv_adapt_grad_taps  a clear empties the accumulators of the group
a_idle_slot_zero         gsv_adapt_grad_taps  an error slot without error gives zero products
a_one_direction          gsv_adapt_center     never late and early at once, energy not negative
a_energy_positive        gsv_adapt_sing       the energy input is not negative
a_load_source            gsv_adapt_update     a load follows a change of the accumulators
a_offset_range           gsv_adapt_update     the offset stays in -4 to +4
a_no_rebuild_recovering  gsv_adapt_update     no rebuild while an output recovers
a_fresh_after_mode       gsv_adapt_update     no update is added in the 8 cycles after a mode change
a_recover_blind          gsv_adapt_recover    a recovering output adapts by CMA or RDE
a_recover_start          gsv_adapt_recover    a recovery starts only with a rebuild
a_level_block            gsv_adapt_level      the input level changes only after a block end
a_scan_length            gsv_adapt_xcorr      the lag scan lasts nine cycles
a_window_gap             gsv_adapt_xcorr      window ends are at least 13 cycles apart
=======================  ===================  ====================================================

9.17 Verification
=================

The filter is checked bit-exactly against the beat filter of the reference
model, written from sections 9.2 to 9.7. The adaptation is closed around the
filter on the equalizer channel of the reference model (random unitary
rotations, DGD and noise over a raised-cosine pulse with roll-off 0.2), and
the outputs are judged by the normalized dispersion var(``|y|^2``) /
mean(``|y|^2``)^2 (for RDE, of ``|y|^2`` about the nearer ring of section
9.11) and by their best correlation with the two sources. DD errors are
formed in the testbench from hard QPSK decisions and returned after a fixed
latency. Every run starts with input RMS 150 (75 for the data-aided centering
cases, 181 for the rde cases, the level at the reset AGC target), acc_beats of 8, the reset steps of ADAPT_STEP unless the table says otherwise, and the
assertions on, a_row_tag among them. In every run the testbench also compares
each delay-line row, as it is written, with the samples the filter multiplies
for that slot. The table lists the cases.

=============  ==================================================================================
Test           Case and pass condition
=============  ==================================================================================
filter         random data, taps and offsets, every tap count, mixed counts with 15/17 runs,
               loads mid-stream and back to back, reset mid-traffic, bit-exact at P = 16
               (700 and 1,000 cycles, one from a random start state) and at P = 128 (200 cycles)
cma            QPSK, random unitaries, DGD 0.3 T, 25 dB, dispersion below 0.03,
               each output above 0.9 on its own source and below 0.3 on the other
reset          as cma with a reset at cycle 3000, hold from 5000 to 5600 (no update may
               appear) and a reinit at 7000, converged at the end
rde            ring 8QAM at ratios 2, 1.5 and 3, CMA for 2,048 cycles (32 blocks) and then RDE,
               ring dispersion below 0.03
dd             QPSK, 20 degree rotation, DGD 0.2 T, DD latency 100 cycles,
               dispersion below 0.06 and separated, no update before cycle 100
sing           as dd with dd_step 9 and gear 1, the Y error taken from the X decisions until cycle 2500,
               so both outputs lock to X, then normal DD. At least one rebuild, separated,
               no update before cycle 90
center         data-aided errors 3.5 symbols late, final offset -2 or -3, converged
center newer   as center with the errors 1.5 symbols early, final offset 1 or 2
center limit   data-aided errors 5.5 symbols late, c walks to -4 and stops there with
               center_limit set, converged
center blind   as cma with DGD 0.15 T and the samples taken with a clock 5 ppm slow over
               32,000 cycles (5.1 T/2 of drift), final offset -2, dispersion below 0.06
cma dgd 45     ring 8QAM at ratio 2, 12 dB, DGD 1.5 T with the principal states at 45 degrees,
               CMA for as many cycles as the reset CMA_BLOCKS gives at P = 16 and then on
               while error_power reads 65,535, as the sequencer does, then RDE, over
               8,000 cycles, ring dispersion below 0.12 and separated
mixed          the link of cma dgd 45 with RDE from cycle 0, which leaves the outputs
               mixed. The outputs must end with
               crosstalk of at least 0.3 and a model coupling excess (section 9.15) of at
               least 1/16, the mean of the two model error powers must lie at or under
               RDE_THRESH, and the reported error_power must never stay at or under it for
               8 updates in a row
mixed late     as mixed with RDE from cycle 128 and the updates judged from there
blind 1p5      ring 8QAM at ratio 1.5, 16 dB, DGD 0.85 T, input RMS 177 and the ADAPT_STEP
               reset steps, CMA for the reset CMA_BLOCKS and RDE up to 3,600 cycles. Ring
               dispersion below 0.06, separated, and each output's SNR no more than 1 dB
               below that of the model equalizer (the floating-point CMA and RDE of the
               receiver model) on the same input
cma, P = 128   as cma over 800 cycles
rde, P = 128   as rde at ratio 2, CMA for 256 cycles (32 blocks), over 800 cycles
dd, P = 128    as dd over 600 cycles with DD latency 90 cycles
dd chain       as dd with the DD latency of the whole chain, 140 cycles
dd lagging     as dd with the QPSK levels and, until cycle 3,000, an extra Y error of fixed
               size on a random diagonal that sets Y at half of DD_THRESH. From cycle 1,500
               to 3,000 no 8 updates in a row may read at most DD_THRESH, from cycle 4,000
               such a run must occur, and error_power must lie within 10 % of the model's
               value on the same errors in 90 % of the updates
dd near        as dd lagging with X at 0.7 and Y at 1.2 times DD_THRESH, so that their mean
               is under it and they are within 3 dB of each other
lag, P = 128   as dd lagging over 1,200 cycles, the extra error until cycle 600, judged from
               cycle 200 to 600 and from 800
tag overrun    DD latency 253 cycles, a_row_tag must fire
leak drift     QPSK at 20 dB, input RMS 181, CMA for 3,000 cycles and then DD at the programmed
               radius 1024 with leak_shift 18, 125,000 cycles (2 million symbols). In windows of
               65,536 symbols from symbol 16,000 the output RMS must end within 1 % of the
               programmed level and its fitted slope stay under 0.5 % per million symbols
rebuild cma    as dd with input RMS 256, decisions at 1024 and 137 ps/nm of residual dispersion,
               the singularity test off and the Y errors from the X decisions until cycle 1,500,
               then CMA with the test on. A collapsed window, at least one rebuild,
               error_power at 65,535 for at least the 256 updates of the hold after it and
               below later, separated and dispersion below 0.03
rebuild dd     as rebuild cma but DD throughout with the DD latency of 140 cycles. A collapsed
               window, at least one rebuild, error_power at 65,535 for at least the 256
               updates of the CMA part after it and below later, X below 0.06 in every block
               of 1,024 symbols while Y recovers, separated and dispersion below 0.06 at the end
xcorr frame    the coupling check alone on filter outputs of the model's superframe at the CMA
               level, P = 16 (seed 1) and P = 128 (seed 2), a restart before each part: separated
               outputs of N = 32, K = 8 at ratio 157/64 and 22 dB (24 windows, and 16 with beats
               of P - 1 to P + 1 symbols) and of N = 32, K = 14 at ratio 3 at 22 dB (24 windows)
               and without noise (16), QPSK at 9 dB (8), then that ratio 157/64 link mixed by a
               unitary response with a crosstalk of 0.5, the ratio 3 link with the X source on
               both outputs two symbols apart, and the QPSK link mixed likewise (8 windows each).
               Every window's verdict must equal that of the model's check on the same beats,
               outside 10 % of the threshold, and the model must read the separated parts not
               coupled and the others coupled in every window
=============  ==================================================================================

The rebuild dd case relies on the coupling check as well. Its outputs carry
QPSK with the ring 8QAM levels of ratio 2, and the window before the rebuild
reads a rise of the covariance past the variance term of the allowance (0.070
in the model's check on the dump, close to 2^-4), so error_power is at 65,535
from the update before the rebuild on. In the rebuild dd case (seed 1) the rebuild comes at cycle 1,503, error_power
reads 65,535 for 280 updates and first reads under it at cycle 3,792, X stays
at a dispersion of 0.041 or less in blocks of 1,024 symbols meanwhile, and Y
is within 0.06 from block 111 of 187. With one error slot in 16 symbols the
rebuild came at cycle 1,505, and with the recovery disabled in a copy of that
design DD alone also brought the rebuilt output back on this case (Y within
0.06 from block 94 of 187, against 79 with the recovery), so the unit case
shows that the recovery works but not that DD fails without it. Its DD errors come from ideal QPSK decisions of the
testbench at 25 dB, without the phase estimator of the receiver.

The update case (mimo_adapt_update and mimo_adapt_update_p128) drives the
update stage alone with random block gradients and controls in six phases,
with a gear of 2 stepping down every 40 updates and a mode change between
some of them. The phases are blocks of 8 beats in DD, blocks of one beat in
successive cycles with leak_shift 18 and X in RDE while Y is in CMA with the
CMA flag, strong leakage (3) with another CMA step, full-scale gradients at
the smallest shift with a tap count of 21, leakage alone at leak_shift 6,
and leak_shift 31 with Y in CMA in DD. Every accumulator change and every
tap load must equal the fixed-point update of the reference model
(taps_fixed in the model package), bit for bit, and the block schedule is
derived from the rules of section 9.12, not taken from the design. The case
dd, P = 128, also runs with acc_beats = 1 (mimo_adapt_dd_p128_acc1), one
update per beat.

The cma, reset, rde, dd, center and blind 1p5 cases also fail on any
singularity event.
A beat without errors is not an accumulated beat, so the dd and sing cases
also fail on an update before their first DD error can have arrived.
The final offset of the center blind case follows from the drift, because a
centroid that tracks the in-band taps crosses 2 and 4 taps and leaves c at -2.
The checker prints, for each output, the first block of 1,024 symbols after
which the dispersion stays within 1.5 times its final value. The table lists
the figures of the rde cases (mimo_adapt_rde, mimo_adapt_rde_1p5,
mimo_adapt_rde_3p0 and mimo_adapt_rde_p128, seed 1, 25 dB) against the 64 blocks
that acquisition gives CMA and RDE together.

==========  =====  =================================  =====================
Ratio       P      Blocks to settle, X and Y          RDE error power, end
==========  =====  =================================  =====================
2           16     33, 33                             127
1.5         16     30, 32                             123
3           16     35, 35                             133
2           128    80, 81                             233
==========  =====  =================================  =====================

At P = 128 the loop delay of about 30 cycles is 3,840 symbols, and it bounds
the step. At input RMS 150 cma_step 5 diverged there and cma_step 6 left the
outputs mixed after RDE. At RMS 181, the level the front end delivers at its
reset AGC target, rde_step 7 became unstable at P = 128, and at P = 16 with
one error slot in 16 symbols cma_step 7 left ring 8QAM at ratio 3 mixed with
18 dB and a DGD of 0.85 T. The steps of 8 for CMA and RDE were stable in all
of these cases, and at P = 128 the pair settles after about 80 blocks, beyond
the 64 of the budget.

With four error slots at P = 16 the blind 1p5 case (mimo_adapt_blind_1p5,
seed 1) ends at 18.16 and 18.10 dB on X and Y, against 17.99 and 18.06 dB for
the model equalizer, with 0.985 and 0.992 on the own sources and no rebuild.
With one error slot in 16 symbols it was the link on which the reset steps
fell short. The table gives its figures from then at the end of the run as
built (f = 1) and with the former CMA step (cma_step 9, which with f = 1
gives the k of cma_step 8 without the flag). The model equalizer reached
18.2 dB on both outputs.

=========  ===================  ===============================  ================
CMA k      SNR X, Y (dB)        Own and other source, X and Y    Rebuilds in CMA
=========  ===================  ===============================  ================
16         7.6, 4.9             0.92, 0.87 and 0.20, 0.25        0
15         16.8, 16.0           0.98, 0.99 and 0.05, 0.05        5
=========  ===================  ===============================  ================

These figures were taken with 14-bit taps. With the tap accumulators of
section 9.12.1 the same case ends at 16.9 and 17.3 dB on X and Y, after 5
rebuilds, all in CMA (the run of the current design, not split by k). With
the rounded taps loaded one cycle later it ended at 15.1 and 15.6 dB after 8
rebuilds. X ended 1.35 dB below the model and CMA still rebuilt the Y taps,
so the case failed with one slot. The doubled step is not safe at far rings. On the
ratio 3 link above (run_adapt.py rde_3p0 with 18 dB and a DGD of 0.85 T,
CMA for 2,048 cycles) cma_step 7 left both outputs below 0.4 on every source
with 21 rebuilds, and with the rebuild disabled at 0.38 and 0.50 on their own
sources. cma_step 8 separated them there (0.998 and 0.993, ring dispersion
0.027).

9.17.1 MIMO output against the model equalizer
----------------------------------------------

The MIMO unit is compared with the model equalizer of the verification
datasheet (section 15.2.1), which runs this adaptation in double precision
on the RTL's own timing output and enters the RTL's adaptation modes at the
same beats (section 15.4.4). The figures below were measured with
``make eqgap`` at seed 1 on the design with four error slots per beat at
P = 16 (section 9.9), before the changes to the output coupling check and
the DD criterion (section 9.15), on the 63 top-level cases at P = 16 and on
the clean link and the plus-edge corner at P = 128. The gap is the genie SNR of the
model minus that of the MIMO output, over the symbols from the RTL's first
noise window or the end of its last marked window on. A negative gap means
that the model lies below the RTL. The model has no lock of its own,
because it follows the RTL's modes, so it counts as locked when its output
aligns to the transmitted symbols.

The MIMO output is within the bound on 48 of the 65 runs, among them
``top_clean`` (0.00 and 0.00 dB at P = 16, 0.02 and 0.08 dB at P = 128).
It is beyond the bound on 5 runs, the model lies more than 0.1 dB below the
RTL on 8, and 4 runs give no figure. The table lists every run.

================================  ===  ==============  ======  ======  =====  ======================
Case                              P    Gap X, Y (dB)   RTL     Model   Bound  Verdict
                                                       locked  locked  (dB)
================================  ===  ==============  ======  ======  =====  ======================
top_acq_clean                     16   0.00, -0.01     yes     yes     0.1    within the bound
top_acq_corner_minus              16   -0.08, -0.14    yes     yes     0.1    model behind the RTL
top_acq_corner_plus               16   -               yes     -       0.1    no figure, short span
top_acq_dgd_11p7                  16   -0.01, 0.00     yes     yes     0.1    within the bound
top_acq_dgd_35p2                  16   0.03, 0.03      yes     yes     0.1    within the bound
top_backpressure                  16   -0.01, -0.01    yes     yes     0.1    within the bound
top_ber                           16   -0.07, 0.04     yes     yes     0.1    within the bound
top_ber_plus                      16   -0.05, -0.04    yes     yes     0.1    within the bound
top_bringup                       16   -               no      -       0.1    no figure
top_clean                         16   0.00, 0.00      yes     yes     0.1    within the bound
top_commit_b2b                    16   0.01, 0.01      yes     yes     0.1    within the bound
top_commit_ramp_137               16   0.01, 0.01      yes     yes     0.1    within the bound
top_commit_ramp_2000              16   -7.49, -7.32    yes     yes     0.1    model behind the RTL
top_commit_ramp_recommit          16   -4.53, -0.00    yes     yes     0.1    model behind the RTL
top_commit_ramp_recommit_link137  16   0.01, 0.01      yes     yes     0.1    within the bound
top_commit_ramp_soft_reset        16   0.00, -0.01     yes     yes     0.1    within the bound
top_commit_soft_reset             16   -0.00, 0.00     yes     yes     0.1    within the bound
top_commit_traffic                16   -0.00, 0.01     yes     yes     0.1    within the bound
top_edge_minus                    16   0.00, 1.15      yes     yes     0.1    beyond the bound
top_edge_mixed_a                  16   0.00, 0.00      yes     yes     0.1    within the bound
top_edge_mixed_b                  16   0.02, -0.01     yes     yes     0.1    within the bound
top_edge_plus                     16   -0.02, 0.00     yes     yes     0.1    within the bound
top_estimates                     16   -0.02, -0.00    yes     yes     0.1    within the bound
top_estimates_clean               16   0.00, 0.00      yes     yes     0.1    within the bound
top_fifo_full                     16   0.01, -0.00     yes     yes     0.1    within the bound
top_interrupts                    16   -0.01, -4.94    yes     yes     0.1    model behind the RTL
top_los_tready_low                16   -0.00, 0.02     yes     yes     0.1    within the bound
top_qpsk                          16   -0.01, -0.00    yes     yes     0.1    within the bound
top_qpsk_collapse_16db            16   -0.00, -0.00    yes     yes     0.1    within the bound
top_qpsk_switch                   16   0.00, 0.00      yes     yes     0.1    within the bound
top_ratio_1p5                     16   0.02, -0.45     yes     yes     0.1    model behind the RTL
top_ratio_3p0                     16   -0.00, 0.02     yes     yes     0.1    within the bound
top_reset_access                  16   -               no      -       0.1    no figure, no traffic
top_reset_mid_traffic             16   0.02, 0.19      yes     yes     0.1    beyond the bound
top_rotation                      16   -0.00, 0.01     yes     yes     0.1    within the bound
top_short_long                    16   -0.00, -0.16    yes     yes     0.1    model behind the RTL
top_short_long_drift              16   -0.00, -0.00    yes     yes     0.1    within the bound
top_short_long_off_wrap           16   0.01, 0.01      yes     yes     0.1    within the bound
top_short_long_step               16   0.01, 0.00      yes     yes     0.1    within the bound
top_short_long_wrap               16   -0.01, -0.01    yes     yes     0.1    within the bound
top_short_long_wrap_16db          16   0.00, -0.00     yes     yes     0.1    within the bound
top_singularity                   16   -15.70, -20.22  yes     yes     0.1    model behind the RTL
top_singularity_acq_rot02         16   0.03, -2.94     yes     yes     0.1    model behind the RTL
top_singularity_acq_rot04         16   0.04, 0.01      yes     yes     0.1    within the bound
top_singularity_acq_rot055        16   -0.00, 0.04     yes     yes     0.1    within the bound
top_singularity_acq_rot06         16   0.02, -0.04     yes     yes     0.1    within the bound
top_singularity_acq_s22           16   -0.09, -0.02    yes     yes     0.1    within the bound
top_singularity_acq_s3            16   0.07, 0.02      yes     yes     0.1    within the bound
top_singularity_acq_s51           16   -0.02, 0.01     yes     yes     0.1    within the bound
top_singularity_acq_s7            16   0.02, -0.01     yes     yes     0.1    within the bound
top_singularity_cma_fade_s22      16   0.03, -0.00     yes     yes     0.1    within the bound
top_singularity_cma_fade_s51      16   -0.01, 0.02     yes     yes     0.1    within the bound
top_singularity_long_fade         16   0.04, -0.05     yes     yes     0.1    within the bound
top_singularity_rot02             16   -0.02, 0.02     yes     yes     0.1    within the bound
top_singularity_rot04             16   0.58, -0.08     yes     yes     0.1    beyond the bound
top_singularity_rot055            16   0.10, 0.11      yes     yes     0.1    beyond the bound
top_singularity_rot06             16   0.07, 0.14      yes     yes     0.1    beyond the bound
top_singularity_seed51            16   -0.02, -0.00    yes     yes     0.1    within the bound
top_singularity_track_rot055      16   -0.02, 0.02     yes     yes     0.1    within the bound
top_slip_at_pilot                 16   -0.00, -0.01    yes     yes     0.1    within the bound
top_slip_at_pilot_minus           16   -0.01, 0.01     yes     yes     0.1    within the bound
top_soft_reset_mid                16   0.00, -0.03     yes     yes     0.1    within the bound
top_soft_reset_tready             16   -0.05, -0.01    yes     yes     0.1    within the bound
top_clean                         128  0.02, 0.08      yes     yes     0.1    within the bound
top_edge_plus                     128  -               no      -       0.1    no figure
================================  ===  ==============  ======  ======  =====  ======================

The largest gap, 1.15 dB on Y of ``top_edge_minus``, follows the Y rebuilds
in CMA. The RTL rebuilt Y at cycles 4,063, 4,243 and 4,439 (read from the
adaptation status in a second run of the same capture), and the model made
four rebuilds of its own between cycles 3,540 and 4,238. In windows of 4,096
symbols, each with its own genie, the RTL's Y stays 2 to 6 dB below the
model's from its last rebuild through RDE, and in DD the gap shrinks from
3.1 dB at LOCKED to 0.2 dB at the end of the run. With the model made to
rebuild at the RTL's three cycles instead of by its own test, its Y takes
the same slow course, the Y gap over the compared span falls to 0.77 dB and
X stays at 0.00 dB. The rest of the Y gap was not located. The CMA error of
Y does not saturate and the output does not clip after the rebuild.

``top_interrupts``, whose Y read 1.59 dB before the change to four error
slots, shows the same course the other way round. Both rebuilt Y once in CMA,
the RTL at cycle 21,160 and the model at 21,620, and here the model's Y
climbs slowly. In windows of 16,384 symbols it starts 13 dB below the RTL
and lies within 0.06 dB of it from about cycle 29,000 on. The RTL's second rebuild follows
the register write that ends the span.

On ``top_singularity_rot04`` (0.58 dB on X) the RTL rebuilt Y once in CMA
at cycle 3,143 and the model not at all, so the two carry the sources on
opposite outputs and enter the fade with different taps. Neither rebuilt in
the fade, where the test itself fails (a known issue of the test list). In
windows of 4,096 symbols after the fade the RTL's X starts 1.16 dB below the
model and closes to 0.26 dB by the end of the run. ``top_reset_mid_traffic``
(0.19 dB on Y) asserts i_rst_n in traffic, which restarts the RTL's taps from
the start set while the model keeps its own, and its compared span holds
only 10,600 symbols. The other runs beyond the bound
(``top_singularity_rot055`` and ``top_singularity_rot06``, 0.10 to 0.14 dB)
and the other runs with the model behind were not examined.

No RTL defect was found in the MIMO filter or its adaptation. The model runs
its own centring and singularity tests, so a rebuild that falls on another
cycle, or on one side only, gives the two different tap histories that the
comparison does not align. ``top_acq_corner_plus`` locks from reset and
again after its LOS, but leaves only 41,256 symbols after the LOS window,
fewer than the four superframes a figure needs. ``top_bringup`` and
``top_edge_plus`` at P = 128 did not lock in these runs, and
``top_reset_access`` carries no traffic.

A run of ``make eqgap`` on the current tree, which holds 85 top-level cases,
measured the first 44 cases at P = 16 in name order, up to
``top_ratio_1p52_s2``, and none at P = 128. The table gives them with the gap of the earlier run. Two
runs hit the simulator's wall-clock limit of 1,800 s on a loaded machine, and
``make eqgap`` still printed a gap for them from the probe files written up
to that point, so those two gaps are not counted.

================================  ===  ==============  ======================  ===============
Case                              P    Gap X, Y (dB)   Verdict                 Earlier gap
================================  ===  ==============  ======================  ===============
top_acq_clean                     16   0.01, -0.01     within the bound        0.00, -0.01
top_acq_corner_minus              16   -13.31, -15.11  model behind the RTL    -0.08, -0.14
top_acq_corner_plus               16   -               no figure, short span   -
top_acq_dgd_11p7                  16   -0.01, 0.00     within the bound        -0.01, 0.00
top_acq_dgd_35p2                  16   0.03, 0.03      within the bound        0.03, 0.03
top_adc_gaps                      16   -               no figure, no traffic   not run
top_backpressure                  16   -0.01, -0.01    within the bound        -0.01, -0.01
top_ber                           16   -0.07, 0.04     within the bound        -0.07, 0.04
top_ber_plus                      16   -0.04, -0.04    within the bound        -0.05, -0.04
top_bringup                       16   -               no figure, not locked   -
top_clean                         16   0.00, 0.00      within the bound        0.00, 0.00
top_commit_b2b                    16   -0.00, -0.01    within the bound        0.01, 0.01
top_commit_ramp_137               16   0.00, 0.00      within the bound        0.01, 0.01
top_commit_ramp_2000              16   0.02, 0.28      timed out, not counted  -7.49, -7.32
top_commit_ramp_2000_link         16   -0.00, -0.00    timed out, not counted  not run
top_commit_ramp_recommit          16   -2.93, 0.02     model behind the RTL    -4.53, -0.00
top_commit_ramp_recommit_link137  16   0.00, 0.00      within the bound        0.01, 0.01
top_commit_ramp_soft_reset        16   0.01, 0.01      within the bound        0.00, -0.01
top_commit_soft_reset             16   -0.00, 0.01     within the bound        -0.00, 0.00
top_commit_traffic                16   -0.00, 0.01     within the bound        -0.00, 0.01
top_edge_minus                    16   -               no figure, not locked   0.00, 1.15
top_edge_mixed_a                  16   0.00, -0.00     within the bound        0.00, 0.00
top_edge_mixed_b                  16   0.02, -0.00     within the bound        0.02, -0.01
top_edge_plus                     16   -0.02, 0.00     within the bound        -0.02, 0.00
top_estimates                     16   -0.03, -0.01    within the bound        -0.02, -0.00
top_estimates_clean               16   0.00, 0.00      within the bound        0.00, 0.00
top_estimates_corner              16   -0.13, 0.08     model behind the RTL    not run
top_estimates_corner_minus        16   -0.40, -0.74    model behind the RTL    not run
top_fifo_full                     16   0.01, -0.00     within the bound        0.01, -0.00
top_freq_est_pair                 16   -               no figure, no traffic   not run
top_freq_est_relock               16   -               no figure, no traffic   not run
top_freq_est_restart              16   -               no figure, no traffic   not run
top_freq_est_writes               16   -               no figure, no traffic   not run
top_gaps_decode                   16   0.00, 0.00      within the bound        not run
top_interrupts                    16   -0.00, -3.42    model behind the RTL    -0.01, -4.94
top_los_grid                      16   -               no figure, no traffic   not run
top_los_tready_low                16   -0.00, 0.02     within the bound        -0.00, 0.02
top_qpsk                          16   -0.01, 0.00     within the bound        -0.01, -0.00
top_qpsk_collapse_16db            16   -0.00, 0.00     within the bound        -0.00, -0.00
top_qpsk_switch                   16   0.00, 0.01      within the bound        0.00, 0.00
top_qpsk_traffic                  16   0.01, -0.00     within the bound        not run
top_ratio_1p5                     16   0.03, -0.35     model behind the RTL    0.02, -0.45
top_ratio_1p52_s1                 16   -0.00, -0.01    within the bound        not run
top_ratio_1p52_s2                 16   0.01, 0.02      within the bound        not run
================================  ===  ==============  ======================  ===============

Of the cases measured in both runs, every gap within the bound stays within
0.02 dB of the earlier run. ``top_edge_minus`` did not lock. FRAME ended in
a restart from SCAN 4,092 cycles after its entry, and the second attempt was
in DD when the acquisition budget ran out. On ``top_acq_corner_minus`` the
model on the RTL's timing output ends at -1.8 and -3.5 dB genie SNR, against
11.5 and 11.6 dB for the MIMO output, so it gives no reference. Neither was
examined further.

9.17.2 Polarization rotation
----------------------------

The adaptation, run in double precision at P = 16 on the rotation link of
the top-level tests (10,000 ps/nm, 10 ps, 500 MHz, 300 kHz, 50 ppm, 16 dB),
tracks a rotation of 0.5 rad/us within 0.5 dB of output SNR of the same link
unrotated, and does not track 1 rad/us. The table gives the output SNR of
the data symbols of the last 12 superframes, measured by
``model_rotation_p16``, and ``top_rotation`` runs the link at that rate. At
P = 128 the model does not lock this link, rotated or not
(``model_rotation_p128``, KNOWN).

==============  ==================  ==============
Rate (rad/us)   Output SNR (dB)     Penalty (dB)
==============  ==================  ==============
0               15.87               -
0.5             15.73               0.15
1               15.31               0.57
==============  ==================  ==============

9.18 Limits
===========

The table gives the top-level links that still miss their targets, at P = 16
and seed 1 with the low-pass start of section 9.13.2. The ratio links carry a
1 GHz offset and 300 kHz of linewidth, and the QPSK link is the one of
``top_qpsk``.

================  =========================================  ======================  ==========
Test              Acquisition                                BER                     Bound
================  =========================================  ======================  ==========
top_qpsk          LOCKED after 88,576 symbols                2.26e-4                 1.25e-4
top_ratio_1p5     LOCKED after 86,144 symbols                6.62e-4                 2.16e-4
top_ratio_3p0     not LOCKED, FREQ timed out twice           not measured            not computed
================  =========================================  ======================  ==========

On ``top_qpsk`` the CMA flag brought LOCKED forward from 97,024 to 88,576
symbols, while the BER stayed near its former 2.36e-4 (73 errors against
60.5 allowed, and 55 in a run before the gradient pipeline change).

With the tap accumulators, the leakage of 2^-18, the programmed DD levels,
the recovery of section 9.13.1 and the matched filter in the dispersion
coefficients, ``top_qpsk`` locks after 100,928 symbols and decodes at
1.80e-4 (58 errors, within its allowance of 60.5), ``top_clean`` locks after
100,992 symbols without a bit error in 483,840, ``top_rotation`` locks after
100,992 symbols and decodes at 4.0e-4 against a bound of 5.3e-3, and
``top_clean_p128`` locked after 163,328 symbols without a bit error in
508,032 (since the coefficient generator's start values were split it locks
after 161,280 symbols with one bit error, verification datasheet, section
15.4.4). ``top_interrupts`` locks at its first attempt after 139,264
symbols. Before the leakage reset and the matched filter were added it did
not lock: its second attempt ended in FRAME at the budget, and a copy of the design that rounded every update to a
whole tap LSB locked it at the first attempt (129,536 symbols), so on this
marginal 16 dB link the CMA and RDE trajectory decides the outcome and one
realization says nothing about which arithmetic acquires it more reliably.
These figures are from the last ``.ci/run``.

At ratio 1.5 (16 dB) and without the CMA flag, RDE started on mixed outputs.
At LOCKED the X output still held the Y source 7.6 dB below its own, with noise
and interference 7 dB below it (probe fit in windows of 64 symbols), and DD
then needed about 4,000 cycles to raise it from 4 to 9.5 dB, which gave a BER
of 5.3e-2. With the CMA flag of section 9.12 the X output is separated by
cycle 3,800 and the Y output by cycle 4,400, and both stay between 14.6 and
15.4 dB genie SNR from LOCKED on (windows of 4,096 symbols). The rest of the
loss against the bound was not located. At ratio 3 (18 dB, DGD 0.85 T) the earlier measurements
with the centre-spike start showed both moments E(``|y|^4``) /
E(``|y|^2``)^2 at 1.7 to 2.1 through 110 blocks of CMA (1.64 noise-free) and
10 singularity rebuilds in 1,400 cycles of RDE, so a longer CMA part alone
does not settle it. The RDE criterion of the sequencer compares ERROR_POWER
with a fixed threshold, and an unsettled equalizer at 16 dB read 2,100 to
4,900 in RDE with the spike start, which a settled one at 12 dB also reads
(3,500 to 5,000). The criterion therefore cannot tell the two apart.

A dispersion commit under traffic moves the compensator by the change in
one block, and the equalizer must then absorb the step. On
``top_commit_traffic`` (ratio 2, 16 dB, a commit of 120 ps/nm) the genie SNR
of the filter output, taken from the stream probes in windows of 2,048
symbols, was 15.4 dB in the windows before the commit and 6.3 dB in the first
window after it. DD took about 2,800 cycles to bring it back to 15 dB. A
least-squares fit of the taps to the probed filter input and output shows no
jump at the commit, so the fall comes from the input. The BER of that test
(2.2e-2 against 7.9e-5 for the model, which sees no commit) is dominated by
this recovery. The DD step cannot simply be raised, because the DD errors
return about 135 beats after their beat. The update rule of section 9.12,
run offline on the probed filter input of ``top_ratio_1p5`` with ideal phase
and that latency, diverged at dd_step 7 and settled 0.5 dB lower at dd_step 8
than at the reset value 10.

A large DGD with the principal states at 45 degrees is the slowest link for
CMA. The start taps then pass each source to both outputs at two delays, and
CMA separates the X output first. At 1.5 T the Y output correlates best with
the X source from cycle 1,024 to 4,096, and no singularity event is raised,
because the two outputs take X at different delays. The table gives the
first window of 512 cycles in which each output correlates above 0.95 with
its own source. It was measured on the link of mimo_adapt_cma_dgd_45 with
CMA throughout (run_adapt.py rde with the same channel options, 20,000 and
8,000 cycles, seed 1).

=======  ===========  ===========
DGD      X output     Y output
=======  ===========  ===========
1.5 T    4,096        5,120
1.7 T    3,584        4,096
=======  ===========  ===========

With one error slot in 16 symbols and RDE from the end of the reset
CMA_BLOCKS of 32 (2,048 cycles) the outputs stayed mixed, because RDE never
separates them. They ended at 0.84 and 0.79 on their own sources and 0.37 and
0.40 on the other, while the mean RDE error power fell to about 3,300. The
coupling check of section 9.15 holds error_power at 65,535 on such a pair,
and the sequencer keeps CMA running while it does.

With four error slots CMA separates this link within the reset CMA_BLOCKS
(crosstalk 0.057 at the end), so mimo_adapt_mixed starts RDE at cycle 0. Its
outputs end at 0.74 and 0.80 on their own sources and 0.65 and 0.42 on the
other, with a model coupling excess of 0.109 and a mean RDE error power of
3,124, and error_power is never at or under RDE_THRESH for two updates in a
row. RDE from cycle 128 (mimo_adapt_mixed_late) leaves a pair whose outputs
both correlate best with one source, with a crosstalk of 0.69 and a model
coupling excess of 0.097 at the end. Its covariance rises instead of falling,
and the frame allowance of the check takes up part of the rise, so four
windows read below 1/16 (0.024 to 0.056 from the dump), error_power stays at
or under RDE_THRESH for 256 updates in a row and the case fails. In
mimo_adapt_cma_dgd_45, which switches to RDE by the sequencer's rule, the
check reads the outputs separated from cycle 1,586, within the reset
CMA_BLOCKS, so RDE starts at cycle 2,048, and the outputs end at 0.99 and
0.98 on the own sources with ring dispersions of 0.068 and 0.070. A CMA step of 6 or 7, or a gear of 1
to 3 at the CMA entry, also left the outputs mixed after 32 blocks at 12 dB. In CMA the error power of mixed outputs reads
24,000 to 28,000 at 12 dB and that of separated outputs about 18,000.

With CMA_BLOCKS set to 80 the case passes (0.99 and 0.98 on the own sources,
ring dispersions 0.073 and 0.078). The table gives the top-level results of
that setting at seed 1, in symbols per polarization to LOCKED from reset,
beside those of the reset value. The plan gives CMA and RDE 64 blocks.

=====================  ===========================================  =================================
Test                   80 blocks                                    32 blocks
=====================  ===========================================  =================================
top_clean              137,216                                      92,864
top_clean_p128         204,288                                      154,624
top_rotation           141,440                                      97,088
top_acq_dgd_35p2       FREQ and PHASE met, FRAME timed out          FREQ not met (section 5.2)
top_edge_minus         FREQ timed out on the first attempt          FREQ timed out on the first attempt
top_fifo_full          LOCKED, BER check failed (20 of 17.4)        passes
top_interrupts         SLIP not raised, the phase step before lock  passes
=====================  ===========================================  =================================

The reset value therefore stays at 32. On top_edge_minus the CMA error power
stays at 26,000 to 30,000 through all 80 blocks of the first attempt. The same
link with its clock offset set to 0 reaches LOCKED after 137,664 symbols (then
with 144 slips repaired), and with its DGD set to 0 after 145,600, both with
80 blocks. Only the DGD of 40 ps together with the clock offset of -200 ppm
keeps CMA from separating the outputs. stage_error.py on that run (80 blocks,
from cycle 3,000) puts the fault ahead of the equalizer. The table gives its
figures.

===============================================  =============  =============
Quantity                                         RTL            Model
===============================================  =============  =============
Timing wander, UI rms                            0.118          0.081
Genie SNR after the equalizer, X and Y, dB       -7.0, -10.8    11.7, 11.7
Model receiver on the RTL timing, X and Y, dB    -3.3, -3.3     not applicable
===============================================  =============  =============

The last row is the genie SNR of the floating-point receiver of the model,
which acquires this link from its own timing output, fed with the RTL timing
output instead. It fails there as well, so the timing output of this link, not
the adaptation, keeps CMA from converging.

Centering does not follow a slow timing drift under CMA
(mimo_adapt_center_blind, KNOWN). After 5.1 T/2 of drift the largest taps
sit on taps 17 and 18, but c ends at -1 instead of -2, with dispersions of
0.032 and 0.031. Taps 0 to 16 collect a ripple near 0.5 cycles per sample, up
to a fifth of the peak energy per tap, which pulls the centroid towards the
newer samples, while taps 20 to 30 stay empty. Tap leakage of 2^-10 or
2^-12 of each tap per update, tried in the update stage, made the ripple
smaller but still left c at -1, so the ripple is not only undriven noise and
its cause is not yet known. Note that the case offsets the sampling clock
without timing recovery, which the filter never sees in the receiver. From a
centre spike the same case ended at c = 0 with 19 % of the tap energy still
on tap 15.
