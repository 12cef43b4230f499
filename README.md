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
  taps. Adaptation by CMA, RDE on radii fixed by the programmed ring ratio and
  DD LMS, each with its own step and an optional gear, latency-compensated
  error alignment, tap centering, singularity rebuild and a normalised error
  power for the sequencer.
- Frequency estimator: ring-partitioned fourth-power differential estimate,
  loop gain geared down from 1 after the first update, 32-bit NCO, rotator on
  every slot, residual of each estimate reported to the sequencer.
- Carrier-phase estimator: ring tracker with collapse recovery, weighted
  fourth-power window of 8 to 64 symbols, parallel prefix unwrapping, second
  stage with ring-aware decisions, joint-polarization option with a tracked
  inter-polarization offset.
- Frame sync: header search at every slot, swap and quadrant removal, lock on
  two headers, pilot-aided slip repair from one pilot interval of delay, slip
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

The test command, which CI runs through `.ci/run` after installing what it
needs, is:

```
make lint elab mutants test
```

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
| Automatic acquisition from reset, clean link (ring 8QAM, ratio 2.0, 20 dB), symbols per polarization to LOCKED | 97,088 at P = 16, 208,384 at P = 128 | at most 262,144 | `top_clean`, `top_clean_p128` |
| Automatic acquisition and decode with a polarization rotation of 0.5 rad/us, 10,000 ps/nm, 10 ps, 500 MHz, 300 kHz, 50 ppm, 16 dB | LOCKED after 97,088 symbols, BER 1.24e-3 (model 5.2e-3) | within the model bound | `top_rotation` |
| Decode after automatic acquisition, clean link | no bit error in 483,840 bits at P = 16 and 508,032 at P = 128 (model: none) | within the model bound | `top_clean`, `top_clean_p128` |
| RTL BER at the impairment corner against the model at BER 1e-2 | not measured, the corner link does not acquire (known issue 1) | within 0.25 dB | `make ber` |
| Model against genie-phase AWGN detection at BER 1e-2 (60,000 ps/nm, 40 ps, 3 GHz, 300 kHz, 200 ppm) | 0.51 dB (model at 12.00 dB) | within 1.0 dB | `model_ber_bisection` |
| Dispersion filter SQNR against a double-precision overlap-save, plus and minus 60,000 ps/nm with plus and minus 3 GHz | 51.7 dB, worst block 51.1 dB | at least 35 dB | `cdc_sqnr_pos_up`, `cdc_sqnr_pos_down`, `cdc_sqnr_neg_up`, `cdc_sqnr_neg_down` |
| Same, P = 128, and commits under traffic | worst block 43.1 dB | at least 35 dB | `cdc_sqnr_p128`, `cdc_commit`, `cdc_commit_p128` |
| Coefficient generation of a full bank | 84 cycles at P = 16, 42 at P = 128 | within 8 blocks | `cdc_gen_p16`, `cdc_gen_p128` |
| Timing lock from the clock-frequency measurement at 12 dB, plus and minus 200 ppm, DGD 11.7 and 35.2 ps at 45 degrees | 8,624 to 8,640 symbols at P = 16, 18,048 to 18,432 at P = 128 | 20,480 (stage budget) | `tr_lock_qpsk_12db`, `tr_lock_8qam_12db`, `tr_lock_qpsk_12db_p128`, `tr_lock_8qam_12db_p128` |
| 127- and 129-symbol beats back to back through timing recovery, nothing lost or duplicated | 5 back-to-back pairs, parity assertion on | occur and pass | `tr_chain_back_to_back` |
| Frequency estimator, NCO error after pull-in from plus and minus 3 GHz | 12.3 MHz worst | (unit bound 20 MHz) | `carrier_foe_*` |
| Monitor estimates against the model | frequency 1.2e-5 of the offset plus 0.5 kHz, SNR 5/256 dB, DGD 0.3 ps, residual dispersion 3 ps/nm | stated in the monitors datasheet | `mon_est`, `mon_taps` |
| Estimates read over APB after automatic acquisition, against the applied link (rotation link above and clean link) | frequency 497,324 kHz for 499,975 and 722 kHz for 0; DGD 10.36 ps for 10 and 0.77 ps for 0; total dispersion 10,009 ps/nm for 10,000 and -29 for 0; SNR 2.7 dB and 2.2 dB below the channel (known issue 19) | monitors datasheet accuracy | `top_estimates`, `top_estimates_clean` |
| Tap analysis against the link it inverts, up to 600 ps/nm and 44 ps | 3.1 ps, 49 ps/nm | stated in the monitors datasheet | `model_taps_truth` |
| Elastic stage loses or duplicates no sample | proved, unbounded, P = 2 and P = 4 | proved formally | `tr_elastic_proof` |
| Parameter-set commit never mixes two sets in a block, stages that shift tags through a soft reset included | proved, unbounded, small sizes | proved formally | `formal_commit_t2_l3`, `formal_commit_t4_l6`, `formal_commit_shift_stages` |
| Output port: handshake rules and FIFO drain | proved, unbounded, P = 2 | (sign-off) | `formal_out_handshake_p2` |
| Output port: order, no loss or duplication | no failure to depth 21 cycles, P = 2 | (sign-off) | `formal_out_stream_p2` |
| Line and branch coverage of unit tests | measured on an earlier revision and not rerun: ctrl 100 / 98.5 %, carrier 99.3 / 97.1 %, demapper and output port 100 / 98.7 %, common cells 100 / 100 % | 90 % | `make coverage` |
| Mutants | 30 rows in CI: 27 caught by their tests, M08 and M18 waived with reasons, M25 proved equivalent; M33 drawn after the last change, survives and has not joined (known issue 8) | every one caught, proved equivalent or among at most two waived | `make mutants`, table in `dv/mutants/mutants.tsv` |
| Every interrupt source with its enable, write-one-to-clear and o_irq, at the top | passes | specified behaviour | `top_interrupts` |
| Synthesis, P = 128, ASAP7 slow corner, 3.0 ns, by unit | see below | no negative slack | `make synth` |

