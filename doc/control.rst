======================
5. Acquisition control
======================

The acquisition sequencer in the control unit brings the receiver from reset
or from loss of signal to a locked, decision-directed state. It steps through
the stages in order, drives the enables and modes of the units for each stage,
and moves on when the lock criterion of the stage is met. Software can run it
automatically, hold it, force any stage, or leave it off and drive the units
itself. The registers named here are specified in the section on ports and
registers.

5.1 Stages and unit drive
=========================

While SEQ_CTRL.EN is 1 the sequencer drives the fields below in place of the
register values. The hold fields of the front end, timing recovery,
adaptation, frequency estimator and CPE are the OR of the register bit and the
LOS state. The table gives the drive in each state (mode 0 is off, 1 CMA,
2 RDE, 3 DD).

================================  =======  =======  ====  ======  =======  ======  =====  ======  ===============
State                             SCAN_EN  LOOP_EN  MODE  FOE EN  TRACKER  CPE EN  FS EN  OUT EN  Pulse on entry
================================  =======  =======  ====  ======  =======  ======  =====  ======  ===============
IDLE                              0        0        0     0       0        0       0      0
SCAN, before the scan result      1        0        0     0       0        0       0      0
SCAN, dispersion commit           0        0        0     0       0        0       0      0
TIMING, before freq_done          0        0        0     0       0        0       0      0       FREQ_EST
TIMING, loop closed               0        1        0     0       0        0       0      0
CMA, before the RDE part          0        1        1     0       1        0       0      0
CMA, RDE part                     0        1        2     1       1        0       0      0       FIRST
FREQ                              0        1        2     1       1        0       0      0
PHASE                             0        1        2     1       1        1       0      0
FRAME                             0        1        2     1       1        1       1      0
DD                                0        1        3     1       1        1       1      0
LOCKED                            0        1        3     1       1        1       1      1
LOS                               0        kept     kept  kept    kept     kept    kept   0       holds set
================================  =======  =======  ====  ======  =======  ======  =====  ======  ===============

FOE FIRST is pulsed whenever FOE EN rises, so a stage forced from FREQ upward
also starts the frequency loop at gain 1. The ring tracker runs from CMA
entry, so its radii are valid (8 block updates) by the time the frequency
estimator starts in RDE and classes its symbols with them. Should the radii
become valid only after FOE EN, FOE FIRST is pulsed again, because the
estimates before then used a wrong ring threshold. With the tracker started
in RDE this second pulse fell inside FREQ at the first attempt and restarted
the loop gain, which made that attempt time out in FREQ. In LOS the enables keep the values
of the interrupted stage and only the holds change. Every drive output is a
register that changes in the same cycle as SEQ_STATUS.STATE.

5.2 Lock criteria
=================

Each stage has one criterion, and each criterion is a property of the signal
in that stage, so a stage cannot be left on a value carried over from the one
before. The table lists them.

=======  ============================================================================================
Stage    Criterion
=======  ============================================================================================
SCAN     scan_done has arrived and the sequencer commit has completed and reached timing recovery (section 5.5)
TIMING   freq_done has arrived and timing recovery reports locked
CMA      in the RDE part, RDE_UPDATES adaptation updates in a row with error_power at most RDE_THRESH
FREQ     a residual window whose n estimates (n at least 1) have magnitudes summing to at most n x FREQ_TOL
PHASE    radii_valid high and collapse low at PHASE_BLOCKS successive block starts
FRAME    frame sync reports locked
DD       DD_UPDATES adaptation updates in a row with error_power at most DD_THRESH and UNEVEN clear
LOCKED   none, the state is kept while frame sync stays locked
=======  ============================================================================================

The RDE part of CMA starts once CMA_BLOCKS blocks have passed in the stage
and the last ERROR_POWER is below 65,535, which it reads while the equalizer
finds its two outputs coupled. CMA therefore runs on, up to the CMA timeout,
on a link that CMA_BLOCKS leaves mixed.

A count of 0 in SEQ_CRIT counts as 1. An update above the threshold starts
the count of updates again. The first update after the mode changes (to RDE
inside CMA, to DD on entry to DD) is not counted, because the mode reaches
the adaptation a few cycles after the sequencer sets it and that update can
hold errors of the previous mode.

In DD, error_power is that of the worse output, and UNEVEN is set while the
worse output reads more than twice the other and more than 256 (equalizer
datasheet, section 9.14). An update with UNEVEN set starts the count again.

LOCKED is entered from DD alone, so it guarantees what the DD criterion and
frame lock guarantee. In each of the DD_UPDATES updates before LOCKED both
outputs decided with an error power of at most DD_THRESH, and the worse output
was within 3 dB of the other or under 256. Frame sync was locked on entry, and
the output port delivers from LOCKED on. At the reset DD_THRESH this means an
SNR of at least 9 dB at the decisions of each output, with neither output more
than 3 dB behind the other. LOCKED does not bound the BER. DD_THRESH must
pass a settled output at 9 dB QPSK, the lowest SNR of the range, so on a link
of higher SNR both outputs can still be converging together when LOCKED is
reached. The error power also lags the filter output by the DD loop (169
beats at P = 128). A lower DD_THRESH demands a higher SNR at the decisions
before LOCKED.

