=========================
7. Dispersion compensator
=========================

7.1 Design
==========

The dispersion compensator removes chromatic dispersion with a 4,096-point
overlap-save filter that takes 2,048 new samples per block and polarization.
The same filter is the receive matched filter, because every coefficient also
carries the root-raised-cosine gain of its bin.
Each polarization has a framer, a forward transform, a coefficient multiply,
an inverse transform and a deframer. Both polarizations read one coefficient
bank. A generator computes the bank from one dispersion value, and two banks
are kept so that a new value can be generated while traffic flows. The bank
used for a block is bank[set] of that block, so a dispersion commit takes
effect on a block boundary.

A block is NNEW = 2,048 samples, which is FFT_T cycles of 2P samples at the
input. The FFT window of block b starts NNEW/2 samples before the block, and
the kept half of the inverse output is exactly block b. Every output block is
therefore filtered with its own block's bank only.

Both transforms use a four-step decomposition NFFT = FFT_W x FFT_T with FFT_W
= 4P points per cycle. A transform takes FFT_T cycles per block, so one
forward and one inverse transform per polarization keep up with the input. The
same core serves both directions and both builds.

In scan mode the inverse transforms take clock-tone products of the spectra
instead of the filtered spectrum, and a pooled metric of every candidate
dispersion is accumulated over a programmed number of blocks (section 7.7).

7.2 Interface
=============

7.2.1 Ports
-----------

The table lists the ports. Types come from the shared and unit packages.

================  ===  ====================  ===========================================================
Port              Dir  Width                 Meaning
================  ===  ====================  ===========================================================
i_clk             in   1                     clock
i_hard_rst_n      in   1                     hard reset of the bank ready flags, synchronous, active low
i_rst_n           in   1                     datapath reset, synchronous, active low
i_sb              in   sb_t                  sideband of the input beat
i_x, i_y          in   2P x smp_t            input samples, sample 0 first in time
i_bank            in   param_bank_t          not read, dispersion and scale come in i_ctrl
i_ctrl            in   cdc_ctrl_t            generator and scan controls (section 7.2.2)
o_status          out  cdc_status_t          generator and scan status (section 7.2.2)
i_scan_raddr      in   9                     scan metric read address, candidate 0 to 511
o_scan_rdata      out  32                    scan metric, valid one cycle after the address
o_sb              out  sb_t                  sideband of the output beat
o_x, o_y          out  2P x smp_t            compensated samples, 10-bit signed I and Q
================  ===  ====================  ===========================================================

7.2.2 Controls and status
-------------------------

The table lists the fields of ``cdc_ctrl_t`` and ``cdc_status_t``.

=====================  ===  ======  ===================================================
Field                  Dir  Width   Meaning
=====================  ===  ======  ===================================================
gen_start              in   1       pulse, generate one bank
gen_bank               in   1       bank to write, taken with gen_start
gen_disp               in   18      dispersion D in ps/nm, signed, taken with gen_start
gen_scale              in   16      phase scale (section 7.5.1), taken with gen_start
scan_en                in   1       scan the blocks that start while it is high
scan_blocks            in   8       blocks accumulated per scan, 0 acts as 1
gen_busy               out  1       high from the cycle after gen_start to the one before gen_done
gen_done               out  1       pulse, the bank is complete
scan_done              out  1       pulse, the scan metric is complete
scan_peak              out  9       candidate with the largest metric
scan_peak_metric       out  32      metric of that candidate
=====================  ===  ======  ===================================================

7.2.3 Sideband and latency
--------------------------

Every output beat is the input beat of the same samples delayed by a fixed
latency, and o_sb is i_sb of that input beat, so blk_start marks the first
beat of every output block and set is the set of that block. The table gives
the latency in cycles.

=================================  ========  =========
Latency                            P = 16    P = 128
=================================  ========  =========
Unit, input beat to output beat    261       93
One transform core                 94        38
Coefficient bank generation        91        49
Budget for a bank (8 blocks)       512       64
=================================  ========  =========

The unit latency is FFT_T + 9 + 2 x (core latency). The core latency is the
temporal pipeline (delay D + 1 per stage, plus 2 for each twiddle multiply
and 1 for the quarter turn), the inter-dimension twiddle (2) and the spatial
transform (1 per stage, plus 2 for each stage with a twiddle multiply).

