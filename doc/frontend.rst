============
6. Front end
============

6.1 Design
==========

The front end takes the four 8-bit ADC lanes (XI, XQ, YI, YQ) at 2P samples
per lane per cycle and delivers 10-bit complex samples per polarization at the
same rate. Every lane first passes an integer delay and an 8-tap fractional
delay filter that together remove the lane skew. A per-lane running mean is
then subtracted. Each polarization passes an adaptive Gram-Schmidt stage that
makes Q orthogonal to I and equal to it in power, and an AGC that scales both
components to a programmed power. The pre-AGC power of every block goes to
control for loss-of-signal detection.

The front end accepts a beat every cycle and never stalls. A beat whose
``i_adc_valid`` is low is replaced by zeros, keeps its place in the pipeline
and leaves with ``valid`` low. The three loops (DC, Gram-Schmidt, AGC) update
once per valid beat from sums over that beat, formed by pipelined adder trees,
so each loop acts on later beats with a fixed latency given in section 6.4.

The front end is bit-exact against the reference model. Sections 6.3 and 6.4 are
the complete definition of its arithmetic.

6.2 Interface
=============

6.2.1 Ports
-----------

The table lists the ports. Widths use P, the symbols per polarization per
cycle.

=================  =====  =========================  ==========================================
Port               Dir    Type                       Description
=================  =====  =========================  ==========================================
``i_clk``          in     logic                      clock
``i_rst_n``        in     logic                      synchronous reset, active low
``i_adc_valid``    in     logic                      beat holds ADC samples
``i_adc_xi``       in     [2P][ADC_W]                XI lane, element 0 first in time
``i_adc_xq``       in     [2P][ADC_W]                XQ lane
``i_adc_yi``       in     [2P][ADC_W]                YI lane
``i_adc_yq``       in     [2P][ADC_W]                YQ lane
``i_blk_start``    in     logic                      first beat of a block
``i_set``          in     logic                      parameter-set tag of the beat
``i_bank``         in     ``param_bank_t``           both parameter sets
``i_ctrl``         in     ``fe_ctrl_t``              loop controls
``o_status``       out    ``fe_status_t``            block power, AGC gains, ADC gap
``o_sb``           out    ``sb_t``                   sideband of the output beat
``o_x``            out    ``smp_t`` [2P]             X samples (re from XI, im from XQ)
``o_y``            out    ``smp_t`` [2P]             Y samples (re from YI, im from YQ)
=================  =====  =========================  ==========================================

6.2.2 Timing
------------

A beat presented on the inputs in cycle t leaves on ``o_x``, ``o_y`` and
``o_sb`` in cycle t + 13. ``o_sb.blk_start`` and ``o_sb.set`` are the input
values of the same beat. ``o_sb.valid`` is ``i_adc_valid`` of the beat, and it
is low for every beat that entered while ``i_rst_n`` was low. The sample values
of a beat with ``valid`` low are not defined.

6.2.3 Parameters and controls
-----------------------------

The table lists the fields of the parameter set that the front end reads. Each
is taken from ``i_bank[set]``, where set is the tag of the beat being
processed, so a parameter-set change applies exactly from the first beat that
carries the new tag. A set must stay unchanged while a beat with its tag is
inside the front end, which is LT + 15 cycles after the beat is presented.

================  ======  ==================================================
Field             Width   Use
================  ======  ==================================================
``skew[lane]``    9       lane skew in 1/64 sample, signed (lane 0 XI, 1 XQ,
                          2 YI, 3 YQ)
``dc_shift``      4       DC time constant k, 0 to 15
``agc_target``    16      output power target, unit 4 LSB squared
================  ======  ==================================================

The table lists the control fields. They are sampled together with a beat as
it enters and travel with it, so a control change also takes effect on a beat
boundary.

================  ======  ==================================================
Field             Width   Use
================  ======  ==================================================
``hold``          1       the beat updates no loop
``dc_en``         1       0 clears the DC loop state
``gsop_en``       1       0 returns the Gram-Schmidt state to its reset value
``agc_en``        1       0 returns the AGC state to its reset value
``gsop_shift``    4       Gram-Schmidt step, 0 to 15
``agc_shift``     4       AGC step, 0 to 15
================  ======  ==================================================