The DD criterion compared the mean of both outputs before. On a ring 8QAM
link at ratio 97/64 and 22 dB at P = 128 (N = 64, K = 32, random input
polarization, up to 300 MHz and 30 ppm, the dispersion programmed and
SKIP_SCAN set once the link settings were committed) one output often entered
DD well behind the other, and its error power fell from about 8,000 to the
400 to 800 of a settled output over 240 to 460 cycles. The table gives six
such links with both criteria. The bit errors are counted from the first
superframe after LOCKED over 42 superframes.

=============================  ==========================  ==========================
Criterion                      LOCKED, cycles from reset   Bit errors in 508,032 bits
=============================  ==========================  ==========================
Mean of both outputs           1,012 to 1,324              0, 20, 36, 202 and 278
Worse output, UNEVEN clear     1,060 to 1,484              0 in four, 2 in one
=============================  ==========================  ==========================

The errors under the mean criterion fell on one output in three links and
mostly on one (33 against 3) in the fourth. The 2 errors under the present
criterion came where both outputs were still converging together. One link
of the six counted a slip repaired before LOCKED under either criterion, and
its bit errors are not counted in the table.

The frequency criterion uses the residual of each estimate, taken before the
loop gain (the NCO change the estimate calls for at gain 1). FREQ is divided
into windows of FREQ_BLOCKS block starts from the stage entry. The magnitude
of each residual is shifted right by 8 bits, and the shifted magnitudes of
the n estimates that arrive in a window are summed. At the end of the window
it passes when the sum is at most n x FREQ_TOL / 2^8, rounded down. A window
without estimates does not pass. The mean magnitude is used so that
residuals of opposite sign cannot cancel. The mean of the signed residuals,
used before, passed a window holding +279 and -201 MHz in the second attempt
of top_backpressure. The estimator delivers about one residual per block in
both builds at its reset length (frequency and phase recovery datasheet,
estimate section), so a window of 4 blocks holds about four.

The table gives the reset values of the criteria and their basis.

==============  ==========  ==========================================================================
Field           Reset       Basis
==============  ==========  ==========================================================================
RDE_THRESH      0x2000      an error 9 dB under the symbol power, above a converged RDE at 12 dB (3,500 to 5,000)
DD_THRESH       0x2000      as RDE_THRESH, the worse output of a settled DD reads about 65,536 / SNR
RDE_UPDATES     8           eight adaptation updates, so neither a carried-over nor a single low update ends CMA
DD_UPDATES      8           as RDE_UPDATES
FREQ_TOL        0x400000    Rs / 1024 (41.7 MHz), half the slowest phase ramp the phase estimator tracks
FREQ_BLOCKS     4           about four estimates in a window in both builds (reset settings)
PHASE_BLOCKS    4           four block updates of the ring tracker
==============  ==========  ==========================================================================

A residual of Rs / 1024 turns the phase by 2 pi / 1024 (6.1 mrad) per
symbol, half the slowest ramp (0.012 rad per symbol at a window of 64) that
the phase estimator is tested to track, so a loop that passes leaves the
phase estimator in its working range. A loop that has not pulled in shows
the whole offset, up to 3 GHz or 72 times the tolerance.

The RDE criterion depends on the SNR, because ERROR_POWER of a settled
equalizer reads about 65,536 / SNR. On the ring-8QAM link of
``top_ratio_1p5`` (ratio 1.5, 16 dB) an equalizer that CMA had not settled
read 2,100 to 4,900 in RDE, which a settled equalizer at 12 dB also reads
(3,500 to 5,000), so CMA can be left too early. These figures were measured
with the former centre-spike start of the equalizer. With the
low-pass start the first attempt on that link still times out in FREQ, and
the second attempt reaches LOCKED after 179,264 symbols per polarization.

DD_THRESH has no margin for the worse output at 9 dB QPSK either. Its
ERROR_POWER in DD has a median of 8,246 in top_qpsk_switch, so DD ends only
once 8 updates in a row happen to read at most 8,192. That took 1,856 cycles
at P = 16, against 784 with the mean of both outputs, of a DD timeout of
5,120 cycles. A higher DD_THRESH would shorten this, but it would also let two
outputs that still converge together at a high SNR reach LOCKED earlier.

The table lists the values seen in the top-level cases at P = 16 (seed 1),
on the normalised error power. Each row names the test.

