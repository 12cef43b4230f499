# Geyserville-DSP

Receive DSP subsystem of a 200G coherent transceiver in SystemVerilog. It takes
dual-polarization ring 8QAM (QPSK fallback) at 42.67 GBd from four 8-bit ADC
lanes at 85.33 GS/s and delivers 6-bit LLRs on AXI4-Stream, under APB4
control, from one 333.3 MHz clock.

```
             +-------------------------------------------------------------------------------+
 ADC XI/XQ   |  +-------+   +-----------+   +--------+   +------+   +-----+   +-----+   +----+ |
 ADC YI/YQ --+->| front |-->| dispersion|-->| timing |-->| MIMO |-->| FOE |-->| CPE |-->| FS | |
 2P x 8 bit  |  |  end  |   |  (O-S FFT)|   |recovery|   | 2x2  |   | NCO |   |     |   |    | |
             |  +-------+   +-----------+   +--------+   +------+   +-----+   +-----+   +----+ |
             |                                  |           ^  ^                 |        |    |
             |                                  +--> adaptation <-- DD error ----+        v    |
             |                                                                 +-------------+ |  AXI4-Stream
             |   +---------+   +----------+                                    | demapper,   |-+-> LLRs
 APB4 <------+-->| control |   | monitors |<-- pilots, counters, snapshot -----| output FIFO | |
 o_irq <-----+---| seq,LOS |   | snapshot |                                    +-------------+ |
             |   +---------+   +----------+                                                    |
             +-------------------------------------------------------------------------------+
```

## Features

- Front end: per-lane skew of plus or minus 2 samples in 1/64 sample, DC
  removal, adaptive Gram-Schmidt orthogonalization, per-polarization AGC.
- Dispersion compensator: 4,096-point overlap-save with 2,048 new samples per
  block, four-step streaming FFTs at 4P points per clock, quadratic-phase
  coefficients generated from one dispersion value (a row per cycle),
  double-buffered and swapped on a block boundary, and a blind scan of 512
  candidates at once.
- Timing recovery: cubic Farrow interpolator, polarization-diverse Gardner
  detector on the determinant of the 2x2 clock-tone matrix, clock-frequency
  preload with a phase jump that puts sample 0 on the symbol centre, PI loop,
  block lock detector, elastic stage emitting P - 1, P or P + 1 symbols.
- MIMO filter: 2x2 butterfly, 7 to 31 T/2-spaced taps, 10-bit data, 14-bit
  taps. Adaptation from a low-pass start by CMA, RDE on radii fixed by the
  programmed ring ratio and DD LMS, each with its own step and an optional
  gear, latency-compensated error alignment, tap centering, singularity
  rebuild and a normalised error power for the sequencer.
- Frequency estimator: ring-partitioned fourth-power differential estimate
  over a lag of 1, 4 or 8 symbols chosen from the last residual, loop gain
  geared down from 1 after the first update, 32-bit NCO, rotator on every
  slot, residual of each estimate reported to the sequencer.
- Carrier-phase estimator: ring tracker with collapse recovery, weighted
  fourth-power window of 8 to 64 symbols, parallel prefix unwrapping, second
  stage with ring-aware decisions, joint-polarization option with a tracked
  inter-polarization offset.
- Frame sync: header search at every slot, swap and quadrant removal, lock on
  two headers, pilot-aided slip repair on two pilots past a soft margin, slip
  and step events for the monitors.
- Soft demapper: ring-aware max-log LLRs scaled by the noise variance, which a
  blind estimate seeds before frame lock; output port packing data symbols
  into full beats ahead of a skid FIFO.
- Monitors: pilot BER, EVM, noise variance and its reciprocal, frequency
  offset, SNR, DGD and residual dispersion read from the taps, slip, step,
  header-loss, singularity and drop counters latched together, 64 KiB
  snapshot readable over APB.
- Control: APB4 register file, shadowed parameter sets committed on block
  boundaries, acquisition sequencer with a criterion on the signal of each
  stage, software hold and force, LOS, interrupts. The C register header is
  `sw/gsv_regs.h`.

The datasheet is in `doc/` (reStructuredText), starting at `doc/index.rst`.
Ports and registers are specified in `doc/interface.rst`.

