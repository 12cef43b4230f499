================================
10. Frequency and phase recovery
================================

Carrier recovery is split into two units. The frequency estimator
(``gsv_foe``) removes the frequency offset with a 32-bit NCO and a rotator on
every slot, and estimates the offset from its own input. The
carrier-phase estimator (``gsv_cpe``) tracks the two ring radii, estimates the
phase of every symbol in two stages, unwraps it across slots and beats, and
returns the corrected symbols, the quadrant steps and the decision-directed
(DD) errors for the adaptation. The ring class of each symbol stays inside the
phase estimator, and the back end classifies from the exported threshold.

Both units take a beat every cycle and never stall. Angles are formed by the
common CORDIC, so the estimates do not depend on the signal level. All phases
are fractions of a turn.

10.1 Number formats
===================

The table lists the formats used inside and at the ports of both units.

================================  ==============================================
Quantity                          Format
================================  ==============================================
Symbols in and out                12-bit signed I and Q
NCO phase and frequency word      32 bits, one turn is 2^32
Slot phase (``o_phase``)          16 bits, one turn is 2^16
CORDIC angle                      16 bits signed, one turn is 2^16
CORDIC magnitude                  13 bits, K abs(z) with K = 1.646760
Sine-cosine table                 10-bit phase, 14-bit signed, 1.0 is 4096
Radii and threshold               12 bits, symbol scale
Ring ratio and minimum ratio      8 bits, 6 fraction bits
================================  ==============================================

The sine-cosine table is a quarter-wave table of 256 entries in a generated
package. A 16-bit phase is rounded to 1/1024 turn in one stage, the entry is
read in the next, and the quadrant signs are applied in the register of the
user, so a table value follows its phase by 3 cycles.

10.2 Frequency estimator
========================

10.2.1 NCO and rotator
----------------------

The NCO holds the frequency word f and the phase of slot 0, phase_base. Each
valid beat of count n advances phase_base by n f, using steps (P - 1) f, P f
and (P + 1) f that are registered together with f, so one beat never mixes two
words. Slot i of the beat is rotated by

    phase_i = phase_base + i f (mod 2^32),

formed for all slots at once as a tree of shifted copies of f, one 32-bit add
per level. The rotator multiplies both polarizations of slot i by
exp(-j 2 pi phase_i) with the table value at the upper 16 bits of phase_i,
rounds to 12 bits and saturates. ``o_phase`` carries those 16 bits with the
slot. The beat fields (``o_sb``, ``o_count``, ``o_seq``, ``o_err``) pass
through unchanged and aligned with the symbols.

10.2.2 Estimate
---------------

The estimator reads the rotator input, not its output, so each estimate
holds the whole offset and no estimate depends on the word in force while
its symbols went by. Every symbol gets its angle theta and magnitude m from
a CORDIC and is classed outer when m >= K ``i_thresh``, or always in QPSK
mode. K ``i_thresh`` is formed as ``i_thresh`` x 26980 / 2^14, truncated, and
the phase estimator classes its symbols the same way. Symbols not classed
inner are turned by pi/4, which after the fourth power adds half a turn, so

    a_k = 4 theta_k + (outer_k ? 1/2 : 0) turn.

The differential term of symbol k pairs it with the symbol L places earlier,

    (m_k + m_(k-L)) exp(j 2 pi (a_k - a_(k-L))),

with the earlier symbol taken across the beat boundary by a slot window of
8 symbols of history. The amplitude weight is rounded to a 14-bit term, and
both polarizations are summed by a pipelined adder tree. A group of beat
sums closes on the valid beat that brings its symbol count to at least
16 ``ctrl.length`` per polarization, and never before its fourth beat. At
the reset length of 64 a group is 1,024 symbols, which is 64 beats at
P = 16 and 8 beats at P = 128. The next group starts on the next beat, so
estimates follow each other without a gap.

The angle A of the group sum, from a CORDIC, is 4 L times the whole offset
modulo one turn. It therefore fixes the offset f_in only modulo
2^32 / (4 L) in NCO units, and the estimator takes the residual as the
difference from the current word f within that range,

    r = ((A 2^32 / (4 L)) - f) modulo 2^32 / (4 L), signed,

