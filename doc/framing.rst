================
11. Frame sync
================

Frame sync finds the superframe in each output of the carrier-phase estimator,
undoes a polarization swap, a per-output quadrant rotation and a relative
delay of up to 4 symbols between the outputs, and labels every slot as header,
pilot or data with the reference QPSK index of headers and pilots. It checks
every pilot against its reference and repairs quadrant slips from the pilot
where they first show. It runs on every beat and never stalls.

11.1 Ports
==========

The table lists the ports of ``gsv_fs``. Widths use SLOTS = P + 1 and
COUNT_W = clog2(P + 2).

=================  ======  ======================  ==============================================
Port               Dir     Width                   Meaning
=================  ======  ======================  ==============================================
i_clk              in      1                       clock
i_rst_n            in      1                       datapath reset, synchronous, active low
i_sb               in      sb_t                    sideband
i_count            in      COUNT_W                 valid slots
i_x, i_y           in      SLOTS x sym_t           carrier-recovered symbols of the two outputs
i_step_x/y         in      SLOTS x 2               quadrant step flags of the estimator
i_bank             in      param_bank_t            pilot_n and frame_k of bank[set]
i_ctrl             in      fs_ctrl_t               en, hdr_thresh, miss_max, repair_en
o_status           out     fs_status_t             lock state, applied quadrants, event pulses
o_sb, o_count      out                             sideband and count, delayed
o_x, o_y           out     SLOTS x sym_t           aligned, unswapped, derotated symbols
o_kind             out     SLOTS x slot_kind_e     slot label
o_ref_x/y          out     SLOTS x 2               reference QPSK index of header and pilot slots
o_sf_last          out     SLOTS                   last data symbol of a superframe
o_step_event       out     1                       pulse, a pilot interval closed with a flagged step
o_slip_detect      out     1                       pulse, a pilot window called for a quadrant change
o_slip_repair      out     1                       pulse, the applied quadrant changed (status slip)
o_slip_unrepaired  out     1                       pulse, a flagged step that no change of A cancelled
=================  ======  ======================  ==============================================

11.2 Latency and delay lines
============================

Every output follows its input by a fixed number of cycles, given in the
table below with the delay lines that hold the stream meanwhile. The stream
is held for two pilot intervals beyond the pilot checks, so that a repair
decided at the second pilot after a slip can still reach the symbols that
follow the first. The hold covers the longest gap from a pilot to the beat
that carries the second pilot after it, which is 2 x 256 + 64 symbols across
a header, plus one beat.

=======================  ================  =================
Quantity                 P = 16            P = 128
=======================  ================  =================
Output latency           56 cycles         22 cycles
Pilot check to output    42 cycles         8 cycles
Symbol line              64 x 816 bits     32 x 6,192 bits
Decision and flag line   16 x 544 bits     16 x 4,128 bits
Label line               64 x 157 bits     8 x 1,316 bits
Pilot error queue        64 x 64 bits      64 x 64 bits
=======================  ================  =================

The lines are 1R1W RAMs behind the project wrapper, which keeps those of
4,096 bits or less in flops. They are written and read on every cycle, valid
or not, at a fixed distance. Outputs are held invalid until the lines have
filled once after reset. The symbol line takes the raw input, and the
alignment, swap and rotation are applied after it.

11.3 Header search
==================

Each symbol gets a hard QPSK decision d (0 when abs(re) >= abs(im) and re >= 0,
2 when abs(re) >= abs(im) and re < 0, otherwise 1 or 3 by the sign of im). For every
slot e of every beat, and for each output and each header h, the correlator
forms C = sum over k = 0 to 63 of i^(d[n - 63 + k] - h[k]), where n is the
symbol in slot e and earlier symbols come from the previous beats. C is a sum
of unit steps on the axes, so a header rotated by q gives C = 64 i^q. A slot
has a peak when max(abs(Re C), abs(Im C)) > hdr_thresh. The quadrant of the peak is
0, 1, 2 or 3 when Re C > 0, Im C > 0, Re C < 0 or Im C < 0 dominates. A
threshold near 40 suits SNRs from about 8 dB up.

11.4 Lock
=========

Lock needs two headers one superframe (64 + K N symbols) apart on both
outputs. In search, the newest peak of each output is kept with its symbol
index and header. When the two outputs hold peaks of different headers no
more than 4 symbols apart, frame sync expects both again one superframe
later. When both are found there, with the same headers, lock is taken on
the beat that holds the later of the two header ends. If either expected
position passes without its peak, the search restarts.