## Running the checks

The checks of CI are:

```
make lint elab mutants test
```

CI (`.ci/run`) checks that the tools are installed and runs the same set as
one queue, `make test LISTS=.ci/checks.txt`, in which each lint, structural
check and the mutant run is one more line. The runner (`dv/run_tests.py`)
starts the longest jobs first, runs as many at once as the machine has cores
(`-j` sets another number) and keeps the planned memory of the running jobs
under 90 % of the machine. It ends with its wall time and longest jobs.

`make test T='cdc_*'` runs the tests whose names match a pattern. Tests
marked KNOWN in the `tests.txt` lists are listed known issues: they run in
every regression and are reported without failing it. The formal proofs run
with the tests and again with `make formal`. `make coverage`, `make ber` and
`make synth` run outside CI. The commands of the simulator and of synthesis
are kept in `tools/` (see `tools/README.rst`).

## Measured results

The table lists the figures measured so far, each with the test (run by
`make test T=NAME`) or target that measured it, against the requirement.

| Figure | Measured | Requirement | Measured by |
|---|---|---|---|
| Automatic acquisition from reset, clean link (ring 8QAM, ratio 2.0, 20 dB), symbols per polarization to LOCKED | 84,416 at P = 16, 146,944 at P = 128 | at most 262,144 | `top_clean`, `top_clean_p128` |
| Automatic acquisition and decode with a polarization rotation of 0.5 rad/us, 10,000 ps/nm, 10 ps, 500 MHz, 300 kHz, 50 ppm, 16 dB | LOCKED after 88,640 symbols, BER 3.6e-4 (model 5.2e-3) | within the model bound | `top_rotation` |
| Decode after automatic acquisition, clean link | no bit error in 483,840 bits at P = 16 and 508,032 at P = 128 (model: none) | within the model bound | `top_clean`, `top_clean_p128` |
| Switch to QPSK at 9 dB, then acquisition and decode | LOCKED 86,528 symbols after the switch, BER 3.69e-3 (model 3.09e-3, bound 3.92e-3), no slip | within the model bound, no slip | `top_qpsk_switch` |
| RTL BER at the impairment corner against the model at BER 1e-2 | not measured, the corner link does not acquire (known issue 1) | within 0.25 dB | `make ber` |
| Model against genie-phase AWGN detection at BER 1e-2 (60,000 ps/nm, 40 ps, 3 GHz, 300 kHz, 200 ppm) | 0.51 dB (model at 12.00 dB) | within 1.0 dB | `model_ber_bisection` |
| Dispersion filter SQNR against a double-precision overlap-save, plus and minus 60,000 ps/nm with plus and minus 3 GHz | 51.7 dB, worst block 51.1 dB | at least 35 dB | `cdc_sqnr_pos_up`, `cdc_sqnr_pos_down`, `cdc_sqnr_neg_up`, `cdc_sqnr_neg_down` |
| Same, P = 128, and commits under traffic | worst block 43.1 dB | at least 35 dB | `cdc_sqnr_p128`, `cdc_commit`, `cdc_commit_p128` |
| Coefficient generation of a full bank | 85 cycles at P = 16, 43 at P = 128 | within 8 blocks | `cdc_gen_p16`, `cdc_gen_p128` |
| Scan and dispersion commit, cycles from SCAN to TIMING | 1,748 at P = 16, 412 at P = 128 | 1,728 and 384 (stage allowance) | `top_clean`, `top_clean_p128` |
| Timing lock from the clock-frequency measurement at 12 dB, plus and minus 200 ppm, DGD 11.7 and 35.2 ps at 45 degrees, and with 137 ps/nm of residual dispersion at P = 128 | 9,728 to 9,744 symbols at P = 16, 19,712 to 20,096 at P = 128 | 20,480 (stage budget) | `tr_lock_*`, `tr_lock_residual_cd_p128` |
| Short and long beats back to back through timing recovery, nothing lost or duplicated | 1 pair of 15- and 17-symbol beats in 4,000 beats at P = 16, parity assertion on | occur and pass | `tr_chain_back_to_back` |
| Frequency estimator, NCO error after pull-in from plus and minus 3 GHz | 7.8 MHz worst; residual spread at 9 dB within half of FREQ_TOL | (unit bound 20 MHz) | `carrier_foe_*` |
| Phase estimator at its reset settings, ring ratio 1.5 at 9 dB with a 5 MHz residual, cycle slips | none in 188,000 symbols at P = 16 and 1.5 million at P = 128 | no uncorrected slip in 4 million symbols | `carrier_slip_ratio15_9db`, `carrier_slip_ratio15_128` |
| Frame sync at 9 dB QPSK without slips, false repairs | none in 600,000 symbols at P = 16 and 4 million at P = 128 | no uncorrected slip in 4 million symbols | `back_fs_quiet_p16`, `back_fs_quiet_p128` |
| Monitor estimates against the model | frequency 1.2e-5 of the offset plus 0.5 kHz, SNR 5/256 dB, DGD 0.3 ps, residual dispersion 3 ps/nm; taps turning at 0.5 rad/us 0.16 ps and 3 ps/nm against the taps at the middle of the read | stated in the monitors datasheet | `mon_est`, `mon_taps`, `mon_taps_moving` |
| Estimates read over APB after automatic acquisition, against the applied link (rotation link and clean link) | frequency 499,705 kHz for 499,975 and -32 kHz for 0; DGD 10.09 ps for 10 and 0.26 ps for 0; total dispersion 10,011 ps/nm for 10,000 and -16 for 0; SNR 0.62 dB below the channel on the clean link and 1.84 dB below on the rotation link (known issue 19) | monitors datasheet accuracy | `top_estimates_clean`, `top_estimates` |
| Tap analysis against the link it inverts, up to 600 ps/nm and 44 ps | 3.1 ps, 49 ps/nm | stated in the monitors datasheet | `model_taps_truth` |
| Elastic stage loses or duplicates no sample | proved, unbounded, P = 2 and P = 4 | proved formally | `tr_elastic_proof` |
| Parameter-set commit never mixes two sets in a block, stages that shift tags through a soft reset and the drain at the compensator output included | proved, unbounded, small sizes | proved formally | `formal_commit_t2_l3`, `formal_commit_t4_l6`, `formal_commit_shift_stages`, `formal_commit_split` |
| Output port: handshake rules and FIFO drain | proved, unbounded, P = 2 | (sign-off) | `formal_out_handshake_p2` |
| Output port: order, no loss or duplication | no failure to depth 21 cycles, P = 2 | (sign-off) | `formal_out_stream_p2` |
| Line and branch coverage, unit and top-level tests | lines 96.9 to 100 %, branches 77.8 to 100 % by unit; carrier, frame sync, demapper and output, monitors, control and common cells meet both; front end, compensator, timing recovery and MIMO miss (known issue 12) | 90 % | `make coverage` |
| Mutants | 31 rows in CI: 28 caught by their tests, M08 and M18 waived with reasons, M25 proved equivalent; M33 now joined with `tr_jump_landing_p128` (known issue 8) | every one caught, proved equivalent or among at most two waived | `make mutants`, table in `dv/mutants/mutants.tsv` |
| Every interrupt source with its enable, write-one-to-clear and o_irq, at the top | passes | specified behaviour | `top_interrupts` |
| Layout of the control unit at P = 16, ASAP7, 3.0 ns | 7,512 cells, every net routed, no DRC violation, setup slack +924 ps (slow) and +1,863 ps (fast), hold slack +15 ps (fast) and +24 ps (slow), routed netlist proved equal to the RTL | no violation, no negative slack | `make pnr` |
| Synthesis, P = 128, ASAP7 slow corner, 3.0 ns, by unit | see below | no negative slack | `make synth` |