6.2.4 Status
------------

The table lists the status fields.

================  ======  ==================================================
Field             Width   Meaning
================  ======  ==================================================
``power_valid``   1       pulse, ``power_x`` and ``power_y`` were updated
``power_x``       16      mean pre-AGC power of the last block, X
``power_y``       16      the same for Y
``agc_gain_x``    16      current AGC gain a of X, unsigned, 12 fraction bits
``agc_gain_y``    16      the same for Y
``adc_gap``       1       pulse, a beat arrived with ``i_adc_valid`` low
================  ======  ==================================================

6.3 Arithmetic
==============

6.3.1 Notation
--------------

All quantities are integers. floor(v / 2^s) is an arithmetic right shift, and
"rounded" always means floor((v + 2^(s-1)) / 2^s). sat_w(v) clips v to the
signed range [-2^(w-1), 2^(w-1) - 1], and clip(v, lo, hi) to [lo, hi]. LT is
log2(2P), which is 5 at P = 16 and 8 at P = 128.

Samples of a lane are numbered n in time order over the whole stream, so
sample i of beat b is n = 2P b + i. Sample x[n] is the ADC value, or 0 where
the beat had ``i_adc_valid`` low. Before the first beat after reset, x[n] is 0.

6.3.2 Skew correction
---------------------

The skew s of a lane is first clipped to [-128, 128] (plus or minus 2
samples). With u = s + 128 the integer delay is m = floor(u / 64), from 0 to
4, and the phase is f = u mod 64. The filter output is

  s1[n] = sat_11( floor( (sum over k = 0..7 of c[f][k] x[n - m - k] + 128) / 2^8 ) )

with c[f][k] the 12-bit coefficient of tap k of phase f. s1 has two fraction
bits against the ADC LSB. The lane delay is 3 + u/64 samples, so a skew of 0
delays by 5 samples and skew +128 by 7. At phase 0 the filter is a single tap
of 1024 at k = 3, so s1[n] = 4 x[n - m - 3].

The table c[f][k] is the normative constant table of the front end. Tap k of
phase f is floor(1024 h(tau) + 1/2) with tau = k - 3 - f/64 and
h(tau) = sinc(tau) (1 + cos(pi tau / 4.5)) / 2. The larger in magnitude of
taps 3 and 4 (tap 3 on a tie) then absorbs the difference so that the eight
taps sum to exactly 1024.

6.3.3 DC removal
----------------

Each lane has a mean M, a signed integer with 16 fraction bits against s1
(28 bits, reset 0). The output is

  s2[n] = sat_11( s1[n] - floor((M + 2^15) / 2^16) )

where M is the value that the beat's own latency selects (section 6.4).

The update from beat b uses S, the exact sum of s1 over the 2P samples of the
beat, and k = ``dc_shift`` of the beat's parameter set:

  M  <-  M - floor(M / 2^k) + floor(S 2^(16 - LT) / 2^k)

A beat with ``dc_en`` low sets M to 0 instead. A valid beat with ``hold``
high, and any beat with ``valid`` low, leaves M unchanged (``dc_en`` low still
clears M on such a beat).

6.3.4 Gram-Schmidt orthogonalization
------------------------------------

Each polarization has its I lane (XI or YI) and Q lane (XQ or YQ) at the DC
output, I = s2 of the I lane and Q = s2 of the Q lane. Its state is R (signed,
reset 0) and G (unsigned, reset 2^24), with

  rho = floor(R / 2^10)     (signed, 14 fraction bits, range [-2, 2))

  g   = floor(G / 2^10)     (unsigned, 14 fraction bits, range [0, 4))

The outputs are I' = I and

  t  = sat_11( floor( (Q 2^14 + 2^13 - rho I) / 2^14 ) )

  Q' = sat_11( floor( (g t + 2^13) / 2^14 ) )

The update from beat b uses the sums over its 2P samples C = sum I' Q' and
D = sum I'^2 - sum Q'^2, and the shift e = ``gsop_shift`` + LT - 3:

  R  <-  clip( R + floor(C / 2^e), -2^25, 2^25 - 1 )

  G  <-  clip( G + floor(D / 2^e), 0, 2^26 - 1 )