o_sb.valid is low for a beat when any of these holds:

* i_sb.valid was low for the input beat.
* The block is not primed. A block is primed when a block start has been seen
  since reset and the previous block ended exactly at this block start.
* scan_en was high at the block start.
* The bank of the block's set was not ready at the block start (section 7.5.3).

A block whose blk_start does not arrive FFT_T cycles after the previous one
resynchronizes the framer. The framer also begins a new block where its phase
wraps without a blk_start, and such a block keeps the set and primed state of
the block before it.

7.3 Data order and framing
==========================

Window sample n of block b is input sample S_b - 1,024 + n, where S_b is the
first sample of block b. Forward input cycle t, lane l holds window sample
FFT_W t + l. The framer stores the input beats in a buffer of 2 FFT_T beats,
split into even and odd beats so that one beat of each is read per cycle. The
window of block b is read from one cycle after the input beat FFT_T/2 of block
b + 1 is written, so the window start reaches the forward transform
FFT_T/2 + 2 cycles after block b starts.

The forward output is in permuted order. Cycle j of the block holds, in lane
k2, bin k = bitrev(j) + FFT_T k2, where bitrev reverses the log2(FFT_T) bits of
j. The coefficient bank is stored in the same order, row j lane k2. The
inverse transform takes this order and returns natural time order, cycle t
lane l holding output sample FFT_W t + l. The deframer keeps cycles FFT_T/2 to
FFT_T - 1 and sends each kept cycle as two output beats, lanes 0 to 2P - 1
first. It rounds the inverse output to samples and registers it, with the
block start, before its register files, so that no input port drives their
write pins.

7.4 Transform
=============

7.4.1 Stages
------------

The forward transform runs an FFT_T-point radix-2 decimation-in-frequency SDF
pipeline in every lane, with delays FFT_T/2 down to 1 and a twiddle multiply
after each stage with a delay above 1. It then multiplies lane l in output
cycle j by W^(l bitrev(j)), with W = exp(-j 2 pi / 4096), and runs a fully
parallel FFT_W-point decimation-in-frequency transform across the lanes. The
inverse runs the same steps in reverse order with conjugated twiddles: the
spatial transform, the twiddle W^-(l bitrev(j)), and a decimation-in-time SDF
pipeline with delays 1 up to FFT_T/2 and the twiddle ahead of each stage. The
table gives the split per build.

==========================  ================  =================
Build                       Temporal stages   Spatial stages
==========================  ================  =================
P = 16, FFT_W = 64          6 (64 points)     6 (64 points)
P = 128, FFT_W = 512        3 (8 points)      6 + 3 (512 points)
==========================  ================  =================

The butterfly of each SDF stage sits in its feedback loop, which closes in one
cycle through the delay line. Every other operation has a register after it.
A complex multiply takes two cycles, four products in the first and the two
sums with rounding and saturation in the second. The twiddles of a stage of
span 4 (delay 2) are only 1 and -j, and those of span 2 only -j (+j in the
inverse), so these stages multiply by nothing. The temporal one takes its
quarter turn with a mux and a negation in one cycle, and the spatial one
swaps the operands of its difference in the butterfly itself. The results
equal those of the multiply except where the multiply would saturate, which
they miss by at most 1 LSB.

7.4.2 Widths and scaling
------------------------

The table gives the number formats inside the unit.

=============================  ==========================================================
Point                          Format
=============================  ==========================================================
Transform data                 16-bit signed I and Q, input sample x 16
Twiddles and coefficients      16-bit signed I and Q, 1.0 = 16,384
Sine table                     1,025 entries of sin(2 pi i / 4096), quarter wave
Matched-filter gain table      M for abs(ks) 0 to 2,048, 12 bits unsigned, 1.0 = 2,048
Generator phase                36 bits, unit 2^-36 turn
Scan products                  16-bit signed I and Q, product / 4,096
Scan metric                    32 bits unsigned, saturating
Output                         round(data / 16), saturated to 10 bits
=============================  ==========================================================

Stages are numbered 0 to 11 in processing order. Every odd-numbered stage
halves its butterfly outputs with rounding to even, and every other stage
saturates them. Each transform therefore scales by 2^-6, and input to output
the unit has unit gain. Twiddle products are rounded half up and saturated.

7.5 Coefficients
================