which lies within plus or minus Rs / (8 L). The subtraction uses the word
in the cycle when the angle is ready, which already holds every earlier
update. Because groups are at least 4 beats long, updates are at least
4 cycles apart, and the word of one update always reaches the subtraction
of the next.

Each estimate chooses the lag of the next one from its own residual r, as
the table shows. Adjacent symbols give the full pull-in range. A longer lag
divides the spread of an estimate by about L at the same length, but also
its range, so it is entered only when r lies within a quarter of that range.
A larger residual returns the estimator to L = 1, so a reading wrapped at a
long lag cannot steer the word to an alias. Reset, ``ctrl.first`` and
``ctrl.en`` low set L = 1.

A change of lag, ``ctrl.first`` and ``ctrl.en`` low drop the group in
progress and the estimates still in the CORDIC. The estimator then waits
until the beat sums hold no term of the old lag or class (table below)
before it starts a new group, so no sum mixes two lags, and the sums after
``ctrl.first`` use the ring threshold of that moment.

=================  ====================================  ===================  ==============
Lag of the next    Condition on r of the last estimate   Range                Range bits
=================  ====================================  ===================  ==============
L = 8              abs(r) < 2^24 (Rs / 256), last L > 1  Rs / 64 (667 MHz)    27
L = 4              abs(r) < 2^25 (Rs / 128), otherwise   Rs / 32 (1.33 GHz)   28
L = 1              otherwise                             Rs / 8 (5.3 GHz)     30
=================  ====================================  ===================  ==============

The range bits are the width within which the difference from the word is
taken, and the 16-bit angle lands in the upper 16 of them. The conditions
read r as a signed 32-bit word (-2^24 <= r < 2^24 and so on).

In top_edge_plus (seed 1) the equalizer output in RDE, measured from the
ring spread at the estimator input, reads 2 to 7 dB below the channel SNR.
There a lag of 1 spreads a 1,024-symbol estimate by about 150 MHz in the
reference model at 8 dB. At 6 dB the reference estimator spreads by 48, 12
and 6 million LSB at L = 1, 4 and 8, so a reading at L = 1 moves to L = 4
only when it lies within 0.7 standard deviations of zero.

The amplitude sum as weight suits both rings. In the reference model, at 1,024
symbols per polarization, its spread stays within 20 % of the best of unit,
product and per-ring weights over ratios 1.5 to 3.0, QPSK and 12 to 20 dB,
whereas unit weights lose 40 % at ratio 3.0 and 12 dB and product weights
lose 60 % at 20 dB. Averaging is what narrows the estimate, so the estimate
length and the gear of the loop gain below carry the noise budget.

Each residual leaves on ``o_residual``, valid with the ``update`` pulse and
held until the next one. The word is then updated as f = f + r 2^-g and
kept within plus or minus Rs / 8 (2^29), the range of an estimate at L = 1,
by dropping the two top bits of the sum and extending its sign. Words that
differ by a multiple of Rs / 4 turn successive symbols by multiples of pi/2.
Neither the estimator nor the phase estimator can tell them apart, but the
data is scrambled. Before the wrap was built, the estimates on an
equalizer output that had not converged walked the word to such an alias
on the edge links (+7.68 GHz on a -3 GHz link in ``top_edge_minus`` and
+13.67 GHz on a +3 GHz link in ``top_acq_corner_plus``), from which frame
sync could not lock. The link offset of at most 3 GHz lies well inside the
range. The gear g is 0 for the first update after reset or ``ctrl.first`` and rises by
one after 2^g updates at gear g (one update at gear 0, two at gear 1, four at
gear 2) until it reaches ``ctrl.shift``, where it stays. The word therefore
follows the running mean of the estimates during pull-in and tracks at
2^-shift afterwards. The gear also returns to 0 when the lag of the next
estimate is wider than any lag used since reset or ``ctrl.first``, because
the first estimate at the wider lag spreads 4 or 2 times less than the mean
of the narrower ones before it. Pull-in from a large offset therefore takes
one update at gain 1 at each of the lags 1, 4 and 8, and a tracking loop
that drops to a narrower lag and returns keeps its gear. ``ctrl.hold``
suppresses the update, its pulse and the gear count. ``ctrl.en`` low stops
the estimates and keeps the word.

The table gives the status fields.