At lock, the output whose header ended later is the timing reference, and the
other output is delayed by the difference (0 to 4 symbols). The output that
carried the Y header is sent on o_y and the other on o_x (status swap). Each
output is rotated by i^-q with its own peak quadrant q, with -2048
saturating to 2047. Labels start at the first header symbol inside the lock
beat.

The superframe position, pilot phase and pilot index of each beat are kept
in a loop that closes in one cycle. The next values for each of the three
beat lengths and each number of pilots crossed are formed as one add of the
current value and a registered constant, in parallel with the compares that
choose among them, so the loop holds one narrow add and a select.

11.5 Labels and references
==========================

Superframe position 0 is the first header symbol. Positions 0 to 63 are
header slots, with o_ref_x and o_ref_y set to the X and Y header symbol of
that position. In the rest, position 64 + j N is pilot j, whose references
are the X and Y pilot sequences at j, and every other slot is data with a
zero reference. o_sf_last marks position 64 + K N - 1. Slots at or above
o_count, and every slot while unlocked, are KIND_NONE.

Labels are formed in three pipeline stages, so that no stage holds more than
one add in series. The first forms the position of each slot (with the wrap
at the superframe end taken from the sign of the position less the superframe
length), the second the offset from the last pilot boundary, and the third
compares the offset with the first five multiples of N in parallel and looks
up the references. The beat plan and the decision line are delayed to match.

11.6 Pilot checks and slip repair
=================================

Each output has an applied quadrant A, the rotation removed from its
symbols. It is loaded from the header peak at lock. At every pilot j the
quadrant error e_j = d - p_j (mod 4) is formed from the hard decision d of
the aligned, unswapped symbol before rotation and the reference index p_j.

Every symbol also carries two distances to the boundaries of its decision
region. With u the symbol turned back by its own decision d, the distance
toward d + 1 is Re u - Im u and the distance toward d - 1 is Re u + Im u.
Both are divided by 32 (truncated) and saturate at 63, so each takes 6 bits
of the decision line. They are formed at the input, beside the header
correlators, in one add per distance.

When a pilot enters the error queue, its two distances are turned by e_j
into the signed projections x_j = Re v - Im v and y_j = Re v + Im v of the
pilot v with its reference removed. Relative to A, a pilot that still sits
at A has both projections near +a, where a is the pilot amplitude in steps
of 32 codes. A pilot turned to A + 1 has its x projection near -a, and one
turned to A - 1 its y projection. The rule takes the projections in the
frame of A, which permutes and negates them.

The margin m is half the tracked pilot amplitude. The two distances of the
first pilot of every beat that holds one are added into a leaky sum with a
gain of 1/16 per pilot, which settles at 32 a. The margin is that sum
divided by 64, held in half steps. The sum is reset to 704 (a of 22 steps)
and follows the received amplitude within about 16 beats that carry pilots.

The rule is applied per output, pilot by pilot in stream order, on windows
of three successive pilots j, j + 1 and j + 2. The window sums of x and y,
in the frame of A, call for a change as follows:

* to A + 1 when the sum of x is below -m and the sum of y is not,
* to A - 1 when the sum of y is below -m and the sum of x is not,
* to A + 2 when both sums are below -m.

A call moves A from pilot j on, and status slip pulses, only when the pair
of pilots j and j + 1 places the slip. For a change to A + 1 the pair sum
x_j + x_j+1 must be below zero, for A - 1 the pair sum of y, and for A + 2
both. A flagged step takes precedence over the pair. When the net flagged
step of the interval before pilot j matches a change, that change is made
at pilot j as soon as the window sum toward it is below zero (rather than
below -m) and the other sum is not below -m. When the net flagged step of
the interval before pilot j + 1 matches the call instead, the window at j
makes no change and the flag places the slip one pilot later. With
repair_en low the rule is evaluated and counted, but A is not changed by
pilots. Each queue entry keeps its projections and their sums with the
pilot pushed before it, so the pair sum is read from the entry of pilot
j + 1 and a window sum takes one add. The window sums, the pair sums and
their compares do not depend on A, so they are formed in parallel for every
window of the beat, and the pass through the pilots of a beat only selects
among them.