7.5.1 Definition
----------------

The coefficient of bin k is

.. code-block:: text

   H[k] = M[k] x exp(-j a D ks^2) x (-j)^k
   a    = 2 pi x gen_scale x 2^-40   rad per (ps/nm x bin^2)

with ks = k for k < 2,048 and ks = k - 4,096 otherwise, and D = gen_disp. The
(-j)^k term delays the response by NFFT/4 samples, so the response of either
sign of dispersion lies inside the overlap.

M[k] is the root-raised-cosine amplitude at roll-off 0.2 and two samples per
symbol, with f = 2 abs(ks) / 4,096 in units of the symbol rate:

.. code-block:: text

   M = 1                                              f <= 0.4
   M = sqrt((1 + cos(pi / 0.2 x (f - 0.4))) / 2)      0.4 < f < 0.6
   M = 0                                              f >= 0.6

M is 1 in the flat passband, so the signal keeps its level while the noise
outside the signal band is removed and the band edges are shaped. M is even in
ks and applies whatever the dispersion, so a zero dispersion still gives the
matched filter. The table holds M for abs(ks) = 0 to 2,048, rounded to 12 bits
with 1.0 = 2,048. gen_cdc_rrc_pkg.py writes it into the package
gsv_cdc_rrc_pkg. The rounding error is at most 2^-12 per bin, and computed
from the table it is -84 dB against the signal weighted by its own spectrum,
far below the rounding noise of the transforms (section 7.9).

For 1550 nm at 85.33 GS/s, a = pi lambda^2 (fs / 4096)^2 / c x 10^-3 = 1.0927
x 10^-8 rad, which gives the reset value gen_scale = 1,912 (0x0778) to within
0.004 %.

7.5.2 Generator
---------------

The generator computes the phase in turns as an integer modulo 2^36. The step
c D, with c = gen_scale x 2^-40 turn, is rounded to 2^-36 turn. For lane k2,
with signed lane index k2s = k2 - FFT_W when k2 >= FFT_W/2, the bins of rows
k1 = 0 to FFT_T - 1 have ks = k1 + FFT_T k2s, and the phase follows the
second-order recurrence

.. code-block:: text

   phi(k1 + 1)   = phi(k1) + delta(k1)
   delta(k1 + 1) = delta(k1) + 2 c D
   phi(0)        = c D FFT_T^2 k2s^2
   delta(0)      = c D (2 FFT_T k2s + 1)

The start values of all lanes are two pipelined prefix sums over the signed
lane index, whose inputs are shifts of c D. Each row is looked up in the sine
table at the index round(4096 phi) + 1024 (k1 mod 4) and written whole at row
bitrev(k1). At most 256 lanes are looked up per cycle, so a row takes one
cycle at P = 16 and two groups of 256 lanes at P = 128. The rounding of c D
bounds the phase error to 2^-15 turn at the band edge, and the table index to
2^-13 turn.

Each lane keeps phi and delta in two parts of 18 bits, with the carry out of
the low part registered, so no add of the recurrence is wider than 18 bits.
The low parts run one row ahead of the high parts. The load writes the start
values into the high parts and the start values plus one step into the low
parts, and at every row the high parts add their own operands and the carry
of the row before. The high part of phi therefore holds the row being looked
up, and the index and its rounding bit (the upper 13 bits of phi) are read
from it alone. The phases equal those of a 36-bit recurrence bit for bit, and
the split adds no cycle to the generation.

The start values are formed with the same split. The rounding of c D, the
offset c D (FFT_T + FFT_T^2), the first input of the slope prefix sum, the
subtraction ahead of the phase prefix sum and every level of both prefix sums
add the low 18 bits first and register the carry, and the high 18 bits add
their operands and that carry one cycle later (``gsv_add_split`` and
``gsv_prefix_split``, section 14). Each split add takes two cycles, and each
prefix sum one cycle more than its levels, so the start values are ready five
cycles later than with whole 36-bit adds. They are the same bit for bit, and
the generator tests write the same banks as before the split.

The lookups of eight lanes form one module (``gsv_cdc_coef_lookup``), which
registers the two table values of each lane. The quarter-wave table of 1,025
entries is read there through four banks of 256 entries (4,096 bits each)
and its last entry, selected by the upper index bits, because the layout
synthesis refuses a table over 4,096 bits that is read at run time. The
generator of the table package writes the banks beside the whole table,
which the twiddles of the transform read at constant indices. The values are
those of the whole table, and the compensator's unit tests give the same
logs as before the change.