==================  ========  ============================================
Field               Width     Meaning
==================  ========  ============================================
``update``          1         pulse when the word changes
``freq``            32        frequency word, turns per symbol x 2^32
``o_residual``      32        signed residual of the last estimate, NCO
                              units, valid with ``update``
==================  ========  ============================================

10.3 Ring tracker
=================

The tracker works on the CORDIC magnitudes of both polarizations and updates
once per block, at each ``blk_start`` and also when a block reaches 4,096
symbols. Per block it sums, over
the valid slots, the magnitudes and counts of each class (S_in, n_in, S_out,
n_out) and the power sum of m^2. The classes are split at the mean amplitude,
tracked as r_mean = r_mean + (S - n r_mean) 2^-12. For equiprobable rings the
mean amplitude is the midpoint of the radii, and a single ring still fills
both classes, which is what makes a collapse visible. The measured radii
follow

    r_in = r_in + (S_in - n_in r_in) 2^-12,  r_out = r_out + (S_out - n_out r_out) 2^-12,

and converge to the class means. Internally the radii carry 3 fraction bits
in CORDIC scale.

The exported radii are the measured ones in normal operation, and the
exported threshold is the mean of the two exported radii. ``radii_valid`` is
set after 8 block updates. ``ctrl.tracker_en`` low or ``ctrl.hold`` high
freezes all radii.

Collapse follows the binding decision on the ring tracker. A collapse radius
r_c runs all the time, moving until n (1 + rho^2) / 2 r_c^2 equals the block
power sum, with rho the programmed ``ring_ratio``. When the measured ratio
r_out / r_in falls below ``ring_min`` after warm-up, ``collapse`` is set and
the exported radii become r_c and rho r_c, the radii of the programmed ratio
at the measured mean power. Measuring continues in the measured radii. The
tracker leaves collapse after ``ctrl.recover_blocks`` consecutive blocks with
a measured ratio of at least ``ring_min`` (0 and 1 both mean one block).

In QPSK mode every symbol is classed outer, r_in is held at zero, both exported
radii equal r_out, the threshold is zero and collapse is never set. A switch
into QPSK mode clears collapse in the cycle after the mode reaches the tracker,
not at the next block end. After a switch back to 8QAM mode r_in grows again
from zero, so collapse cannot be entered until the measured ratio has fallen
below ``ring_min``.

An update reads the radii that the previous one wrote, so updates start at
least 6 cycles apart. A block that ends sooner waits for its update in a
queue of three blocks, and every update is made from the sums of its own
block. Block ends may come in successive cycles, but any n successive cycles
may hold at most 4 + (n - 1) / 6 block ends, rounded down. A ``blk_start``
beyond this rule is not taken as a block end, and its block runs on to the
next one. Blocks shortened by timing recovery after an ADC gap stay within
the rule, because the block start after a short block keeps its place.

The table gives the status fields.

==================  ========  ============================================
Field               Width     Meaning
==================  ========  ============================================
``radii_valid``     1         8 block updates done since reset
``radius_in``       12        inner radius, symbol scale
``radius_out``      12        outer radius, symbol scale
``thresh``          12        (radius_in + radius_out) / 2, zero in QPSK mode
``collapse``        1         exported radii come from the programmed ratio
==================  ========  ============================================

10.4 Phase estimate
===================

10.4.1 Stage 1
--------------

Each symbol is classed against the exported threshold as in the frequency
estimator, and its term is w exp(j 2 pi a_k), with a_k = 4 theta_k plus half a
turn for inner symbols, and w = ``weight_out`` or ``weight_in``. The terms are
exact 18-bit integers (weight x table value). The window of symbol k covers
k - L/2 to k + L - 1 - L/2 for L = ``cpe_win`` (clamped to 8..64), so both odd
and even lengths are supported.

Window sums are differences of running sums. A prefix network forms the
running sum within the beat, one 24-bit register carries the total across
beats, and a slot window of 65 running sums gives both ends of every window.
Since the window reaches 32 symbols ahead, stage 1 works 32 positions behind
the input: output slot i of a beat is the symbol 32 positions before input
slot i. The sums wrap modulo 2^24, which is exact because a window sum stays
below 2^23. A CORDIC per slot gives A_k = 4 psi_k in [-1/2, 1/2) turn, so
psi_k lies in [-pi/4, pi/4).