Synthesis runs unit by unit, with each replicated slice synthesized once at
full width, because the whole design at P = 128 (about 73 million cells and
10.4 mm2) is far beyond one machine. The table gives the sums per unit from
`make synth`, where all 43 runs complete. The estimate slack is the synthesis
tool's layout-aware figure, and the unrepaired slack is before any buffering.
Synthesis spends spare time on area, so a run that meets shows only a few
picoseconds of estimate slack whatever its real margin. The worst paths are
in the sign-off section of the datasheet.

| Unit | Cells | Area (um2) | RAM macros | Estimate slack | Unrepaired slack |
|---|---|---|---|---|---|
| Control | 7.8 k | 958 | 0 | +39 ps | -220 ps |
| Back end (frame sync, demapper, output, monitors) | 3.55 M | 564 k | 299 | +10 ps | -4,965 ps |
| Front end | 3.19 M | 445 k | 0 | +2 ps | -972 ps |
| Dispersion compensator | 30.8 M | 4.23 M | 0 | +7 ps | -927 ps |
| Timing recovery | 3.23 M | 472 k | 0 | +5 ps | -948 ps |
| MIMO and adaptation | 23.7 M | 3.43 M | 322 | -3 ps | -1,054 ps |
| Frequency and phase estimators | 8.67 M | 1.30 M | 784 | +2 ps | -13,362 ps |