Let s be the first pilot after a slip. A repair at pilot s leaves the
symbols from the slip up to pilot s in the old rotation, and a repair at
pilot s - 1 turns the symbols from pilot s - 1 up to the slip. Both spans
are no longer than one pilot interval, so either placement meets the
requirement. A slip exactly at pilot s corrupts nothing when it is repaired
at s and the whole interval ahead of s when it is repaired at s - 1. The
pair of pilots s - 1 and s, which straddles the slip, may therefore decide
either way. A corrupted span longer than one pilot interval needs a repair
at pilot s - 2 or earlier (two pilots early) or at s + 1 or later (late).
The first needs the pair sum of pilots s - 2 and s - 1, both still at A, to
fall below zero, and the second needs the pair of pilots s and s + 1, both
turned, to stay above zero or the window at s to miss its call. Each pair
sum sits twice the pilot amplitude from zero with the noise of two pilots.
For an unflagged slip these pilots are all that tells an allowed placement
from a wrong one, so the rates below are set by the pilot SNR, and at 9 dB
QPSK they are small but not zero.

No other rule can remove these rates. A quarter turn maps QPSK and ring 8QAM
onto themselves, so the data symbols between the pilots look the same in
either rotation and carry nothing about where the turn happened, and an
unflagged slip has no flag to place it. A repair at one pilot keeps the span
within one interval for a slip in either interval next to that pilot, so a
placement goes wrong only when the pilots favour a slip two intervals before
or after the true one. Those cases differ from the true one in two pilots,
which is what a pair sum weighs. The best placement from the
pilots alone, the pair of neighbouring boundaries with the largest posterior
over eight pilots, is still two early or late for 7e-5 to 8e-5 of unflagged
slips at 9 dB QPSK, against 9e-5 for this rule. A span over one interval after
an unflagged slip at that SNR is therefore set by the pilot spacing and power
of the frame, not by frame sync. A longer hold or a delayed rewrite of the
held symbols does not help, since the pilots after s + 1 are turned under
every placement.

The decision is taken at the check of
pilot j + 2, no more than three pilot intervals after the slip, and the held
stream lets the repair still apply from pilot j. Windows across a header are
checked like any other. A flagged step never calls for a change by itself,
because its window sum must still be below zero.

The table gives the rates of the rule for additive Gaussian noise, per
output, at N = 32 and K = 13. False repairs are given per window and
direction, and as a count per 4 million symbols on both outputs. A false
repair is followed by a repair back within the next windows, so it gives
two slip pulses. A lone flag is a flagged step without a slip, and its rate
is the share of such flags that move A. Late and two-early repairs are the
ones that make a corrupted span longer than one pilot interval, and the
one-early share (a repair at pilot s - 1) is given for reference only,
because its span is within the interval. The last column is the share of
unflagged slips that the best placement from the pilots alone puts two early
or late. Slips of the estimator are
flagged at the slot where they occur. A phase step in the link is not
flagged, and for it the placement rests on the pilot pairs alone. Pilots
are outer-ring points, so in ring 8QAM their SNR is the link SNR plus
1.4 dB (ring ratio 1.5) to 2.6 dB (ring ratio 3.0).

================  ============  =========  ==========  =========  ==========  ==========  ==========  ==========
Link              False repair  Per 4M     Lone flag   Late,      Late,       Two early,  One early,  Best from
                                symbols                flagged    unflagged   unflagged   unflagged   pilots
================  ============  =========  ==========  =========  ==========  ==========  ==========  ==========
QPSK, 9 dB        6e-9          0.003      3e-6        2e-6       6e-5        3e-5        0.48        8e-5
8QAM 1.5, 12 dB   2e-21         < 1e-15    none        none       none        none        0.47        none
8QAM 3.0, 12 dB   2e-27         < 1e-21    none        none       none        none        0.46        none
================  ============  =========  ==========  =========  ==========  ==========  ==========  ==========