===========================  ======================  ===================================================
Quantity                     Value                   Test
===========================  ======================  ===================================================
ERROR_POWER in CMA           10,000 to 23,000        top_clean
ERROR_POWER, first RDE       17,738, then 5,761      top_clean, the updates after the change from CMA
ERROR_POWER, converged RDE   600 to 3,000            top_clean, in FREQ to FRAME
ERROR_POWER, converged DD    439 to 1,334            top_clean, in DD and LOCKED, the worse output
ERROR_POWER, DD at 9 dB      3,879 to 13,797         top_qpsk_switch, in LOCKED, the worse output (median 8,357)
ERROR_POWER, RDE             2,300 to 7,800          top_acq_dgd_35p2, whose carrier did not lock
Residual after pull-in       up to 91 MHz            top_clean, single estimates
Residual, no carrier lock    plus and minus 5.2 GHz  top_acq_dgd_35p2
===========================  ======================  ===================================================

The two rows of top_acq_dgd_35p2 come from an earlier design, on which that
link did not lock. It now locks (section 5.7).

At P = 16, with four error slots per beat, every edge link locks at the
first attempt of the sequencer, without a retry and within the budget. At
P = 128 the equalizer on the edge links leaves CMA late or not at all, with
ERROR_POWER at 65,535 while its outputs stay coupled, and the frequency
criterion then waits for an equalizer output good enough for the
estimator. The table gives the stage where each edge link stops, or its
result when it locks, at seed 1 with the reset values. The BER bound is
that of the test (verification datasheet, section 15.2). The P = 128 links
that stop in CMA were run with the former FREQ timeout of 24 blocks (section
5.4), which none of them reached before the end of the budget. Section 5.7
gives the stage times of the links that lock.

=========================  ======  ==========================================================
Test                       P       Result
=========================  ======  ==========================================================
top_acq_corner_plus        16      LOCKED after 115,840 symbols from reset and 124,416 from
                                   the end of LOS, BER 1.38e-2 against a bound of 1.24e-2
top_acq_corner_minus       16      LOCKED after 114,048 symbols from reset and 99,648 from
                                   the end of LOS, BER 1.23e-2 against a bound of 1.18e-2,
                                   1.42e-2 with the count allowance of 19,344 bits (passes)
top_edge_plus              16      LOCKED after 100,992 symbols, BER 1.42e-2 against 1.19e-2
top_edge_minus             16      LOCKED after 133,120 symbols after three rebuilds in CMA,
                                   BER 1.43e-2 against 1.20e-2
top_edge_mixed_a           16      LOCKED after 103,872 symbols, BER 1.36e-2 against 1.16e-2
top_edge_mixed_b           16      LOCKED after 101,568 symbols, BER 1.34e-2 against 1.17e-2
top_ratio_3p0              16      LOCKED after 148,096 symbols, 468 bit errors against 531.1
                                   allowed (passes)
top_acq_corner_plus_p128   128     CMA timed out, the second attempt was in TIMING at the
                                   end of the budget
top_acq_corner_minus_p128  128     TIMING took 236 cycles, CMA timed out with the outputs
                                   coupled
top_edge_plus_p128         128     TIMING took 216 cycles, FREQ timed out, the second
                                   attempt was in TIMING at the end of the budget
=========================  ======  ==========================================================

The two corners decode alike at P = 16. top_acq_corner_minus passes only
because it compares 19,344 bits, whose count allowance is 20 % of the
bound, against 391,680 bits and 4 % in top_acq_corner_plus. The sign of
the offsets makes no difference, since top_edge_mixed_a and _b miss their
bounds by as much as top_edge_plus. The edge links that lock without a
rebuild miss their bounds in the receiver's algorithms, not in the RTL
(verification datasheet, section 15.2.2). On top_edge_minus three rebuilds in CMA
leave Y behind X, and DD lasts 624 cycles, until the worse output meets
DD_THRESH.

In top_acq_corner_plus_p128 the MIMO output is the first to depart from
the model on the same input. The model equalizer on the timing output of
the same run converges where the MIMO unit does not, and over the first CMA
stage the MIMO output reads 2.9 dB (genie SNR) and below against 11.4 dB. In
top_acq_corner_minus_p128 and top_edge_plus_p128 the timing stage ends
with the loop about 50 ppm off the clock (49.6 ppm over the CMA stage of
the minus corner, against 0.0 ppm for the model's timing on the same
input), so the output slips and no equalizer can converge on it. On the
same two links through the model channel, with the scanned residual of 131
ps/nm, the timing unit alone preloaded 3 to 22 ppm off, pulled in and
locked after 22,016 to 26,496 symbols. The cause of the larger error at the
top level is not found. The margin of the other thresholds at the lowest
SNR of the range is not measured.

