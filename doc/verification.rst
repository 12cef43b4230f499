================
15. Verification
================

The block is verified against one transaction-level reference model in NumPy,
written from this specification and from the line signal of section 3 without
reference to the RTL. The model generates the line signal and the channel,
decodes it in double precision, and holds bit-exact copies of the front end,
the MIMO filter and the demapper. The top-level tests and the unit tests of
the front end, the dispersion compensator and the back end take their channel,
stimulus and expected values from this one model. A module-based testbench
drives ``gsv_top`` with bus-functional models, and every expected value comes
from the model or from an independent NumPy computation. Each test is one line
of a ``tests.txt`` file and runs through the simulator. The testbench is also
built in Verilator with assertions on, for coverage.

15.1 Channel generator
======================

The transmitter builds superframes exactly as section 3 defines them, with
data labels drawn from a seeded generator, and shapes them with a
root-raised-cosine pulse of roll-off 0.2 at two samples per symbol. The
channel then applies the impairments below in this order, and the result is
quantized and written as four lane files of 2P samples per line.

The table lists the impairments and their conventions.

======================  ===================================================================
Impairment              Definition
======================  ===================================================================
Dispersion              phase pi lambda^2 D f^2 / c at 1550 nm, so the compensator
                        coefficient exp(-j a D ks^2) with the reset CD_SCALE undoes it
Polarization            random unitary input rotation (or principal states at a set angle),
                        DGD as a delay of plus and minus half the DGD on the principal
                        states, random unitary output rotation, or without mixing the
                        inverse of the input rotation, so the receiver sees the launch axes
Rotation in time        optional rotation of the Jones vector at a set rate in rad/us,
                        with optional steps of the rate at set symbols that keep the
                        angle continuous
Dispersion in time      optional dispersion added to the link, linear in time between
                        set points (symbol, ps/nm), applied by overlap-save with one value
                        per block of 2,048 line samples taken at the block centre
Polarization fade       optional extinction of the second receiver input between two
                        symbols, with raised-cosine edges of 256 samples
Clock offset            the ADC samples at t_k = k (1 + ppm 1e-6) line samples, 64-tap
                        Kaiser-windowed sinc interpolation, with optional steps of the
                        offset at set ADC samples and optional sinusoidal jitter (peak
                        in symbols, frequency in Hz)
Frequency offset        exp(j 2 pi f0 t) on the ADC sample grid
Phase noise             Wiener process, increment variance 2 pi linewidth / 85.33 GS/s
Phase steps             optional pi/2 steps of the transmit phase at set symbols
ASE noise               complex Gaussian, SNR = Es/N0 per polarization for unit symbol
                        energy, so the noise variance per sample is 10^(-SNR/10)
IQ imbalance            Q lane = g (cos phi Q + sin phi I) per polarization, gain g and
                        angle phi set per polarization, after the noise
Lane skew               a constant fractional delay per real lane, applied in the frequency
                        domain
ADC                     each real lane scaled to 32 LSB RMS (adc_rms), a set offset added
                        per lane, optional power transients (a gain over a span of
                        samples), rounded, clipped to 8 bits (adc_bits)
======================  ===================================================================

Phase steps are applied ahead of the fibre. A step at the local oscillator
would be spread over the dispersion memory by the compensator and would no
longer land on one symbol.

The frame sync unit is driven at the symbol rate. Its channel takes the
transmitted symbols, exchanges the polarizations when asked, turns each by a
number of quarter turns that may step at a set symbol (a slip), adds a
residual phase and the ASE noise above, and puts a few noise symbols ahead
of each polarization as a relative delay.

15.2 Reference receiver
=======================

The double-precision receiver compensates the programmed dispersion in the
frequency domain. It recovers the clock from the block-to-block rotation of
the 2x2 clock-tone determinant and equalizes with a block LMS equalizer of 15
T/2 taps that takes the error of every symbol (CMA, then RDE, then DD with
the phase of the blind pass). The BER bounds of the top-level tests and
``model_ber_bisection`` come from this receiver. It is not yet the
receiver's own adaptation: that algorithm is in the model as well (section
15.2.1, selected with the setting aligned, together with the receive filter
of roll-off 0.2 that the dispersion compensator folds into its coefficients),
but at the reset register values it misses the 1.0 dB gate and the
acquisition bound, so the bounds stay with the block equalizer until it
meets them. With the receiver's adaptation the stages after the equalizer
see only its output from LOCKED on. The frequency offset is taken from the ring-partitioned
fourth-power differential estimate, and the phase from the two stages of the
phase estimator at the reset values of PS_CPE (a stage 1 window of 64 with
ring weights of 2 and 8, a stage 2 window of 32, joint polarizations). Stage
2 decides on the ring of the threshold class, as section 10.4.3 specifies,
and not at the nearest constellation point. Frame sync correlates hard QPSK
decisions against both headers, resolves swap and quadrant, and repairs a
slip from the first of two successive pilots with the same non-zero quadrant
error. LLRs are max-log with the noise variance taken from the pilots.

The genie detector sends the same kind of data symbols over AWGN at the same
SNR and decides with the true phase.

The BER bound of a top-level test is the model BER of the same seed at the
test SNR minus 0.25 dB. The RTL may show at most E + 3 sqrt(E) + 1 errors,
where E is that bound times the bits compared. An LLR of zero counts as an
error. A model BER above 1e-1 at the lower SNR means that the model has not
decoded the link, and the test then fails with no bound.

15.2.1 Equalizer
----------------

The model equalizer runs the algorithm of the MIMO filter and adaptation
section beat by beat, with P symbols in every beat, in double precision. The
samples are scaled to an RMS of 181 LSB per polarization, the level at the
reset AGC target, and taps, outputs and errors keep the scale of the
hardware, so the register values apply unchanged. Nothing is rounded or
saturated. The table lists what the model takes from the specification.

=============================  ==========================================================
Part                           Model
=============================  ==========================================================
Filter                         31 T/2 taps masked to NUM_TAPS (15 at reset), window
                               offset c, low-pass start set of 15 taps
Error slots                    slot 16 j + r of every beat, r stepping by one per beat,
                               P / 16 slots per beat and polarization
Errors                         CMA on R = 1024, RDE and DD on the programmed ring levels,
                               the DD ring chosen at the mean of the class radii that a
                               ring tracker measures on the outputs, DD error 8 (d - z)
                               turned back into the filter frame
Gradient and update            block sum over ACC_BEATS beats with errors, shift
                               k = 8 + B + step - gear - f, leakage 2^-LEAK_SHIFT of the
                               taps before the update
Loop delay, beats              CMA and RDE 29 (P = 16) and 32 (P = 128), DD 157 and 169,
                               from the filter, error, gradient and update latencies and
                               the DD return through the carrier units
Centering and singularity      centroid test with moves of two taps, DC determinant test,
                               rebuild of Y from X, 16 updates of pause, 15 cycles of guard
                               after a move or rebuild load
Recovery after a rebuild       Y alone by CMA for 32,768 symbols, then RDE until 8 windows
                               of 16 beats read a mean of at most 8,192
Error power and coupling       mean of 16 beat values of error slot 0 per output, the
                               mean of both or in DD the worse one, uneven while it is
                               over twice the other and over 256, output power covariance
                               over lags -4 to 4 in windows of 512 samples
Mode sequence                  CMA for CMA_BLOCKS and on while coupled, RDE until
                               RDE_UPDATES updates at most RDE_THRESH, DD after frame lock
                               until DD_UPDATES even updates at most DD_THRESH, then
                               LOCKED
=============================  ==========================================================

The carrier units and frame sync are not run inside the loop. In FREQ the
model estimates the residual offset of the RDE output over each window of
FREQ_BLOCKS blocks (the fourth-power differential estimate at a lag of one
symbol), corrects it at gain 1 and passes once a residual lies within
FREQ_TOL (Rs / 1024). PHASE then takes PHASE_BLOCKS blocks, and FRAME two
superframes and a header. The DD error uses a phase from a 64-symbol window
of the output, formed in chunks of 1,024 symbols from outputs that have left
the filter when the error is due, and before each chunk the offset is
corrected by a quarter of the residual over the last 4,096 symbols.
The mode reaches the adaptation 2 cycles after the sequencer sets it. A stage
that exceeds its timeout ends the run (no retry), and every stage counts its
blocks from its own entry, as the sequencer does. A capture too short to
hold the acquisition and sixteen superframes after LOCKED (or half the
capture) is run as its periodic extension, whose timing and carrier phase
jump at every wrap, and the whole pass after LOCKED is used.

The acquisition bound of the model is the budget of 2^18 symbols less the
plan allowances of scan, dispersion commit, timing recovery and the stage
handovers, 212,096 symbols at P = 16 and 177,152 at P = 128, counted from
CMA entry. The table gives the results of the corner tests
(``model_eq_corner_p16`` and ``model_eq_corner_p128``, seed 1, the second KNOWN),
each of which also runs the BER bisection of ``model_ber_bisection`` with the
receiver's adaptation.

====================  =====  ==================================================================
Test                  P      Result
====================  =====  ==================================================================
model_eq_corner_p16   16     at 12.48 dB LOCKED after 85,072 symbols, BER 9.34e-3;
                             BER 1e-2 at 12.38 dB, 0.89 dB from genie detection (11.48 dB),
                             LOCKED at seven of the eight SNRs of the bisection, all but 9 dB,
                             where the DD criterion on the worse output is not met
model_eq_corner_p128  128    at 12.48 dB the CMA stage times out; no LOCKED at any of the
                             eight SNRs of the bisection from 9 to 15 dB
====================  =====  ==================================================================

The receiver's adaptation therefore meets the gate at P = 16 and misses it
at P = 128, while the block equalizer of the bounds stays 0.51 dB from genie
detection (``model_ber_bisection``). The study that follows was made with one
error slot in 16 symbols at P = 16, where the corner test failed (the CMA
stage timed out after 128 blocks with one rebuild, and BER 1e-2 lay at
14.69 dB, 3.21 dB from genie detection), up to the four-slot runs at its
end.

At P = 16 and the reset steps, CMA (k = 16 at ratio 2) has not separated the
outputs at 12.48 dB when the coupling check first reads a covariance under
1/16. The check reads 0.02 to 0.07 even on outputs that have converged in
DD, so a mixed pair passes now and then, RDE meets its criterion on it, and
in DD one output sinks to about 0.56 of the programmed level (BER 0.33 on
that output). On other realizations the check never clears and CMA times
out. The doubled CMA step (k = 15) separates the outputs before RDE at this
corner. After LOCKED the BER then sits at about 1e-2 with the DD step
limiting in both directions (DD_STEP 9 and 11 are both worse than 10). Without laser linewidth, seeds 3 and 5 reach 7.9e-3
and 6.7e-3 against 1.05e-2 and 0.98e-2 with it (seed 1 did not lock there).
A DD return of 10 cycles, the compensated DD error and ACC_BEATS 1 each
change the BER by less than 5 %. More error slots per beat at a smaller step
per error lower it.

At P = 128 the CMA loop of 32 cycles is 4,096 symbols. At the reset step
(k = 17) the check reads mostly 0.07 to 0.27 until the CMA timeout, and the
one pair that passes it fails FREQ. A step of k = 16 leads to rebuilds in CMA
and to outputs whose level drifts. With the model's CMA loop cut to 13
cycles (filter, error and gradient latencies of 2, 1 and 4), which no
design setting gives, k = 16 reaches LOCKED on 3 of 4 realizations, with a
BER of 1.2e-2 where it was measured.

The table gives a study of the corner at 12.48 dB with 16 superframes
measured after LOCKED (``eq_study.py`` settings, realizations of seeds 1 to
6 at P = 16 and 1 to 4 at P = 128). Good means LOCKED with a BER under
1.5e-2, mixed means LOCKED with a BER above 0.1, and none that no LOCKED was
reached before a timeout. All other fields keep their reset values.

=========================================  =====  ====  =====  ====  ==================  =================
Setting                                    P      Good  Mixed  None  BER when good       LOCKED when good
=========================================  =====  ====  =====  ====  ==================  =================
reset values                               16     2     3      1     1.05e-2             83,472, 107,984
CMA_STEP 7                                 16     6     0      0     0.98e-2 to 1.05e-2  75,280 to 132,560
CMA_STEP 7, DD_STEP 9                      16     6     0      0     1.06e-2 to 1.11e-2  75,280 to 132,560
CMA_STEP 7, DD_STEP 11                     16     6     0      0     1.02e-2 to 1.07e-2  75,280 to 132,560
CMA_STEP 7, ACC_BEATS 1                    16     6     0      0     0.99e-2 to 1.08e-2  65,280 to 139,008
GEAR 1                                     16     4     1      1     1.00e-2 to 1.09e-2  75,280 to 83,472
GEAR 1, GEAR_UPDATES 255                   16     4     1      1     0.97e-2 to 1.04e-2  75,280 to 95,696
CMA_BLOCKS 64                              16     3     2      1     0.97e-2 to 1.06e-2  99,360 to 107,984
CMA_BLOCKS 96                              16     5     0      1     0.96e-2 to 1.13e-2  132,128 to 140,752
coupling window of 2,048 samples           16     2     0      4     0.96e-2, 1.05e-2    153,104, 161,296
reset values                               128    0     0      4
CMA_STEP 7                                 128    0     0      4
CMA_STEP 9                                 128    0     0      4
CMA_STEP 7, ACC_BEATS 1                    128    0     0      4
CMA_STEP 8, ACC_BEATS 1                    128    0     0      4
=========================================  =====  ====  =====  ====  ==================  =================

Run on seeds 1, 3 and 5 only, CMA_STEP 7 with the DD error compensated for
the taps changed since its beat gave 0.98e-2 to 1.04e-2.

Four error slots per beat at P = 16 (one in every four symbols, against one
in 16 in the design), with CMA_STEP 8, RDE_STEP 9 and DD_STEP 11 and B
kept at 0, is the only setting found that meets the P = 16 gate. On seeds 1
to 6 it gave 0.88e-2 to 0.96e-2 with LOCKED after 66,592 to 70,688 symbols,
and the corner test with it passed: LOCKED after 83,408 symbols (bound
212,096), BER 9.08e-3 at 12.48 dB, and BER 1e-2 at 12.34 dB in the
bisection, 0.86 dB from genie detection, with LOCKED at all eight SNRs from
9 to 15 dB.