The reset settings are a window of 64, the joint option (section 10.4.4) and
weights of 2 for the inner ring and 8 for the outer ring. The phase noise of
the link is small against the window (300 kHz is 7e-6 of the symbol rate),
so the stage 1 estimate is limited by additive noise, and the inner ring,
whose angle noise is larger by the ring ratio and which takes most of the
class errors, gets a quarter of the outer weight. The equalizer output of
the 16 dB links reads 9 to 11 dB. At that SNR a window of 32 with equal
weights per polarization slipped a quadrant every 2,000 to 4,000 symbols in
the top-level links, and a double-precision estimator on the same input
slipped in the same places.

10.4.2 Unwrapping
-----------------

The unwrapped stage 1 phase is phi1_k = (q_k + A_k) / 4 turn with

    q_k = q_(k-1) + round(A_(k-1) - A_k)  (mod 4),

where the difference is in turns and half a turn rounds up. Every increment
depends only on two raw angles, the last angle of the previous beat coming
from a one-symbol slot window, so q is a 2-bit parallel prefix across the
slots (the common prefix cell, one register per level). The only recurrence
across beats is a 2-bit register holding the beat total. This prefix is the
timing-critical network of the unit. The increment of each slot is its step
flag: 01 for +1 (q up by a quarter turn), 11 for -1, 00 for none.

10.4.3 Stage 2
--------------

Each symbol, taken 32 positions back with its class, is rotated by phi1 and
decided with the ring-aware rule: an outer symbol goes to the nearest of the
four axes, an inner one to the quadrant diagonal. The product z d* is formed
with adds only (the inner product carries a factor sqrt(2)), summed over
``cpe_win2`` by a second window of the same construction, and its angle
rho_k, within plus or minus 1/8 turn, refines the phase:
phi_k = phi1_k + rho_k. Stage 2 adds another 32 positions, so the estimate
lags the input by 64 positions.

At close ring ratios the ring rule is a weaker decision than the nearest
constellation point, because a symbol classed on the wrong ring is decided
45 degrees away. The table gives the phase estimator on the RTL frequency
estimator output of ``top_ratio_1p5`` (ratio 1.5, 16 dB), over the
superframes after LOCKED, as the own-phase SNR in dB and the count of
symbols decided wrongly (``dv/tb/stage_error.py``), for X and Y.

==========================================  ==============  ==============
Estimator                                   Own-phase SNR   Wrong symbols
==========================================  ==============  ==============
RTL                                         15.63, 15.65    45, 53
Ring rule in double precision (this unit)   15.70, 15.73    38, 47
Nearest point in double precision           15.79, 15.81    35, 39
==========================================  ==============  ==============

The RTL stays within 0.07 dB of its algorithm in double precision, and a
nearest-point stage 2 would gain about 0.08 dB at this ratio.

10.4.4 Joint option
-------------------

With ``cpe_joint`` set, both polarizations take their stage 1 angle from one
sum. CMA and RDE leave each output with its own constant rotation, so the two
sums are first brought onto one phase. For slot 0 of every beat the unit
forms S_x S_y* from the stage 1 sums cut to 16 bits, averages it with a leak
of 2^-4 per beat, and takes its angle D = 4 (phi_x - phi_y) from a CORDIC. The
joint sum S_x + S_y exp(j 2 pi D), at half scale, then feeds the CORDICs of
both polarizations, and Y subtracts D from its angle, so A_y stays near
4 phi_y. Unwrapping and stage 2 remain per polarization. The joint stage
takes 8 cycles and stays in the path when the option is off, so the latency
does not depend on the option.

10.4.5 Realignment and outputs
------------------------------

The phases and step flags are put back onto the beats of their symbols. A
beat is sent when the beat DEPTH valid beats later arrives, with
DEPTH = ceil(64 / (P - 1)) (5 at P = 16, 1 at P = 128). Its slots are then
found at a window offset equal to the sum of the last DEPTH counts, which has
2 DEPTH + 1 values, so the selection is a small mux. The first DEPTH valid
beats after reset are not sent.