On the 16 dB links with 1 GHz and 100 ppm (top_interrupts, top_backpressure,
seed 1) the first attempt used to time out in FREQ for three reasons. The
radii became valid inside FREQ and the second FOE FIRST restarted the loop
gain, the lag-1 estimates then dominated the running mean of the word, and
the window that closed on the timeout block was never judged. With the
tracker started at CMA entry, the gear restarted on a wider lag and the last
window judged, top_interrupts passes FREQ at its first attempt 204 cycles
after entry, in its first window. That attempt then times out in FRAME, and
the second attempt locks after 251,328 symbols from the sequencer start,
against 169,152 before, because the FRAME timeout is longer
than the FREQ timeout it used to hit. The signal error against the model
over that FRAME stage places the fault in the equalizer. The X output reads
14.9 dB and the Y output -2.2 dB (genie SNR), while the model equalizer on the
same timing recovery output reaches 15.5 dB on both. top_backpressure shows
the same in the FRAME stage of its second attempt (15.1 and -0.3 dB against
15.7 and 15.6 dB), after its first attempt timed out in FREQ on estimates of
several GHz from that equalizer output. A retry keeps the taps, which is why
a second attempt can lock. On the present design top_interrupts locks at its
first attempt, after 139,264 symbols.

A met criterion sets SEQ_STATUS.STAGE_MET and the STAGE_MET interrupt status.
Without HOLD the sequencer moves to the next stage in the cycle after. In
LOCKED a loss of frame lock returns the sequencer to FRAME, which is not a
retry.

5.3 Transitions
===============

The sequencer evaluates the rules below in every cycle, in order, and takes
the first that applies.

1. SEQ_CTRL.EN is 0: IDLE.
2. FORCE is written with a FORCE_STATE of 9 or less: that state. FORCE is
   ignored while EN is 0.
3. LOS is detected and the state is neither IDLE nor LOS: LOS.
4. The state is LOS and LOS has cleared: SCAN, or TIMING with SKIP_SCAN.
5. The state is IDLE: SCAN, or TIMING with SKIP_SCAN.
6. With HOLD clear, a stage timeout or an elastic error of timing recovery in
   TIMING to LOCKED: restart at SCAN, or TIMING with SKIP_SCAN. RETRIES
   increments and saturates at 255, and SEQ_RETRY is raised.
7. With HOLD clear, the state is LOCKED and frame sync is not locked: FRAME.
8. With HOLD clear, STAGE_MET: the next stage in the order SCAN, TIMING, CMA,
   FREQ, PHASE, FRAME, DD, LOCKED.

HOLD stops rules 6 to 8 only. The work inside a stage goes on under HOLD: the
scan result still starts the dispersion commit, freq_done still closes the
timing loop and CMA still moves to RDE as described above. Software can
therefore drive acquisition stage by stage with HOLD set, forcing each stage
when STAGE_MET shows that the previous one has locked. With EN at 0 the
registers drive the units directly and the sequencer stays in IDLE.

5.4 Timeouts and retries
========================

SEQ_STATUS.STAGE_BLOCKS counts block starts at the front-end input since the
stage was entered and stays 0 in IDLE. A stage with a non-zero timeout T times
out when STAGE_BLOCKS reaches T, and the restart state shows two cycles after
the T-th block start, counting a block start in the cycle of entry. In FREQ
a window that closes at the T-th block start is judged first. The restart
then shows at most four cycles after that block start, or the stage passes
if the window does. Without this, a FREQ timeout that is a multiple of FREQ_BLOCKS
would discard the verdict of its last window. LOCKED,
LOS and IDLE have no timeout. Under HOLD the count goes on, so a stage whose
count has passed its timeout restarts as soon as HOLD is cleared.

The default timeouts are about twice the stage budgets of section 5.7, except
SCAN and FREQ. The scan and its commit take 52 blocks at P = 128 (412
cycles in top_clean_p128), and the SCAN timeout of 128 blocks leaves room for
the longest scan. The frequency estimator delivers about one estimate per
block, so the FREQ timeout of 48 blocks spans twelve windows.

The FREQ timeout is long because the equalizer goes on adapting in RDE
during FREQ, and on the edge links its output is often still too noisy for
the estimator when FREQ is entered. A restart then costs the scan, the
commit and the timing stage again (about 2,700 cycles at P = 16) before the
kept taps are back at work. In top_acq_corner_plus (P = 16, seed 1) FREQ
timed out after 24 blocks on estimates spread over plus and minus 5 GHz,
the second attempt reached FRAME 14,920 cycles after reset and the budget
ran out there. With a timeout of 48 blocks the first attempt passed FREQ
after 32 blocks and the link locked after 242,240 symbols from reset and
123,520 from the end of LOS. A first attempt that never passes FREQ now
restarts 24 blocks later. In top_backpressure (16 dB, 1 GHz, 100 ppm) the
first attempt still times out in FREQ, and the link locks after 251,392
symbols from reset, against 232,448 in the last regression run with the
former timeout. The table lists the timeouts.