In the corner test itself (seed 1, the bisection's longer capture),
CMA_STEP 7 locks after 116,176 symbols with a BER of 1.013e-2 at 12.48 dB,
and the bisection puts BER 1e-2 at 12.47 dB, 0.99 dB from genie detection.
The doubled step at ratio 2 was not adopted. With it
``mimo_adapt_cma_dgd_45`` rebuilds Y in RDE and ends with the error power
held, and in ``mimo_adapt_mixed`` output Y ends with a crosstalk of 0.23
(the case needs 0.3 to count as mixed) and 0.56 of its own source, a pair
that the coupling check passes (covariance 0.034). Doubling the step only
while the check reads coupled gave the same two results.

Four error slots per beat at P = 16 were then built into the RTL and the
model together, with the error-slot stride of the MIMO package set to 4 at
P = 16. B becomes 1 with four slots, so the study's steps are the register
values CMA_STEP 7, RDE_STEP 8 and DD_STEP 10, which were made the reset
values for this run.
The model equalizer then takes a gradient latency of 6 cycles. The corner
test passed with LOCKED after 83,536 symbols, a BER of 9.13e-3 at 12.48 dB
and BER 1e-2 at 12.35 dB, 0.87 dB from genie detection, with LOCKED at all
eight SNRs. The carrier unit tests, lint at P = 16, top_clean, top_qpsk,
top_rotation, top_interrupts, top_qpsk_switch, top_short_long_wrap,
top_qpsk_collapse_16db, top_estimates_clean and top_registers passed. The
table gives the known cases that were run, beside the figures recorded for
them with one slot in 16 symbols.

==================  ====================================  ====================================
Test                One slot in 16 symbols                One slot in 4 symbols
==================  ====================================  ====================================
top_edge_plus       BER 1.53e-2 to 2.0e-2 (edge cases)    BER 1.42e-2, bound 1.19e-2
top_ratio_1p5       BER 4.7e-4                            BER 3.23e-4, bound 2.16e-4
top_fifo_full       BER 4.7e-4, bound 1.1e-4              BER 5.5e-5 (4 errors), passed
top_acq_dgd_11p7    BER 5.1e-4, bound 1.5e-4              BER 1.97e-4, passed, LOCKED after
                                                          100,992 and 99,200 symbols
mimo_adapt_sing     failed                                passed
==================  ====================================  ====================================

At P = 128, where the run changed only the CMA step (k of 16 against 17),
top_clean_p128 LOCKED after 163,328 symbols and decoded 2 errors in 508,032
bits against 1 allowed, so it failed.

Synthesis of the two units whose width follows the slot count, run alone at
P = 16 with the settings of ``make synth``, gave the figures in the table.
The estimated slack is the figure after sizing.

================  =====  ===================  ===================  ========
Run               Slots  Cells                Area, um2            Slack
================  =====  ===================  ===================  ========
gsv_adapt_grad    1      212,025              29,146               2 ps
gsv_adapt_grad    4      773,551              110,156              0 ps
gsv_adapt_error   1      4,058                548                  416 ps
gsv_adapt_error   4      14,045               1,911                446 ps
================  =====  ===================  ===================  ========

Four MIMO unit cases that pass with one slot in 16 symbols failed with
these steps. In ``mimo_adapt_rde_1p5`` the outputs converged
but one singularity event was raised. In ``mimo_adapt_rebuild_cma`` (input
RMS 256) the ring dispersion ended at 0.050 and 0.108 against 0.03, with 19
singularity events. In ``mimo_adapt_cma_hot`` (input RMS 300) the error
power stayed at 65,391, both outputs carried one source and 51 singularity
events were raised. In ``mimo_adapt_mixed`` CMA separated the outputs
before RDE (crosstalk 0.057), so the case no longer forms the mixed pair
that it needs. With CMA_STEP 8 (k = 17) the first two cases passed, the hot
case raised one singularity event and the mixed case stayed separated, but
the corner test failed (BER 0.17 after LOCKED at 12.48 dB, 2.56 dB from
genie detection). With CMA_STEP 8 and GEAR 1 the corner test passed
(LOCKED after 91,728 symbols, BER 9.11e-3 at 12.48 dB, 0.86 dB from genie
detection), and so did the ratio 1.5 and rebuild cases, but the hot case
raised two singularity events and the mixed case stayed separated. With
CMA_STEP 9 the study left seed 4 on a mixed pair (BER 0.169).

The failures follow from the loop gain of the blind updates, which grows
with the input power. In the model equalizer on the input of
``mimo_adapt_cma_hot`` (QPSK, so f = 1), k = 15 was stable at input RMS 150
and diverged at 181, k = 16 was stable at 181 and diverged at 256, and k = 17
was stable at 300. The doubled CMA step of QPSK therefore put the reset steps
past the bound at the level of the reset AGC target, and the hot cases lie
past it for k = 16 too. Limiting the CMA pull in the RTL to that of
``|y|^2`` = 2R^2 at these steps did not help, because the hot case then ended
at a dispersion of 1.1. The design adopts four slots
at P = 16 with the CMA flag applied at P = 128 only, and with the CMA and
RDE steps halved for every doubling of the input power from RMS 200
(Equalizer, section 9.12.2). CMA_STEP resets to 7 at P = 16 and stays 8 at
P = 128, so the steps of P = 128 are those of the one-slot design.

The table gives the results of the cases above with this design. All MIMO
unit cases pass except the KNOWN ones (center blind, center newer and the
new mixed late), the sing and blind 1p5 cases pass and were made gates, and
``model_eq_corner_p16`` passes (table above) and was made a gate.

=========================  ==============================================================
Test                       Result
=========================  ==============================================================
mimo_adapt_cma_hot         dispersion 0.006 on both outputs, no singularity event
mimo_adapt_rebuild_cma     passes, one rebuild as the case requires
mimo_adapt_rde_1p5         ring dispersion within 0.03 from blocks 30 and 32, no event
mimo_adapt_mixed           RDE from cycle 0, crosstalk 0.65, covariance 0.109, passes
mimo_adapt_mixed_late      RDE from cycle 128, 64 updates in a row under RDE_THRESH
mimo_adapt_blind_1p5       18.16 and 18.10 dB against 17.99 and 18.06 dB for the model
=========================  ==============================================================

CMA separates the link of ``mimo_adapt_mixed`` within the reset CMA_BLOCKS
with four slots, so the case now starts RDE at cycle 0 to form the mixed pair
that it checks (Equalizer, section 9.17).

At P = 128, 32 slots per beat with the steps of the four-slot run and the
step base of 32 slots (k of 17, 18 and 20, study ``slots32``) reached FREQ
on none of seeds 1 to 4, and the taps grew until the arithmetic of the
model overflowed. The present eight slots with the same register values (k
of 16, 17 and 19, study ``slots8_steps``) reached FREQ on seeds 1 and 2 and
LOCKED on none. P = 128 therefore keeps one error slot in 16 symbols in
either case, because a denser spacing quadruples the delay line and the
gradient and does not help a loop that its delay bounds.

The short captures of ``model_receiver_edges`` (12 superframes at 18 dB,
run as periodic extensions) were also run once with the receiver's
adaptation, outside the suite. It passed the plus corner and QPSK but failed
on the minus corner (no frame lock), on both DGD links (1,978 and 3,061
errors in 54,432 bits, and an offset 57 MHz off against 30 MHz allowed), at
ratio 1.5 (38 errors in 18,144 bits), at ratio 3 (FREQ not reached) and in
the slip case (3,022 bits corrupted). The test itself runs the block
equalizer.

15.2.2 Edge links at P = 16
---------------------------

With four error slots per beat every edge link of the top-level tests locks
at the first attempt of the sequencer within the budget (Control, section
5.2), and the MIMO output follows the model equalizer on the RTL's own timing
output. The links still miss their BER bounds, because the receiver's own
chain in double precision misses them too. ``model_edge_links_p16`` (KNOWN)
captures each edge link as its top-level test does and decodes it with the
matched filter of the compensator and the adaptation at P = 16. It passes
when the errors after LOCKED stay within the bound of the test (the block
equalizer of section 15.2 at 0.25 dB below the case SNR) and its count
allowance. The same chain without the matched filter is printed beside it.
The table gives its figures at 12 dB (the case seeds).

=====================  =========  ====================  ==========================
Link                   Bound      Receiver's own chain  Without the matched filter
=====================  =========  ====================  ==========================
top_edge_plus          1.188e-2   1.290e-2              1.101e-2
top_edge_minus         1.195e-2   1.319e-2              1.083e-2
top_edge_mixed_a       1.155e-2   1.248e-2              1.059e-2
top_edge_mixed_b       1.174e-2   1.263e-2              1.096e-2
top_acq_corner_plus    1.234e-2   1.265e-2              1.102e-2
top_acq_corner_minus   1.181e-2   1.272e-2              1.084e-2
=====================  =========  ====================  ==========================

The RTL was compared unit by unit with the model on the probes of the
top-level runs (seed 1, from the first noise window). The next table gives
the genie SNR in dB of X and Y at the MIMO output, of the model equalizer
run on the RTL's timing output with the RTL's modes (section 15.4.4), and of
the block equalizer on the RTL's timing output and on the model's timing
with and without the matched filter.

=================  ============  ==============  ===============  ===============  =================
Test               MIMO output   Adaptation on   Block, RTL       Block, model     Block, model
                                 RTL timing      timing           timing, matched  timing, unmatched
=================  ============  ==============  ===============  ===============  =================
top_edge_plus      11.31, 11.27  11.29, 11.27    11.45, 11.49     11.50, 11.49     11.67, 11.66
top_edge_minus     11.26, 10.03  11.26, 11.18    11.42, 11.46     11.40, 11.43     11.61, 11.64
top_edge_mixed_a   11.31, 11.28  11.31, 11.28    11.57, 11.42     11.41, 11.46     11.52, 11.60
top_edge_mixed_b   11.34, 11.31  11.36, 11.30    11.44, 11.52     11.49, 11.46     11.61, 11.60
=================  ============  ==============  ===============  ===============  =================

The MIMO unit is within 0.02 dB of the adaptation in double precision on
every link without a rebuild, and the timing output is within 0.16 dB of the
model's timing with the same matched filter, on average 0.02 dB above it.
The loss against the bound lies in two parts of the receiver's algorithm
that the block equalizer of the bound does not share. The matched filter
costs the block equalizer 0.11 to 0.21 dB, and the adaptation, with one
error in 4 symbols, lies 0.08 to 0.28 dB below the block equalizer on the
same timing output. Without the matched filter the adaptation in double
precision decodes every edge link within its bound (first table), while with
it the adaptation lost 0.25 dB on ``top_edge_plus`` (11.37 and 11.32 dB
against 11.62 and 11.59 dB over the second half of the capture, on the model
timing). Note that the matched filter was folded into the compensator
(Dispersion compensator, section 7.5.1) while the adaptation took one error
in 16 symbols, to keep out of the MIMO output the noise above the signal
band that such sparse errors left in it. A copy of the design with the gain
table at 1.0 decoded ``top_edge_plus`` at 1.29e-2 (6,226 errors against
5,977 allowed), so removing the filter from the RTL alone does not meet the
bound either. Its MIMO output read 11.43 and 11.42 dB, within 0.03 dB of the
adaptation on its own timing output, where the block equalizer read 11.63
and 11.64 dB, and its timing output was within 0.04 dB of the model's. The
adaptation is still converging over the compared span, which starts at
LOCKED, while the bound is counted over the whole capture of the block
equalizer. This copy was run once and is not a test.

``top_edge_minus`` is the exception. Its Y output departs from the model by
1.15 dB. The RTL rebuilt Y three times in CMA (cycles 4,063 to 4,439), and
the model on the same input and modes four times at other beats, the first
about 520 cycles earlier. On this link the two already part in the first
blocks of CMA, while on top_edge_plus they stay within about 0.05 of each
other in correlation with the sources. The RTL's last rebuild comes 200
cycles after the model's, and its Y enters RDE correlating with its own
source at 0.58, against 0.81 for the model. RDE then moves it only to 0.68,
where the model's reaches 0.88, and the RTL reaches LOCKED with Y 3 to 4 dB
below X. The model with its steps changed by up to 5 % ended Y at 10.93 to
11.22 dB over the same span. With its rebuilds made at the RTL's three
cycles instead, the model follows the RTL (Y at 0.59 to 0.68 around RDE
entry and 0.75 at DD entry), and Y ends at 10.42 to 11.04 dB as the rebuilds
are moved by 8 cycles either way, against 10.03 dB for the RTL. The
departure therefore comes from where the rebuilds fall, which on this link
depends on small differences early in CMA, and an adaptation that rebuilds
late leaves Y short of convergence when RDE starts. The forced rebuilds were
made with a copy of the model and are not a test.

15.3 Model parts and bounds
===========================

Each part of the model is either bit-exact, so that the RTL must match it in
every bit, or held to a stated bound. The unit tests compare the RTL with the
bit-exact parts in every valid beat. The table lists the parts, the bound that
applies and the tests that hold it.

.. list-table::
   :header-rows: 1
   :widths: 24 40 20 16

   * - Part
     - Definition
     - Bound
     - Tests
   * - Front end
     - the arithmetic of sections 6.3 and 6.4 beat by beat, with the
       parameter set of each beat's tag and the loop latencies: skew filter
       table, DC mean, Gram-Schmidt, AGC, block power and AGC gain readout
     - exact
     - fe_*, model_fe_exact
   * - MIMO filter
     - given tap set, offset and tap count per symbol
     - exact
     - model_mimo_exact
   * - Demapper
     - metrics, set minima, scaling and saturation of section 12.2, with
       radii, noise scale, shift and mode per symbol
     - exact against the RTL, one LSB against double-precision max-log
     - back_demap_*, model_demap_exact
   * - Output packing
     - compaction, staging beat, flush at a gap or a mode change and the
       disc flag of section 12.7, in symbol order
     - exact, a beat lost to a drop or a reset window is matched to its cause
     - back_out_*, model_outport_packing
   * - Frame sync
     - swap, quadrant, per-polarization delay and the labels of every
       position of the superframe of section 3
     - exact, except that a slip may leave the old rotation up to the first
       pilot after it
     - back_fs_*
   * - Compensator framing
     - block phase, set, primed state and bank ready flags of section 7.2.3,
       with the latencies of its table
     - exact sideband in every cycle
     - cdc_*
   * - Dispersion filter
     - overlap-save in double precision with NumPy's FFT and the
       coefficients exp(-j 2 pi CD_SCALE 2^-40 D ks^2) (-j)^k, window of block
       b from NNEW/2 samples before the block, so that the upper half of the
       inverse transform is block b
     - every block at least 35 dB SQNR, error mean per block and component
       at most 3/64 LSB plus five standard errors
     - cdc_sqnr_*, cdc_commit*, cdc_reset, cdc_ready_*, cdc_scan*
   * - Transform core
     - NumPy's FFT scaled by 2^-6, in the data order of section 7.3
     - error power at most twice the rounding noise predicted from the widths
     - cdc_fft_*
   * - Scan metric
     - pooled clock-tone products of section 7.7.1 in the unit's scaling
     - 512 metrics within 2 % RMS, peak at the model's and within one
       candidate of the channel dispersion
     - cdc_scan*
   * - Overlap-save framing
     - the model filter against full-length filtering of the same channel
     - 35 dB, and 25 dB with the reset CD_SCALE
     - model_cd_reference
   * - Reference receiver
     - double precision, section 15.2, with the block equalizer; with the
       receiver's equalizer and mode sequence of section 15.2.1
     - at most 1.0 dB from genie-phase AWGN detection at BER 1e-2; with the
       receiver's equalizer also LOCKED within the acquisition bound of
       section 15.2.1
     - model_ber_bisection, model_receiver_edges, model_eq_corner_p16;
       model_eq_corner_p128 (KNOWN)

The unit stimulus comes from the model as well. The front-end test takes a
full channel with lane offsets, IQ imbalance, lane skew and a power transient
of four times the amplitude, and streams it through tb_adc_bfm. The
compensator tests take the channel without noise at 120 LSB RMS and 10 bits.
The demapper test takes noisy ring points and corner values, and the frame
sync test the symbol-rate channel.

15.4 Testbench
==============

The top-level testbench ``tb_top`` instantiates ``gsv_top`` at P = 16 by its
ports and starts the DUT from a random two-state initial value. The table
lists its parts.

====================  ====================================================================
Module                Function
====================  ====================================================================
tb_adc_bfm            streams the lane files, one line per lane per cycle, or uniform or
                      Gaussian noise, with i_adc_valid gaps on request, gaps ahead of the
                      file beats that a gap file lists, and a window of gap or
                      zero-sample cycles placed at a given cycle (the file pauses, no
                      sample is lost)
tb_apb_bfm            apb_write and apb_read tasks, wait-state count, PRDATA zero on
                      errors, request stability assertions
tb_axis_sink          TREADY high, low, random or scripted, AXI4-Stream hold assertions,
                      mask, split and pad checks, data symbols per superframe, beat log
tb_watchdog           $fatal after the cycle limit of the run
tb_set_check          one per inter-unit stream, on the sideband nets of ``gsv_top``: a
                      block takes the set of its first valid beat, every later valid beat
                      of the block must carry it, and set changes are counted
tb_stream_probe       bound into ``gsv_top`` on the outputs of timing recovery, the MIMO
                      filter, the frequency estimator, the carrier-phase estimator and
                      frame sync; with the plusarg PROBE_STREAMS it writes the count and
                      the symbols of every valid beat
tb_tr_input_probe     bound on the input of timing recovery; with PROBE_STREAMS it writes
                      every cycle after reset in the stimulus format of the unit
                      testbench, and the loop controls and status beside it
tb_freq_window        bound on the same input; with the plusarg FREQ_WINDOW_CHECK it fails
                      a FREQ_EST raised within 24 + clog2(2P + 1) + (WIN - 1) cycles of the
                      last set change of a valid beat there, the detector age of the
                      timing datasheet (section 8.6)
tb_bfm_selftest       BFMs against a small APB responder, an independent file reader and a
                      superframe source with random TVALID
====================  ====================================================================

Nine set checkers watch the front-end input and the outputs of the front end,
the dispersion compensator, timing recovery, the MIMO filter, the frequency
estimator, the carrier-phase estimator, frame sync and the demapper in every
top-level test. Each starts again at the first block start after a datapath
reset. A beat of another set inside a block fails the test.

15.4.1 Automatic acquisition
----------------------------

Every traffic test runs the receiver the way it is meant to run. The testbench
writes PS_MODE, PS_RING and PS_FRAME, then PSET_CMD.COMMIT, and then SEQ_CTRL
with EN alone. Every other register keeps its reset value, so the dispersion
comes from the scan. Acquisition is timed from the release of ``i_rst_n`` to
the first read of SEQ_STATUS that shows LOCKED, and the test fails when it
takes more than 2^18 symbols per polarization. SEQ_STATUS is read back to back,
so the figure is at most one transfer late. After a soft reset or LOS the
sequencer starts again by itself, and after ``i_rst_n`` the link settings are
written again. The new acquisition is timed from the release, or from the end
of the ADC gap for LOS, against the same budget.

A case that sets the plusarg SKIP_SCAN writes PS_DISP with the link
dispersion beside the link settings, waits for the commit to complete and
then writes SEQ_CTRL with EN and SKIP_SCAN, so that the sequencer starts at
TIMING on the committed value (acquisition control, section 5.5). CTRL and
every other register keep their reset values, and acquisition is timed from
the release of ``i_rst_n`` as above, the commit included.

The stimulus of a case is given in cycles at P = 16 and keeps its symbol
count at other sizes. For a KNOWN case it is the longest stimulus that a
passing run can consume: the full budget for every acquisition in the test,
the testbench limit on the noise window after each lock that waits for one,
the superframes decoded plus two, and the waits of the test itself (commits,
soft resets and the fade of top_singularity), rounded up to 500 cycles.
Random TREADY at 92 percent stretches the decode of top_backpressure by the
same ratio. An ADC gap pauses the stimulus and consumes none of it. The
watchdog of a run is the stimulus length plus 20,000 cycles. A shorter
stimulus can end a passing run early: top_acq_dgd_11p7, which locked at the
second try both from reset and after LOS, consumed about 29,000 cycles before
the end of its decode, where its stimulus used to be 24,000.

Only top_bringup follows the bring-up procedure of the section on acquisition
control. It commits the link settings with DISP_SEL set, runs the sequencer
under HOLD and forces each stage when STAGE_MET is set. HOLD also stops the
sequencer timeouts, so the testbench gives each stage its own limit in blocks
(TIMING 40, CMA CMA_BLOCKS + 128, FREQ 32, PHASE 32, FRAME 64 plus two
superframes, DD 80).

15.4.2 Stream comparison
------------------------

Once LOCKED is reached, the testbench latches the monitors until
MON_NOISE.INV_VAR is non-zero and passes that cycle to the driver script.
Beats logged before it, and the zero-LLR beats that follow it, are left out.
The testbench also marks the stretch from a reset, an ADC gap or a fade up to
the new lock (after a reset, up to the new noise window), and these beats are
left out the same way. The driver script then finds the first superframe from
TLAST and split, compares the LLR signs of every complete superframe with the
transmitted bits, superframe by superframe after each discontinuity, and
applies the model bound. A superframe whose data symbol count differs from
K (N - 1) fails the test, so a symbol lost or repeated anywhere in the chain
is caught.

A case can instead be judged on every bit from the first LOCKED on
(judge_from_lock). The testbench logs the sink cycle of each read of
SEQ_STATUS that shows LOCKED and of the read before it, and the comparison
starts at the cycle of that earlier read, without waiting for the noise
window. A zero LLR counts as a bit error. The symbols ahead of the first
whole superframe and after the last TLAST of each run are aligned to the
superframes next to them and counted as well, and a symbol that cannot be
aligned fails the case. A marked window that a later LOCKED closes ends at
the read before that LOCKED. The errors are held to the model bound.

The commit tests (top_commit_traffic, top_commit_b2b and
top_commit_soft_reset) take their bound from a model run that sees the
dispersion of the design. The testbench reads the active PS_DISP at LOCKED,
and for every commit under traffic it records the ADC beat that opened the
first block with the new set tag at the front-end input. The model compensates
the whole burst with the value read at LOCKED, and from the first sample of
each recorded beat on with the committed value, so both receivers take the
same step at the same block. Each span is filtered by overlap-save over a
window with a guard of half the delay spread on either side, which agrees
with filtering the whole burst at that value to 82 dB and keeps the model of
a ramp of 100 steps within minutes. In top_commit_soft_reset every commit comes
before the acquisition, and the model uses the value at LOCKED alone. The
specification gives no cost for a commit under traffic, so the design is held
to this bound.

A case can also ask for the bit errors of each polarization over a span of
cycles after the first LOCKED (early_cycles, given at P = 16 like the case
length). The testbench writes the cycle of the first LOCKED, and the driver
counts the errors of the symbols whose beats the sink accepted within the
span, beside the counts of the whole run. The span count takes in the
symbols ahead of the first whole superframe, aligned as the tail of the
superframe before it, which the BER leaves out. These counts are reported and
do not change the verdict.

A case with ADC gaps gives their period and their shortest and longest
length in cycles (GAP_PERIOD, GAP_SHORTEST and GAP_LONGEST). A gap opens at
the start of every period of the ADC stream, gap cycles included, and its
length steps from the shortest to the longest and round again. The driver
script writes the file beat ahead of which each gap falls to a gap file, and
the ADC BFM follows that file. The model receives the same stream. Every gap
cycle is a zero beat up to the end of dispersion compensation, and timing
recovery skips it as it skips the invalid beats of the design. After a gap
the output port flags disc on the next beat and loses no data symbol
(interface datasheet, section 4.2), so the stream of such a case is compared
across these beats, and the sink counts the data symbols of each superframe
across them too. The symbol count therefore still catches a symbol lost at a
gap. Every bit error is reported with its distance in
symbols from the disc beats on either side. The count of cycles with ADC
valid low that the testbench reports must agree with the gap file over the
beats sent.

The corrupted span of a phase step is measured from the same comparison. It
is the run of data symbols in error on either polarization that starts at
most four symbols before the step and within one pilot interval after it,
where gaps of up to three correct symbols do not end the run. It must not
exceed N - 1 data symbols, one pilot interval.

15.4.3 BER at the impairment corner
-----------------------------------

``make ber`` compares the RTL with the model at the impairment corner
(60,000 ps/nm, 40 ps DGD with a random rotation, 3 GHz, 300 kHz and 200 ppm,
N = 64, K = 16). It finds the SNR at which the model's BER is 1e-2 on the
channel of the test by six bisection steps between 10 and 14 dB, and runs the
RTL at that SNR under automatic acquisition for 60 superframes. The gap is then
read in two ways, and both must be within 0.25 dB:

* On the model curve. The SNR at which the model shows the RTL's BER is read
  from a line fitted to log BER through the model points within 1 dB of it,
  and the gap is its distance below the model's 1e-2 point. Model points are
  added below the lowest one in steps of 0.5 dB until they hold the RTL's BER,
  so this gap lies between model points. A gap read outside them is marked as
  extrapolated.
* At BER 1e-2. The RTL is run a second time, acquiring again from reset, at
  an SNR above the first by the gap on the model curve plus 0.25 dB (or
  0.25 dB below it when the RTL's BER is already under 1e-2). The SNR at which
  the RTL's BER is 1e-2 is read from the line through the two RTL points, and
  the gap is its distance above the model's 1e-2 point. The figure is marked as
  extrapolated when the two RTL BERs do not lie on either side of 1e-2.

The larger gap is printed as the gap of the corner. Both RTL runs take the
same noise draw scaled to their SNR, and a run that does not lock at either
SNR fails with no gap.

The model points above come from the block equalizer of section 15.2, which
adapts on the error of every symbol and has no matched filter. It is the
reference of the requirement and of every top-level bound, and only its gap
sets the exit status. Each corner then reports a second gap, to the
receiver's own chain in double precision at P = 16 (the matched filter of the
compensator and the adaptation with its error slots, steps, modes and
criteria), which is the chain of ``model_eq_corner_p16``. This chain decodes
the lanes given to the testbench, acquisition included, and counts the errors
of every superframe after its own LOCKED. Its SNR at BER 1e-2 is found on the
same noise draw scaled to each SNR, from runs at 10 and 14 dB and six
bisection steps between them, and is read on a line through the two points of
the last bracket. The gap to it is the RTL's SNR at BER 1e-2, read from the
two RTL points, less the chain's SNR at BER 1e-2. When the two RTL BERs do not
lie on either side of 1e-2, a third RTL run is made 0.25 dB beyond them, so
that the gap is always read between measured points. The target fails when
the chain does not reach 1e-2 within the range or the third run fails its
checks.

The two gaps are read differently. The gap to the block equalizer is the
figure of the requirement. The gap to the receiver's own chain compares the
RTL with the algorithm it implements, on the same input, so a gap there
beyond the spread of the error counts points to a defect of the RTL rather
than to a limit of the algorithm. The distance between the two references is
the cost of the receiver's algorithm against the block equalizer, and the
distance of the receiver's chain from genie detection is gated by
``model_eq_corner_p16`` (section 15.2.1).

``make ber`` with its sub-case takes about four minutes at P = 16, but the
target is kept out of ``make test`` because it fails against the
requirement.

After the impairment corner, ``make ber`` runs a sub-case on the link of
top_edge_plus (the same impairments with N = 64, K = 32 and another seed),
which acquires at P = 16. It is also run alone by ``make ber-plus``. Its
output and ``ber_gap.json`` name the plus corner and state that it does not
decide the requirement, and only the impairment corner sets the exit status
of ``make ber``.

The table gives the last run of the impairment corner at P = 16 and the
last complete run of the plus corner, which was made on an earlier tree,
before the changes to the output coupling check and the DD criterion. On the
current tree the first RTL run of the plus corner reached LOCKED after 114,048
symbols but hit the simulator's wall-clock limit of 1,800 s on a loaded
machine after 29 of its 40 superframes, so that corner gave no gap. Every gap
is read between measured points, with no extrapolation, and no third RTL run
was needed.

=========================================  ============================  ============================
Figure                                     Impairment corner             Plus corner, earlier tree
=========================================  ============================  ============================
Block equalizer SNR at BER 1e-2            11.94 dB                      11.98 dB
RTL acquisition, first point               LOCKED after 100,096 symbols  LOCKED after 100,992 symbols
RTL BER, first point                       1.39e-2 (5,034 of 362,880)    1.41e-2 (6,809 of 483,840)
Gap on the block equalizer curve           0.50 dB                       0.54 dB
Second point                               12.69 dB                      12.77 dB
RTL acquisition, second point              LOCKED after 110,976 symbols  LOCKED after 100,992 symbols
RTL BER, second point                      9.45e-3 (3,428 of 362,880)    8.62e-3 (4,171 of 483,840)
RTL SNR at BER 1e-2                        12.58 dB                      12.53 dB
Gap to the block equalizer at BER 1e-2     0.64 dB                       0.55 dB
Own chain BER at 12.312 and 12.375 dB      1.03e-2 and 9.86e-3           1.03e-2 and 9.83e-3
Own chain SNR at BER 1e-2                  12.35 dB                      12.35 dB
Gap to the own chain at BER 1e-2           0.23 dB                       0.18 dB
=========================================  ============================  ============================

Both RTL runs of the impairment corner lock and decode with no slip and no
singularity, but the corner misses the 0.25 dB limit against the block
equalizer by 0.39 dB, against 0.26 dB on the earlier tree. The plus corner
missed it by 0.30 dB on that tree. The receiver's own chain counts about 1.9
million bits per SNR. Its 1e-2 point lies 0.41 dB above the block
equalizer's at the impairment corner and 0.37 dB above it at the plus
corner, so most of the gap of the requirement is the cost of the algorithm.
The RTL lies 0.23 dB from its own algorithm at the impairment corner, up
from 0.08 dB, and so within 0.25 dB by only 0.02 dB. On the captures of
``model_eq_corner_p16`` (seed 1, 48 superframes after acquisition) the same
chain reaches BER 1e-2 at 12.38 dB, 0.89 dB from genie detection at 11.48 dB.

15.4.4 Signal error after each unit
-----------------------------------

The driver option ``--probe`` enables the stream probes, and
``dv/tb/stage_error.py`` then compares each probed stream with the reference
receiver of section 15.2 on the same channel capture. Only beats after the
first noise window are used. Each symbol stream and the matching model stage
are aligned to the transmitted symbols by a differential correlation, which
is blind to frequency and phase, and compared over the same symbols of the
burst. The figures are listed below.

=====================  ==========================================================
Figure                 Definition
=====================  ==========================================================
genie SNR              SNR against the transmitted symbols after removing one
                       frequency and the phase of a centred 64-symbol window,
                       so it excludes the carrier recovery ahead of the probe
own-phase SNR          the same, removing only the quarter turn of each pilot
                       interval (carrier-phase estimator and frame sync outputs)
rotated intervals      pilot intervals whose quarter turn differs from the first
residual clock         slope of the 2x2 clock-tone determinant of the timing output
timing wander          RMS of that phase about its slope, in symbols
model on RTL timing    genie SNR of the aligned model equalizer (below)
=====================  ==========================================================

A unit departs from the model when its genie SNR or own-phase SNR is more
than 0.25 dB below the model at the same point, the margin of the BER bound,
or when it shows more rotated intervals. The timing output is judged through
the model equalizer run on it: when that equalizer ends more than 0.25 dB
below the model, the loss lies at the timing output or ahead of it, and the
MIMO unit is charged only with the difference between that equalizer and its
own output. The order of I and Q inside a symbol field is not given by the
stream format, so both orders are read and the one that aligns is kept.

Only beats after the first noise window and after the end of the last window
marked by the testbench (a reset or LOS up to the new lock) are used. A lost
or repeated symbol moves the alignment of everything after it, so the figures
of a stream stop at the first chunk of one superframe whose offset moved, and
the moves are listed. The model stages are kept in the run folder with a
digest of the case file, the size and the model sources, and are computed
again when any of them changes.

The aligned model equalizer is the equalizer of section 15.2.1 run on the
RTL timing output from its first probed beat, at the level of the RTL
samples and with the reset register values. It takes the adaptation modes of
the RTL instead of its own mode sequence: a mode probe records every change
of the adaptation mode with its cycle, and the model enters each mode at the
first beat that the timing probe wrote in that cycle or later, OFF included,
and hold counts as ADAPT_OFF. Both are compared over the same symbols, from
the RTL's first noise window or the end of its last marked window, up to the
first change of the other adaptation controls, which the model keeps at
their reset values. A run with a reinit, or with such a change before its
noise window, has no figure, because the model does not repeat it. Its beats all carry P symbols, while
the RTL beats carry P - 1, P or P + 1, so the error slots fall on other
symbols of the same statistics.

The MIMO output may lie at most 0.1 dB below the aligned model in genie
SNR. Both see the same 10-bit samples, so only the unit's own precision and
the source of the DD error differ. The table gives the terms at ring ratio 2,
where the mean symbol power at the programmed levels is 771,000 LSB^2 of the
12-bit output, with 15 active taps and samples at 181 LSB RMS.

===============================  ======================================================  ==========
Term                             Derivation                                              Loss
===============================  ======================================================  ==========
Output rounding, 12 bits         1/6 LSB^2 against 771,000 LSB^2, 66.7 dB                under 0.01 dB
Tap rounding, 14 bits            30 taps of error 1/6 of 2^-24 each, input power 32,761  under 0.01 dB
                                 LSB^2 and gain 16 in power, 0.16 LSB^2, 67 dB
DD error rounding, 12 bits       1/6 LSB^2 beside a decision error of at least           under 0.01 dB
                                 771,000 / 100 LSB^2 at 20 dB
Tap accumulators                 16 fraction bits hold the smallest gradient exactly     none
DD error source                  excess error of the DD loop, 2 mu N Px with mu =        0.06 dB
                                 8 2^-30, N = 30 and Px = 32,761, which the different
                                 phase estimates can at most change entirely
Total                                                                                    0.1 dB
===============================  ======================================================  ==========

``make eqgap`` (outside the test lists) simulates every top-level case with
the probes at P = 16, and the clean link and the plus-edge corner
(``top_clean``, ``top_edge_plus``) at P = 128, and prints the gap of each
polarization against this bound. A case that does
not lock, has no probe files, leaves fewer than four superframes after its
last marked window or has no figure for the reasons above fails,
and so does a case whose model lies more than 0.1 dB below the MIMO output,
because a model that has not converged is no reference. The figures of this
tree are given in section 9.17.1.

The analysis has a self-check (``tb_stage_error_selfcheck``) on probe files
written from the model stages of a 14 dB link of 144,000 symbols, from 1.5
superframes after the model's LOCKED. Unchanged streams must agree
with the model within 0.15 dB at every unit, with the same residual clock.
Streams with the polarizations swapped, Q in the high half of the field,
noise for a loss of 1 dB from the MIMO output on and one symbol dropped at
the frame-sync output must read 1 dB within 0.15 dB, must name the MIMO unit
first and must list the alignment move within one superframe of the dropped
symbol. The symbol is dropped at the start of a superframe, because a
symbol dropped inside one misaligns the rest of that superframe before the
move is found, which read 0.76 dB more on the last run. On that run the MIMO,
frequency and phase outputs read 0.91 to 1.14 dB, but frame sync read 1.19
and 0.85 dB, so the self-check fails.

The analysis does not measure the front end and the dispersion compensator
on their own, because their outputs are not probed, so a loss there shows at
the timing output. Timing recovery is measured only by its residual clock,
its wander and the model equalizer on its output, since its T/2 samples carry
no symbol decision. The demapper and the output port are checked by the
stream comparison of section 15.4.2, not here, and the acquisition before the
first noise window is not measured.

With ``--decisions`` the analysis lists every data symbol of the MIMO and
frame-sync outputs that the RTL decides wrongly, with the model's error on
the same symbol, the rank of that error among the model's errors on that
polarization and the angle between the two errors. A wrong symbol whose model
error is among the largest and points the same way is one where the link's
own noise is large. A wrong symbol with a small model error points at the
RTL. The listing also gives the RTL's departure from the model on that
symbol, with its rank and the RMS departure of the span, which tells a
corrupted symbol from the tail of the RTL's own excess noise.

The clean link at the shipped size is checked unit by unit by
``top_clean_stage_p128``, which runs ``top_clean`` at P = 128 with the probes
and fails when a unit departs from the model. Two earlier builds decoded this
link with bit errors (3 and 2 in 508,032) and were run again with the probes
on the same capture. The table gives the runs, with the loss of the MIMO unit
against the model equalizer on the same timing output.

=======================================  ============  ==========  ============
Build                                    LOCKED after  Bits wrong  MIMO loss,
                                         (symbols)                 X and Y (dB)
=======================================  ============  ==========  ============
Commit drain at the compensator output   146,944       3           2.39, 2.39
Front end of 15 cycles                   204,288       2           2.53, 2.55
Whole start values of the generator      163,328       0           0.91, 1.03
This tree                                161,280       1           1.27, 1.38
This tree at P = 16 (``top_clean``)      100,992       0           0.32, 0.32
=======================================  ============  ==========  ============

In both earlier builds the timing output was within 0.12 dB of the model and
the MIMO unit was the first to depart. No unit corrupted a symbol. The wrong
decisions of the first build are symbols 112,773 and 147,331 of the burst
(superframe 53, data 760, and superframe 69, data 1514, on the Y
polarization), where the model's own errors rank 99th and 57th of 89,838 and
point within 7 and 27 degrees of the RTL's. The decoded error of the second
build (superframe 80, data 1907) has the 32nd model error of 89,712, within
3 degrees. Its listing also holds one symbol on X (superframe 95, data 1976)
that the demapper decoded correctly, with a model error ranked 5,040th and
an RTL departure of 0.32, the 8th largest of the span against an RMS of
0.10, so that symbol sits in the tail of the RTL's own excess noise rather
than apart from it. The lower SNR of the MIMO output carried these noise
peaks across a decision boundary, which is why the same symbols were wrong at
every lock time that compared them. With whole start values symbol 147,331
is compared and decodes correctly, and the listing finds no wrong decision.

This tree locks 2,048 symbols earlier and decodes 1 bit wrong, bit b1 of
symbol 150,428 of the burst (superframe 71, data 405, on the Y polarization),
with an LLR of +6 where the transmitted bit is one. The symbol is an outer
point that lies on the boundary with the nearest inner point. The listing
finds no wrong decision, because its genie gain and phase place the symbol
just on the correct side. The own-phase decisions of the phase estimator
and frame sync outputs, which keep the stream's own phase and gain, count
exactly this one symbol error on Y, and none in the model. The table gives
the figures of that symbol at each probed output, with the rank of each
error among the 89,837 to 89,839 data symbols of the compared span.

===========  =========  =======  ==========  =======  ==========  ====  ======
Output       RTL error  Rank     Model       Rank     Departure   Rank  RMS
                                 error                                  span
===========  =========  =======  ==========  =======  ==========  ====  ======
MIMO         0.447      1        0.255       146      0.208       29    0.064
Frequency    0.447      1        0.255       147      0.208       34    0.064
Phase        0.459      1        0.256       144      0.214       127   0.073
Frame sync   0.459      1        0.256       141      0.214       162   0.075
===========  =========  =======  ==========  =======  ==========  ====  ======

The model's error on the symbol points within 12 to 14 degrees of the RTL's,
so the link noise on this symbol is large and points toward the inner ring.
The RTL's departure from the model is already present at the MIMO output and
ranks 29th, so 28 symbols of the span depart further and decode correctly.
The units after the MIMO add little to it (0.214 at the frame sync output).
Over the span the MIMO output is 1.27 and 1.38 dB (X and Y) below the model
equalizer on the same timing output, and the timing output is within
0.02 dB of the model.

Most of that shortfall belongs to the adaptation algorithm rather than to the
unit. The receiver's adaptation in double precision, run on the same timing
output with the RTL's mode changes (``make eqgap``), reaches 18.99 and
18.75 dB against 18.75 and 18.67 dB for the MIMO output, a gap of 0.24 and
0.08 dB. On the wrong symbol its own error is 0.338, the 24th largest of
88,388 data symbols, within 3 degrees of the RTL's, and the RTL departs from
it by 0.110, the 1,249th largest against an RMS of 0.053.

The demapper was checked on the frame sync output of the whole superframe
with the bit-exact demapper model at INV_VAR 0x031C and an LLR shift of 0.
The tracked radii are not probed. With radii of 540 and 1,104 LSB, close to
the ring means of that output (547 and 1,097 LSB), all 6,048 LLRs of the
Y polarization agree with the model, the wrong one included, and the symbol
(194, 739) lies 403.5 LSB from the inner point and 413.4 LSB from the outer
one. No unit corrupted the symbol. As in the earlier builds, link noise was carried across a decision by a MIMO output
below the model, here 1.38 dB on Y, of which 0.08 dB is the unit's own.

The MIMO output at P = 128 stays 0.9 to 1.4 dB below the model over the
compared span, against 0.3 dB at P = 16, so ``top_clean_p128`` passes with
little margin and ``top_clean_stage_p128`` stays a known issue until the
MIMO unit meets the bound.

15.4.5 Corner cases
-------------------

Corner cases of the requirements are taken to the top level, each under
automatic acquisition from the reset values. Those of sections 15.4.5.1 to
15.4.5.5 run at P = 16, and those of section 15.4.5.6 at both sizes.

15.4.5.1 Short and long beats back to back
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The elastic stage emits P - 1 symbols after a beat of 2P - 1 samples taken
with an even fill, and P + 1 symbols after a beat of 2P + 1 samples taken with
an odd fill (section 8.7). The two follow each other only when the accumulator
wraps one way and back in consecutive beats, at the one wrap of the two in
each symbol where the on-time samples fall on odd positions of the
timing-recovery input. The model places every symbol centre on an even ADC
sample, the skew filter delays each lane by 5 samples at its reset value
(section 6.3.2) and the compensator delays by an even number of samples, so at
0 ppm the locked loop phase rests at that wrap and the detector noise carries
it across and back. top_short_long_wrap runs the clean link of top_clean at 0
ppm for 160 superframes after LOCKED. The testbench counts, on the stream
probe of the timing output, the beats of P - 1 and P + 1 symbols and the pairs
of them in consecutive valid beats, and fails without a pair. SEQ_STATUS is
read once a block during the traffic and must show LOCKED every time, frame
sync must still be locked at the end with no restart, slip or header loss, and
the driver checks the symbol count of every superframe and the BER against the
model bound. No jitter or wander was needed. top_short_long_drift runs the
same link at 4 ppm, which carries the phase through the wrap in one direction
only.

On an impaired link the wrap moves. The compensator removes the dispersion
about the centre of the band, so a frequency offset delays the signal by the
dispersion times the wavelength offset, 40.1 ps or 3.42 samples for 500 MHz
against 10,000 ps/nm. top_short_long_wrap_16db runs the link of top_rotation
without its rotation at 0 ppm (10,000 ps/nm, 10 ps, 500 MHz, 300 kHz, 16 dB)
and delays all four lanes by a further 0.581 sample in the channel, which
makes the total delay an even number of samples. The clock-tone determinant of
the model puts the result 0.0008 sample from the sample grid.
top_short_long_off_wrap is the same link without that delay.

15.4.5.2 Equalizer singularity under fast rotation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three tests look for the singularity of section 9.13 on the link of
top_singularity (20,000 ps/nm, 20 ps, 1 GHz, 300 kHz, 100 ppm, 16 dB) under a
rotation of the Jones vector. top_singularity fades out the second receiver
input for 40,000 symbols after lock, which leaves both equalizer outputs with
one input. It takes the counts at the fade start as its base, so a singularity
of the acquisition does not count, and then requires a singularity, SING with
its enable, write-one-to-clear and o_irq, LOCKED held or regained within 2^18
symbols of the fade end, and the decode after it against the model on the link
without the fade. top_singularity_acq requires the singularity during
acquisition, ahead of LOCKED, and top_singularity_track runs the rotation
alone after lock until cycle 20,000 and requires the first singularity there,
SING, and LOCKED held or regained within 2^18 symbols of that event. The
checks do not depend on the adaptation mode that follows a rebuild.

The model decodes these rotation links only on some seeds, rates and burst
lengths, so the rate was chosen on seed 21, the seed of top_singularity, on
the stimulus of each case. A name that begins with an underscore below stands
for top_singularity followed by that suffix. The model reads a BER of 0.50 at
0.5 rad/us and decodes at 0.2, 0.4, 0.55 and 0.6 rad/us (8.2e-5, 8.9e-5,
9.2e-5 and 1.0e-4 at 16 dB on the 43,500 cycles of the fade cases). Over the
25,000 cycles of _acq_rot02, _acq_rot04 and _acq_rot06 it reads 0.50, 7.7e-5
and 8.5e-5, and _acq_rot055 and _track_rot055 keep the 43,500 cycles, over
which it decodes 0.55 rad/us and not over 25,000 cycles (0.50). On seed 51 it
reads 5.0e-3 at 0.5 rad/us, and at 0.5 rad/us over 60 superframes it does not
decode 19 of the seeds 1 to 30 (BER 0.15 to 0.50, or no frame lock). These
model figures were computed once, outside the suite. The cases vary the rate,
the seed, the length of the fade (120,000 symbols in _long_fade) and its place
(symbols 40,000 to 88,000, over the CMA stage, in _cma_fade), as the table in
section 15.4.5.7 lists.

The singularity is reached on links that the model decodes in four runs, and
in each the receiver then fails. At 0.55 rad/us it comes after LOCKED with the
rotation alone. In _track_rot055 frame sync repairs 234 slips after LOCKED,
the first singularity comes 9,108 cycles after LOCKED, SING passes its checks
and the sequencer stays in LOCKED, but no superframe is delivered whole in the
next 8,336 cycles. In _rot055 the same stretch gives five singularities and
the loss of frame lock before the fade. In _acq_rot04 one singularity comes in
CMA, and in _rot06 two come in the acquisition that follows the fade, and
neither run locks within 2^18 symbols. No singularity came within a fade in
any run. In the fade the output coupling check of section 9.15 holds
ERROR_POWER at 65,535 and the DGD analysis of the monitors reads the taps as
non-singular, so the two outputs take one input while the determinant of their
DC response stays above the threshold.

top_singularity_burst runs the link of top_rotation (seed 51), which both the
model and the receiver decode at 0.5 rad/us, and changes only the rotation
rate after LOCKED. The testbench takes the counts 2 blocks ahead of the burst
as its base and then requires a singularity, SING with its enable,
write-one-to-clear and o_irq, ERROR_POWER at 65,535 after a rebuild in RDE or
DD and below it again (the recovery of section 9.13.1), and LOCKED with frame
sync locked by cycle 26,400, which leaves 2^18 symbols from the end of the
burst. After 16 more blocks it compares 20 superframes with no slip, header
loss or further singularity. The beats from the burst start to that point are
left out of the comparison. The bound counts the model on the same stimulus
over the superframes that the design was compared on (case field
bound_frames), because over the whole burst the model reads 2.2e-2 with the
spin and about 5e-3 outside it.

A singularity needs both outputs on one source, and the decision-directed
loop of LOCKED does not go there under rotation. The table lists the rotation
profiles that were run on this link with the BER check off, each starting at
symbol 144,000 (cycle 9,000, LOCKED at 6,312) and returning to 0.5 rad/us,
with cycles counted from the burst start. None raised a singularity. Only the
spins of 1,000 rad/us took frame lock away and sent the equalizer back to RDE
through FRAME, and in every run the outputs separated again. The case keeps the 16,000-symbol spin, which is far
beyond any fibre and is there only to bring back blind adaptation under
rotation after lock.

=============================================  ==============================================
Burst                                          Receiver
=============================================  ==============================================
3 rad/us for 42,667 symbols                    no slip, LOCKED held
20 rad/us for 10,667 symbols                   30 slips, LOCKED held
50 rad/us for 42,667 symbols                   4 slips, LOCKED held
100 rad/us for 4,267 symbols                   9 slips, LOCKED held
300 rad/us for 85,333 symbols                  593 slips, LOCKED held
0.797 rad in 34 symbols, or 0.77 or 0.785      one slip, LOCKED held
rad in one symbol
0.797 rad in 34 symbols, then no rotation for  one slip, LOCKED held
32,000 symbols
1,000 rad/us for 16,000 symbols (the case)     frame lock lost 824 cycles into the spin,
                                               regained in FRAME at 1,624, LOCKED at 2,744
The same at 13 dB                              frame lock lost at 824, regained at 1,624,
                                               LOCKED at 3,256
1,000 rad/us for 6,000, 10,000, 12,000 or      frame lock lost at 824, LOCKED again at
24,000 symbols                                 1,688 to 2,744
The case on seeds 1 to 5 and 22 of the same    frame lock lost at 824, LOCKED again at
link (model decode not computed)               2,712 on seed 3, FRAME timed out and LOCKED
                                               at 11,192 on the others
1,000 rad/us for 32,000 symbols                frame lock lost at 824, regained at 3,992,
                                               LOCKED at 4,600
1,000 rad/us for 85,333 symbols                FRAME timed out, restart from SCAN, LOCKED
                                               at 11,192
1,000 rad/us for 80,000 symbols, then 5        restart from SCAN with CMA at 5 rad/us,
rad/us for 96,000                              LOCKED at 11,256
1 rad/us for 42,667 symbols on the link of     no slip, LOCKED held
top_commit_ramp_137 (20 ps, seed 26)
=============================================  ==============================================

15.4.5.3 Switch to QPSK at low SNR
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ring tracker splits the magnitudes at their mean, so one ring seen in ring
8QAM mode keeps a class ratio that the noise sets. In the reference model it
is 1.32 at 12 dB and 1.20 at 16 dB against a RING_MIN of 1.25 (section 10.7),
so at low SNR a QPSK signal in ring 8QAM mode does not collapse the threshold,
and it is the switch to QPSK mode that sets the threshold to zero.
top_qpsk_switch covers that path at 9 dB. The QPSK link is received in ring
8QAM mode for 160 blocks, as after a switch of the transmitter that software
has not yet followed, then PS_MODE.QPSK is committed. Once COMMIT_DONE is set,
CPE_STATUS must read COLLAPSE low and THRESH zero, no COLLAPSE event may
follow, and the receiver must lock again and decode within the model bound
without a slip. top_qpsk_collapse_16db runs the same sequence at 16 dB, where
the class ratio of the model lies below RING_MIN. It requires the COLLAPSE
event, CPE_STATUS.COLLAPSE set with a non-zero threshold, the interrupt with
its enable, write-one-to-clear and o_irq, and the testbench cover point
c_top_collapse, which counts the rises of o_irq while COLLAPSE is the only
enabled source. The switch must then clear the flag and the threshold as at 9
dB.

15.4.5.4 Dispersion change under traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A commit made in DD moves the compensator in steps of CD_RAMP.STEP (section
5.9). top_commit_ramp_137 and the other ramp tests move it away from a fixed
link, so the MIMO taps must absorb the whole change, which 15 taps cannot do
for 2,000 ps/nm (top_commit_ramp_2000). On a line the dispersion changes
because the link changes, and software follows it. top_commit_ramp_2000_link
runs the link of top_commit_ramp_137 (20,000 ps/nm, 20 ps, 1 GHz, 300 kHz,
100 ppm, 16 dB, seed 26) with 2,000 ps/nm added over time in the channel
(section 15.1). The added value rises linearly at 10 ps/nm per 1,088 cycles,
the step period of the ramp at the reset values of CD_RAMP (17 blocks), from
symbol 217,760 to symbol 3,699,360. The rise starts half a step period ahead
of the first step, so the compensator stays within half a step of the link
apart from the offset that the scan leaves.

The sequencer acquires from reset, and at cycle 14,000 the testbench commits
the scanned value plus 2,000 ps/nm. The checks are those of
top_commit_ramp_137: RAMP set and no COMMIT_DONE after the first step,
COMMIT_DONE and the active value at the end, one set change per step at
every stream (200), no set mixed in a block (the set assertions), no slip or
header loss, no corrupted span over one pilot interval anywhere in the
compared stream, and the BER of the whole stream within the bound of the
model that compensates with the same values from the same ADC beats. The
driver prints the range of the link dispersion minus the compensator's from
the first step on.

15.4.5.5 Mode change under traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The qpsk flag of TUSER gives the mode in which the symbols of its beat were
demapped, and in QPSK mode both b2 fields of a slot are zero (interface
datasheet, section 4.2). top_qpsk_traffic acquires a ring 8QAM link at ratio
2 and 22 dB (700 ps/nm, random input polarization, seed 41) with SKIP_SCAN,
decodes four superframes and then commits PS_MODE.QPSK under traffic. Once
COMMIT_DONE is set it commits ring 8QAM again. The transmitter keeps ring
8QAM throughout, so the symbols of the QPSK interval are not compared, but
the sink goes on counting the data symbols of every superframe across both
switches.

The driver checks the mode of every beat from the first noise window on. A
beat flagged QPSK must have every b2 field zero, and at least one beat must
be flagged QPSK. A slot of a beat flagged ring 8QAM whose two b2 fields are
zero while a b0 or b1 field is not was demapped in QPSK. Ring 8QAM at 22 dB
gives such a slot only for a symbol within a fraction of an LSB of the b2
boundary on both polarizations at once, so this rule is applied to the 64
beats on either side of each change of the flag. The stream from the first
write up to 16 blocks after the switch back, or after a new lock should the
switch take lock away, is left out of the comparison. The rest is held to
the model bound, with no slip or header loss after that point. The radii and
the noise scale that the demapper uses are not visible at the ports, so its
LLRs are not compared with the model's demapper symbol by symbol.

15.4.5.6 Convergence at the shipped size
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At P = 128 the adaptation has one error slot in 16 symbols, and an output can
converge too late for acquisition to end within 2^18 symbols per polarization
(2,048 cycles), or LOCKED can come before both outputs decide well. The
converge cases hold each link to both requirements. The sequencer acquires
from reset with EN (and SKIP_SCAN where given), LOCKED must come within the
budget, and every bit from LOCKED on is judged against the model bound
(section 15.4.2), a zero LLR counting as an error. Each link runs at P = 16
(top_converge_NAME) and at P = 128 (top_converge_NAME_p128).

The table lists the links, giving the dispersion, DGD, frequency offset,
linewidth and clock offset where they are not zero. The input polarization is
random with the seed of the case.

=========  ==============================  ===========================================  ====  =====  =========
NAME       Frame                           Link                                         Seed  Es/N0  Start
=========  ==============================  ===========================================  ====  =====  =========
1p52_neg   ring 8QAM, 97/64, N 64, K 32    -341 ps/nm, 187 MHz, 23 ppm                  3     22 dB  SKIP_SCAN
1p52_pos   ring 8QAM, 97/64, N 64, K 32    897 ps/nm, -120 MHz, -25 ppm                 1     22 dB  SKIP_SCAN
scan_40db  ring 8QAM, 2.0, N 64, K 32      -665 ps/nm, -249 MHz, 100 kHz, 50 ppm        4     40 dB  scan
qpsk_k39   QPSK, N 128, K 39, LLR_SHIFT 7  2,846 ps/nm, 2 ps, 220 MHz, 100 kHz, 10 ppm  1     16 dB  SKIP_SCAN
qpsk_k10   QPSK, N 128, K 10, LLR_SHIFT 7  451 ps/nm, 3 ps, 51 MHz, 100 kHz, 2 ppm      1     16 dB  SKIP_SCAN
=========  ==============================  ===========================================  ====  =====  =========

With SKIP_SCAN the link dispersion is programmed and committed with the link
settings before EN (section 15.4.1). Without it the link settings alone are
committed and the scan finds the dispersion.

15.4.5.7 Results
~~~~~~~~~~~~~~~~

The table gives the last run of each test at P = 16. A name that begins with
an underscore stands for top_singularity followed by that suffix.

=========================  ======  ==============================================================
Test                       Status  Last run
=========================  ======  ==============================================================
top_short_long_wrap        GATE    LOCKED after 100,992 symbols, 132 beats of P - 1 and 132 of
                                   P + 1, 8 pairs back to back, LOCKED in every read, no slip,
                                   no bit error in 1,935,360 (model none)
top_short_long_drift       KNOWN   one beat of P - 1 and two of P + 1, none back to back
top_short_long_wrap_16db   KNOWN   LOCKED after 100,992 symbols, 90 beats of P - 1 and 89 of
                                   P + 1, 2 pairs back to back, LOCKED in every read, no slip,
                                   BER 1.20e-4 against a bound of 8.6e-5 (232 errors, 205.3
                                   allowed)
top_short_long_off_wrap    KNOWN   no beat of P - 1 or P + 1 in 160 superframes
top_singularity            KNOWN   no bound (model BER 0.50), LOCKED after 126,080 symbols with
                                   one singularity in acquisition, none from the fade start,
                                   not LOCKED again within 2^18 symbols of the fade end
_seed51 (0.5 rad/us)       KNOWN   LOCKED after 100,992 symbols, no singularity from the fade
                                   start, frame lock lost 1,168 cycles into the fade, not LOCKED
                                   again within 2^18 symbols of its end
_long_fade (seed 51)       KNOWN   no singularity in the fade, MON_DGD.VALID set in all 238
                                   reads, ERROR_POWER at 65,535 from 612 cycles into it, LOCKED
                                   again 81,280 symbols after its end
_rot02, _rot04             KNOWN   not LOCKED from reset, CMA timed out
_rot055                    KNOWN   LOCKED after 109,440 symbols, five singularities after
                                   LOCKED and ahead of the fade, frame lock lost before it,
                                   none from the fade start
_rot06                     KNOWN   LOCKED after 100,992 symbols, frame lock lost before the
                                   fade, two singularities in the acquisition after it, not
                                   LOCKED again within 2^18 symbols
_acq_rot02                 KNOWN   not LOCKED from reset, no singularity
_acq_rot04                 KNOWN   not LOCKED from reset, one singularity in CMA 15,364 cycles
                                   after reset
_acq_rot055, _acq_rot06    KNOWN   LOCKED after 109,504 and 101,056 symbols, no singularity
_acq_s3, _acq_s7           KNOWN   LOCKED after 238,272 symbols and not LOCKED, no singularity
_acq_s22, _acq_s51         KNOWN   LOCKED after 109,504 and 101,056 symbols, no singularity
_cma_fade_s22, _s51        KNOWN   not LOCKED from reset, no singularity
_track_rot055              KNOWN   LOCKED after 109,440 symbols, 234 slips, first singularity
                                   9,108 cycles after LOCKED, SING checks pass, LOCKED held,
                                   no superframe delivered in the next 8,336 cycles
top_singularity_burst      KNOWN   LOCKED after 100,992 symbols, spin of 1,000 rad/us from
                                   cycle 9,000, frame lock lost 824 cycles into it, 55 slips
                                   and one header loss, LOCKED again after 2,744 cycles, no
                                   singularity
top_qpsk_switch            GATE    no collapse in 160 blocks (threshold 722), threshold zero and
                                   collapse low after the switch, LOCKED 102,720 symbols after
                                   it, BER 3.45e-3 against a bound of 3.92e-3, no slip
top_qpsk_collapse_16db     GATE    collapse 4,448 cycles after EN (CPE_STATUS 0x03A30003,
                                   threshold 931), cover point hit once, threshold zero and
                                   collapse low after the switch, LOCKED 99,968 symbols after
                                   it, no bit error in 241,920 (model none)
top_commit_ramp_2000_link  GATE    LOCKED after 100,992 symbols with the scan at 19,865 ps/nm,
                                   200 steps of 10 ps/nm every 1,088 cycles, 3,385 blocks from
                                   COMMIT to done, the link 130 to 140 ps/nm above the
                                   compensator, 200 set changes at every stream, no slip or
                                   header loss, longest corrupted span 3 data symbols, BER
                                   1.11e-4 against a bound of 1.30e-4 (2,332 errors in 1,732
                                   superframes, 2,876.0 allowed)
=========================  ======  ==============================================================

15.5 Tests and status
=====================

The table lists every test, what it checks and its bound. Status is the
result of the last run of the line. KNOWN marks a listed known issue, and
a failing GATE line fails the regression.

.. list-table::
   :header-rows: 1
   :widths: 22 46 18 14

   * - Test
     - Checks
     - Bound
     - Status
   * - model_channel
     - header and pilot sequences, labels, back-to-back EVM, dispersion round
       trip and spread, dispersion in time against a full-length filter at each
       block's value, rotation angle across rate steps, DGD from the Jones
       matrix, noise level, phase-noise
       variance, resampler, lane offsets, IQ gain and angle, transient gain,
       lane skew, the unmixed channel, the symbol-rate channel, ADC range and
       RMS, lane file order
     - as stated in each check
     - GATE, pass
   * - model_receiver_edges
     - model decode at the range edges, DGD 11.7 and 35.2 ps at 45 degrees,
       ring ratios 1.5 and 3.0, QPSK, pi/2 step at a pilot; clock and offset
       estimates
     - errors at most 4 genie + 10 at 18 dB
     - GATE, pass
   * - model_ramp_step_p16
     - the receiver's adaptation of the model on the link of top_commit_b2b,
       the compensator stepped up and back by the reset CD_RAMP.STEP six
       times in DD, output SNR over the 4,096 symbols before and after each
       step
     - at most 0.25 dB lost
     - GATE, pass: 0.18 dB at 10 ps/nm (0.66 dB at 20 ps/nm)
   * - model_cpe_chain
     - carrier phase of the model chain against the phase estimator model at
       ring ratios 1.5 and 2.0 and in QPSK at 16 dB; stage 2 decisions of the
       ring rule that differ from the nearest point (2,331 of 40,000 at ratio
       1.5, 233 at ratio 2.0)
     - 1e-9 turn
     - GATE, pass
   * - model_ber_bisection
     - SNR at BER 1e-2 of model and genie by bisection, full impairments
     - gap at most 1.0 dB
     - GATE, pass
   * - model_fe_exact
     - FIR table, pass-through, fractional delay, DC, Gram-Schmidt and AGC
       convergence, block power
     - as stated in each check
     - GATE, pass
   * - model_mimo_exact
     - centre spike, random taps against a convolution for several tap counts
       and offsets
     - exact
     - GATE, pass
   * - model_demap_exact
     - LLRs against double-precision max-log, range, QPSK b2, settings per
       symbol against one symbol at a time, zero scale, slot packing
     - one LSB
     - GATE, pass
   * - model_cd_reference
     - pass-through at zero dispersion, CD_SCALE reset value, overlap-save
       framing against full-length filtering at plus and minus 60,000 ps/nm
     - 35 dB
     - GATE, pass
   * - model_outport_packing
     - symbol order, full beats except at a gap or a mode change, flushed
       beats, one mode per beat, disc after a gap and not after a mode change
     - exact
     - GATE, pass
   * - model_edge_links_p16
     - the edge links of top_edge_* and top_acq_corner_* decoded by the
       receiver's own chain (matched filter, adaptation at P = 16) against
       the bound of each test, the chain without the matched filter printed
     - model bound and count allowance
     - KNOWN, 1.25e-2 to 1.32e-2 against 1.16e-2 to 1.23e-2 (15.2.2)
   * - tb_bfm_selftest, tb_bfm_selftest_verilator
     - APB, ADC and AXI4-Stream BFMs in both simulators
     - exact
     - GATE, pass
   * - tb_ber_check_selftest
     - the stream comparison on synthetic beat logs: clean, flipped LLRs, a
       dropped beat with and without its disc flag, zero-LLR beats ahead of
       the first noise window ending inside a superframe, a marked window
       inside the stream, corrupted spans from an error map, slip spans of the
       slip run among random wrong decisions, a slip of two pilot
       intervals cut by eight wrong decisions, which must stay one span, a
       beat of the other mode at each of two changes of the qpsk flag, and
       the errors of each polarization over a span of cycles, the symbols
       ahead of the first whole superframe included
     - exact
     - GATE, pass
   * - tb_stage_error_selfcheck
     - the signal-error analysis of section 15.4.4 on synthetic probe files:
       agreement with unchanged model stages, a known 1 dB loss from the MIMO
       output on, a polarization swap, both I and Q orders and a dropped
       symbol
     - 0.15 dB, exact order and move
     - GATE, pass
   * - top_registers
     - reset values, read-write, read-only and hole PSLVERR, wait states per
       window, PSTRB, sign extension, staging refused while PENDING, commit,
       ADC_GAP, W1C and o_irq (449 checks), no set mixed in a block
     - exact
     - GATE, pass
   * - tb_top_verilator_accept
     - Verilator accepts tb_top with the whole design at P = 16
     - no error
     - GATE, pass
   * - top_registers_verilator
     - top_registers built in Verilator from a random start, with the
       assertions held off for the first four reset cycles because Verilator
       starts the ``$past`` values at random too
     - exact
     - GATE, pass
   * - top_reset_access
     - soft reset and i_rst_n each alone with samples flowing, scan and
       snapshot reads refused in the soft reset and accepted in the first
       cycle after it, registers kept or reset, PREADY and TVALID low in
       reset, first-cycle read and write after i_rst_n
     - exact
     - GATE, pass
   * - top_bringup
     - the bring-up procedure: link committed with DISP_SEL set, sequencer
       under HOLD, each stage forced on STAGE_MET, then decode of a clean
       signal at 20 dB
     - model bound
     - KNOWN, FREQ not met within 32 blocks
   * - top_clean
     - decode of a clean signal at 20 dB under automatic acquisition
     - 2^18 symbols, model bound
     - KNOWN, LOCKED after 101,184 symbols and every check passes, but a
       DUT assertion fails (15.7)
   * - top_edge_plus, top_edge_minus, top_edge_mixed_a, top_edge_mixed_b
     - decode at plus and minus 60,000 ps/nm, 3 GHz and 200 ppm in four
       sign combinations, 300 kHz, 40 ps DGD with a random rotation, 12 dB;
       no slip, header loss or drop
     - 2^18 symbols, model bound
     - KNOWN, every link LOCKED at the first attempt with no slip,
       top_edge_plus, _mixed_a and _mixed_b after 100,928 to 101,440 symbols
       with BER 1.34e-2 to 1.42e-2 against bounds of 1.16e-2 to 1.19e-2,
       top_edge_minus after 140,736 symbols and three rebuilds with BER
       2.41e-2 against 1.20e-2 (15.2.2)
   * - top_edge_plus_p128
     - top_edge_plus at the shipped P = 128, acquisition from reset and decode
     - 2^18 symbols, model bound
     - KNOWN, still in CMA when the budget ends
   * - top_rotation
     - decode under a polarization rotation of 0.5 rad/us
     - 2^18 symbols, model bound
     - GATE, pass: LOCKED after 97,088 symbols, BER 1.23e-3 against a bound
       of 5.3e-3, which the rotation makes loose (15.7)
   * - top_ratio_1p5, top_ratio_3p0
     - decode at ring ratios 1.5 (N 32, K 8) and 3.0 (N 256, K 64) (DR-02)
     - 2^18 symbols, model bound
     - GATE, pass: top_ratio_3p0 LOCKED after 164,544 symbols, BER
       3.97e-4 against a bound of 3.96e-4 (466 errors, 531 allowed);
       top_ratio_1p5 LOCKED after 98,432 symbols with no slip, BER 3.16e-4
       against a bound of 2.73e-4 (95 errors, 110 allowed). Before the model
       chain took the phase estimator's ring-aware stage 2, the ratio 1.5
       bound was 2.16e-4 (90 errors allowed)
   * - top_ratio_2p45_short_s1 to _s3, top_ratio_3p0_short,
       top_ratio_2p45_short_s1_p128 and _s2_p128
     - acquisition from reset with SKIP_SCAN on the committed dispersion and
       decode at 22 dB with a random input polarization, N 32 and K 8 at ring
       ratio 2.45 (within 1,000 ps/nm and 200 MHz), and N 32 and K 14 at 3.0
       (15.4.1)
     - 2^18 symbols, model bound
     - GATE, fail: in CMA with ERROR_POWER at 65,535 until its timeout and
       again after the restart, not LOCKED within the budget at either size
       (model without error). The link of _s1 with N 64 and K 32 locks after
       4,992 cycles at P = 16
   * - top_ratio_1p52_s1_p128 to _s4_p128
     - acquisition from reset with SKIP_SCAN on the committed dispersion and
       decode at 22 dB, ring ratio 1.52, N 64 and K 32, within 2,000 ps/nm,
       300 MHz and 30 ppm, random input polarization; errors of each
       polarization over the first 250 cycles after LOCKED reported (15.4.2)
     - 2,048 cycles, model bound
     - GATE, fail: LOCKED after 1,012 to 1,320 cycles, then 3, 11, 93 and 102
       bit errors against one allowed (model without error), all within 250
       cycles of LOCKED and mostly on one output
   * - top_converge_1p52_neg, _1p52_pos, _scan_40db, _qpsk_k39 and _qpsk_k10
     - acquisition from reset and decode of every bit from LOCKED on, zero
       LLRs counted as errors, on the links of section 15.4.5.6
     - 2^18 symbols, model bound
     - GATE, pass: LOCKED after 4,896 to 6,312 cycles, no bit error or zero
       LLR after it (model without error)
   * - top_converge_1p52_neg_p128 to _qpsk_k10_p128
     - the same links at P = 128
     - 2,048 cycles, model bound
     - KNOWN, fail: _1p52_neg and _1p52_pos time out in DD (entered after
       1,220 and 1,156 cycles) and start again at TIMING, and _scan_40db
       times out in CMA with ERROR_POWER at 65,535 and starts again at SCAN,
       none of them LOCKED within the budget. _qpsk_k39 and _qpsk_k10 lock
       after 1,096 and 1,056 cycles with 12 and 42 zero LLRs in the first 50
       cycles after LOCKED and no other error
   * - top_qpsk
     - decode in QPSK mode at 12 dB, minus 60,000 ps/nm, 40 ps, 3 GHz and
       minus 200 ppm (DR-02)
     - 2^18 symbols, model bound
     - KNOWN, LOCKED after 86,336 symbols, BER 2.08e-4 against a bound of
       1.25e-4 (15.7)
   * - top_acq_dgd_11p7, top_acq_dgd_35p2
     - acquisition from reset and from the end of a 12-block ADC gap (LOS) at
       DGD 11.7 and 35.2 ps with principal states at 45 degrees (DR-01), then
       decode
     - 2^18 symbols each, model bound
     - KNOWN, top_acq_dgd_11p7 LOCKED after 185,792 symbols from reset and
       183,936 from the end of LOS, each at the second try, its own checks
       pass, BER 5.1e-4 against a bound of 1.5e-4; top_acq_dgd_35p2 not
       LOCKED from reset in the last run (FREQ ended in a restart from SCAN
       twice, and the third try was in CMA when the budget ended), so LOS is
       not measured (15.7)
   * - top_acq_corner_plus, top_acq_corner_minus, and both with _p128
     - the same at the corners of the range (DR-07): plus 60,000 ps/nm,
       3 GHz, 200 ppm with N 256 and K 64, and minus 60,000 ps/nm, 3 GHz,
       200 ppm with N 32 and K 8, both with 40 ps, 300 kHz and 12 dB, at
       P = 16 and at the shipped P = 128. The path from LOS is reached only
       after a lock from reset, and it fails as not measured otherwise.
     - 2^18 symbols each, model bound
     - top_acq_corner_minus GATE, LOCKED after 114,048 symbols from reset and
       99,648 from the end of LOS, BER 1.23e-2 against 1.18e-2, within the
       count allowance of its 19,344 bits; top_acq_corner_plus KNOWN, LOCKED
       after 115,200 and 123,520 symbols, BER 1.38e-2 against 1.23e-2
       (15.2.2); top_acq_corner_plus_p128 not LOCKED from reset on the last
       tree (15.7)
   * - top_acq_clean_p128
     - acquisition from reset and from the end of a 12-block ADC gap (LOS) on
       the clean link of top_clean at the shipped P = 128, then decode
     - 2^18 symbols each, model bound
     - KNOWN, LOCKED after 146,944 symbols from reset, then the run reached
       the simulator's wall-clock limit of 30 minutes on a loaded machine, so
       LOS is not measured
   * - top_freq_window_p128
     - top_clean at P = 128 with tb_freq_window on, so that FREQ_EST must wait
       until the timing detector window holds the scanned dispersion alone,
       then decode
     - 34 cycles after the set change at the timing input, 2^18 symbols,
       model bound
     - GATE, FREQ_EST 39 cycles after the change, LOCKED after 165,376
       symbols; with the handover on the timing output tag it came after 17
       cycles and the check failed
   * - top_backpressure
     - random TREADY at 92 percent, every drop followed by a disc beat
     - model bound
     - KNOWN, LOCKED after 232,448 symbols at the second try (FREQ ended
       the first in a restart from SCAN), 44 drops with 44 disc beats, BER
       2.7e-2 against a bound of 1.1e-4, symbols in error falling from 960 to
       1 per superframe over the 40 compared; the same run with TREADY high locks
       at the same cycle and decodes at 4.1e-2 (15.7)
   * - top_fifo_full
     - TREADY low for 400 cycles: drops, DROP status and interrupt, disc beat,
       TVALID held (DR-11)
     - exact
     - GATE, pass
   * - top_los_tready_low
     - LOS from an ADC gap with TREADY low, LOS_ENTER and LOS_EXIT, presented
       beat held, re-acquisition, disc beat (DR-11)
     - 2^18 symbols
     - KNOWN, LOCKED after 100,992 symbols from reset and 101,056 from the
       end of LOS, its own checks pass, BER 1.4e-3 against a bound of
       1.1e-4 (103 errors, 17.9 allowed), with 72 symbols in error in the
       two superframes after the first LOCKED and 3 in the four after LOS
       (15.7)
   * - top_soft_reset_tready
     - soft reset with TREADY low: beat held, registers kept, scan and
       snapshot reads refused, first-cycle scan read after the release,
       re-acquisition (DR-11)
     - 2^18 symbols, exact
     - KNOWN, LOCKED after 100,992 symbols from reset and 100,864 after the
       soft reset, its own checks pass, BER 6.9e-4 against a bound of
       1.1e-4 (50 errors, 17.5 allowed), with 33 symbols in error in the two
       superframes after the first LOCKED and 5 in the four after the soft
       reset (15.7)
   * - top_reset_mid_traffic, top_reset_mid_traffic_long,
       top_soft_reset_mid
     - i_rst_n alone and soft reset alone in traffic, an APB access in the
       first cycle after each release, registers reset or kept,
       re-acquisition and decode over 4 superframes after the new lock (40
       in top_reset_mid_traffic_long)
     - 2^18 symbols, exact
     - top_reset_mid_traffic KNOWN: LOCKED after 100,992 symbols from reset
       and 100,400 after the reset in traffic, every stage entered within
       37 cycles of its entry from reset, BER 3.17e-4 against a bound of
       1.14e-4 (23 errors, 17.9 allowed), 16 of the 17 symbols in error in
       the 4 superframes after the new lock, where the model makes 8 against
       a mean of 2.6 and the MIMO output reads 15.57 and 15.32 dB against
       15.67 and 15.66 dB for the model equalizer on the same timing output
       (15.65 and 15.57 against 15.71 and 15.72 dB over the next 36
       superframes). top_reset_mid_traffic_long GATE, pass: the same link
       and reset, BER 1.38e-4 (70 errors, 81.9 allowed). top_soft_reset_mid
       GATE, pass: LOCKED after 100,992 and 100,032 symbols, BER 1.24e-4
       against a bound of 1.29e-4 (9 errors, 19.6 allowed) (15.7)
   * - top_slip_at_pilot
     - pi/2 transmit phase steps exactly at pilots at plus 3 GHz and
       60,000 ps/nm; slip counted and raised, corrupted span from the LLR
       stream
     - span at most one pilot interval, model bound
     - KNOWN, LOCKED after 88,576 symbols, both steps repaired with no data
       symbol in error and two slips counted, BER 5.8e-4 against a bound of
       2.7e-4 from errors away from the steps (15.7)
   * - top_singularity, top_singularity_seed51, top_singularity_long_fade,
       top_singularity_rot02, _rot04, _rot055 and _rot06
     - a fade of one receiver input under a rotation of 0.5 or 0.2 rad/us
       after lock: singularity counted and raised from the fade start, lock
       held or regained, decode after it against the model without the fade.
       No figure is specified for the recovery, so it is held to the
       acquisition budget from the end of the fade (15.4.5).
     - 2^18 symbols, model bound
     - KNOWN, no singularity counted from the fade start in any of them; on
       seed 21 at 0.5 rad/us the model does not decode the link (15.4.5)
   * - top_singularity_acq_rot02, _rot04, _rot055 and _rot06,
       top_singularity_acq_s3, _s7, _s22 and _s51,
       top_singularity_cma_fade_s22 and _s51
     - a singularity counted and raised during acquisition under rotation,
       with or without a fade over the CMA stage, then LOCKED and decode
     - 2^18 symbols, model bound
     - KNOWN, one singularity in _acq_rot04, which does not lock, none in
       the others (15.4.5)
   * - top_singularity_track_rot055
     - rotation of 0.55 rad/us alone after lock: a singularity counted and
       raised, LOCKED held or regained, decode after it
     - 2^18 symbols, model bound
     - KNOWN, singularity and SING pass, LOCKED held, no superframe
       delivered afterwards (15.4.5)
   * - top_singularity_burst
     - a spin of the rotation after lock on the link of top_rotation: a
       singularity counted and raised, the recovery of the rebuilt output,
       frame lock and LOCKED again, then decode with no slip, header loss or
       further singularity (15.4.5)
     - 2^18 symbols from the end of the spin, model bound on the compared
       superframes
     - KNOWN, frame lock lost and regained, LOCKED again 2,744 cycles after
       the spin start, no singularity (15.4.5)
   * - top_short_long
     - 30 ppm at 14 dB, P - 1 and P + 1 beats back to back out of timing
       recovery while locked; no symbol lost or repeated at the output
     - exact count, model bound
     - KNOWN, not LOCKED, FRAME and then FREQ ended in a restart from SCAN
       (15.7)
   * - top_short_long_wrap
     - the clean link at 0 ppm, where the loop phase rests at the wrap of the
       elastic stage: P - 1 and P + 1 beats back to back on the timing
       output, LOCKED in every read of SEQ_STATUS during the traffic, frame
       lock held, no restart, slip or header loss (15.4.5)
     - exact count, model bound
     - GATE, pass
   * - top_short_long_drift
     - the same at 4 ppm
     - exact count, model bound
     - KNOWN, no beats back to back (15.4.5)
   * - top_short_long_wrap_16db, top_short_long_off_wrap
     - the link of top_rotation without its rotation at 0 ppm, with and
       without a channel delay that puts the loop phase at the wrap
     - exact count, model bound
     - KNOWN, BER above the bound with the delay, no beats of P - 1 or
       P + 1 without it (15.4.5)
   * - top_short_long_step
     - the link of top_backpressure on seed 51 at 30 ppm, with the clock
       offset stepping to minus 0.75 ppm at ADC sample 228,896, after a wrap
       of the elastic stage, so that the recovered phase returns through the
       wrap slowly; P - 1 and P + 1 beats back to back while locked, no
       symbol lost or repeated at the output
     - exact count, model bound
     - KNOWN, LOCKED after 88,640 symbols in the last run, 160 superframes
       with no symbol lost or repeated and no slip, but 12 P - 1 and 12 P + 1
       beats in the traffic and none back to back, so the run fails before
       the BER check (15.7)
   * - top_commit_traffic
     - a dispersion change committed under traffic (DR-12): COMMIT_DONE, the
       active value, one set change at every stream, no set mixed in a block,
       no slip or header loss
     - exact, model bound with the same commit
     - GATE, pass: 120 ps/nm in 12 steps, 189 blocks from COMMIT to done,
       BER 1.12e-4 against a bound of 1.12e-4 (175 errors, 216 allowed);
       with steps of 20 ps/nm 193 errors and 199 allowed (15.7)
   * - top_commit_b2b
     - a second commit requested while the first is in flight (DR-09): it
       stays pending, both complete, two set changes at every stream
     - exact, model bound with the same commits
     - GATE, pass: LOCKED after 100,992 symbols, every check of its own
       passes with no slip, 24 steps of 10 ps/nm, BER 1.16e-4 against a
       bound of 1.18e-4 (316 errors in 225 superframes, 376 allowed). With
       steps of 20 ps/nm on the shorter stimulus of 35,000 cycles the BER was
       1.65e-4 (404 errors, 387 allowed), the excess in the 3 superframes
       after each step, and on that stimulus steps of 10 ps/nm gave 387
       errors with 433 allowed (15.7)
   * - top_commit_soft_reset
     - soft reset during coefficient generation and during an in-flight
       commit, each followed by a commit that must complete (DR-10), then
       acquisition and decode
     - exact, 2^18 symbols, model bound
     - KNOWN, LOCKED after 99,136 symbols from the sequencer start, every
       check of its own passes, BER 1.7e-2 against a bound of 1.3e-4, with
       542 symbols in error in the first superframe falling to 2 by the
       twenty-fifth,
       and the MIMO unit the first beyond the model (15.7)
   * - top_commit_ramp_2000_link
     - a change of 2,000 ps/nm committed in DD on a link whose dispersion
       moves with the ramp: RAMP, COMMIT_DONE at the end only, the active
       value, 200 set changes at every stream, no set mixed in a block, no
       slip or header loss, no corrupted span over one pilot interval
       (15.4.5)
     - exact, one pilot interval, model bound with the same steps
     - GATE, pass
   * - top_qpsk_switch
     - a QPSK link at 9 dB received in ring 8QAM mode until the ring tracker
       collapses or for 160 blocks, then switched to QPSK by a commit and
       acquired again from a restart of the sequencer. Whether the collapse
       was raised is reported, because the specification does not require it
       of a QPSK link in ring 8QAM mode. Slips and header losses are counted
       from the switch, because the ring 8QAM receiver may slip on a QPSK
       link. After the switch CPE_STATUS must read COLLAPSE low and THRESH
       zero, and no COLLAPSE event may follow (15.4.5).
     - 2^18 symbols, model bound, no slip after the switch
     - GATE, pass
   * - top_qpsk_collapse_16db
     - the same at 16 dB, where the collapse is required: COLLAPSE status
       and flag, threshold, interrupt with its enable, write-one-to-clear and
       o_irq, cover point c_top_collapse, then the switch as above (15.4.5)
     - 2^18 symbols, model bound, no slip after the switch
     - GATE, pass
   * - top_qpsk_traffic
     - a ring 8QAM link at 22 dB switched to QPSK by a commit under traffic
       and back, the qpsk flag of every beat against its b2 fields, the data
       symbol count of every superframe across both switches, and decode
       outside the switches (15.4.5)
     - exact, model bound
     - GATE, fail: the first beat flagged QPSK holds ring 8QAM symbols in
       its first 10 slots, and the first beat flagged ring 8QAM after the
       switch back holds QPSK symbols in its first 16. No bit error outside
       the switches
   * - top_interrupts
     - every interrupt source at the top with its enable, a write of 1 to the
       other bits, its write-one-to-clear and o_irq: COMMIT_DONE, ADC_GAP,
       SNAP_DONE, LOS_ENTER, LOS_EXIT, SEQ_RETRY, STAGE_MET, SEQ_LOCKED, DROP,
       SLIP and SING
     - exact
     - KNOWN, SLIP not raised, every other source passes
   * - top_adc_gaps, _p128
     - gaps of 1 to 8 and 16 cycles on noise, each length at -3 to +4 cycles
       from a block start: ADC_GAP per length, no assertion, and one block
       start per FFT_T cycles at every set checker after the gaps
     - exact, plus or minus one block
     - GATE, P = 16 passes, at P = 128 the ring tracker's block spacing
       fails (carrier datasheet, section 10.3)
   * - top_gaps_decode, _p128
     - the link of top_clean with a gap of 1 to 7 cycles every 61 cycles
       under automatic acquisition, the model taking the same gaps, compared
       across the disc beats of the gaps (15.4.2)
     - 2^18 symbols, model bound
     - KNOWN, LOCKED after 6,432 and 1,296 cycles, no symbol lost, 535 and
       89 bit errors against 1 allowed (the model decodes none), 1 to 4
       wrong symbols after nearly every gap
   * - top_los_grid, _p128
     - a window of FFT_T gap cycles (POWER_THRESH 0) or zero samples
       (POWER_THRESH 1) at -2 to +2 cycles from a block start with
       LOS_CFG.BLOCKS = 1: LOS_ENTER and LOS_EXIT for the window on the grid
       only, ADC_GAP for gap windows only, block starts on the grid
     - exact
     - GATE, fails in both builds: the gap window one cycle early declares
       LOS and the one on the grid does not
   * - top_freq_est_restart, _p128
     - SEQ_TIMEOUT0.TIMING = 1 with SKIP_SCAN on noise for 300 blocks: state
       TIMING, a FREQ_EST pulse per restart, RETRIES saturated, no assertion
     - exact
     - GATE, P = 16 passes, at P = 128 the timing-recovery assertions fail
   * - top_freq_est_writes, _p128
     - FREQ_EST written 41 times 15 cycles apart after a forced TIMING entry
       on a 40 ppm link: LOCKED within 20 blocks of the last pulse and held
       for 8 more, FREQ_DONE, TIMING criterion met
     - 20 blocks
     - GATE, P = 16 passes (351 cycles), at P = 128 the timing-recovery
       assertions fail and the loop does not lock again
   * - top_freq_est_pair_p128
     - the sequencer off and FREQ_BLOCKS 1, pairs of FREQ_EST writes 50, 51
       and 52 cycles apart: LOCKED within 20 blocks of the second, FREQ_DONE
     - 20 blocks
     - GATE, locks again after 78 to 80 cycles, but each pair fails the
       timing-recovery assertions
   * - top_freq_est_relock, _p128
     - top_freq_est_restart, then a TIMING entry on the 40 ppm link: LOCKED
       within 20 blocks
     - 20 blocks
     - KNOWN, the preloads on noise leave delta near -2,060 ppm at P = 16,
       which the relative measurement cannot bring back, and at P = 128 the
       loop locks after 294 cycles

The test top_estimates reads MON_FREQ, MON_SNR, MON_DGD, MON_CD and
MON_CD_TOTAL after MON_CTRL.LATCH, once 40 superframes have been decoded
under automatic acquisition, and compares each with the applied link. It runs
on the link of top_rotation (top_estimates) and on the clean link at 20 dB
(top_estimates_clean). Each bound is the accuracy of the estimate in section
13.6 plus the limit of the stage behind it. The frequency may differ from the
offset divided by (1 + clock ppm) by FREQ_TOL plus the conversion error, and
the DGD and total dispersion may differ from the link by 3.4 ps and 52 ps/nm
(the analysis on ideal 31-tap inverses plus the engine). The SNR must lie
between 1 dB below the channel SNR, an implementation penalty assumed at about
twice the model penalty of section 15.6, and 5/256 dB above it. The clean
link passes with the SNR 0.18 dB below the channel. The rotation link is
KNOWN because the SNR reads 1.11 dB below it in the last run. In an earlier
run, 2.24 dB below, the frame-sync output held a genie SNR of 14.4 dB and the
MIMO unit was 1.45 dB below the model equalizer on the same timing output.

The same reads are made at the corners of the range, on the link of
top_acq_corner_minus (top_estimates_corner_minus) and at the impairment corner
of ``make ber`` at 12 dB (top_estimates_corner), with no decode bound. Section
13.6 states no accuracy of the frequency or the SNR against the link, only
against the NCO word and the demapper input, so in these two cases both are
printed against the link and not checked (plusarg CARRIER_CHECKS=0). The DGD
and the total dispersion are checked with 3.4 ps and 52 ps/nm as above. The
model test model_taps_corner runs the receiver's adaptation of section 15.2.1
on the same links, with the dispersion programmed that the scan would leave
(the centre of the candidate in which the link peaks, 59,869 ps/nm in
magnitude), and applies the same two bounds to the analysis of its own taps.

The table gives the last run of each case. Frequency, SNR and total
dispersion are the errors against the link (the offset divided by 1 + clock
ppm, the channel SNR and the link dispersion), and DGD is the value read.

=============================  ==========  ========  ==========  =========  ==========  ======
Case                           Frequency   SNR       DGD read    DGD link   Total CD    Status
=============================  ==========  ========  ==========  =========  ==========  ======
top_estimates_clean            +18 kHz     -0.18 dB  0.32 ps     0 ps       +22 ps/nm   GATE
top_estimates                  -200 kHz    -1.11 dB  10.13 ps    10 ps      -2 ps/nm    KNOWN
top_estimates_corner_minus     -1,072 kHz  -1.07 dB  43.47 ps    40 ps      -61 ps/nm   KNOWN
top_estimates_corner           -1,266 kHz  -0.79 dB  11.09 ps    40 ps      +8 ps/nm    KNOWN
model_taps_corner, minus link  not read    not read  43.60 ps    40 ps      -29 ps/nm   KNOWN
model_taps_corner, corner      not read    not read  18.53 ps    40 ps      +3 ps/nm    KNOWN
=============================  ==========  ========  ==========  =========  ==========  ======

The total dispersion is within its bound at the impairment corner and, in
the model, at both corners. On the minus-corner link the RTL reads it 61 ps/nm
off against 52. The DGD is not within its bound at either corner, in the RTL
or in the model. The model's adaptation leaves its two
outputs one symbol apart on both links (a frame-sync skew of one symbol), so
its taps are not the ideal inverses for which section 13.6 states the
accuracy. The corner cases therefore stay KNOWN until the specification states
what MON_DGD must read for such tap sets. The RTL and the model read different
DGDs at the impairment corner (11.09 and 18.53 ps) from tap sets that adapted
separately, and no bound between them is specified.

15.6 Measured figures
=====================

The table gives the figures that the model tests measure.

=====================================================  ============  ======================
Figure                                                 Value         Test
=====================================================  ============  ======================
Model SNR at BER 1e-2, full impairments                12.00 dB      model_ber_bisection
Genie-phase AWGN SNR at BER 1e-2                       11.48 dB      model_ber_bisection
Model penalty against genie detection                  0.51 dB       model_ber_bisection
Overlap-save framing SQNR at +60,000 ps/nm             36.7 dB       model_cd_reference
Overlap-save framing SQNR at -60,000 ps/nm             35.8 dB       model_cd_reference
Residual with the reset CD_SCALE at 60,000 ps/nm       29.9 dB       model_cd_reference
=====================================================  ============  ======================

15.6.1 Coverage
---------------

Line and branch coverage is measured by ``make coverage``, which runs the
unit and top-level tests in Verilator as described in section 15.8.5. The
target is 90 % of lines and 90 % of branches in every unit, with every file
of the unit reached and every cover point of the test plan hit.

Verilator counts no hit for an ``if`` arm whose only statement is a
``return``, although the arm is taken, as the counts of the function and of
the ``else`` arm show. The saturation functions of the front end and the
adaptation are written that way. The coverage script therefore credits such
an arm with the executions of its ``if`` statement less those of its ``else``
arm and prints how many arms it credited.

The figures below come from one coverage folder filled by several
``make coverage`` runs on this tree, each adding to the data of the ones
before it (``--keep``), because the shared build machine was loaded at 20 to
50 runnable processes on 8 cores. Together they made all 143 runs that the
job selects, and all passed. The top-level cases are top_registers and
top_clean. mimo_adapt_center_early first failed in Verilator on a printing
fault of its testbench (below) and passed after the fix. The report over the
merged data meets every target and exits with success.

The table gives the figures per unit.

==========================  ============  ======  ============  ========  ========
Unit                        Lines         Line %  Branches      Branch %  Result
==========================  ============  ======  ============  ========  ========
Front end                   174 of 174     100.0  61 of 62          98.4  met
Dispersion compensator      244 of 245      99.6  167 of 172        97.1  met
Timing recovery             483 of 490      98.6  218 of 222        98.2  met
MIMO and adaptation         381 of 386      98.7  142 of 148        95.9  met
Carrier                     449 of 449     100.0  214 of 218        98.2  met
Frame sync                  460 of 461      99.8  168 of 176        95.5  met
Demapper and output         191 of 191     100.0  79 of 80          98.8  met
Monitors                    548 of 562      97.5  215 of 218        98.6  met
Control                     437 of 437     100.0  154 of 156        98.7  met
Common cells                33 of 33       100.0  24 of 24         100.0  met
==========================  ============  ======  ============  ========  ========

The lowest figures are the branches of frame sync (95.5 %) and of the MIMO
and adaptation (95.9 %). Both units, the coefficient generator of the
compensator and the control unit are being changed, so their figures will
move with those changes.

Packages are measured like any other file. A package that holds only types,
constants and tables has no line or branch points. The packages of control,
monitor tap analysis and timing recovery hold functions, but their functions
are called inside expressions and Verilator records no point in these files
either. These files are listed in the exclusions with that reason, so that
the check of reached files passes. The normalization shift of the detector and of the frequency
measurement is such a package function. Its search loop had its own line
and branch points while it was an ``always_comb`` block of the frequency
measurement, and has none now.

The table lists the lines and branch arms that the passing tests leave
unreached, for the files under 95 % in either figure. Only the reasons given
were worked out.

==============================  ===============  ==================================================
File                            Lines            Not reached
==============================  ===============  ==================================================
back/gsv_fs_apply.sv            88               one arm of 6
back/gsv_mon_recip.sv           171, 201         one arm of 16 and one line
back/gsv_mon_taps_resp.sv       38-46            the case items of the eighth-turn cosine table,
                                                 each of which only returns. Whether Verilator
                                                 misses their hits as it does for an ``if`` arm
                                                 of that form was not checked
carrier/gsv_carrier_rotate.sv   114              one arm of 6
carrier/gsv_cpe_window.sv       70               one arm of 16
cdc/gsv_cdc_coef.sv             102, 103, 115,   four arms of 36 and one line
                                128, 361
cdc/gsv_cdc_deframer.sv         34               one arm of 18
ctrl/gsv_ctrl_los.sv            45, 64           two arms of 8
fe/gsv_fe_agc.sv                150              AGC gain clamp at zero, not proved unreachable
mimo/gsv_adapt_error.sv         53, 54           error saturation, which needs an equalizer input
                                                 far above the AGC level
mimo/gsv_adapt_grad_taps.sv     40               gradient sum overflow
mimo/gsv_adapt_update.sv        161, 162         step saturation
mimo/gsv_adapt_xcorr.sv         102-106          five lines of the adder tree
tr/gsv_tr_jump.sv               47, 188, 194-    three arms of 34 and five lines
                                196, 197, 252,
                                253
tr/gsv_tr_loop.sv               152, 153         two lines
==============================  ===============  ==================================================

The cover points of the test plan are bound into the units in coverage
builds only. The table lists each point, what it shows and the test meant
to hit it. Every point was hit by a passing run of these runs.

======================  ============================================  =========================
Cover point             Shows                                         Test
======================  ============================================  =========================
c_fe_rho_max            Gram-Schmidt correlation held at plus 2       fe_p16_limits
c_fe_rho_min            Gram-Schmidt correlation held at minus 2      fe_p16_limits
c_fe_gain_max           Gram-Schmidt gain held at 4                   fe_p16_limits
c_fe_gain_zero          Gram-Schmidt gain held at 0                   fe_p16_limits
c_fe_agc_max            AGC gain held at 16                           fe_p16_limits
c_fe_power_full         block power saturated                         fe_p16_limits
c_fe_power_acc_full     block power accumulator saturated             fe_p16_limits
c_tr_lock_gained        lock detector asserts o_locked                tr_lock_clears_on_loss
c_tr_lock_lost          lock detector drops o_locked                  tr_lock_clears_on_loss
c_tr_short_beat         elastic stage emits P - 1 symbols             tr_chain_back_to_back
c_tr_long_beat          elastic stage emits P + 1 symbols             tr_chain_back_to_back
c_adapt_center_older    taps moved one place older                    mimo_adapt_center
c_adapt_center_newer    taps moved one place newer                    mimo_adapt_center_early
c_adapt_rebuild         singular taps rebuilt                         mimo_adapt_sing
c_adapt_reinit          taps reinitialized                            mimo_adapt_reset
c_adapt_mode_change     adaptation mode changed                       mimo_adapt_rde
c_cdc_bank_done         coefficient bank generated                    cdc_gen_p16
c_cdc_scan_done         dispersion scan finished                      cdc_scan
c_fs_lock               frame sync locks                              back_fs_r15_p16
c_fs_slip_repair        slip repaired from two pilots                 back_fs_slipat_p16
c_fs_step               phase step reported                           back_fs_slipat9_p16
c_cpe_collapse          ring tracker enters collapse                  carrier_tracker_collapse
c_cpe_recover           ring tracker leaves collapse                  carrier_tracker_collapse
c_seq_locked            sequencer reaches LOCKED                      ctrl_seq
c_seq_los               sequencer enters LOS                          ctrl_los
c_seq_los_exit          SCAN entered from LOS                         ctrl_los
======================  ============================================  =========================

The point c_adapt_center_newer is hit by mimo_adapt_center_early, whose
training errors are 3.5 symbols early, the mirror of mimo_adapt_center, so
the window offset ends at plus 2 or plus 3, and by mimo_adapt_center_newer,
whose errors are 1.5 symbols early. That case first trained 0.5 symbol early,
inside the one-symbol threshold of the centroid test, where no move is due.
At 1.5 symbols the centroid of the taps lies three taps early at c = 0, so
one move is due, and the offset ends at plus 1.

The time and memory of the job were measured on the same runs, with one or
two runs at a time on the loaded machine. The durations of the 143 runs add
up to 6,814 s, builds included. Where the processor time of a ``make
coverage`` run was taken, it was 0.67 to 1.22 times its wall time, the
higher figures where builds compiled on two threads. The longest
runs were cdc_commit (767 s), top_registers (628 s, most of it the build of
the top-level testbench), cdc_reset (575 s) and mimo_adapt_cma (359 s with
its build). 47 models were built. The peak resident memory of a run of one
test at a time was 6.7 GB, reached while the top-level testbench was built.

Before the fixes below, 37 unit tests failed in Verilator that pass in the
simulator. Thirty-six failed on their testbench and one on a difference in
how the two simulators stop at a failed assertion. Thirty-six of them
passed after the fixes, and mimo_adapt_tag_overrun passes in both
simulators since its testbench counts the failures itself. None showed an
RTL difference between the simulators. The table gives each group, its cause
and its result now.

=================================  ====================================  ==========================================
Tests                              Cause                                 Result now
=================================  ====================================  ==========================================
cdc_fft_p16_forward,               testbench: a signed member of a       members cast to ``int`` before printing
cdc_sqnr_pos_up, cdc_commit        packed struct, selected from a        in the testbench, the three pass
                                   packed array by a loop index, is
                                   printed by ``%0d`` with the
                                   neighbouring member in its upper
                                   bits
tr_ppm_plus, tr_ppm_minus,         testbench, same printing fault        same fix, all ten pass
tr_reset_mid_traffic,
tr_chain_back_to_back,
tr_lock_qpsk_12db,
tr_lock_8qam_12db,
tr_lock_loop_only, tr_centre,
tr_lock_residual_cd,
tr_lock_residual_cd_268
back_fs_r15_p16, back_fs_r30_p16,  testbench, same printing fault        same fix, all ten pass
back_fs_qpsk_p16,
back_fs_loss_p16,
back_fs_slipat_p16,
back_fs_slipmid_p16,
back_fs_noise_p16,
back_fs_fo_p16,
back_fs_reset_p16,
back_fs_longest_p16
mimo_adapt_cma,                    testbench, same printing fault        same fix, all eleven pass
mimo_adapt_cma_randinit,
mimo_adapt_reset, mimo_adapt_rde,
mimo_adapt_rde_1p5,
mimo_adapt_rde_3p0,
mimo_adapt_dd,
mimo_adapt_dd_chain,
mimo_adapt_sing,
mimo_adapt_center,
mimo_adapt_center_limit
ctrl_los, ctrl_commit_seq          testbench: the APB model assertion    the control testbench holds the
                                   ``a_ready_low_in_reset`` fires at     assertions off for the first two reset
                                   the first clock edge, because the     cycles in Verilator builds, both pass
                                   random start reaches the DUT
                                   registers and the ``$past`` values
mimo_adapt_tag_overrun             expected assertion: Verilator stops   the testbench counts the failures of
                                   at the first failed assertion, so     the row-tag property through an
                                   the run summary that the test also    action block and prints the count,
                                   looks for is never printed            and the driver raises Verilator's
                                                                         error limit for this case. Both
                                                                         simulators count 1,708 failures and
                                                                         the test passes in both
=================================  ====================================  ==========================================

15.7 Known issues
=================

The table lists the known issues of the top-level tests, as seen on the last
run of each line. The sequencer's state history is printed by every test that
waits for LOCKED.

==============================  ==============================================================
Test                            Reason
==============================  ==============================================================
acquisition, every test under   the sequencer reaches LOCKED within 2^18 symbols in some runs
automatic acquisition           (top_clean after 103,424 symbols, top_short_long 99,200,
                                top_fifo_full 189,888, top_commit_b2b 200,576) but not in
                                most. In those, CMA (RDE part) or FREQ times out and the
                                sequencer restarts from SCAN. At the corners (60,000 ps/nm,
                                3 GHz, 200 ppm, 40 ps) at 12 dB, TIMING times out after 40
                                blocks on every try. SCAN takes 2,560 cycles (40 blocks).
decode after LOCKED             the BER is far above the model bound: top_commit_soft_reset
                                shows 9.3e-4 against a bound of 1.3e-4 at 16 dB with no
                                commit under traffic (5.9e-2 on the tree before the last
                                merge), top_backpressure 1.8e-3 against
                                1.2e-4, top_fifo_full 6.3e-4 against 1.1e-4, top_short_long
                                1.4e-2 against 1.6e-3 at 14 dB (the last two found by the
                                driver's comparison of the beat log after the run failed on
                                its DUT assertion or its own checks). Frame sync repaired
                                slips in earlier runs without a phase step (41 in
                                top_commit_b2b, 5 in top_short_long), and none in the last
                                runs of the commit tests.
LOS, resets and TREADY          the loss sits in the superframes after a LOCKED at which the
                                MIMO unit has not converged. Against the model equalizer on
                                the same timing output, one MIMO output was 6.5 dB below in
                                top_backpressure, 2.9 dB below from DD entry to the soft
                                reset in top_soft_reset_tready, 5.0 dB below in
                                top_commit_soft_reset and 0.8 and 1.5 dB below after the soft
                                reset in top_soft_reset_mid, while the timing output was
                                within 0.21 dB in all of them. After LOS and after the soft
                                reset of top_soft_reset_tready the new lock decodes within
                                the bound's rate (3 and 5 bit errors in four superframes).
                                Backpressure changes nothing before the output FIFO: with
                                TREADY high top_backpressure locks at the same cycle. A
                                DD_THRESH of 0x0C00 written ahead of EN (an experiment, not a
                                test) delayed LOCKED by 200 to 288 cycles and still left 20
                                and 21 errors in the first two superframes of
                                top_los_tready_low and 11 and 12 in top_soft_reset_tready.
commit under traffic            with the model given the same commits at the same blocks,
                                top_commit_traffic decodes at 1.8e-2 against a bound of
                                4.4e-4 and top_commit_b2b at 3.4e-2 against 6.5e-4. The
                                model reads 3.8e-4 on top_commit_traffic with the scanned
                                dispersion and the commit, where an earlier run on the link
                                dispersion with no commit gave 7.9e-5, so the model
                                equalizer absorbs the step and the RTL equalizer does not.
top_interrupts                  a pi/2 transmit phase step at a pilot after LOCKED is not
                                counted as a slip, and SLIP is not raised.
top_short_long                  at 30 ppm and 14 dB timing recovery gave one P - 1 and four
                                P + 1 beats in the traffic and none back to back, so the
                                stimulus does not yet reach the case the test is for. The
                                last run did not lock (FREQ timed out twice), and its timing
                                output held one P - 1 and five P + 1 beats in 16,388 cycles,
                                none back to back. Two stimuli of the channel generator were
                                tried on the same link. A step of the clock offset from 30 to
                                0.3 ppm after 100,000 symbols left the phase away from a wrap,
                                and no P - 1 or P + 1 beat followed. Sinusoidal jitter of
                                0.6 symbols peak at 800 kHz gave three P - 1 and five P + 1
                                beats, none back to back, because a smooth phase that turns
                                at a wrap stays beyond it for far longer than one beat.
top_short_long_step             on the tree before the timing trim after the jump, where this
                                16 dB link locked after 96,960 symbols, a step of the
                                clock offset from 30 to minus 0.75 ppm after a wrap brings
                                the phase back through it slowly. P - 1 and P + 1 beats then
                                alternate 28 times over about 1,800 cycles, as close as five
                                cycles apart (two cycles with a step to minus 1.5 ppm), but
                                never in consecutive beats. The sink counted 160 complete
                                superframes with no symbol lost or repeated, no slip was
                                repaired, and the BER was 7.7e-4 against a bound of 1.24e-4.
                                On the last tree the link did not lock, because FREQ timed
                                out on each of three tries, while the same link at 100 ppm
                                and top_rotation locked after 101,312 and 97,088 symbols.
top_singularity and its         no fade of the second input produces a singularity. Under
variants                        0.55 rad/us alone a singularity follows 234 slips after
                                LOCKED and no superframe is delivered whole after it, and on
                                several of these links the model does not decode (15.4.5.2).
top_acq_corner_plus_p128        SCAN ends after 892 cycles, TIMING after 216 more and CMA
                                after 392 more, then FREQ ends in a retry after 120 cycles, so
                                the budget of 2,048 cycles ends in SCAN.
top_edge_plus_p128              SCAN ends after 868 cycles and TIMING after 240 more, and CMA
                                is still running when the budget of 2,048 cycles ends.
top_bringup                     with the stages forced, FREQ is not met within 32 blocks.
==============================  ==============================================================

The links that lock were measured again with the stream probes of section
15.4.4 on the last tree, before the case lengths of section 15.4.1 were
changed. The table gives the loss of each point against the model on the
same capture, in dB for the two polarizations: at the timing output (model
equalizer on the RTL timing output against the model), in the MIMO unit (RTL
MIMO output against that equalizer) and in the units after the MIMO (frame
sync output against the MIMO output, each against the model). top_clean is
a GATE link, measured to check the method.

===================  ======  ============  ============  ===========  ===========
Link                 SNR     Timing        MIMO unit     After MIMO   First unit
===================  ======  ============  ============  ===========  ===========
top_clean            20 dB   0.20, 0.17    0.51, 0.44    0.00, 0.00   MIMO
top_qpsk             12 dB   0.24, 0.24    1.35, 1.32    0.00, 0.00   MIMO
top_edge_plus        12 dB   0.28, 0.27    1.60, 1.28    0.11, 0.04   timing
top_ratio_3p0        18 dB   0.14, 0.19    2.48, 4.45    0.14, 0.37   MIMO
top_commit_b2b       16 dB   0.98, 0.91    3.70, 5.77    0.14, 0.52   timing
top_los_tready_low   16 dB   0.42, 0.39    7.16, 0.05    0.56, 0.13   timing
top_soft_reset\_...  16 dB   0.59, 0.60    0.26, 0.28    0.10, 0.09   timing
===================  ======  ============  ============  ===========  ===========

On every link the MIMO unit holds most of the loss. On the clean link the
frequency estimator, the carrier-phase estimator and frame sync add nothing,
which shows that the method reads no loss where the units match the model.
The timing output passes 0.25 dB on the plus edge, in top_commit_b2b,
whose span includes both commits, and after the LOS of top_los_tready_low and
the soft reset of top_soft_reset_tready (top_soft_reset\_... in the table).
These two are measured over the six superframes after the new lock, and in
top_los_tready_low one polarization leaves the MIMO unit at 8.2 dB where the
model equalizer on the same input reaches 15.4 dB. The units after the MIMO add more than
0.25 dB only on a polarization already below 13 dB, where the carrier-phase
estimator makes more decision errors. No link shows a rotated pilot interval or a symbol lost
or repeated. The timing wander of the RTL is 0.028 to 0.115 UI RMS against
0.018 to 0.082 for the model, 1.4 to 1.6 times the model on every link.
top_backpressure did not lock in its run, and restarted from SCAN after the
phase stage.

The BER shortfall at 12 to 16 dB was located with the stream probes of
section 15.4.4 on three links. The table gives the genie SNR after each
unit, RTL against the model at the same point, with both polarizations
within 0.06 dB of the value shown. The rotation link of top_rotation without
its rotation is called no-rotation, and the link of top_backpressure on the
seed of top_rotation is called 16 dB corner.

===========================  =============  =============  =============
Point                        No-rotation    16 dB corner   top_qpsk
===========================  =============  =============  =============
Channel SNR                  16.0           16.0           12.0
Model equalizer, model       15.95          15.81          11.65
Model equalizer, RTL timing  15.87          15.68          11.42
MIMO output, RTL             14.51          14.14          9.78
CPE output, RTL              14.46          14.08          9.76
Frame sync output, RTL       14.45          14.08          9.74
RTL BER                      4.3e-4         8.7e-4         6.2e-4
Model BER                    4.9e-5         8.0e-5         8.6e-5
===========================  =============  =============  =============

The model equalizer on the RTL timing output comes within 0.25 dB of the
model (0.08, 0.13 and 0.24 dB), so timing recovery stays inside the bound.
The MIMO filter with its adaptation is the first unit beyond it, 1.4 to
1.6 dB below the model equalizer on the same input. The frequency estimator, the carrier-phase
estimator and frame sync add at most 0.07 dB, and none of them shows a
rotated pilot interval or a symbol lost or repeated. The RTL frequency
estimator leaves 2.6 to 6.4 MHz of residual frequency where the model leaves
up to 3.0 MHz, within its unit bound of 20 MHz, and the carrier-phase
estimator removes it. The timing wander of the RTL is 0.037, 0.053 and
0.107 UI RMS against 0.031, 0.042 and 0.074 for the model.

The shortfall of the MIMO output is not the noise of the DD step. On the
16 dB corner with ADAPT_STEP.DD_STEP written before EN (an experiment, not a
test), the table gives the MIMO genie SNR of the two polarizations and the
RTL BER.

=============  ====================  =========
DD_STEP        MIMO genie SNR (dB)   RTL BER
=============  ====================  =========
8              12.53, 12.76          2.2e-3
10 (reset)     14.14, 14.20          8.7e-4
12             14.15, 14.27          9.7e-4
=============  ====================  =========

A step four times smaller than the reset value gains at most 0.07 dB, so the
RTL adaptation settles on a floor about 1.5 dB below the model equalizer on
the same input.

The slips of top_commit_b2b came from its own stimulus. In an earlier run
(LOCKED after 181,568 symbols, 24 slips repaired) the MIMO genie SNR, taken
over windows of 20 pilot intervals, stays at 13.8 to 15.3 dB except from
about 1,000 to 1,600 cycles after the noise window, where it falls to 5.7 to
6.7 dB and then recovers over about 100 intervals. That stretch is the first
commit, which moves the dispersion 120 ps/nm off the scanned value until the
second commit returns it. Timing recovery emits its P + 1 beats at the
expected rate of one per 10,000 symbols through it, and no beat is lost. At
6 dB the carrier-phase estimator slips 17 times on each polarization, and
frame sync leaves 11 and 8 pilot intervals rotated. The specification does
not say whether a dispersion change under traffic must be free of slips, so
the test's demand of a slip-free run is in question. The last run (LOCKED
after 88,640 symbols) repaired no slip.