Layout runs at P = 8, unit by unit, because the blocks exceed 40,000 cells
(`make synth SYNTH_UNITS=syn/layout_units.txt` gives their counts). Only the
control unit has been laid out. Regressions run at P = 16, and `make lint`
and `make elab` cover both P = 16 and P = 128.

## Known issues

Each line is a missing feature, a missed or unmeasured target, or a weakness
found by a test or by reading, with its reason. Tests marked KNOWN in the
`tests.txt` lists run in every regression without failing it.

1. Acquisition at the edges of the range is incomplete. On the plus edge the
   links now lock within the budget, often at the second attempt because the
   equalizer is unsettled at the first FREQ: `top_acq_corner_plus` after
   222,208 symbols from reset and 99,136 from LOS, `top_edge_mixed_a` after
   192,128, `top_edge_plus` after 240,576, `top_acq_dgd_11p7` after 88,512
   and 122,944 from LOS. They repair no slip, but decode above the model
   bound (BER 1.65e-2 to 2.0e-2 against 1.2e-2 at 12 dB, 6.9e-4 against
   1.4e-4 at 16 dB). The minus edge does not lock (`top_edge_minus`,
   `top_acq_corner_minus`): with 40 ps of DGD and -200 ppm together the
   timing output wanders by 0.118 UI rms (model 0.081), and even the model's
   receiver fed with that output fails, while either impairment alone locks.
   At 35.2 ps of DGD with principal states at 45 degrees CMA needs about 80
   blocks to separate the outputs and the reset CMA_BLOCKS is 32; RDE then
   keeps them mixed and the DC singularity test does not see Y following X
   at a different delay (`top_acq_dgd_35p2`, `mimo_adapt_cma_dgd_45`,
   KNOWN). 80 blocks of CMA cost 48 blocks on every acquisition and still
   left the top-level test in FRAME. At P = 128 neither corner locks
   (`top_acq_corner_plus_p128`, `top_acq_corner_minus_p128`). `make ber`
   therefore stops at lock (after about 11 minutes), and the slip-free run
   of 4 million symbols at the corner is not measured.
2. Ring ratios 1.5 and 3.0. `top_ratio_1p5` locks after 90,624 symbols and
   repairs no slip since the phase estimator's reset settings changed, but
   decodes at BER 5.3e-2 against 2.1e-4, with one polarization at 6.5 dB
   after the equalizer; `top_ratio_3p0` locks after 222,208 symbols and
   decodes at BER 6.3e-4 against 4.1e-4. The RDE criterion depends on the
   SNR: it passes unsettled and mixed equalizers (about 3,200 at 12 dB), and
   also one adapted to the wrong modulation (2,808 to 4,171 with a QPSK link
   and ring 8QAM settings).
3. Decoding at 12 to 16 dB falls short of the model. `top_qpsk` decodes at
   2.4e-4 against 1.25e-4, and `top_backpressure` does not lock in this run
   (8.6e-4 against 1.2e-4 when it did). The signal error after each unit,
   against the model on the same link, put the loss in the MIMO filter and
   adaptation (1.4 to 1.8 dB below the model equalizer, measured before the
   equalizer started from a low-pass); timing recovery costs at most
   0.24 dB and the units after the MIMO 0.07 dB. The adapted taps are now
   within 0.2 dB of a least-squares filter on their own input. `top_rotation`
   passes its bound only because the model loses about 3.5 dB under
   rotation; without rotation the RTL decodes at 4.3e-4 against 9.5e-5. The
   commit, LOS and reset tests at 16 dB (DR-09 to DR-12) pass their own
   checks of the commit, port and reset behaviour and repair no slip, but
   fail on BER (2.2e-2 to 4.1e-2 against about 1.2e-4), because one
   polarization leaves the equalizer at 9 to 13 dB. In `top_commit_b2b` the
   first commit moves the dispersion 120 ps/nm off the scanned value and
   the MIMO output falls to about 6 dB for 9 blocks. The specification does
   not say whether a dispersion change under traffic must be slip-free.