Beside each lookup, the gain M of the lane's bin in that row is read from a
constant per lane (FFT_T entries, or 2 FFT_T at P = 128, where one lookup
position serves two lanes). The next stage multiplies both parts of the table
value by the gain, one 16 x 13-bit product each, and the rounded product
(half up, 11 bits dropped) is written to the bank. Because the gain is at most
1.0 and the table value at most 1.0, the result needs no saturation.

Generation runs in the steps below, counted in cycles from the cycle after
gen_start to the cycle in which gen_done is high. The bank is ready one cycle
later. The figures are measured by cdc_gen_p16 and cdc_gen_p128 (section 7.9),
and the allowance is the 8 blocks that the acquisition budget gives a bank.

==========================================  ========  =========
Step                                        P = 16    P = 128
==========================================  ========  =========
Step c D, product and rounding              4         4
Start values, two prefix sums               19        25
Rows                                        64        16
Last row, gain product, bank, gen_done      4         4
Total                                       91        49
Allowance, 8 blocks                         512       64
==========================================  ========  =========

7.5.3 Banks and commits
-----------------------

Each bank holds FFT_T rows of FFT_W coefficients. gen_start is taken only
while the generator is idle. Control must start a generation only while no
commit is in flight, so the bank written is never the one that a block in the
multiply reads. An assertion checks this for every primed block whose bank is
ready. A datapath reset aborts a generation in progress and keeps the contents
of both banks.

Each bank has a ready flag. The flag is cleared by the hard reset and when a
generation into the bank starts, and it is set in the cycle after gen_done.
The datapath reset keeps both flags because it keeps the banks, and a
generation that it aborts leaves the flag of its bank cleared. A block whose
bank is not ready at its block start leaves with valid low, even when the
generation completes before the block reaches the multiply. The range check
of the coefficients (every coefficient within the unit square) applies to
every primed block whose bank was ready at its block start, and to no other
block, because the banks are undefined after the hard reset.

7.6 Reset
=========

i_rst_n clears the framer, the block phase of every stage, the generator, the
scan state and the sideband delay. After reset the output is invalid until a
primed block leaves, which is at least one block and the unit latency after
the first blk_start. Beats of a block that was in flight at reset leave with
valid low, and a block whose output had begun when reset was asserted is cut
short. Coefficient banks, their ready flags and scan metrics keep their
contents.

No warm-up beyond priming is needed, so the first primed block after reset is
valid if its bank is ready. The window of that block holds only input written
after the first blk_start. Each SDF stage returns the results of a block
within its own latency and holds nothing of one block into the next, and the
deframer writes every kept row of a block before it reads the row. Stale or
unknown contents of the framer, the delay lines and the deframer therefore
never reach a valid beat. The same holds after a scan, because the forward
transforms and the framer keep running on the input while blocks are scanned.

i_hard_rst_n clears the ready flags of both banks, so no block is valid after
it until a generation into the bank of its set has completed. At the top it is
the block reset, which also resets the datapath one cycle later.

7.7 Scan
========

7.7.1 Metric
------------

For each scanned block the products

.. code-block:: text

   c_ab[k] = conj(X_a[k]) X_b[k + 2048],   k = 0 to 2047

are formed in lanes 0 to FFT_W/2 - 1 of every forward output cycle, with zeros
in the upper lanes, and go through the inverse transforms in place of the
filtered spectrum. The scan takes the forward spectra ahead of the coefficient
multiply, so the matched filter does not enter the metric, and the scan
results of section 7.9 are the same with and without it. The inverse transform
of X takes the xx product and that of Y the yy product in even blocks of the
scan, and xy and yx in odd blocks. The metric of candidate m is the sum over
the block's two inverse outputs u of the squared magnitude of u[n], divided by
256 and truncated, for n = 8m to 8m + 7, accumulated over scan_blocks blocks.
Because all four products enter, the metric does not depend on the
polarization state or the DGD. An even scan_blocks gives each product the same
weight.