The table is printed by the rate count of the frame-sync model
(gsvmodel.unit.fsrates with --slips 2000000 and seed 1), which applies the
rule to quantized pilots as the boundary distances and the queue form them.
The best placement is counted after the table on a generator of its own,
over the same quantized pilots, with the slip between the fourth and fifth
of eight pilots and a uniform prior on its position.
The false repair rate is the Gaussian tail of the window sum, scaled by the
ratio of a count of quantized pilots to that tail at 5 and 6 dB QPSK, where
both can be counted (0.78 at most). It leaves out the condition on the pair
sum, so it is an upper bound. The other rates are counts over 2 million
slips ("none" means none was counted), at a = 700, 900 and 1,100 codes
for QPSK, which agree within their count error, and at a = 700 for 8QAM.
The QPSK figures are the largest of the three amplitudes, and those of
the lone and flagged columns rest on 1 to 5 counts. A flagged slip is
late only when the window at s misses even the sign of its sum. Because the
margin follows the pilot amplitude, the rates do not depend on a. A residual phase error of the carrier loops moves the
pilots toward one boundary and raises the rates above these figures.

The unit tests back_fs_quiet_p16 (600,000 symbols) and back_fs_quiet_p128
(4 million symbols) send 9 dB QPSK with a = 700 and no slip, and require no
slip pulse. The back_fs_slipat9 and back_fs_slipmid9 tests send one flagged
slip on each output at 9 dB QPSK, and the back_fs_slipnf9 tests send slips
that carry no flag, as a phase step of the link does. Around each slip the
check accepts either rotation between the pilot before the slip and the
second pilot after it, measures the corrupted span from the first to the
last symbol sent in the wrong rotation, and fails a span longer than one
pilot interval (N symbols). Every other symbol must match.

``make fs-sweep`` runs the case of back_fs_slipnf9_p16 over seeds 101 to
300 (200 runs, 400 unflagged slips at 9 dB QPSK, random N and K) and counts
the placements. In the last run 199 slips were repaired on time and 201
one pilot early, none late or two early, and the longest corrupted span was
0.99 of a pilot interval. At the rates of the table the chance of a span
over one interval in 400 slips is about 4 %, so the sweep shows the
one-early share and the span limit but cannot confirm the small rates.

At the top level, top_slip_at_pilot and top_slip_at_pilot_minus put two
phase steps of a quarter turn on the link exactly at pilots 10 and 21 of
two superframes, after the link has locked under the sequencer. They run
at 16 dB on the plus and the minus edge of the range (3 GHz, 60,000 ps/nm
and 200 ppm, each with its sign). The check takes the longest run of data
symbols in error that reaches into the pilot interval before or after each
step. It fails a step outside the superframes compared after LOCKED and a
span over 63 data symbols, which is one pilot interval less its pilot. In
the last runs (make test T='top_slip_at_pilot*') the plus case locked
after 100,992 symbols with spans of 0 and 0, and the minus case after
130,624 symbols with spans of 63 and 0, its first step being repaired one
pilot early. Both cases stay known issues because their BER (5.7e-4 and
6.8e-4) is above the model bound (2.7e-4 and 3.0e-4).

``make slip-run`` measures the requirement of no uncorrected slip in 4
million symbols at the impairment corner at the model's BER 1e-2 point
(11.92 dB, as measured by make ber). It splits the count into parts (40
parts of 101 superframes by default), each acquiring from reset under the
sequencer at its own seed, and counts the symbol periods decoded on both
polarizations and compared with the sent data. A part that does not lock,
whose simulation fails, whose stream loses a symbol or whose BER exceeds
1e-1 (where the top-level tests take a link as not decoded) fails the run,
and the run also fails when fewer than 4 million symbol periods are decoded.

A slip is found where more than half of 32 data symbols of one
polarization are turned by the same quarter against the sent symbols. Its
span runs from the first to the last symbol in that turn, across gaps of up
to three symbols, and runs of the same turn with at most 15 other symbols
between them are joined, so that a few wrong decisions in a row cannot cut
one long slip into pieces that each fit within the limit. A span longer than one pilot
interval (63 data symbols) is an uncorrected slip.

With SLIP_RUN_INJECT=1 the run adds slips of a quarter turn to the
decisions of each part before rounding, 100 of each length per part at
random places, and counts those that the finder puts over the limit. Wrong
decisions at the ends of a slip move its measured ends by a few symbols,
so a slip within a symbol or two of the limit is misjudged in about 5 % of
cases either way. The table gives the counts over the 40 parts of each of
the last two runs. The one slip of 66 symbols measured within the limit
had its first three symbols decided wrong.