=======  ===============  ==========================
Stage    Timeout, blocks  Register field
=======  ===============  ==========================
SCAN     128              SEQ_TIMEOUT0.SCAN
TIMING   40               SEQ_TIMEOUT0.TIMING
CMA      128              SEQ_TIMEOUT0.CMA
FREQ     48               SEQ_TIMEOUT0.FREQ
PHASE    16               SEQ_TIMEOUT1.PHASE
FRAME    64               SEQ_TIMEOUT1.FRAME
DD       80               SEQ_TIMEOUT1.DD
=======  ===============  ==========================

5.5 Dispersion from the scan
============================

When the dispersion compensator reports scan_done, the peak candidate k (0 to
511) is read as a 9-bit two's complement number, because the candidate
transform wraps, so candidates 256 to 511 are negative dispersions. The
scanned dispersion is the centre of the candidate, (2k + 1) times SCAN_STEP
divided by 2 and rounded toward minus infinity, saturated to the 18-bit range
(-131,072 to 131,071 ps/nm). It is held in SCAN_DISP, outside staging, from
two cycles after scan_done until the next scan or ``i_rst_n``.

In SCAN the sequencer then requests its own commit, built from the active set
with only the dispersion replaced, and waits for it to complete. The commit
completes when its first valid beat leaves the compensator, as the section on
parameter sets states. The sequencer also waits until the new tag has reached
timing recovery, so that the clock-frequency measurement of TIMING starts on
compensated samples alone, without waiting for the rest of the datapath to
drain. From P = 64 up it waits until the detector window holds beats of the
new tag alone (det_set, timing datasheet, section 8.8), because there the
output beat leads that window by a block or more. At P = 16 it waits for the
first valid beat of the new tag at the timing output, which leads the window
by a quarter of a block and made no measurable difference to the preload. The commit made by software
after reset completes during the scan, when its first block leaves the
compensator, because the scan keeps every beat after the compensator invalid.
Software
commits use the scanned value too unless CTRL.DISP_SEL is 1, as the section on
parameter sets states. With SKIP_SCAN the sequencer starts at TIMING with the
dispersion of the active set, so software commits the programmed value first.

5.6 Loss of signal
==================

The front end reports the pre-AGC power of each polarization once per block.
A block is low when both powers are below LOS_CFG.POWER_THRESH. A block is a
gap block when ``i_adc_valid`` was low in each of its FFT_T cycles at the
front-end input, from its block start to the cycle before the next one. Its
power is taken over the same cycles. LOS is declared when LOS_CFG.BLOCKS low
blocks or gap blocks follow each other, and it clears at the first block that
is neither low nor a gap block. BLOCKS = 0 disables the detector and clears
LOS.

SEQ_STATUS.LOS and the LOS_ENTER and LOS_EXIT interrupts work whether the
sequencer runs or not. With EN at 1 the sequencer enters LOS from any active
state. The loops and taps are held, the output port stops taking beats, and
acquisition restarts from SCAN when LOS clears. Both resets clear the
detector, and the first block after a reset never counts as a gap block.

5.7 Acquisition budget
======================

Acquisition from reset or from the end of LOS must take at most 2^18 symbols
per polarization, which is 16,384 cycles at P = 16 and 2,048 cycles at
P = 128. A block is 1,024 symbols in either build, so stages counted in blocks
cost the same symbols in both, while fixed latencies in cycles cost P symbols
per cycle. The P = 16 column takes the same latencies in cycles as the
P = 128 build. The table gives the plan.

=====================================================  ===========================  =============  ==============  ===============
Stage                                                  Basis                        P = 16 cycles  P = 128 cycles  P = 128 symbols
=====================================================  ===========================  =============  ==============  ===============
Scan, 16 blocks of metric and the first metric         16 blocks + 92 cycles        1,116          220             28,160
Dispersion commit, coefficients and flush to timing    8 blocks + 100 cycles        612            164             20,992
Timing, clock-frequency estimate and PI settling       20 blocks                    1,280          160             20,480
CMA then RDE                                           64 blocks                    4,096          512             65,536
Frequency and phase settling                           12 blocks                    768            96              12,288
Frame lock, two headers at the longest superframe      32,896 symbols               2,056          257             32,896
DD convergence, error latency included                 40 blocks                    2,560          320             40,960
Stage handovers                                        120 cycles                   120            120             15,360
Total                                                                               12,608         1,849           236,672
=====================================================  ===========================  =============  ==============  ===============

At P = 16 the total is 201,728 symbols.

The tables below set the measured time of each stage beside its allowance,
from the sequencer state changes of the top-level tests that lock under
automatic acquisition (seed 1, reset values, BER checks as listed after the
tables). The scan row covers the scan and the dispersion commit, which share
the SCAN state, and every row includes the handover into the next stage.
The first row is the time from reset, or from the end of the ADC gap that
caused LOS, to SCAN entry. Every column was measured on the present design,
with the DD criterion of section 5.2. The first table gives P = 16 from
reset.