With the conjugate on the lower bin, candidate m peaks for a channel
dispersion D with gen_scale D / 65,536 in [8m, 8m + 8) modulo 4,096. Candidates
256 to 511 are negative dispersions. At the reset scale one candidate is
274.2 ps/nm, and candidate m (as a 9-bit signed number) covers 274.2 m to
274.2 m + 274.2 ps/nm. Control therefore takes the centre of the candidate,
274 (m + 1/2) ps/nm, as the scanned value, so the residual is at most half a
candidate.

7.7.2 Sequence and read port
----------------------------

A scan starts with the first primed block whose scan_en was high at its block
start. The next scan_blocks - 1 such blocks are accumulated, the first block
writing and the others adding. While the last block leaves the inverse
transforms, a pipelined comparator finds the largest metric (the lowest
candidate wins a tie). Each of its stages picks one of four candidates from
six compares made side by side, or one of two where only two are left.
scan_done is then pulsed with scan_peak and
scan_peak_metric. They hold until the last block of the next scan. Further blocks with
scan_en high are not accumulated, and a new scan starts after a block with
scan_en low. The metric of candidate m is on o_scan_rdata one cycle after m is
on i_scan_raddr. The read port shares the metric memory with the
accumulator, so reads are served only while no scanned block is in the
inverse transforms.

scan_done follows the end of the last scanned block at the unit input by the
latency in the table, as measured by cdc_scan and cdc_scan_p128. Most of it is
the forward and the inverse transform core, which the last block passes
before its metric is complete. The acquisition budget allows 92 cycles for
this step, which the P = 128 build exceeds by 3 cycles.

===============================================  ========  =========
Latency                                          P = 16    P = 128
===============================================  ========  =========
End of the last scanned block to scan_done       234       95
Of which the two transform cores                 188       76
Allowance of the acquisition budget              92        92
===============================================  ========  =========

7.8 Memories
============

The table lists the arrays of one unit. Rows wider than a macro are split into
columns by the RAM wrappers.

==========================  ======================================  =================  =======
Array                       Rows and width                          P = 16             P = 128
==========================  ======================================  =================  =======
Framer                      2 FFT_T beats, 2P samples of X and Y    1R1W RAM           flops
Deframer                    FFT_T/2 rows, 4P samples of X and Y     1R1W RAM           flops
SDF delay lines, 4 cores    D - 1 rows, FFT_W x 32 bits             1R1W RAM, D >= 4   flops
Coefficient banks           2 x FFT_T rows, FFT_W x 32 bits         single-port RAM    flops
Scan metric                 FFT_T rows, FFT_W/8 x 32 bits           1R1W RAM           flops
==========================  ======================================  =================  =======

7.9 Verification
================

The FFT core is tested alone against numpy.fft, and the whole unit against a
double-precision NumPy overlap-save of the same input blocks with the exact
coefficients of section 7.5.1, matched-filter gain included, which wrap the
same way as the hardware. The unit tests take their signal from the channel
generator of the reference model (section 15.1). It carries ring 8QAM
superframes at ring ratio 2.0, shaped at 2 samples per symbol with roll-off
0.2, with the channel dispersion and a frequency offset and no noise, and is
scaled to an RMS of 120 LSB per component. In cdc_scan_dgd the principal
states sit at 45 degrees to the receiver axes. The SQNR of every output block
must reach 35 dB, and the sideband must match the input delayed by the unit
latency in every cycle. The core tests allow twice the rounding noise
predicted from the widths of section 7.4.2. The table lists the results of
``make test T='cdc_*'``, with the SQNR over all blocks and that of the worst
block.