Both take the update from the same beat in the same cycle. The loop gain per
beat is about E[I^2] 2^-(gsop_shift + 21), with E[I^2] in s2 units. A beat with
``gsop_en`` low sets R to 0 and G to 2^24. Hold and invalid beats act as in
section 6.3.3.

6.3.5 AGC
---------

Each polarization has a gain state A (unsigned, reset 2^24), with
a = floor(A / 2^12) (16 bits, 12 fraction bits). Both components are scaled
to the 10-bit output:

  y = sat_10( floor( (a v + 2^11) / 2^12 ) )      for v = I' and v = Q'

With a = 1.0 (reset) the output LSB is a quarter of the ADC LSB. The update
from beat b uses the output power of its 2P complex samples,

  E   = floor( sum over the beat of (yI^2 + yQ^2) / 2^LT )

  err = 4 ``agc_target`` - E

  A  <-  clip( A + floor(err / 2^``agc_shift``), 0, 2^28 - 1 )

The loop gain per beat is about 2^-(agc_shift + 7) at a power near 2^16. A beat
with ``agc_en`` low sets A to 2^24. Hold and invalid beats act as in section
3.3. ``o_status.agc_gain_x`` and ``agc_gain_y`` show the current a, which in
cycle t holds the updates of every beat presented up to cycle t - LT - 17.

6.3.6 Block power
-----------------

The pre-AGC power of a polarization is taken from the ADC samples after zero
substitution, p[n] = xI[n]^2 + xQ[n]^2. The sums of p over the beats from one
beat with ``blk_start`` up to the beat before the next are accumulated. When
the next ``blk_start`` beat arrives, ``power_x`` (or ``power_y``) is set to
floor(sum / 2^11), and ``power_valid`` pulses for one cycle. A block has 2,048
samples per lane in normal operation, so the result is the mean power per
complex sample in ADC LSB squared. The accumulation before the first
``blk_start`` after reset is dropped without a pulse, and so is the result of
a ``blk_start`` beat that entered fewer than LT + 3 cycles before the reset.
Both fields reset to 0.

6.3.7 ADC gap
-------------

``adc_gap`` pulses for one cycle for every beat that enters with
``i_adc_valid`` low while the front end is out of reset. It leads the beat's
output by 12 cycles. Control keeps the sticky flag.

The lane delay of section 6.3.2 applies to the samples but not to ``valid``,
which stays with its beat. At skew 0 the last 5 samples ahead of a gap
therefore leave in the first beat with ``valid`` low, and the first valid beat
after the gap begins with 5 zero samples (less the DC mean, scaled by the
Gram-Schmidt and AGC gains). Timing recovery skips the invalid beats, so every
gap replaces 5 signal samples with 5 zeros in the stream it interpolates. On
the link of ``top_gaps_decode`` this gives 1 to 4 wrong symbols per gap.

6.4 Loop latency
================

A loop update from beat b first acts on beat b + L. Beat j is therefore
processed with the state that results from the updates of all beats up to
j - L, applied in beat order. The table gives L in cycles, which equals beats
because a beat enters every cycle.

===============  ==========  ==========  ==========
Loop             L           P = 16      P = 128
===============  ==========  ==========  ==========
DC (M)           LT + 3      8           11
Gram-Schmidt     LT + 7      12          15
AGC (A)          LT + 6      11          14
===============  ==========  ==========  ==========

In symbols, for the DC mean of a lane, M_j is the state after the update from
beat j (M_j = M_(j-1) for a beat that does not update), M_j = 0 for j < 0, and
beat j is corrected with M_(j-L). The other loops follow the same rule.

6.5 Reset
=========

``i_rst_n`` low clears the sample history (x = 0), sets M, R, G and A to their
reset values, drops the block power accumulation and forces ``valid`` low on
every beat in the pipeline. ``power_x``, ``power_y`` and the pulses reset to 0.
The first beat presented in the cycle after ``i_rst_n`` rises is processed
normally.

6.6 Assertions
==============

The module checks that the sideband and status pulses are never unknown out of
reset, that ``valid`` is low on every beat that entered during reset, that
the loop states stay inside their clip ranges, and that every register copy of
rho, g and a (one copy per 16 lanes, to limit the fan-out of the products)
holds the value of its source.