==========================  =========  =========  =============  =============  ================  ================  ===================
Stage                       Allowance  top_clean  top_edge_plus  top_ratio_1p5  top_acq_dgd_11p7  top_acq_dgd_35p2  top_acq_corner_plus
==========================  =========  =========  =============  =============  ================  ================  ===================
Reset to SCAN                          24         24             24             24                24                24
Scan and dispersion commit  1,728      1,744      1,744          1,744          1,744             1,744             1,744
Timing                      1,280      608        608            608            608               608               608
CMA then RDE                4,096      2,652      2,652          2,652          2,652             3,192             2,652
Frequency and phase         768        484        484            484            484               456               484
Frame lock                  2,056      196        200            36             200               216               1,088
DD                          2,560      604        600            1,076          600               840               640
Total, cycles               12,608     6,312      6,312          6,624          6,312             7,080             7,240
Total, symbols              201,728    100,992    100,992        105,984        100,992           113,280           115,840
==========================  =========  =========  =============  =============  ================  ================  ===================

The next table gives P = 16 from the end of LOS, in the second part of the
same acquisition tests.

==========================  =========  ================  ================  ===================
Stage                       Allowance  top_acq_dgd_11p7  top_acq_dgd_35p2  top_acq_corner_plus
==========================  =========  ================  ================  ===================
End of LOS to SCAN                     28                68                48
Scan and dispersion commit  1,728      1,684             1,688             1,688
Timing                      1,280      612               608               800
CMA then RDE                4,096      2,648             2,652             2,652
Frequency and phase         768        484               484               484
Frame lock                  2,056      144               232               1,448
DD                          2,560      600               676               656
Total, cycles               12,608     6,200             6,408             7,776
Total, symbols              201,728    99,200            102,528           124,416
==========================  =========  ================  ================  ===================

The next table gives P = 128, with top_acq_clean_p128 from reset and from
the end of LOS.

==========================  =========  ==============  ==================  ==================
Stage                       Allowance  top_clean_p128  top_acq_clean_p128  top_acq_clean_p128
                                                       from reset          from LOS
==========================  =========  ==============  ==================  ==================
Reset or LOS end to SCAN               24              24                  24
Scan and dispersion commit  384        428             428                 436
Timing                      160        160             160                 156
CMA then RDE                512        408             408                 412
Frequency and phase         96         60              60                  56
Frame lock                  257        24              24                  20
DD                          320        164             164                 200
Total, cycles               1,849      1,268           1,268               1,304
Total, symbols              236,672    162,304         162,304             166,912
==========================  =========  ==============  ==================  ==================

The last table gives the other edge links at P = 16 from reset, and
top_acq_corner_minus also from the end of LOS.

==========================  =========  ==============  ================  ================  ====================  ====================
Stage                       Allowance  top_edge_minus  top_edge_mixed_a  top_edge_mixed_b  top_acq_corner_minus  top_acq_corner_minus
                                                                                           from reset            from LOS
==========================  =========  ==============  ================  ================  ====================  ====================
Reset or LOS end to SCAN               24              24                24                24                    36
Scan and dispersion commit  1,728      1,744           1,744             1,744             1,744                 1,688
Timing                      1,280      864             608               608               608                   736
CMA then RDE                4,096      4,468           2,652             2,652             3,588                 2,652
Frequency and phase         768        460             484               484               508                   484
Frame lock                  2,056      136             196               192               24                    32
DD                          2,560      624             784               644               632                   600
Total, cycles               12,608     8,320           6,492             6,348             7,128                 6,228
Total, symbols              201,728    133,120         103,872           101,568           114,048               99,648
==========================  =========  ==============  ================  ================  ====================  ====================

Every total is within the budget of 2^18 symbols. The longest at P = 16 is
top_edge_minus from reset with 133,120 symbols, and at P = 128
top_acq_clean_p128 from the end of LOS with 166,912. CMA lasts 3,588
cycles in top_acq_corner_minus from reset, because Y is rebuilt in CMA there
and error_power is then held for the CMA part of a recovery (equalizer
datasheet, section 9.13.1). DD stays within its allowance in every column
and lasts up to 1,076 cycles (top_ratio_1p5), because LOCKED waits for the
worse output. The edge links decode at 1.34e-2 to 1.43e-2 against bounds
of 1.16e-2 to 1.24e-2 (section 5.2).

The scan and commit exceed their allowance by 16 cycles at P = 16 and 36 at
P = 128. The table gives the parts at P = 16 from a trace of the sequencer,
the commit path and the scan in top_backpressure (seed 1), whose SCAN state
then lasted 1,748 cycles. The transform cores and the peak search have since
become a few cycles shorter.

=================================================================  ======
Part of the SCAN state at P = 16                                   Cycles
=================================================================  ======
Entry to the first scanned block at the compensator spectrum       188
16 scanned blocks                                                  1,024
Inverse transform, metric and peak of the last block               110
Scan result to the start of coefficient generation                 5
Coefficient generation                                             85
Wait for the next input block boundary                             39
Compensator, from the boundary to its first beat of the new set    280
Timing recovery, to its first beat of the new set, and handover    16
=================================================================  ======