The sideband (valid, ``blk_start`` and ``set``) travels in reset flops beside
the beat record, so ``o_sb`` is defined from the first cycle after reset.
Every output beat carries the ``set`` tag of the oldest beat inside the unit,
so tags leave in the order of their beats. A valid output beat carries the tag
of its own beat. An invalid output beat carries the tag of the oldest valid
beat that the realignment still holds, or, when it holds none, the tag of the
input beat one unit latency earlier (the phase estimator latency in section
10.5), with ``blk_start`` low. A new tag therefore reaches the output only
after every beat of the old tag has left. Since the realignment holds the last
DEPTH valid beats until more arrive, a tag change drains through an idle unit
only once DEPTH further valid beats have entered. The frequency estimator
passes its whole sideband with its own latency.

Each symbol is rotated by exp(-j 2 pi phi_k) and leaves on ``o_x`` and ``o_y``
with its step flag (``o_step_x``, ``o_step_y``). ``ctrl.en`` low forces the phase to zero and the step flags to
zero and stops the DD errors.

10.4.6 DD errors
----------------

For the error slots of each output beat (``i_err``, at most ERR_SLOTS) the
unit forms

    e = (d - z) exp(+j 2 pi (phi_nco + phi)),

with z the corrected symbol, d its decision on the ring the tracker's
threshold chooses (outer points on the axes, inner points on the diagonals,
all points outer in QPSK mode), phi_nco the slot's ``i_phase`` and phi the CPE
phase. The decision radii are the programmed levels of the equalizer (section
9.11) for the ring_ratio of the beat's set, or 1024 in QPSK mode, not the
tracked radii, so DD holds the equalizer output to an absolute level. The
result is rounded and saturated to 12 bits. Entry e of
``o_dd_*`` holds the (e + 1)-th error slot of the beat in slot order, with its
slot index, and ``o_dd_seq`` is the beat's ``i_seq``.

10.5 Latency
============

The table gives the latencies in cycles for both builds. Latencies count
registers from the input port to the output port.

=================================================================  ========  =========
Path                                                               P = 16    P = 128
=================================================================  ========  =========
Frequency estimator, input to rotated output                       10        11
Input to beat sum                                                  31        34
Last beat of an estimate at the input to the new word              52        55
New word to the first output rotated with it                       10        11
Wait after a change of lag, ``ctrl.first`` or ``ctrl.en``          15        18
Phase estimator, input to output, plus DEPTH valid beats           107       116
DD error after its corrected beat                                  13        16
=================================================================  ========  =========

An estimate takes no cycle beyond its own beats, so with every beat valid
the sequencer sees about one residual per block at the reset ``ctrl.length`` in
both builds (64 cycles at P = 16, 8 cycles at P = 128). A symbol
leaves the phase estimator 112 cycles (P = 16) or 117 cycles (P = 128) after
it entered, and its DD error 13 or 16 cycles later.

10.6 Verification
=================

The unit tests drive each estimator with symbol streams from the carrier
module of the reference model (``gsvmodel.carrier``) and compare the outputs
against the same module, which implements the algorithms above at bit level
where the RTL is exact and in double precision elsewhere. The table states
the bounds that the tests hold the units to, and the results at the
regression seeds (``make test T='carrier_*'``).

=================================  =====================================  =================
Quantity                           Bound                                  Worst seen
=================================  =====================================  =================
Rotator output and slot phases     bit-exact                              exact
Angle of each frequency estimate   2^-11 turn of NumPy, plus class ties   1.69e-3 turn
Estimate group                     length rule of section 10.2.2          as the rule
Residual against the word          bit-exact                              exact
Word change per update             residual shifted by the gear exactly,  exact
                                   wrapped within plus or minus 2^29
Frequency word after pull-in       20 MHz (2,013,108 LSB)                 8.1 MHz
Residual spread at 9 dB            half of FREQ_TOL at reset (2,097,152)  1,656,235 LSB
Phase                              0.002 turn of NumPy                    0.00121 turn
Step flags                         equal to NumPy outside ties            none differ
Unflagged quadrant steps           none                                   none
Radii                              3 % of the NumPy block model           0.6 %
Each tracker update, short blocks  NumPy update from the RTL state        0.48 of the bound
                                   before it, 2 + n/256 radius LSB
                                   (r_c 2 + n/64) for n symbols