Synthesis runs unit by unit, with each replicated slice synthesized once at
full width, because the whole design at P = 128 is far beyond one machine.
The table gives the sums per unit from `make synth`. The estimate slack is
the synthesis tool's layout-aware figure, and the unrepaired slack is before
any buffering. The control and back-end runs were made before the last
changes to frame sync and the monitors, and are not yet repeated. The
details, worst paths and incomplete runs are in the sign-off section of the
datasheet.

| Unit | Cells | Area (um2) | RAM macros | Estimate slack | Unrepaired slack |
|---|---|---|---|---|---|
| Control | 6.6 k | 809 | 0 | +4 ps | -129 ps |
| Back end (frame sync, demapper, output, monitors) | 3.49 M | 556 k | 288 | +23 ps | -1,861 ps |
| Front end | 3.19 M | 445 k | 0 | 0 ps | -957 ps |
| Dispersion compensator | 30.8 M | 4.22 M | 0 | -17 ps | -970 ps |
| Timing recovery (incomplete) | 0.17 M | 25 k | 0 | +9 ps | -535 ps |
| MIMO and adaptation | 23.7 M | 3.43 M | 322 | +1 ps | -926 ps |
| Frequency and phase estimators | 8.68 M | 1.30 M | 784 | +1 ps | -13,362 ps |

Layout has not been run, so no reduced layout size is chosen yet and no
layout, equivalence or gate-level figure is claimed. Regressions run at
P = 16, and `make lint` and `make elab` cover both P = 16 and P = 128.

## Known issues

Each line is a missing feature, a missed or unmeasured target, or a weakness
found by a test or by reading, with its reason. Tests marked KNOWN in the
`tests.txt` lists run in every regression without failing it.

1. Automatic acquisition fails at the edges of the range. In `top_edge_plus`,
   `top_edge_minus`, `top_edge_plus_p128`, `top_acq_corner_plus`,
   `top_acq_corner_minus`, `top_acq_dgd_11p7` and `top_acq_dgd_35p2` the
   sequencer meets TIMING and CMA and then times out in FREQ, because the mean
   frequency residual of a window stays outside FREQ_TOL (the NCO word read
   +3.63 GHz for a +3 GHz link after the retries). `top_edge_mixed_a` reaches
   FRAME and times out, and `top_edge_mixed_b` locks but repairs a slip in a
   slip-free run. The RTL BER against the model at the corner (`make ber`),
   the slip-free run of 4 million symbols and the acquisition time at the
   corners and from LOS are therefore not measured.
2. Blind CMA does not settle the equalizer at ring ratios 1.5 and 3.0 in the
   CMA_BLOCKS of the reset value (`top_ratio_1p5`, `top_ratio_3p0`). At 1.5
   and 16 dB, RDE then holds an unsettled state whose error power (2,100 to
   4,900) passes RDE_THRESH, so the RDE criterion cannot tell it from a
   settled equalizer at 12 dB (3,500 to 5,000). With CMA_BLOCKS at 112 the
   ratio 1.5 link locks in 175,104 symbols but decodes at BER 1.26e-3 against
   a bound of 2.1e-4. At 3.0, 18 dB and 0.85 T of DGD, CMA makes no progress
   in 110 blocks and the singularity check rebuilds the Y taps falsely in RDE.
3. Decoding at 12 to 16 dB falls short of the model. `top_qpsk` acquires in
   103,232 symbols but its BER is 4.2e-4 against a bound of 1.25e-4. The
   backpressure, FIFO, commit and beat-length tests at 16 dB
   (`top_backpressure`, `top_fifo_full`, `top_commit_b2b`, `top_short_long`),
   when they lock, show BERs of 6.3e-4 to 2.2e-2 against bounds near 1e-4 and
   repair slips where none was sent. Their checks of the port, commit and
   reset behaviour cannot pass until they acquire and decode, so the
   top-level tests of DR-09, DR-10, DR-11 and DR-12 are KNOWN. The parameter
   set of every block in every unit is checked in every top-level test that
   runs (set checker), and no violation has been seen.