The scan flag travels with the block from the compensator input, because
the scan takes over the inverse transform and the beats of a scanned block
must already be invalid at the input. The first 188 cycles are therefore
the framing and forward transform of the first block, and with the next
boundary wait and the compensator latency they are fixed by the
compensator. The sequencer and the commit path hold only the 5 cycles
before generation and one cycle of handover, and the boundary wait absorbs
any saving smaller than itself. The SCAN row stays over its allowance.

The frequency and phase stages take 232 and 256 cycles at P = 16 and 60
and 32 cycles at P = 128, within their allowances, because the frequency
loop has pulled in during the RDE part of CMA. Before the tracker ran from
CMA entry they took 992 and 156 cycles. At P = 128 the frequency word
comes within 20 MHz of a 3 GHz offset 59 cycles after FOE FIRST
(``carrier_foe_stage_128_pos`` and ``_neg``), so a loop that has not pulled
in by FREQ entry still settles within the stage allowance. The totals stay
within the budget, at P = 128 by 701 cycles (89,728 symbols). The frame lock of
top_clean (K = 32, N = 64) is far from the longest superframe that its
allowance covers, which would take about 230 cycles more at P = 128.

5.8 Bring-up procedure
======================

Normal operation is automatic progression from the reset values, with only
the link settings written (modulation, ring ratio, N and K) before EN is
set. The steps below are a bring-up aid. They bring the block from
``i_rst_n`` to LOCKED with the sequencer held and every stage forced by
software, so that each stage can be watched alone. The step sizes given are
the values measured to work at P = 16.

1. Release ``i_rst_n`` and start the ADC stream. Write LOS_CFG to 0 so that
   no loss of signal is declared during bring-up.
2. Write the staging set. PS_MODE holds LLR_SHIFT and QPSK, PS_DISP the link
   dispersion, PS_RING a RING_MIN of 0x50 and the ring ratio, and PS_FRAME
   FRAME_K and PILOT_N.
3. Write CTRL with DISP_SEL set (0x2) and then PSET_CMD.COMMIT, and poll
   PSET_STATUS until bits 4:0 read 0, which took 392 cycles at P = 16 in
   top_clean. This
   first commit is always needed, because after ``i_rst_n`` no data passes
   the dispersion compensator until a commit has generated the coefficients
   of its set.
4. Write SEQ_ACQ with the CMA_BLOCKS of the mode (table below). The
   adaptation steps of every mode stay at their ADAPT_STEP reset values.
5. Write SEQ_CTRL with EN, HOLD and SKIP_SCAN (0x7) to start at TIMING with
   the committed dispersion, or with EN and HOLD (0x3) to run the scan first.
6. Each time STAGE_MET is set, write SEQ_CTRL with FORCE, EN, HOLD, the same
   SKIP_SCAN and the next stage in FORCE_STATE. IRQ_STATUS.STAGE_MET must be
   cleared before the force is written, because the criterion of the next
   stage can be met within a few cycles of its entry (DD often is). Polling
   SEQ_STATUS avoids this hazard, because its STAGE_MET bit is read together
   with STATE and clears when a stage is entered.
7. Force LOCKED, which sets the output enable.
8. A receiver that checks the stream must find the superframe boundary from
   TLAST and split, because the first beat does not start a superframe. The
   noise variance that scales the LLRs is estimated blind before frame lock,
   so the LLRs are valid from the first beat.

The table gives the value written in step 4.

=====================  ==============  ==============  ======================
Register               QPSK            Ring 8QAM       Field
=====================  ==============  ==============  ======================
SEQ_ACQ, step 4        0x0440          0x0464          CMA_BLOCKS 64 or 100
=====================  ==============  ==============  ======================

5.9 Dispersion changes under traffic
====================================

A dispersion commit changes the compensator coefficients on one block
boundary, and the MIMO taps must then absorb the difference between the old
and the new value. A change of 137 ps/nm taken at once leaves the equalizer
at about 5 dB of SINR, from which DD on ring 8QAM does not recover, and a
model that runs the same algorithm loses the same. Control therefore applies
a software commit made while the adaptation runs in DD as a ramp of smaller
commits, as the dispersion ramp section of the interface datasheet
specifies. The interference left by a step grows with the square of its
size. A step of 20 ps/nm leaves it about 23 dB below the signal, which on a
16 dB link is not negligible: after each such step the MIMO output of
``top_commit_b2b`` fell by about 0.7 dB for 3 blocks and took 8 blocks to
recover, and the receiver's adaptation in double precision, run on the same
timing output with the same modes, fell within 0.02 dB of it. The errors of
that test above its bound came from these dips. A step of 10 ps/nm leaves the
interference 6 dB lower, and the dip then stays near 0.2 dB. A change
outside DD, including the sequencer commit after the scan, is taken at
once.