Collapse entry and exit            one block of the NumPy model           within one block
Collapse in QPSK mode              never, 24 cycles after the switch      never
DD error, each component           4 + 0.02 abs(d) of NumPy               0.31 of the bound
Phase, joint option                0.002 turn of the joint NumPy model    0.00087 turn
Quadrant slips at 9 dB, reset      none                                   none
=================================  =====================================  =================

A class tie is a symbol whose CORDIC magnitude lies within 2 LSB of the
scaled threshold. It may take either class, so the bound on an estimate grows
by the share of the sum carried by the two terms that such a symbol touches.
Each estimate is compared with NumPy over the input beats of its group. The
checker rebuilds the group from the beat after the previous one, or after
the wait that follows a new lag or ``ctrl.first``, and requires it to obey
the length rule. It also recovers the angle from the residual and the word
before the update, whose low bits must then be zero. The frequency word is
checked on every cycle from 200 cycles after ``ctrl.first`` on, for offsets
of plus and minus 3 GHz at 18 dB SNR with a length of 32 and a shift of 3.
The wrap case (``carrier_foe_wrap``) runs an offset of exactly Rs / 8 at
12 dB, compares the word with its expected value modulo 2^30 and requires
at least one update to wrap (16 did). The word outside its range fails an
assertion of the unit.
The stage cases (``carrier_foe_stage_128_pos`` and ``_neg``) run plus and
minus 3 GHz at 16 dB with 300 kHz linewidth at P = 128, at the reset length
and shift, and check the word from 96 cycles after ``ctrl.first`` on, which
is the frequency and phase allowance of the acquisition budget at P = 128.
The first update there comes 58 to 59 cycles after ``ctrl.first``, and the
estimator with a wait after every estimate failed both cases, its first
update coming after 134 and 138 cycles. The cases at the SNRs of the
top-level tests run a length of 64 and a shift of 6, with 300 kHz linewidth
where the top-level case has it, and check the word from 2,500 cycles after
``ctrl.first`` on. The phase is compared after one
quadrant offset per reset. A step flag may differ from NumPy only where
NumPy's angle, or its angle difference, is within 0.01 turn of half a turn,
where the two sides of the tie move the flag by one symbol.

The phase tests run noise-free ring 8QAM (ratio 2) and QPSK with phase ramps
of plus and minus 0.16 rad per symbol at a window of 8 (1.7 quadrants per beat
at P = 16, 13 at P = 128) and 0.012 to 0.02 rad per symbol at a window of 64
(a quadrant every 5 to 8 beats at P = 16). A ramp that crosses quadrants within
one beat at a window of 64 is not tested, since the fourth-power window sum
of such a ramp cancels. The tracker tests run ring ratios 1.5 and 3.0 and
QPSK mode at 20 dB, and a single ring in 8QAM mode followed by ratio 2.5 for
collapse entry and recovery. Two tracker tests switch to QPSK mode halfway:
ring 8QAM at 12 dB followed by QPSK, where the threshold must fall to zero
and collapse never set, and a collapsed single ring at 20 dB, where collapse
must clear. A further tracker test drops the signal amplitude by 3 dB halfway
at 20 dB, and the radii must end at the new constellation. The short-block
tests (``carrier_tracker_short_blocks`` and ``_128``) run ring 8QAM at ratio
3.0 and 30 dB with an amplitude drawn per block from 0.8 to 1.2. Blocks of 1
to 7 beats come alone behind a gap that keeps the next block start in place,
in pairs and in bursts, up to the limit of the block-end rule, which fills
the queue. Every update is checked against the model's update from the RTL
state before it, its block count exactly, and the inner and outer radii only
where no magnitude of the block lies within 4 CORDIC units of a threshold
that its beats could have met. The joint option runs with Y turned by pi/8 and
by pi/4 against X, where an unaligned sum would cancel, and its NumPy model
turns Y by the angle of the sum of S_x S_y* over the run. The slip test
(``carrier_slip_ratio15_9db``) runs ring 8QAM at ratio 1.5 and 9 dB with a
300 kHz phase walk common to both polarizations and a 5 MHz residual offset,
at the PS_CPE reset value read from the control package. After warm-up the
corrected phase is compared with the applied carrier phase in blocks of 256
symbols, and the quadrant of the block mean must never change. The test
covers 93,952 symbols per polarization at P = 16 and 756,992 at P = 128
(``carrier_slip_ratio15_128``), without a slip. With the former reset value (window 32, separate
polarizations, weights 8 and 8) the same test counts 23 and 25 slips. Reset is applied in
mid-traffic in both units, once from a random initial state.