=========================  ================  ================
Added slip (data symbols)  Seeds 101 to 140  Seeds 141 to 180
=========================  ================  ================
63                         184 of 4,000      163 of 4,000
64                         3,815 of 4,000    3,807 of 4,000
66                         3,999 of 4,000    4,000 of 4,000
100 and 126                all               all
=========================  ================  ================

The table gives the run before the change to one error slot in 4 symbols
and the last two runs on the current tree, the second with
SLIP_RUN_SEED=141. Symbols to LOCKED are per polarization.

======================  ==================  ==================  ==================
Figure                  Before slot change  Seeds 101 to 140    Seeds 141 to 180
======================  ==================  ==================  ==================
Parts locked            36 of 40            40 of 40            40 of 40
Parts passed            35                  40                  40
Symbols to LOCKED       not recorded        99,200 to 115,648   99,200 to 127,488
Symbol periods decoded  3,665,088           4,072,320           4,072,320
BER of the parts        1.6e-2 to 4.7e-2    1.35e-2 to 1.69e-2  1.32e-2 to 2.74e-2
Slip pulses             not recorded        none                none
Singularity events      not recorded        4 parts, one each   5 parts, one each
Corrupted spans         none                none                none
Uncorrected slips       0                   0                   0
======================  ==================  ==================  ==================

Both runs on the current tree pass. No part saw a slip, so the runs show
that slips are rare enough at this SNR, but they do not exercise the
repair, which the unit tests and top_slip_at_pilot cover.

In the run before the slot change the parts of seeds 128, 132, 135 and 136
timed out once in FREQ, CMA or FRAME and were in CMA or PHASE when the
acquisition budget ran out, and the part of seed 127 failed on a header
loss after a singularity event, with five slip pulses and no corrupted span
in its decoded data. An earlier run, at a BER of up to 8.6e-2, saw one
false repair. Frame sync changed A at one pilot and back two pilots later
while the equalizer of that part was still converging, which turned two
whole pilot intervals.

While locked, a header found at its expected end reloads A of each output
whose peak was found from that peak, from the first slot of the beat that
holds the header end. A reload that changes A also pulses slip. A slip
repaired at the pilots is already in A when the next header confirms it, so
every slip gives exactly one pulse.

The step flags of the estimator only place a slip that the pilots call for.
A flag of 1 or 3 marks a quadrant step of the estimator at that slot, which
turns the symbols after it by -1 or +1 quarter. The flags of each output are
summed between successive pilots, and the net step of the interval that ends
at pilot j is compared with the change of A made at pilot j. A nonzero sum that the change does not cancel is
counted as an unmatched step.

11.7 Tracking and loss
======================

While locked, the peak of the reference output is checked at the expected
end of every header. A found header clears the miss count and pulses
hdr_found. A header whose peak is missing adds one to the miss count. When
the count reaches miss_max (0 counts as 1), lock is dropped, hdr_lost pulses
and the search restarts on the next beat. Clearing i_ctrl.en drops lock at
once without a pulse.

The table lists the status fields.

============  ==================================================================
Field         Meaning
============  ==================================================================
locked        labels are being sent
swap          o_x carries the input of i_y
quadrant_x    applied quadrant of the symbols sent on o_x
quadrant_y    applied quadrant of the symbols sent on o_y
hdr_found     pulse, a header found at lock or while locked
slip          pulse, the applied quadrant changed at a pilot window or a header
hdr_lost      pulse, lock dropped after missed headers
============  ==================================================================

The monitors count four one-cycle event outputs, listed in the table. Each
pulses at most once per cycle, so two events of one kind in the same cycle
count as one.

=================  ================================================================
Output             Pulses when
=================  ================================================================
o_step_event       a pilot interval closes with a flagged step on either output
o_slip_detect      a pilot window calls for a change of A, whether repair_en is set
o_slip_repair      A changes at a pilot window or a header (as status slip)
o_slip_unrepaired  a pilot interval's net flagged step is not cancelled by a change of A
=================  ================================================================

11.8 Limits of this build
=========================

A beat with valid low between two pilots does not advance the stream but
uses up the hold, so a slip just before it can be repaired one pilot late.
A new quadrant found at a header applies from the beat that holds the header
end, so header symbols in earlier beats keep the old rotation. A change of
pilot_n or frame_k takes effect a few beats late and is meant to come with a
new lock. A flagged step inside a header is accounted at pilot 0 and is
counted as unmatched when the header reload repaired it.
