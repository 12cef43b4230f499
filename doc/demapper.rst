==============================
12. Soft demapper and output
==============================

The soft demapper turns every data symbol of both polarizations into max-log
LLRs, three per symbol in ring 8QAM and two in QPSK mode, scaled by the
reciprocal noise variance from the monitors. The output port removes the
header and pilot slots, packs the data symbols into full beats in stream
order and presents them on AXI4-Stream behind a skid FIFO. Both run on every
beat and never stall the datapath.

12.1 Demapper ports
===================

The demapper (``gsv_demap``) sits between frame sync and the output port. The
table lists its ports. Widths use SLOTS = P + 1 and COUNT_W = clog2(P + 2).

=================  ======  ============================  =============================================
Port               Dir     Width                         Meaning
=================  ======  ============================  =============================================
i_clk              in      1                             clock
i_rst_n            in      1                             datapath reset, synchronous, active low
i_sb               in      sb_t                          sideband of the input beat
i_count            in      COUNT_W                       valid slots of the input beat
i_x, i_y           in      SLOTS x sym_t                 symbols, 12-bit signed I and Q
i_kind             in      SLOTS x slot_kind_e           slot label from frame sync
i_sf_last          in      SLOTS                         last data symbol of a superframe
i_radius_in        in      12                            tracked inner radius, unsigned
i_radius_out       in      12                            tracked outer radius, unsigned
i_thresh           in      12                            ring threshold, not used
i_inv_var          in      16                            reciprocal noise variance (section 12.3)
i_bank             in      param_bank_t                  parameter banks, read at bank[i_sb.set]
o_sb               out     sb_t                          sideband, delayed
o_count            out     COUNT_W                       valid slots, delayed
o_llr              out     SLOTS x 40                    LLR slots (section 12.5)
o_data             out     SLOTS                         slot holds a data symbol
o_sf_last          out     SLOTS                         last data symbol of a superframe
=================  ======  ============================  =============================================

Every output is the input delayed by exactly 10 cycles (LATENCY in the
module). The radii, i_inv_var and the parameter bank are sampled in the same
cycle as the beat they apply to, and nothing else in the demapper has state,
so a beat's LLRs depend only on the inputs of its own input cycle.

12.2 Fixed-point definition
===========================

The demapper computes the exact max-log LLR over all constellation points
with the tracked radii, so the ring threshold is not needed. Each symbol is
handled on its own, and X and Y use the same arithmetic. In the equations,
x and y are the signed I and Q of the symbol, ro = i_radius_out and
ri = i_radius_in, all in LSB of the 12-bit symbol. Every operation is on
unbounded integers, ">>" on a signed value is an arithmetic shift (a floor
division by a power of two), and no intermediate value wraps.

Products per beat and per symbol:

.. code-block:: text

   rh = (ri * 46341 + 8192) >> 14        (ri / sqrt(2), 2 fraction bits)
   u  = x + y
   v  = y - x
   px = ro * x
   py = ro * y
   pu = rh * u
   pv = rh * v

Metrics, one per point m at angle m pi/4, in units of LSB^2 / 4:

.. code-block:: text

   M0 = 4 ro^2 - 8 px        M1 = 4 ri^2 - 2 pu
   M2 = 4 ro^2 - 8 py        M3 = 4 ri^2 - 2 pv
   M4 = 4 ro^2 + 8 px        M5 = 4 ri^2 + 2 pu
   M6 = 4 ro^2 + 8 py        M7 = 4 ri^2 + 2 pv

Each metric is 4 (\|z - s_m\|^2 - \|z\|^2), with the inner-ring angle factor
1/sqrt(2) rounded into rh. The difference D of the smallest metric among the
points whose bit is one and the smallest among those whose bit is zero is
formed for each bit. The table gives the point sets.

=======  ========  ===================================  ===================================
Mode     Bit       Points with bit 1                    Points with bit 0
=======  ========  ===================================  ===================================
8QAM     b0        M1, M2, M5, M6                       M0, M3, M4, M7
8QAM     b1        M2, M3, M4, M5                       M0, M1, M6, M7
8QAM     b2        M4, M5, M6, M7                       M0, M1, M2, M3
QPSK     b0        M2, M4                               M0, M6
QPSK     b1        M4, M6                               M0, M2
=======  ========  ===================================  ===================================