4. Scan and dispersion commit take 1,748 cycles at P = 16 and 412 at
   P = 128 against allowances of 1,728 and 384: coefficient generation, one
   block boundary and the front-end, compensator and timing latency remain.
   The scan flag enters with the block at the compensator input, so the
   first scanned block reaches the scan 188 cycles after SCAN entry at
   P = 16. The totals stay within the budget.
5. The P = 128 timing stage has 3 to 6 beats of margin (20,096 of 20,480
   symbols at worst in the unit tests, 160 of 160 cycles at the top). At
   268 ps/nm of residual dispersion one seed took 41,472 symbols; 137 ps/nm
   is the most the scan leaves. The trim after the jump assumes input on
   every cycle, and acquisition with input gaps is untested.
6. Back-to-back P - 1 and P + 1 beats are not produced at the top level
   (`top_short_long`, `top_short_long_step`). In timing recovery alone they
   occur at P = 16 only near 0 ppm with the loop at the wrap point, and at
   P = 128 in no condition tried. A clock-offset step makes short and long
   beats alternate 2 to 5 cycles apart, with no symbol lost or repeated.
7. In `top_qpsk_switch` the ring tracker does not enter collapse at 9 dB. No
   requirement needs the collapse, so the test reports it and checks the
   decode after the switch.
8. Mutant M33 (timing-loop block sum) is caught by `tr_jump_landing_p128`
   only with its stimulus: across other realizations the mutant moves the
   jump's landing by -0.025 to +0.04 T/2, and the design itself lands 0.005
   to 0.017 T/2 late, an offset the model does not reproduce.
9. The Verilator build of the whole testbench (`top_registers_verilator`)
   takes about 9 minutes and under 4 GB. Its assertions are held off for the
   first four reset cycles, because Verilator starts the `$past` values at
   random too.
10. Timing closure at P = 128. The adaptation's gradient products miss by
    3 ps in the estimate (error port to the product register, one 16x16
    multiply with a fan-out of 124 multipliers). The front-end AGC is timed
    from its input ports (+2 ps); registering them moved the latency and
    failed `top_clean_p128`. Frame sync's block tick (-4,965 ps unrepaired)
    and the phase estimator's delay-line address (-13.4 ns unrepaired, 52
    macros) must be buffered in layout. Layout has run only for the control
    unit. At P = 8 the MIMO slice, the FFT core, the coefficient generator,
    the adaptation and the phase stage exceed 40,000 cells and need further
    parameters or splits, and P = 4 does not elaborate because the skew
    history exceeds a beat. The gate-level test and the check from an X
    start are not run. The fast-corner library lacks the A-to-Y arcs of
    XOR2x2 and XNOR2x2, so those arcs are not timed there.
11. At P = 128 the clean link once decoded 3 bits wrong in 508,032, always
    at the same two symbols, when a control change made it lock earlier, and
    once 2 bits wrong when the front-end latency grew by two cycles. The
    P = 16 run decodes the same superframes correctly, and the cause is not
    found. The final tree decodes the link without error.
12. Coverage misses 90 % in the front end (77.8 % of branches, saturation
    never reached), the MIMO and adaptation (85.0 % of branches, the
    reinitialisation and centering moves), the compensator (its buffer file
    not reached) and timing recovery (its lock detector split after the
    run). Under Verilator 37 unit tests fail that pass in the simulator: the
    compensator ones on a Verilator printing fault now avoided in the
    testbenches, the timing, frame-sync and adaptation ones probably so but
    unconfirmed, and the rest stop at an assertion the test expects.