4. The scan and the dispersion commit take 868 cycles at P = 128 against 384
   in the budget, and 2,380 at P = 16 against 1,728. The commit made at reset
   cannot drain while the scan marks the compensator output invalid, and the
   sequencer commit then waits for its own beats to reach the demapper. The
   clean link still acquires within budget at P = 128 (208,384 symbols, 420
   cycles of margin). Ending the drain at the compensator output for a
   dispersion-only commit is the planned fix.
5. At P = 128, timing lock with residual dispersion takes 34,688 to 38,528
   symbols against 20,480 (`tr_lock_residual_cd_p128`, KNOWN), because the
   clock-frequency preload is 11 to 18 ppm off. The scanned dispersion is now
   the centre of its candidate, so the residual is at most 137 ps/nm, but the
   top-level effect of that change has been measured only on the clean,
   rotation and bring-up links.
6. `top_short_long` does not produce back-to-back P - 1 and P + 1 beats at
   the top level at 30 ppm. They are produced and checked in timing recovery
   alone (`tr_chain_back_to_back`).
7. In `top_qpsk_switch` the ring tracker does not enter collapse within 160
   blocks at 9 dB. No requirement needs the collapse, so the test reports it
   and checks the decode after the switch.
8. Mutant M33 (timing-loop block sum) survives the timing tests tried and has
   not joined CI. With a steady clock offset the fault leaves the
   block-to-block rotation unchanged and moves only the phase jump slightly.
   It needs a test or a proof.
9. The Verilator build of the whole top-level testbench
    (`top_registers_verilator`) is KNOWN and capped. Its memory use is now
    about 2.2 GB in the front end and 1.2 GB per compiler process, but an
    uncapped run has not completed, so it stays capped.
10. `make synth` fails, as it must while a run is missing: the
    timing-recovery interpolator and detector runs at P = 128 ran out of
    memory, so the timing-recovery figures are incomplete. Other figures:
    the compensator's coefficient path misses by 17 ps in the estimate, an
    assumption at a black-box boundary (the prefix network alone meets the
    clock by 288 ps); the front-end Gram-Schmidt and AGC gain broadcast meets
    by 0 and 14 ps; one delay-line address register of the phase estimator
    drives 52 macros and must be buffered in layout. Layout, equivalence and
    the gate-level test are not run, and the reduced layout sizes are not
    chosen (DR-13).
11. Some stages still hold more than one add: the scan's accumulate and
    first compare, and the smoothing of the adaptation's error power (a
    20-bit subtract and add in a one-cycle loop).
12. Line and branch coverage was measured on an earlier revision for ctrl,
    carrier, the demapper and output port and the common cells, and is not
    measured for the front end, dispersion compensator, timing recovery,
    MIMO, frame sync and monitors.
13. The adaptation has no tap leakage, and centering with blind errors is not
    verified. The tap engine reads the taps over about 500 cycles while the
    adaptation updates them, so one analysis can mix a few updates.
14. Monitor limits: the blind noise estimate reads 10 % low at 10 dB; the
    frequency conversion has an error of 1.2e-5 of the offset plus 0.5 kHz;
    the DGD estimate folds above 46.9 ps and the residual dispersion
    saturates at plus and minus 1,097 ps/nm.
15. At P = 128 the frequency estimator gives one estimate per 16 blocks at
    the reset FOE_CTRL.BEATS of 64, so FREQ takes at least about 12 blocks.
16. A commit stays in flight while no valid beat reaches the demapper output,
    for example while the ADC stream is stopped, and completes once data
    flows again.
17. The channel code of the timing model and the symbol code of the carrier
    model in the reference package repeat parts of the channel and
    transmitter modules, and the front-end, compensator, back-end and common
    unit testbenches have no APB port to use the shared APB model.
18. A run of `.ci/run` takes 21 to about 40 minutes on 8 cores against the
    10 that CI aims at. Verilator lint of the P = 128 build, the top-level
    tests and the capped Verilator build of `top_registers_verilator` (which
    can run into the 30-minute limit of one test) take most of it, and a
    2-core machine will take longer.
19. MON_SNR reads 2.7 dB below the channel SNR on the rotation link and
    2.2 dB below on the clean link (`top_estimates`, `top_estimates_clean`,
    KNOWN), beyond the 1 dB implementation penalty the test allows. The
    conversion agrees with MON_NOISE and the radii, so the excess is in the
    noise measured at the pilots. On the clean link the reference model
    reads 19.9 dB. The estimates are not yet tested at the corners of the
    range, which do not acquire (known issue 1).