D = min(bit 1 set) - min(bit 0 set) is positive when the nearest point has a
zero, as the LLR sign requires. In QPSK mode the inner-ring metrics are not
used, ro is the radius of the one ring, and b2 is 0.

Scaling, rounding and saturation, with s = bank[set].llr_shift (0 to 7) and
V = i_inv_var:

.. code-block:: text

   prod = D * V
   t    = prod >> (21 + s)
   LLR  = clamp((t + 1) >> 1, -31, +31)

The result is round(D V / 2^(22 + s)) with halves rounded up, saturated to
plus or minus 31 so that the 6-bit code -32 is never sent. One LLR step
is 2^(s - 4) in natural-log units (s = 0 gives 1/16, s = 4 gives 1), because
D V / 2^26 is the max-log LLR D / (4 N0) when V follows section 12.3.

Slot s of a beat carries a data symbol when i_sb.valid is high, s is below
i_count and i_kind[s] is KIND_DATA. o_data[s] is high exactly then, and
o_sf_last[s] is i_sf_last[s] of such a slot. Header, pilot, unlabelled and
unused slots have o_data, o_sf_last and all of o_llr at zero.

12.3 Noise scale input
======================

i_inv_var is a 16-bit unsigned integer V = round(2^24 / N0), saturated to
65,535, where N0 is the mean of \|z - s\|^2 (I and Q error together) in squared
LSB of the 12-bit symbol. The monitors produce it from a decision-directed
estimate before frame lock and from the pilots after it (section 13.4). A
symbol scale with the outer radius near 1,000 LSB and a ring ratio of 2 at
10 to 20 dB SNR puts V between about 270 and 2,700. While V is 0, every LLR is 0. V is 0 only after
reset, until the first noise window has closed (section 13.4.4), which is
long before the sequencer reaches LOCKED.

The pilots that give N0 pass through the same chain as the data, so N0 holds
every loss ahead of the demapper and the LLR scale follows the symbols the
demapper receives rather than the channel. An error in N0 scales every LLR by
one factor. It leaves the LLR signs, and so the hard decisions, unchanged,
except for an LLR that it rounds to zero.

12.4 Pipeline
=============

The table shows where each step sits. Each stage holds at most one multiply
of 16 x 16 bits or less in parallel per operand, or one add of up to 30 bits.

=======  ====================================================================
Stage    Work
=======  ====================================================================
1        ro^2, ri^2, rh, px, py, u, v, data flag, bank fields
2        pu, pv, outer-ring metrics
3        inner-ring metrics (the largest value in QPSK mode)
4        minimum of eight metric pairs
5        six set minima
6        D for three bits
7        D V as two partial products (D split at bit 14)
8        sum of the partial products
9        shift by 21 + s
10       round, saturate, mask, slot packing
=======  ====================================================================

12.5 Output beat
================