======================  ===========================================================  =======  =======
Test                    Case                                                         All      Worst
======================  ===========================================================  =======  =======
cdc_fft_p16_forward     core, P = 16, 4 random blocks                                65.9 dB
cdc_fft_p16_inverse     core, P = 16, 4 random blocks                                66.0 dB
cdc_fft_p128_forward    core, P = 128, 2 random blocks                               66.0 dB
cdc_fft_p128_inverse    core, P = 128, 2 random blocks                               66.2 dB
cdc_sqnr_pos_up         +60,000 ps/nm, +3 GHz                                        51.5 dB  51.1 dB
cdc_sqnr_pos_down       +60,000 ps/nm, -3 GHz                                        51.5 dB  50.9 dB
cdc_sqnr_neg_up         -60,000 ps/nm, +3 GHz                                        51.4 dB  51.1 dB
cdc_sqnr_neg_down       -60,000 ps/nm, -3 GHz                                        51.5 dB  51.2 dB
cdc_commit              three commits under traffic, each block with its own set     51.2 dB  47.1 dB
cdc_reset               reset in mid-traffic from a random start state               51.5 dB  51.5 dB
cdc_sqnr_p128           P = 128, -60,000 ps/nm, +3 GHz                               51.5 dB  51.1 dB
cdc_commit_p128         P = 128, three commits under traffic                         51.5 dB  51.1 dB
cdc_ready_hard          hard reset in mid-traffic, no generation after it            51.6 dB  51.5 dB
cdc_ready_soft          datapath reset in mid-traffic, no generation after it        51.5 dB  51.2 dB
cdc_ready_flip          no bank ready after reset, bank 1 generated, set flips to 1  51.5 dB  51.2 dB
cdc_ready_flip_p128     P = 128, as cdc_ready_flip                                   51.5 dB  51.2 dB
======================  ===========================================================  =======  =======

The core tests measure an error power of 1.0 LSB squared per component against
bounds of 2.5 to 2.7. The commit tests filter an undispersed signal, so the
output is dispersed and its peaks reach the 10-bit limit, and saturation sets
the worst block of cdc_commit. The reset test also starts a generation in the
first cycle after reset. The ready tests drive unknown samples while the input
is invalid before their last block, so a valid beat built from stale or
unknown contents fails the check for known samples. In cdc_ready_hard no block
is valid after the reset. In cdc_ready_flip the blocks of the never generated
bank 0 and the blocks of set 1 that start before bank 1 is ready must leave
invalid. The table lists the scan tests, which pass when the peak is the
model's peak, lies within one candidate of the channel dispersion, and the 512
metrics read back are within 2 % RMS of the model.

======================  ===========================================  ==========  ===============
Test                    Case                                         Peak        Metric error
======================  ===========================================  ==========  ===============
cdc_scan                +30,000 ps/nm, +1.5 GHz                      109         0.02 %
cdc_scan_dgd            -55,000 ps/nm, -3 GHz, 45 degrees, 11.7 ps   311 (-201)  0.04 %
cdc_scan_p128           P = 128, +60,000 ps/nm, +3 GHz               218         0.04 %
cdc_scan_first          +45,000 ps/nm, +2 GHz, from the first block   164         0.05 %
cdc_scan_first_p128     P = 128, -50,000 ps/nm, -2 GHz, first block  329 (-183)  0.06 %
======================  ===========================================  ==========  ===============

The generator tests start two generations after a hard reset, one into each
bank, and read both banks back. They pass when every generation ends exactly
at the latency of section 7.5.2 and within its allowance of 8 blocks, when
every coefficient is within 4 pi + 5 LSB (17.6 LSB) of the exact coefficient
of section 7.5.1, and when it equals the product of section 7.5.2 formed in
NumPy from the sine value at the index computed from the integer phase and
the rounded gain. Of the bound, 4 pi LSB come from the index, 4 LSB from the
rounding of the gain and 1 LSB from the two table roundings. The table lists
the results, with the largest error against the exact coefficient. The
product matched exactly in every test.

=================  ========================================  ==========  ==========  =============
Test               Case                                      Generation  Allowance   Largest error
=================  ========================================  ==========  ==========  =============
cdc_gen_p16        P = 16, +60,000 and -45,000 ps/nm         91 cycles   512 cycles  12.88 LSB
cdc_gen_p128       P = 128, -60,000 and +30,000 ps/nm        49 cycles   64 cycles   12.92 LSB
cdc_gen_zero       P = 16, 0 and -60,000 ps/nm               91 cycles   512 cycles  12.61 LSB
cdc_gen_zero_p128  P = 128, 0 and +45,000 ps/nm              49 cycles   64 cycles   12.88 LSB
=================  ========================================  ==========  ==========  =============

At zero dispersion the largest error is 3.99 LSB in both sizes, the rounding
of the gain, so the bank carries the matched filter alone.

7.9.1 Matched filter at the top level
-------------------------------------