Each step is a full commit, so the rules of the commit path hold for each:
the generator writes the inactive bank only while no commit is in flight,
the tag flips on a block boundary and every unit sees one parameter set per
block. The proof of the commit path (``formal_commit_*``) covers the ramp
with free STEP, BLOCKS and DD inputs, and proves in addition that only the
last step raises COMMIT_DONE and that PENDING stays set through a ramp.

The table gives the reset values of CD_RAMP and their basis.

======  =====  ==========================================================================
Field   Reset  Basis
======  =====  ==========================================================================
STEP    10     the receiver's adaptation loses at most 0.25 dB in the 4,096 symbols
               after a step at 16 dB (``model_ramp_step_p16``)
BLOCKS  16     a step period of 17 blocks, twice the 8 blocks that DD takes to recover
               from a step, so a change takes about as long as with 20 ps/nm in 33 blocks
======  =====  ==========================================================================

``model_ramp_step_p16`` runs the receiver's adaptation of the model on the
link of ``top_commit_b2b`` and steps the compensator up and back by STEP six
times in DD. The output SNR over the 4,096 symbols after each step falls by
0.18 dB at 10 ps/nm and by 0.66 dB at 20 ps/nm, against 0.25 dB, the margin
of the RTL's BER against the model.

The former reset values, a STEP of 20 and BLOCKS of 32, were chosen from
four runs of ``top_commit_ramp_137`` (16 dB, 137 ps/nm in 7 steps) at P = 16,
three of them with CD_RAMP written ahead of EN (the run at 64 blocks on a
longer stimulus of the same link). The BER was
counted over three parts of the compared stream: the 9 superframes ahead of
the first step, the superframes from the first step to three superframes
after the last, and the rest. The table lists them.

======  ===========  ==========================  =======  =======  =======
BLOCKS  Step period  Blocks from COMMIT to done  Before   During   After
======  ===========  ==========================  =======  =======  =======
8       10 blocks    61                          1.29e-4  5.12e-4  1.50e-4
16      17 blocks    103                         1.29e-4  2.76e-4  1.72e-4
32      33 blocks    199                         1.29e-4  1.90e-4  0.95e-4
64      65 blocks    391                         2.02e-4  1.65e-4  1.35e-4
======  ===========  ==========================  =======  =======  =======

With steps of 20 ps/nm, at 8 and 16 blocks per step DD falls behind and the
ramp raises the BER two to four times. From 32 blocks the BER during the ramp lies within the spread
of 0.95e-4 to 2.02e-4 that the same link shows outside it from run to run,
and 64 blocks double the time of the ramp without a clear gain. At 32 a
change of 137 ps/nm completes in 199 blocks (about 204,000 symbols per
polarization, 4.8 us). The step period is BLOCKS plus the generation and the
wait for the next boundary, because the drain of a step at P = 16 is shorter
than 8 blocks.

The table gives the top-level commit tests at P = 16 with both settings,
each on the same stimulus, as the errors counted against those allowed by
the model bound with the same steps. The block counts are those from
COMMIT to done at the reset values.

============================  ==========================  ============  ============
Test                          Change                      10 ps/nm, 16  20 ps/nm, 32
============================  ==========================  ============  ============
``top_commit_b2b``            120 ps/nm up, then back     316 of 376    344 of 341
``top_commit_traffic``        120 ps/nm, 189 blocks       175 of 216    193 of 199
``top_commit_ramp_137``       137 ps/nm, 222 blocks       180 of 250    180 of 238
============================  ==========================  ============  ============

The two runs of ``top_commit_traffic`` and ``top_commit_ramp_137`` delivered
different numbers of superframes, because the ramp ends at another cycle.

A change of 2,000 ps/nm (``top_commit_ramp_2000``) moves the compensator
that far from the link. The dispersion then spreads a symbol over about 29
symbols, against the 7 symbols that 15 taps at T/2 cover, so the MIMO filter
cannot follow the ramp to its end. In the run frame sync repaired 68 slips
and lost the header 3 times during the ramp, the units saw 21 set changes
where 100 were expected, and at the end the active dispersion was the
scanned value of a new acquisition.

A change of that size is decoded when the link moves with it.
``top_commit_ramp_2000_link`` adds 2,000 ps/nm to the same link at the rate of
the ramp (10 ps/nm per step period of 17 blocks), and software commits the
change as the link starts to move. The 200 steps then complete in 3,385
blocks with one set change per step at every stream, the compensator stays
130 to 140 ps/nm from the link (the offset that the scan left, plus half a
step), and the stream decodes within the model bound with no slip and a
longest corrupted span of 3 data symbols (verification datasheet, corner
cases).

At P = 128 a block is 8 cycles, so the drain of a step spans more blocks
and the same BLOCKS gives a slower ramp. The ramp at P = 128 has been run in
the unit tests of the control unit only.