The output port (``gsv_out``) presents SLOTS slots of 40 bits per beat. Slot
s is TDATA[40 s +: 40] and holds {4'b0, Y b2, Y b1, Y b0, X b2, X b1, X b0},
6 bits each with b0 lowest. In QPSK mode both b2 fields are 0. The table
defines TUSER, with mask lowest.

==========  ============  =============================================================
Field       Width         Meaning
==========  ============  =============================================================
mask        SLOTS         slot holds a data symbol, all ones except in a flushed beat
disc        1             first beat after a gap in the stream
qpsk        1             mode of the symbols in the beat
split       COUNT_W       with TLAST, first slot of the next superframe
==========  ============  =============================================================

TUSER is {split, qpsk, disc, mask}. TLAST is high on the beat that holds the
last data symbol of a superframe, and split is then the index of the slot
after that symbol (SLOTS when it sits in the last slot). When TLAST is low,
split equals the number of ones in mask. A superframe holds at least 320
symbols, so no beat holds two superframe ends. Unused slots of a flushed beat
carry zero data.

12.6 Output port ports
======================

The table lists the ports of the output port.

=================  ======  ============================  ==================================================
Port               Dir     Width                         Meaning
=================  ======  ============================  ==================================================
i_clk              in      1                             clock
i_rst_n            in      1                             block reset, resets the FIFO
i_dp_rst_n         in      1                             soft datapath reset, resets the packer only
i_sb               in      sb_t                          sideband of the demapper beat
i_count            in      COUNT_W                       not used, o_data already covers it
i_llr              in      SLOTS x 40                    LLR slots
i_data             in      SLOTS                         slot holds a data symbol
i_sf_last          in      SLOTS                         last data symbol of a superframe
i_qpsk             in      1                             mode of the beat, from bank[set]
i_locked           in      1                             frame lock
i_ctrl             in      out_ctrl_t                    en, fifo_depth
o_drop             out     1                             pulse, one packed beat dropped
o_tvalid           out     1                             AXI4-Stream
i_tready           in      1                             AXI4-Stream
o_tdata            out     SLOTS x 40                    AXI4-Stream
o_tuser            out     SLOTS + 2 + COUNT_W           AXI4-Stream
o_tlast            out     1                             AXI4-Stream
=================  ======  ============================  ==================================================

12.7 Packing
============

A demapper beat is taken into the stream when i_sb.valid, i_locked, i_ctrl.en
and i_dp_rst_n are all high in its input cycle. The data slots of a taken beat
are compacted to the front of the beat in slot order, and the packer appends
them to a staging beat. As soon as the staging beat and the new symbols
together reach SLOTS symbols, a full beat leaves the packer and the rest of
the new symbols start the next staging beat. Removed header and pilot slots
therefore leave cycles with no beat, which lets the FIFO drain after a TREADY
stall. Symbols leave in exactly the order in which they arrived.

A beat that is not taken is a gap, and its data slots are discarded. At the
first gap after taken beats, a non-empty staging beat is flushed as a beat
whose mask has ones in the filled slots only. The staging beat is emptied at
every gap.

A taken beat whose i_qpsk differs from the mode of the symbols in a non-empty
staging beat flushes the staging beat in the same way, and its own data
symbols start the next staging beat. Every packed beat therefore holds symbols
of one mode, which its qpsk flag gives. A mode change loses no symbol and
sets no disc flag. When the beat at the change holds SLOTS data symbols, they
leave as a full beat in the next cycle.

12.8 FIFO and flow control
==========================

Packed beats are written to a skid FIFO that holds up to i_ctrl.fifo_depth
beats, counting the beat presented on TDATA. A fifo_depth of 0 means 16, the
storage provided. The FIFO is full when the beats written and not yet accepted
reach the depth at the start of a cycle. A beat accepted in the same cycle
does not make room for a write. A packed beat that meets a full FIFO is
dropped and o_drop pulses for one cycle. A write takes three cycles to reach
TDATA, so a depth below 4 cannot sustain one beat per cycle.

The FIFO follows AXI4-Stream. TVALID stays high and TDATA, TUSER and TLAST
stay stable from the cycle a beat is presented until TREADY accepts it.
TVALID rises only for beats written while frame sync was locked.

The disc flag is set on the first beat written after any of these:

* reset by i_rst_n, so the first beat after start-up carries it
* a gap (loss of lock, LOS, i_ctrl.en low, soft reset, or invalid beats such as those an ADC gap leaves)
* a dropped beat
* a packed beat not written because i_ctrl.en or i_dp_rst_n was low

12.9 Resets
===========

i_rst_n resets the whole output port, FIFO included, and holds TVALID low.
A soft reset (i_dp_rst_n low) clears the compaction pipeline and the staging
beat, so symbols in flight are lost and counted as a gap, and it stops writes
to the FIFO. It does not touch the FIFO, so beats already written keep being
presented and drain as TREADY accepts them. Lowering i_ctrl.en has the same
effect on writes without clearing the pipeline.