With the matched filter, top_fifo_full (16 dB, ring ratio 2.0, 20,000 ps/nm,
20 ps DGD, 1 GHz, 100 ppm, seed 42) decodes at 4.7e-4 (34 of 72,576 bits)
against a bound of 1.1e-4 (17.4 errors allowed). The stream probes of the
top-level testbench place the loss in the MIMO unit. Its genie SNR is 14.82
and 14.89 dB, where the model equalizer run on the RTL timing output reaches
15.66 and 15.69 dB, and the timing output is within 0.12 dB of the model with
the model's wander (0.042 against 0.041 UI RMS). Both outputs converge alike,
and the monitors count no singularity rebuild. A least-squares fit of the
probed MIMO output to the sent symbols of both polarizations, made outside
the test suite, shows intersymbol
interference spread over 2 to 6 symbols, 23 to 27 dB below the signal in
windows of 1,024 symbols after lock and still falling, against 28 to 34 dB
with the gain table at 1.0.

The table lists copies of the design run on this case, which are
experiments and not tests. The gain copies ran with the coefficient range
assertion disabled, because their coefficients leave the unit square.

=========================================  ===========  =========================
Copy                                       Bit errors   Interference, dB
=========================================  ===========  =========================
Matched filter as specified                34           -23 to -27
Gain table at 1.0, no matched filter       14 (passes)  -28 to -34
MIMO start at a centre spike               37           within 0.3 dB of row 1
Tap leakage off                            37           within 0.3 dB of row 1
Timing loop geared after every preload     31           within 0.3 dB of row 1
Gain x 1.04 (+0.34 dB)                     29           1 dB below row 1
DD step doubled (DD_STEP 9)                27           1.5 to 2 dB below row 1
Gain x 1.122 (+1 dB)                       18           2 dB below row 1
=========================================  ===========  =========================

The interference falls only with a faster adaptation, from a higher input
level or a larger DD step, so the figures point to the adaptation speed of
the MIMO unit. The filter turns the transition band of the signal from a
root-raised-cosine into a raised-cosine spectrum, which lowers the input
power there, and the MIMO filter has not converged at the band edges when
decoding starts. This was not measured mode by mode. At +1 dB the timing
output clips (1.7e-5 of the samples at full scale) and the case still
misses its bound, so no gain of this unit within its output headroom fixes
it, and the unit is unchanged.

7.10 Limitations
================

* Synthesis of the generator alone at P = 128 (``make synth`` on a unit list
  holding only ``gsv_cdc_coef``, prefix sums as black boxes) meets 3.0 ns at
  the slow corner by the layout estimate with 5 ps to spare (1,670,771
  cells, 229,133 um2). No add of the start values or of the lane recurrence
  is wider than 18 bits (section 7.5.2), and none of their paths is among
  the four latest. Those are the gain products (+4.6 ps) and the table
  lookups (+7.8 to +21.6 ps), and the worst unrepaired path (-936 ps) ends at
  the sine table lookup. With the start values in whole 36-bit adds the same
  run gave 1,673,344 cells and 225,453 um2 and met 3.0 ns with 56 ps to
  spare, its latest path being the subtraction ahead of the phase prefix
  sum. Before the lane recurrence was split it missed 3.0 ns by 26 ps in the
  36-bit add of the recurrence, which synthesis built as a ripple chain. In
  an earlier run the gain products of section 7.5.2 finished 1.31 to 1.40 ns
  into the cycle, and the gain stage added 3.0 % of cells (1,638,042 against
  1,590,928) and 2.9 % of area (223,444 against 217,126 um2) to the
  generator.
* The SDF feedback loop holds a delay-line read, an 18-bit add with saturation
  and a mux in one cycle. At P = 16 the read comes from a register-file macro.
* The output saturates when the compensated signal exceeds about 100 LSB RMS
  per component, which the AGC target must respect.
* The scan metric cannot be read while a scan runs.
* At P = 128, scan_done comes about 95 cycles after the last scanned block, 3
  more than the acquisition budget allows (section 7.7.2), because the two
  transform cores alone take 76 cycles.
* The window of a block reaches half a block into the next one. When the input
  stops after a block (a gap or the end of traffic), that block is filtered
  with the half block of invalid input that follows it and still leaves with
  valid high.
* With the matched filter, top_fifo_full misses its BER bound (section
  7.9.1).
* The structural check of synthesis passes at P = 16 and P = 128. Of the
  synthesis runs of the unit, only that of the generator has been repeated
  since the gain stage was added.