13. The adaptation has no tap leakage. Centering under blind errors with a
    5 ppm drift ends one tap short (`mimo_adapt_center_blind`, KNOWN).
    Tap analysis under rotation faster than 0.5 rad/us is untested.
14. Monitor limits: the blind noise estimate reads 10 % low at 10 dB, so the
    LLRs are about 10 % too large until the first pilot window after frame
    lock; the frequency conversion has an error of 1.2e-5 of the offset
    plus 0.5 kHz; the DGD estimate folds above 46.9 ps and the residual
    dispersion saturates at plus and minus 1,097 ps/nm.
15. At P = 128 the frequency estimator gives one estimate per about 16
    blocks at the reset FOE_CTRL.BEATS of 64, the first about 6 blocks after
    FREQ starts, so FREQ relies on its 24-block timeout.
16. A commit stays in flight while the stream is stopped after data has
    flowed, and completes once data flows again; SOFT_RST ends it, as the
    interface datasheet specifies.
17. The channel code of the timing model and the symbol code of the carrier
    model in the reference package repeat parts of the channel and
    transmitter modules, and the front-end, compensator, back-end and common
    unit testbenches have no APB port to use the shared APB model.
18. CI misses its 10-minute aim. The last clean-clone run with lint ahead
    of the tests took 28 min 28 s on 8 cores. Lint and the structural
    checks took 9 min 13 s, led by the P = 128 Verilator lint (552 s,
    7.3 GB), and the tests 19 min 15 s with all eight cores busy. The tests need about
    9,100 test-seconds. The top-level tests take 6,100 of them, and in each
    the model BER bound after the simulation takes about 70 % (3,700 s in
    all, against 1,500 s of simulation). With lint, structural checks and
    mutants now in the test queue, the same test times give 22.8 minutes on
    8 cores and 95 on 2, which is the total work divided by the cores. A
    shorter run needs less work, such as a faster model receiver or shorter
    KNOWN top-level tests. This Verilator runs its whole scheduling pipeline
    for `--lint-only` and emits code for every instance, so its lint and
    build time grow with P. The runner waits for free memory, but a job
    that grows after it starts can still be killed when other work shares
    the machine. A `.ci/run` on the shared development machine, at a load
    average of about 59 on its 8 cores, took 70 min 32 s. It lost the
    P = 128 lint and the Verilator build of the whole testbench
    (`top_registers_verilator`) to the kernel's out-of-memory killer, and
    `top_acq_dgd_11p7` (KNOWN) reached the runner's 1,800 s time-out.
19. MON_SNR reads the SNR at the demapper input. On the rotation link it is
    1.84 dB below the channel (`top_estimates`, KNOWN against a 1 dB
    allowance), on the clean link 0.62 dB (`top_estimates_clean`). The noise
    is real: the MIMO taps pass noise above 0.6 Rs, which the low-pass start
    reduced but did not remove. The estimates are not tested at the corners
    of the range, which do not acquire.
20. Frame sync acts on two pilots only past a soft margin, which removes the
    false repairs at 9 dB (2.2e-8 per pilot pair expected). The margin is a
    constant in codes, not scaled from the tracked radius, and at 9 dB QPSK
    1.6e-2 of real slips are repaired one pilot late, so a corrupted span
    can reach two pilot intervals (`back_fs_slipmid9_p128`, KNOWN).
    `top_slip_at_pilot` repairs its first step with one corrupted symbol but
    fails on its BER (2.23e-3) and leaves its second step outside the
    compared superframes. `gsv_fs.sv` (624 lines of logic) and
    `gsv_tr_loop.sv` (606, of which about 170 are declarations and
    assertions) are past the 600-line split guideline.
21. Acquisition at 16 dB with 1 GHz and 100 ppm: `top_interrupts` now
    passes FREQ at its first attempt, but that attempt times out in FRAME
    because the Y output of the equalizer reads -2.2 dB (genie SNR) where
    the model equalizer on the same timing output reaches 15.5 dB. The
    second attempt, which keeps the taps, locks after 232,640 symbols
    (169,152 when the first attempt timed out in the shorter FREQ stage).
    `top_backpressure` fails the same way in FRAME at its second attempt
    (Y output -0.3 dB) and does not lock.