The table gives the spread of the residual on ``o_residual`` at P = 16 with
a length of 64 (1,024 symbols per polarization), over the estimates after
the fourth update, which all run at L = 8, and the test that measured it.
The spread scales as the inverse square root of the estimate length. The
P = 128 tests show 1.12 MHz at a length of 32 and 18 dB
(``carrier_foe_pull_128``) and 1.89 to 1.97 MHz at the reset length and
16 dB (``carrier_foe_stage_128_pos`` and ``_neg``). The 9 dB cases stand for
the equalizer output at the edge links. Each holds its spread to half of
FREQ_TOL at reset, so that the mean magnitude of the residuals in a FREQ
window, about 0.8 standard deviations, stays well within the tolerance.
Before the lag was widened these cases failed already on the frequency
word, with an error of 43 MHz (4,299,420 LSB).

============================  ========  ======  =========  ==========  ===========  ==========================
Signal                        Offset    SNR     Mean       Std. dev.   LSB          Test
============================  ========  ======  =========  ==========  ===========  ==========================
Ring 8QAM, ratio 2.0          0         20 dB   +0.02 MHz  0.48 MHz    48,476       ``carrier_foe_zero20``
Ring 8QAM, ratio 2.0          +3 GHz    12 dB   +0.22 MHz  5.06 MHz    509,411      ``carrier_foe_edge12_pos``
Ring 8QAM, ratio 2.0          -3 GHz    12 dB   +0.29 MHz  4.91 MHz    494,087      ``carrier_foe_edge12_neg``
Ring 8QAM, ratio 2.0          +3 GHz    9 dB    +0.76 MHz  16.5 MHz    1,656,235    ``carrier_foe_edge9_pos``
Ring 8QAM, ratio 2.0          -3 GHz    9 dB    +0.69 MHz  16.0 MHz    1,605,193    ``carrier_foe_edge9_neg``
Ring 8QAM, ratio 3.0          +1 GHz    18 dB   -0.00 MHz  2.07 MHz    208,431      ``carrier_foe_ratio30``
Ring 8QAM, ratio 1.5          +1 GHz    16 dB   +0.03 MHz  2.21 MHz    222,672      ``carrier_foe_ratio15``
QPSK                          +3 GHz    12 dB   +0.15 MHz  2.35 MHz    236,368      ``carrier_foe_qpsk12``
============================  ========  ======  =========  ==========  ===========  ==========================

The largest single residual in these runs is 49.9 MHz (5.0 million LSB),
in the 9 dB cases, and 17.9 MHz at 12 dB.

A tag test drives both units together from an unknown initial state. It holds
valid low for 300 cycles with ``set`` toggling, then runs traffic with gaps
and a reset in mid-traffic. It requires ``o_sb`` to be known on every cycle
after reset, the frequency estimator sideband to equal the input delayed by
its latency, and the phase estimator tags to follow the rule of section
10.4.5 on valid and invalid beats, including invalid beats behind beats that
the realignment holds.

10.7 Limits
===========

After a reset the quadrant count starts at zero and the windows see zeros in
their history, so the absolute quadrant of each polarization is arbitrary
until frame sync resolves it, and the first 64 positions carry estimates from
partial windows.

The phase estimator delays every beat by about 110 cycles before the
realignment. Delays that hold more than 4,096 bits run as circular buffers
in the 1R1W RAM wrapper, which at P = 128 is a large register-file array.

A single ring seen in 8QAM mode is split at its mean amplitude, and noise
spreads the two class means apart. In the reference model at 12 dB the
measured ratio of such a ring is 1.32, above a ``ring_min`` of 1.25, so
collapse is not detected at that SNR, while at 16 dB (1.20) and 20 dB (1.12)
it is. The switch to QPSK mode is what sets the threshold to zero at low SNR.

The joint option tracks the inter-polarization offset from slot 0 of each
beat only, which is enough for the slowly varying rotation it corrects. The
joint tests are noise-free and show the alignment, and the gain in noise is
shown only by the slip test at 9 dB, where the two polarizations carry the
same phase walk.