One impairment was varied at a time from the link of top_rotation toward
the 16 dB corner, with the rotation kept. None of them breaks decoding, and
every run locked within 101,312 symbols and stayed inside the model bound,
because the model itself falls to about 5e-3 under the rotation (its
equalizer output reads 12.4 dB at 16 dB). The bound becomes tight once the
rotation is removed, and it is that change, not an impairment, that turns a
passing link into a failing one. The table gives the RTL BER of each run.

==========================================  ==========  ==========
Link                                        RTL BER     Model BER
==========================================  ==========  ==========
top_rotation link (last gate run)           1.24e-3     5.2e-3
frequency offset 1 GHz                      1.29e-3     5.1e-3
clock offset 100 ppm                        1.30e-3     5.1e-3
dispersion 20,000 ps/nm                     2.35e-3     5.1e-3
DGD 20 ps                                   0.86e-3     5.1e-3
no rotation                                 4.3e-4      4.9e-5
16 dB corner, no rotation                   8.7e-4      8.0e-5
==========================================  ==========  ==========

Dispersion of 20,000 ps/nm is the one impairment that raises the RTL BER
markedly, by a factor of 1.9. No slip was repaired in any of these runs.

The checks ahead of LOCKED pass where a test has them: top_commit_soft_reset
(both soft resets, the commits after them, TAG and active values) and the
set checkers in every run. top_commit_b2b passes its commit checks and shows
exactly two set changes at every stream. top_interrupts passes every source
but SLIP, and top_fifo_full every check of its own.

The tests were run on trees up to an hour and a half apart while the
acquisition was being changed, so a line's reason holds for its last run
only. On the last tree top_clean decodes with no error in 483,840 bits, found
by the driver's comparison after the DUT assertion had failed the run. The
P = 16 tests took 1 to 6 minutes each on a loaded machine, against a goal of
about 2, and the P = 128 test about 4 minutes.

Every top-level test starts ``gsv_top`` from a random two-state initial
value. The decode tests write a beat log. When the driver gets ``--dump``,
top_bringup also prints the status registers after the timing and frame stages
and takes snapshots of the MIMO output after CMA and of the CPE output after a
failed frame search, and the driver summarizes each as a ring histogram and a
fourth-power coherence. A case file, or the driver option ``--plusarg``, may
add plusargs to vary the forced acquisition of top_bringup (CMA_BLOCKS,
STEP_SHIFT, and LIMIT_SCALE, which multiplies the stage limits). With the plusarg DUMP alone the testbench
traces the timing, adaptation, frequency and CPE status while it polls each
stage, and takes no snapshot.
