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
  coefficients generated from one dispersion value (a row per cycle) with the
  receive matched filter (root-raised cosine, roll-off 0.2) folded in,
  double-buffered and swapped on a block boundary, and a blind scan of 512
  candidates at once.
- Timing recovery: cubic Farrow interpolator, polarization-diverse Gardner
  detector on the determinant of the 2x2 clock-tone matrix, clock-frequency
  preload with a phase jump that puts sample 0 on the symbol centre, PI loop
  with lower gains once locked on a noisy detector, block lock detector,
  elastic stage emitting P - 1, P or P + 1 symbols, and from P = 64 up a mu
  warp that corrects the cubic interpolator's delay at the band edges.
- MIMO filter: 2x2 butterfly, 7 to 31 T/2-spaced taps, 10-bit data, 14-bit
  taps. Error slots one in 4 symbols at P = 16 and one in 16 at P = 128,
  blind steps halved per doubling of the input power from an RMS of 200.
  Adaptation from a low-pass start by CMA, RDE and DD LMS on the
  programmed ring levels, each with its own step and an optional gear, taps
  held in 30-bit accumulators with a programmable leakage, latency-compensated
  error alignment, tap centering, singularity rebuild after which the rebuilt
  output alone adapts blind again, a check of the two output powers for
  coupling that holds CMA until the outputs are separated, and the error
  power of each output for the sequencer.
- Frequency estimator: ring-partitioned fourth-power differential estimate
  over a lag of 1, 4 or 8 symbols chosen from the last residual, loop gain
  geared down from 1 after the first update and restarted when the lag
  widens, 32-bit NCO whose word is kept within plus or minus Rs / 8, rotator
  on every slot, residual of each estimate reported to the sequencer.
- Carrier-phase estimator: ring tracker with collapse recovery, weighted
  fourth-power window of 8 to 64 symbols, parallel prefix unwrapping, second
  stage with ring-aware decisions, joint-polarization option with a tracked
  inter-polarization offset.
- Frame sync: header search at every slot, swap and quadrant removal, lock on
  two headers, pilot-aided slip repair on windows of three pilots against
  half the tracked pilot amplitude, the slip placed by the pilot pair or by a
  step flag, slip and step events for the monitors.
- Soft demapper: ring-aware max-log LLRs scaled by the noise variance, which a
  blind estimate seeds before frame lock; output port packing data symbols
  into full beats ahead of a skid FIFO.
- Monitors: pilot BER, EVM, noise variance and its reciprocal, frequency
  offset, SNR, DGD and residual dispersion read from the taps, slip, step,
  header-loss, singularity and drop counters latched together, 64 KiB
  snapshot readable over APB.
- Control: APB4 register file, shadowed parameter sets committed on block
  boundaries, a dispersion change committed in DD ramped in steps,
  acquisition sequencer with a criterion on the signal of each
  stage, software hold and force, LOS, interrupts. The C register header is
  `sw/gsv_regs.h`.

The datasheet is in `doc/` (reStructuredText), starting at `doc/index.rst`.
Ports and registers are specified in `doc/interface.rst`.

## Running the checks

The test command, which CI runs through `.ci/run` after installing what it
needs, is:

```
make test LISTS=.ci/checks.txt
```

It runs lint (Verilator and slang at P = 16 and P = 128), the structural
check of both sizes, the mutants, line and branch coverage (`make coverage`)
and every unit, formal and top-level test as one queue: each line of `.ci/checks.txt` is one more job beside the test
lists. `make lint elab mutants test` runs the same checks one target after
another. The runner (`dv/run_tests.py`)
starts the longest jobs first, runs as many at once as the machine has cores
(`-j` sets another number) and keeps the planned memory of the running jobs
under 90 % of the machine. It ends with its wall time and longest jobs.

`make test T='cdc_*'` runs the tests whose names match a pattern. Tests
marked KNOWN in the `tests.txt` lists are listed known issues: they run in
every regression and are reported without failing it. The formal proofs run
with the tests and again with `make formal`. `make ber`, `make slip-run`,
`make fs-sweep`, `make eqgap`, `make synth`, `make pnr` and `make gate` run
outside CI. The commands of the simulator and of synthesis
are kept in `tools/` (see `tools/README.rst`).

## Measured results

The table lists the figures measured so far, each with the test (run by
`make test T=NAME`) or target that measured it, against the requirement.

| Figure | Measured | Requirement | Measured by |
|---|---|---|---|
| Automatic acquisition from reset, clean link (ring 8QAM, ratio 2.0, 20 dB), symbols per polarization to LOCKED | 100,992 at P = 16, 162,304 at P = 128 | at most 262,144 | `top_clean`, `top_clean_p128` |
| Acquisition at P = 128 from reset and from the end of LOS, clean link | 162,304 symbols from reset, 166,912 from the end of LOS | at most 262,144 | `top_acq_clean_p128` |
| Automatic acquisition and decode with a polarization rotation of 0.5 rad/us, 10,000 ps/nm, 10 ps, 500 MHz, 300 kHz, 50 ppm, 16 dB | LOCKED after 100,992 symbols, BER 1.2e-4 (model 9.7e-3) | within the model bound | `top_rotation` |
| Automatic acquisition and decode with a polarization rotation of 0.25 rad/us on the same link | LOCKED after 100,992 symbols, BER 1.0e-4 (49 of 483,840 bits; model 1.0e-3, bound 7.7e-4) | within the model bound | `top_rotation_tracked` |
| Polarization rotation that the receiver's adaptation in double precision tracks within 0.5 dB on that link at 16 dB | 0.5 rad/us at P = 16 (0.15 dB), not 1 rad/us (0.57 dB), so `top_rotation` runs at the tracked rate; no lock at P = 128 | stated in the equalizer datasheet, a top-level case at that rate | `model_rotation_p16`, `model_rotation_p128`, `top_rotation` |
| Decode after automatic acquisition, clean link | no bit error in 483,840 bits at P = 16, 1 in 508,032 at P = 128 (model: none, known issue 10) | within the model bound | `top_clean`, `top_clean_p128` |
| Decode of QPSK at 12 dB after automatic acquisition | BER 1.7e-4, 54 errors (model 8.5e-5, bound 1.21e-4 with an allowance of 58.7 errors) | within the model bound | `top_qpsk` |
| Switch to QPSK at 9 dB, then acquisition and decode | LOCKED 122,816 symbols after the switch, BER 2.92e-3 (model 2.89e-3, bound 4.01e-3 with its count allowance), no slip | within the model bound, no slip | `top_qpsk_switch` |
| QPSK link while the receiver is still in ring 8QAM, 16 dB: ring threshold collapse, then the switch | collapse flagged with its interrupt and cover point; LOCKED 101,440 symbols after the switch, no bit error in 241,920 | collapse path reached, decode within the model bound | `top_qpsk_collapse_16db` |
| Reset, LOS, soft reset and backpressure under traffic, then acquisition and decode | within the bound: `top_backpressure` 1.32e-4 (64 errors, bound 1.13e-4 with an allowance of 77.9 errors), `top_fifo_full` 5.5e-5, `top_los_tready_low` 9.6e-5, `top_soft_reset_tready` 6.9e-5, `top_soft_reset_mid` 9 errors of 19.6 allowed, `top_reset_mid_traffic_long` 70 of 81.9 over 40 superframes; `top_reset_mid_traffic` passed in the last `.ci/run` (7 errors of 17.9 allowed, locked again after 115,568 symbols) and missed its bound over its 4 superframes in earlier runs (known issue 3) | decode within the model bound | `top_backpressure`, `top_fifo_full`, `top_los_tready_low`, `top_soft_reset_tready`, `top_soft_reset_mid`, `top_reset_mid_traffic`, `top_reset_mid_traffic_long` |
| RTL BER at the impairment corner against the model at BER 1e-2 | LOCKED after 100,096 symbols; 0.23 dB above the receiver's own chain in double precision at P = 16 (1e-2 at 12.35 dB); 0.64 dB above the model's block equalizer (1e-2 at 11.94 dB; RTL 1.39e-2 at 11.94 dB and 9.45e-3 at 12.69 dB, so 1e-2 at 12.58 dB) (known issue 1); every gap read between measured points; the plus corner gave no figure on this tree (known issue 29) | within 0.25 dB | `make ber` |
| Model against genie-phase AWGN detection at BER 1e-2 (60,000 ps/nm, 40 ps, 3 GHz, 300 kHz, 200 ppm) | 0.51 dB with the model's block equalizer (model at 12.00 dB); 0.89 dB with the receiver's own adaptation in double precision at P = 16, LOCKED after 85,072 symbols; no lock at P = 128 (known issue 22) | within 1.0 dB | `model_ber_bisection`, `model_eq_corner_p16`, `model_eq_corner_p128` |
| MIMO output against the receiver's adaptation in double precision on the RTL's own timing output, the model following the RTL's mode changes | within 0.1 dB on 48 of 65 runs (63 top-level cases at P = 16, the clean link and the plus-edge corner at P = 128), among them `top_clean` 0.00 and 0.00 dB at P = 16 and 0.02 and 0.08 dB at P = 128 (0.24 and 0.08 dB after the split start values of the coefficient generator moved acquisition by 8 cycles, on a run of `top_clean_p128` outside `make eqgap`); largest gap 1.15 dB (`top_edge_minus` Y); all on the tree before the coupling and DD changes; on the current tree the first 44 of 85 cases at P = 16: 27 within 0.1 dB, the model more than 0.1 dB behind on 6, 2 timed out, 9 with no figure, `top_edge_minus` not locked; per case in the equalizer datasheet (known issues 24, 29) | within 0.1 dB | `make eqgap` |
| Dispersion filter SQNR against a double-precision overlap-save, matched filter included, plus and minus 60,000 ps/nm with plus and minus 3 GHz | 51.4 to 51.5 dB, worst block 50.9 dB | at least 35 dB | `cdc_sqnr_pos_up`, `cdc_sqnr_pos_down`, `cdc_sqnr_neg_up`, `cdc_sqnr_neg_down` |
| Same, P = 128, and commits under traffic | worst block 47.1 dB | at least 35 dB | `cdc_sqnr_p128`, `cdc_commit`, `cdc_commit_p128` |
| Coefficient generation of a full bank, matched-filter gain included | 91 cycles at P = 16, 49 at P = 128 | within 8 blocks | `cdc_gen_p16`, `cdc_gen_p128` |
| Scan and dispersion commit, cycles from SCAN to TIMING | 1,744 at P = 16, 428 at P = 128 | 1,728 and 384 (stage allowance) | `top_clean`, `top_clean_p128` |
| Frequency and phase stages, cycles | 488 at P = 16, 64 at P = 128 | 768 and 96 (stage allowance) | `top_clean`, `top_clean_p128` |
| Acquisition time of every stage against its allowance, from reset and from the end of LOS, at P = 16 and P = 128 | at P = 16 the edge and corner links lock at the first attempt: 100,992 to 133,120 symbols from reset (edge links 100,992 to 133,120, `top_acq_corner_plus` 115,840), 99,200 to 124,416 from LOS (`top_acq_corner_plus` 124,416, `top_acq_corner_minus` 99,648); at P = 128 162,304 from reset in both cases and 166,912 from LOS on the clean link; per stage in the control datasheet | at most 262,144 in total | `top_clean`, `top_clean_p128`, `top_acq_clean_p128`, `top_acq_dgd_*`, `top_acq_corner_plus`, `top_acq_corner_minus`, `top_edge_*`, `top_ratio_1p5` |
| Timing lock from the clock-frequency measurement at 12 dB, plus and minus 200 ppm, DGD 11.7 and 35.2 ps at 45 degrees, with 137 ps/nm of residual dispersion at P = 128, and with 10 % idle input cycles | 9,648 to 9,744 symbols at P = 16, 19,712 to 20,096 at P = 128 | 20,480 (stage budget) | `tr_lock_*`, `tr_lock_residual_cd_p128`, `tr_gaps`, `tr_gaps_p128` |
| FREQ_EST pulsed again during a measurement or jump, ring 8QAM at 20 dB, 40 ppm, FREQ_BLOCKS = 1, assertions on | every pulse ends in one preload and a lock unless the next pulse restarts it first; LOCKED 130 to 165 cycles after the last pulse at P = 128 (16,640 to 21,120 symbols), over the budget for pulses that meet a jump or trim step on its way to the detector (known issue 5); 414 to 452 cycles at P = 16 | 20,480 (stage budget) | `tr_freq_*` |
| FREQ_EST at every block from TIMING restarts on noise, written 41 times 15 cycles apart, and pairs 50 to 52 cycles apart, at the top | no assertion; after the writes LOCKED 606 cycles after the last at P = 16 and 154 at P = 128; pairs at P = 128 lock 159 to 161 cycles after the second (known issue 5); a TIMING entry on a 40 ppm link after 300 blocks of restarts locks after 607 cycles at P = 16 and 184 at P = 128 (known issue 5) | 1,280 and 160 cycles (stage allowance) | `top_freq_est_*` |
| Timing output on the links of the top-level cases through the model channel, and after LOS and a soft reset, against the model's timing loop on the same input | samples matched-filtered as the compensator does; edge-minus link: wander 0.061 T/2 (model 0.055); after LOS and reset within 0.15 dB of the model at P = 16 and 0.07 dB at P = 128, at P = 128, with the mu warp of the NCO, the wander after LOS is 0.021 T/2 against 1.25 times the model's 0.018, while after a soft reset it is 0.025 against 1.25 times 0.016, over its bound (known issue 5) | within the unit bounds | `tr_link_edge_minus`, `tr_link_los`, `tr_link_soft_reset`, `tr_link_los_p128`, `tr_link_soft_reset_p128` |
| Short and long beats back to back through timing recovery, nothing lost or duplicated | 2 pairs of 15- and 17-symbol beats in 4,000 beats at P = 16, parity assertion on | occur and pass | `tr_chain_back_to_back` |
| P - 1 and P + 1 beats back to back through the whole chain, 0 ppm clean link with the loop phase at the elastic stage's wrap | 182 beats of P - 1 and 181 of P + 1, 38 of them back to back, LOCKED in every read, no bit error in 1,935,360 | occur, decode and frame lock hold | `top_short_long_wrap` |
| ADC gaps of 1 to 8 and 16 cycles on noise, each length at offsets of -3 to +4 cycles from a block start | no assertion, ADC_GAP raised, 32 block starts in 32 blocks at every stream after the gaps, at P = 16 and P = 128 | legal input | `top_adc_gaps`, `top_adc_gaps_p128` |
| Ring-tracker updates with block ends 1 to 7 cycles apart, against the model's update of each block | worst 0.48 of the bound at P = 16, 0.41 at P = 128 | within the unit bound | `carrier_tracker_short_blocks`, `carrier_tracker_short_blocks_128` |
| LOS from one gap block or one zero-power block, windows at -2 to +2 cycles from a block start, BLOCKS = 1 | LOS for the window on the block grid alone, both kinds, at P = 16 and P = 128 | control datasheet, loss of signal | `top_los_grid`, `top_los_grid_p128`, `ctrl_los_grid`, `ctrl_los_grid_p128` |
| Mode change to QPSK and back under traffic on a ring 8QAM link at 22 dB | every beat flagged QPSK has b2 zero and no beat flagged ring 8QAM holds QPSK symbols; LOCKED 4 cycles after the switch back, no bit error in 278,208; unit cases with every symbol carrying its own beat's mode | every beat demapped in the mode its flag gives | `top_qpsk_traffic`, `back_out_mode_p16`, `back_out_mode_p128` |
| Acquisition and decode of short superframes, N = 32 and K = 8 at ring ratio 2.45 (three links) and K = 14 at 3.0, 22 dB, SKIP_SCAN | LOCKED after 4,792 to 4,832 cycles at P = 16 and 1,044 to 1,108 at P = 128, no bit error | 16,384 and 2,048 cycles | `top_ratio_2p45_short_*`, `top_ratio_3p0_short` |
| Acquisition and decode at ring ratio 1.52 at P = 128, N = 64, K = 32, 22 dB, up to 1,800 ps/nm, 250 MHz and 25 ppm, random polarization, SKIP_SCAN, four links | LOCKED after 1,044 to 1,348 cycles, no bit error on either output from LOCKED on (314,496 bits each) | 2,048 cycles, within the model bound | `top_ratio_1p52_s1_p128` to `_s4_p128` |
| Equalizer separation at 35.2 ps of DGD with principal states at 45 degrees | outputs 0.99 and 0.98 on their own sources; the coupling check reads them separated after 25 blocks, within the 32 of CMA | separated within the CMA stage | `mimo_adapt_cma_dgd_45` |
| Frequency estimator, NCO error after pull-in from plus and minus 3 GHz; at P = 128 within the stage | 7.8 MHz worst; within 8.1 MHz from 96 cycles after FIRST at P = 128; residual spread at 9 dB within half of FREQ_TOL | (unit bound 20 MHz) | `carrier_foe_*`, `carrier_foe_stage_128_pos`, `carrier_foe_stage_128_neg` |
| Phase estimator at its reset settings, ring ratio 1.5 at 9 dB with a 5 MHz residual, cycle slips | none in 188,000 symbols at P = 16 and 1.5 million at P = 128 | no uncorrected slip in 4 million symbols | `carrier_slip_ratio15_9db`, `carrier_slip_ratio15_128` |
| Frame sync at 9 dB QPSK without slips, false repairs | none in 600,000 symbols at P = 16 and 4 million at P = 128 | no uncorrected slip in 4 million symbols | `back_fs_quiet_p16`, `back_fs_quiet_p128` |
| Frame sync at 9 dB QPSK, slips with and without a step flag, placed by the pilot pair or the flag | every slip of the tests within its span; 400 unflagged slips over 200 seeds: 199 repaired at the first pilot after the slip, 201 one pilot early, none late, longest span 0.99 interval; computed per unflagged slip: two pilots early or late 9e-5, against 7.0e-5 to 7.5e-5 for the best placement from the pilots alone (known issue 19) | no corrupted span over one pilot interval | `back_fs_slipmid9_p128`, `back_fs_slipnf9_p16`, `back_fs_slipnf9_p128`, `make fs-sweep` |
| Slip run at the impairment corner, 40 parts that each acquire from reset | seeds 101 to 140 and 141 to 180: every part LOCKED after 99,200 to 127,488 symbols, 4,072,320 symbol periods decoded in each run at BER 1.32e-2 to 2.74e-2 with no slip and no corrupted span; slips added to the decoded data: every slip of 100 and 126 data symbols and 7,999 of 8,000 of 66 reported over the limit | no uncorrected slip in 4 million symbols, no span over one pilot interval | `make slip-run`, `SLIP_RUN_INJECT=1` |
| Monitor estimates against the model | frequency 1.2e-5 of the offset plus 0.5 kHz, SNR 5/256 dB, DGD 0.3 ps, residual dispersion 3 ps/nm; taps turning at 0.5 rad/us 0.16 ps and 3 ps/nm against the taps at the middle of the read; in every cycle the outputs of each engine match the model's results of one run, over 24 tap analyses back to back and 48 estimates | stated in the monitors datasheet | `mon_est`, `mon_taps`, `mon_taps_moving`, `mon_taps_publish` |
| Estimates read over APB after automatic acquisition, against the applied link | clean link: frequency +18 kHz off, SNR 0.18 dB below the channel, DGD 0.32 ps for 0, total dispersion +22 ps/nm off; rotation link: -200 kHz, 1.11 dB below, 10.13 ps for 10, -2 ps/nm; at the corners (12 dB): DGD 43.47 and 11.09 ps for 40, total dispersion -61 and +8 ps/nm off, frequency and SNR reported only (known issue 18) | monitors datasheet accuracy | `top_estimates_clean`, `top_estimates`, `top_estimates_corner`, `top_estimates_corner_minus`, `model_taps_corner` |
| Tap analysis against the link it inverts, up to 600 ps/nm and 44 ps | 3.1 ps, 49 ps/nm | stated in the monitors datasheet | `model_taps_truth` |
| Elastic stage loses or duplicates no sample | proved, unbounded, P = 2 and P = 4 | proved formally | `tr_elastic_proof` |
| Parameter-set commit never mixes two sets in a block, stages that shift tags through a soft reset and the drain at the compensator output included | proved, unbounded, small sizes | proved formally | `formal_commit_t2_l3`, `formal_commit_t4_l6`, `formal_commit_shift_stages`, `formal_commit_split` |
| Dispersion change committed in DD under traffic, ramped at the reset CD_RAMP of 10 ps/nm every 16 blocks | 137 ps/nm: one set change per step at every stream, no slip, 180 errors against 250 allowed; two commits back to back, 120 ps/nm up and back: 316 against 376; one ramp step costs the receiver's adaptation in double precision 0.18 dB at 10 ps/nm and 0.66 dB at 20 | one set per block, no span over one pilot interval, within the model bound | `top_commit_ramp_137`, `top_commit_b2b`, `model_ramp_step_p16`, `ctrl_commit_ramp*` |
| Dispersion change of 2,000 ps/nm committed in DD under traffic, on a link whose dispersion moves with the ramp | 200 steps in 3,385 blocks, one set change per step at every stream, compensator 130 to 140 ps/nm from the link, no slip, longest span 3 symbols, BER 1.11e-4 against a bound of 1.30e-4 | one set per block, no span over one pilot interval, within the model bound | `top_commit_ramp_2000_link` |
| Output port: handshake rules and FIFO drain | proved, unbounded, P = 2 | (sign-off) | `formal_out_handshake_p2` |
| Output port: order, no loss or duplication | no failure to depth 21 cycles, P = 2; the elastic-stage properties also run as assertions under random traffic at P = 16 and P = 2 | (sign-off) | `formal_out_stream_p2`, `formal_elastic_sim_p16`, `formal_elastic_sim_p2` |
| Line and branch coverage in Verilator, unit tests with `top_registers` and `top_clean` | lines and branches: front end 100 and 100 %, compensator 99.6 and 97.2, timing recovery 98.6 and 97.8, MIMO and adaptation 97.8 and 94.9, carrier 100 and 98.2, frame sync 99.2 and 95.1, demapper and output 100 and 98.8, monitors 97.5 and 98.6, control 100 and 98.3, common cells 100 and 100; 26 of 26 cover points | 90 % | `make coverage` (in CI) |
| Mutants | 31 rows in CI: 28 caught by their tests, M08 and M18 waived with reasons, M25 proved equivalent (known issue 7) | every one caught, proved equivalent or among at most two waived | `make mutants`, table in `dv/mutants/mutants.tsv` |
| Every interrupt source with its enable, write-one-to-clear and o_irq, at the top | passes; LOCKED at the first attempt after 113,728 symbols from the sequencer start | specified behaviour | `top_interrupts` |
| Netlist from synthesis in place of a module's RTL in `top_clean`, started from X | control, timing loop, output port, frame-sync search, adaptation recovery, compensator framer and deframer, elastic stage, ring tracker, snapshot, front-end AGC, coefficient generator, frequency estimator and scan: every control output known after reset, LOCKED after 100,992 symbols, no bit error in 483,840; demapper and adaptation update not run to the end (known issue 9) | passes | `make gate GATE_UNIT=name` |
| Layout at P = 8, ASAP7, 3.0 ns, unit by unit | 106 units and stage modules: every net routed, no router DRC violation, no negative setup or hold slack at either corner, routed netlist proved equal to the RTL (table below); all on the current RTL; the units not laid out are listed in known issue 9 | no violation, no negative slack | `make pnr` |
| Synthesis, P = 128, ASAP7 slow corner, 3.0 ns, by unit | see below | no negative slack | `make synth` |

Synthesis runs unit by unit, with each replicated slice synthesized once at
full width, because the whole design at P = 128 (about 72 million cells and
10 mm2) is far beyond one machine. The table gives the sums per unit from one
`make synth` pass on the current RTL of the 48 runs outside the control unit
and the adaptation. All of them complete at the SDC's period of 3,000 ps and
meet the clock by the estimate. A run fails when its estimate slack is
negative or its period is not the SDC's, and `make synth` then exits with an
error. The estimate slack is the synthesis tool's layout-aware figure, and the
unrepaired slack is before any buffering. Synthesis spends spare time on area,
so a run that meets shows only a few picoseconds of estimate slack whatever
its real margin. The closest runs are the window and determinant of the timing
detector (+1.6 ps), the AGC (+2.1 ps), the real part of the MIMO filter
(+2.8 ps) and the Gram-Schmidt stage (+3.0 ps). The monitors were run again
on their current RTL (312,247 cells, +10 ps), and the back-end row includes
that run.

The control unit and the adaptation were run after that pass, one line at a
time on their current RTL, and both met the clock: the control unit with
8,273 cells (+4.6 ps) and the adaptation around its error module and gradient
(`adapt`) with 819,809 cells (+2.9 ps). They are not in the table below
(sign-off datasheet, synthesis section).

| Unit | Cells | Area (um2) | RAM macros | Estimate slack | Unrepaired slack |
|---|---|---|---|---|---|
| Back end (frame sync, demapper, output, monitors) | 3.65 M | 582 k | 366 | +10 ps | -2,169 ps |
| Front end | 3.19 M | 445 k | 0 | +2 ps | -972 ps |
| Dispersion compensator | 27.0 M | 3.72 M | 0 | +5 ps | -1,016 ps |
| Timing recovery | 3.47 M | 492 k | 0 | +2 ps | -1,024 ps |
| MIMO filter and outputs | 23.9 M | 3.19 M | 0 | +3 ps | -589 ps |
| Frequency and phase estimators | 8.72 M | 1.31 M | 784 | +7 ps | -13,376 ps |

Layout runs at P = 8, unit by unit, because the blocks exceed 40,000 cells
(`make synth SYNTH_UNITS=syn/layout_units.txt` gives their counts). A unit
whose flat netlist is over 40,000 cells is laid out as its stage modules,
listed in `syn/layout_stages.txt`, from the same configuration and SDC. The
table lists the units and stages laid out by `make pnr PNR_UNIT=name` with
every net routed, no router DRC violation, no negative slack and the routed
netlist proved equal to its RTL, with the setup and hold slack at the slow
(WC) and fast (BC) corners. The input delays count from a launch clock that
carries the clock insertion delay of a neighbouring unit, every output must
hold for the 130 ps that the inputs of the next unit are taken to hold, and
the 128-row register file of the framer is read from an abstract whose M4
supply straps end as far from its pins as those of the 64-row one (sign-off
datasheet, layout section). Every row is from a run on the current RTL. Regressions run at P = 16, and the lint and
structural checks cover both P = 16 and P = 128.

| Unit (`PNR_UNIT`) | Cells | Setup WC / BC (ps) | Hold WC / BC (ps) |
|---|---|---|---|
| Control (`ctrl`) | 8,161 | +608.7 / +1,448.0 | +13.6 / +3.8 |
| Output port (8 macros) (`out`) | 14,495 | +1,845.1 / +2,056.0 | +31.6 / +15.6 |
| Demapper slice (`demap_slice`) | 7,497 | +640.8 / +1,473.3 | +27.1 / +18.0 |
| Monitors (8 macros) (`mon`) | 45,558 | +405.2 / +1,381.8 | +44.7 / +13.1 |
| Front-end DC removal (`fe_dc`) | 1,608 | +1,074.7 / +1,837.9 | +29.9 / +4.3 |
| Front-end power (`fe_power`) | 4,075 | +1,424.0 / +1,922.0 | +44.5 / +8.5 |
| Front-end AGC (`fe_agc`) | 17,794 | +536.5 / +1,425.5 | +22.3 / +22.9 |
| Front-end Gram-Schmidt (`fe_gsop`) | 24,470 | +803.3 / +1,553.7 | +30.5 / +13.7 |
| Front-end skew (`fe_skew`) | 27,552 | +1,364.9 / +1,825.5 | +20.9 / +19.8 |
| Elastic stage (`tr_elastic`) | 3,507 | +1,991.6 / +2,128.5 | +41.1 / +4.7 |
| Timing-detector tree (`tr_tree`) | 1,052 | +1,256.9 / +1,758.1 | +18.3 / +4.4 |
| Compensator complex multiply (`cdc_cmul`) | 1,884 | +415.6 / +1,356.4 | +81.0 / +5.6 |
| Compensator framer (`cdc_framer`) | 906 | +1,007.6 / +1,340.5 | +62.8 / +48.6 |
| Compensator deframer (`cdc_deframer`) | 9,838 | +1,813.4 / +2,038.4 | +36.6 / +3.3 |
| Forward SDF stage, 64 (`cdc_fft_sdf64`) | 8,358 | +1,037.4 / +1,652.6 | +30.7 / +12.7 |
| Forward SDF stage, 32 (`cdc_fft_sdf32`) | 11,843 | +1,016.8 / +1,634.9 | +25.9 / +8.8 |
| Forward SDF stage, 16 (`cdc_fft_sdf16`) | 8,285 | +1,099.6 / +1,666.3 | +23.6 / +3.7 |
| Forward SDF stage, 8 (`cdc_fft_sdf8`) | 11,751 | +1,043.2 / +1,650.8 | +17.7 / +10.7 |
| Forward SDF stage, 4 (`cdc_fft_sdf4`) | 20,433 | +1,251.8 / +1,775.5 | +17.9 / +13.5 |
| Forward SDF stage, 2 (`cdc_fft_sdf2`) | 14,232 | +1,197.1 / +1,732.5 | +33.2 / +6.1 |
| Forward SDF stage, 1 (`cdc_fft_sdf1`) | 9,092 | +1,249.1 / +1,760.4 | +24.0 / +0.2 |
| Forward spatial stage, span 16 (`cdc_fft_spatial16`) | 15,913 | +1,055.7 / +1,702.2 | +40.5 / +11.7 |
| Forward spatial stage, span 8 (`cdc_fft_spatial8`) | 13,431 | +1,216.2 / +1,755.8 | +37.1 / +8.4 |
| Forward spatial stage, span 4 (`cdc_fft_spatial4`) | 12,622 | +1,155.8 / +1,718.9 | +39.9 / +13.0 |
| Forward spatial stage, span 2 (`cdc_fft_spatial2`) | 4,031 | +1,224.9 / +1,760.6 | +71.9 / +6.1 |
| Forward spatial stage, span 1 (`cdc_fft_spatial1`) | 5,316 | +1,074.1 / +1,675.6 | +82.2 / +5.2 |
| Inverse spatial stage, span 16 (`cdc_ifft_spatial16`) | 14,688 | +1,083.8 / +1,784.2 | +16.0 / +4.8 |
| Inverse spatial stage, span 8 (`cdc_ifft_spatial8`) | 14,180 | +1,153.2 / +1,723.7 | +17.3 / +11.3 |
| Inverse spatial stage, span 4 (`cdc_ifft_spatial4`) | 11,163 | +1,257.1 / +1,771.7 | +33.0 / +6.2 |
| Inverse spatial stage, span 2 (`cdc_ifft_spatial2`) | 5,307 | +1,071.2 / +1,673.8 | +81.9 / +6.8 |
| Inverse spatial stage, span 1 (`cdc_ifft_spatial1`) | 4,031 | +1,223.1 / +1,760.3 | +70.3 / +7.2 |
| Inverse SDF stage, 64 (`cdc_ifft_sdf64`) | 11,919 | +977.2 / +1,618.8 | +36.9 / +21.3 |
| Inverse SDF stage, 32 (`cdc_ifft_sdf32`) | 8,332 | +1,081.7 / +1,670.7 | +33.1 / +5.0 |
| Inverse SDF stage, 16 (`cdc_ifft_sdf16`) | 11,790 | +1,019.3 / +1,629.9 | +24.6 / +10.5 |
| Inverse SDF stage, 8 (`cdc_ifft_sdf8`) | 8,234 | +1,127.7 / +1,681.8 | +24.7 / +6.7 |
| Inverse SDF stage, 4 (`cdc_ifft_sdf4`) | 24,000 | +1,211.8 / +1,745.5 | +21.7 / +8.9 |
| Inverse SDF stage, 2 (`cdc_ifft_sdf2`) | 11,030 | +1,225.4 / +1,756.6 | +34.4 / +7.4 |
| Inverse SDF stage, 1 (`cdc_ifft_sdf1`) | 12,636 | +1,159.9 / +1,717.9 | +35.6 / +6.4 |
| Cross-twiddle group, lanes 0 to 7 (`cdc_fft_cross0`) | 15,030 | +390.5 / +1,340.1 | +27.3 / +0.4 |
| Cross-twiddle group, lanes 8 to 15 (`cdc_fft_cross1`) | 18,146 | +366.4 / +1,334.6 | +30.0 / +3.0 |
| Cross-twiddle group, lanes 16 to 23 (`cdc_fft_cross2`) | 18,325 | +361.5 / +1,323.6 | +44.9 / +2.6 |
| Cross-twiddle group, lanes 24 to 31 (`cdc_fft_cross3`) | 18,575 | +356.0 / +1,329.1 | +46.2 / +12.7 |
| Inverse cross-twiddle group, lanes 0 to 7 (`cdc_ifft_cross0`) | 14,899 | +376.3 / +1,337.1 | +43.1 / +10.5 |
| Inverse cross-twiddle group, lanes 8 to 15 (`cdc_ifft_cross1`) | 18,167 | +390.3 / +1,339.0 | +47.9 / +14.1 |
| Inverse cross-twiddle group, lanes 16 to 23 (`cdc_ifft_cross2`) | 18,390 | +372.0 / +1,334.9 | +46.2 / +16.7 |
| Inverse cross-twiddle group, lanes 24 to 31 (`cdc_ifft_cross3`) | 18,725 | +339.8 / +1,318.2 | +46.5 / +2.5 |
| Temporal twiddle group, span 128 (`cdc_fft_twiddle128`) | 15,594 | +381.5 / +1,342.0 | +41.4 / +13.5 |
| Temporal twiddle group, span 64 (`cdc_fft_twiddle64`) | 14,352 | +378.7 / +1,331.5 | +68.7 / +2.3 |
| Temporal twiddle group, span 32 (`cdc_fft_twiddle32`) | 13,899 | +363.6 / +1,332.8 | +64.8 / +2.2 |
| Temporal twiddle group, span 16 (`cdc_fft_twiddle16`) | 13,382 | +409.9 / +1,362.0 | +52.1 / +1.0 |
| Temporal twiddle group, span 8 (`cdc_fft_twiddle8`) | 8,673 | +545.5 / +1,428.1 | +37.2 / +0.2 |
| Temporal twiddle group, span 4 (`cdc_fft_twiddle4`) | 961 | +1,692.7 / +1,971.9 | +52.9 / +1.6 |
| Inverse temporal twiddle group, span 128 (`cdc_ifft_twiddle128`) | 15,556 | +388.6 / +1,339.8 | +48.3 / +10.7 |
| Inverse temporal twiddle group, span 64 (`cdc_ifft_twiddle64`) | 14,299 | +378.1 / +1,340.5 | +56.7 / +2.7 |
| Inverse temporal twiddle group, span 32 (`cdc_ifft_twiddle32`) | 14,020 | +439.9 / +1,368.3 | +60.1 / +2.0 |
| Inverse temporal twiddle group, span 16 (`cdc_ifft_twiddle16`) | 12,732 | +503.6 / +1,395.3 | +74.8 / +0.7 |
| Inverse temporal twiddle group, span 8 (`cdc_ifft_twiddle8`) | 9,071 | +613.8 / +1,446.5 | +72.0 / +0.8 |
| Inverse temporal twiddle group, span 4 (`cdc_ifft_twiddle4`) | 962 | +1,669.8 / +1,963.4 | +41.6 / +0.9 |
| MIMO filter, real part (`mimo_fir_re`) | 21,658 | +816.9 / +1,555.6 | +36.4 / +16.5 |
| MIMO filter, imaginary part (`mimo_fir_im`) | 21,567 | +838.1 / +1,562.6 | +38.8 / +17.1 |
| MIMO output (`mimo_out`) | 394 | +764.8 / +1,519.1 | +30.6 / +6.7 |
| Frequency NCO (`foe_nco`) | 1,488 | +524.6 / +1,388.5 | +44.9 / +6.8 |
| Frequency rotator (`foe_rotate`) | 3,734 | +1,215.4 / +2,125.8 | +18.0 / +3.9 |
| Frequency CORDIC (`foe_cordic`) | 3,536 | +1,388.0 / +1,957.7 | +19.9 / +4.2 |
| Frequency adder tree (`foe_tree`) | 818 | +1,548.0 / +1,900.0 | +37.2 / +3.3 |
| Carrier CORDIC (`carrier_cordic`) | 2,951 | +1,663.0 / +2,047.6 | +17.1 / +6.3 |
| Carrier rotator (`carrier_rotate`) | 2,278 | +1,084.0 / +2,085.2 | +24.5 / +7.4 |
| Carrier sine-cosine table (`carrier_sincos`) | 729 | +985.6 / +2,021.6 | +53.1 / +13.7 |
| Phase window (`cpe_window`) | 31,025 | +1,289.7 / +1,938.9 | +24.7 / +15.7 |
| Phase unwrapping (`cpe_unwrap`) | 1,754 | +1,653.2 / +1,962.0 | +14.2 / +2.9 |
| Refinement window (`cpe_refine_window`) | 26,875 | +1,491.8 / +1,977.0 | +26.0 / +13.3 |
| Refinement CORDIC (`cpe_refine_cordic`) | 3,308 | +1,474.1 / +1,909.2 | +18.1 / +4.4 |
| Farrow interpolator component (`tr_farrow_comp`) | 27,959 | +610.8 / +1,444.3 | +19.6 / +9.8 |
| Farrow mu stage (`tr_farrow_mu`) | 3,043 | +1,145.4 / +1,715.3 | +40.6 / +10.6 |
| Timing-detector front (`tr_ted_front`) | 5,844 | +1,618.7 / +1,941.3 | +39.7 / +1.1 |
| Timing-detector diagonal terms (`tr_ted_diag`) | 7,341 | +1,080.2 / +1,685.1 | +74.0 / +8.8 |
| Timing-detector cross terms, in phase (`tr_ted_cross_i`) | 13,015 | +978.1 / +1,633.7 | +37.9 / +6.0 |
| Timing-detector cross terms, quadrature (`tr_ted_cross_q`) | 26,555 | +900.8 / +1,606.6 | +22.2 / +10.3 |
| Timing-detector window and determinant (`tr_ted_det`) | 18,751 | +921.2 / +1,616.9 | +28.3 / +17.0 |
| Timing-detector CORDIC (`tr_ted_cordic`) | 2,031 | +1,732.8 / +2,038.3 | +15.3 / +5.4 |
| Frequency slot window (`foe_window`) | 1,202 | +1,568.2 / +1,600.6 | +42.3 / +2.8 |
| Phase joint sums (`cpe_joint`) | 31,353 | +846.3 / +1,954.7 | +33.4 / +11.8 |
| Ring tracker (`cpe_tracker`) | 12,847 | +880.0 / +1,590.8 | +13.4 / +14.3 |
| Phase realignment (`cpe_align`) | 26,168 | +1,817.9 / +2,034.2 | +36.7 / +18.1 |
| Decision-directed error (`cpe_dd`) | 15,149 | +1,232.2 / +1,757.0 | +31.6 / +4.0 |
| Refinement symbol window (`cpe_refine_sym`) | 3,443 | +1,568.1 / +1,600.6 | +42.4 / +11.6 |
| Refinement phase window (`cpe_refine_phase`) | 2,481 | +1,568.7 / +1,600.8 | +42.2 / +0.7 |
| Frame-sync front (`fs_front`) | 34,524 | +833.9 / +1,242.1 | +43.4 / +18.2 |
| Frame-sync repair (`fs_repair`) | 30,413 | +380.4 / +1,175.6 | +52.9 / +36.2 |
| Frame-sync apply (`fs_apply`) | 5,961 | +1,838.9 / +2,046.3 | +21.2 / +2.0 |
| Frame-sync search (`fs_search`) | 3,983 | +195.2 / +931.9 | +11.8 / +10.8 |
| Frame-sync alignment (`fs_align`) | 2,269 | +1,871.3 / +2,058.9 | +50.6 / +3.4 |
| Frame-sync pilots (`fs_pilot`) | 423 | +1,712.1 / +1,982.9 | +45.0 / +6.3 |
| Adaptation error (`adapt_error`) | 6,232 | +1,331.2 / +2,137.6 | +20.8 / +1.4 |
| Adaptation recovery (`adapt_recover`) | 1,109 | +500.6 / +1,400.9 | +31.8 / +28.5 |
| Adaptation centering, 72,677 cells with no sub-module (`adapt_center`) | 72,677 | +841.0 / +1,578.7 | +36.9 / +12.4 |
| Adaptation singularity check (`adapt_sing`) | 16,482 | +759.3 / +1,539.4 | +40.5 / +22.6 |
| Adaptation coupling check (`adapt_xcorr`) | 14,510 | +700.1 / +1,496.2 | +50.6 / +21.3 |
| Adaptation error power (`adapt_power`) | 5,246 | +476.3 / +1,384.3 | +34.4 / +19.1 |
| Coefficient lookups, eight lanes (`cdc_coef_lookup`) | 14,486 | +527.1 / +1,424.2 | +85.6 / +1.1 |
| Coefficient prefix sums (`cdc_coef_prefix`) | 13,911 | +1,375.5 / +1,824.1 | +27.3 / +14.7 |
| Gradient, eight taps (`adapt_grad_taps8`) | 25,768 | +619.2 / +1,465.0 | +18.6 / +29.7 |
| Gradient, seven taps (`adapt_grad_taps7`) | 22,274 | +666.8 / +1,490.2 | +17.3 / +21.6 |
| Frame-sync tick and delay lines, 16 macros (`fs_lines`) | 74 | +1,934.7 / +2,049.6 | +38.9 / +31.4 |
| Timing loop (`tr_loop`) | 9,503 | +549.6 / +1,632.7 | +20.9 / +20.6 |
| Timing NCO (`tr_nco`) | 2,606 | +653.8 / +1,491.1 | +25.9 / +2.4 |

## Known issues

Each line is a missing feature, a missed or unmeasured target, or a weakness
found by a test or by reading, with its reason. Tests marked KNOWN in the
`tests.txt` lists run in every regression without failing it. Figures of
KNOWN tests are from the last `.ci/run`.

1. Decode at the edges of the range. At P = 16 every edge and corner link
   locks at the first attempt from reset and after LOS, with no retry or
   slip: `top_edge_plus`, `_mixed_a` and `_mixed_b` after 100,992 to 103,872
   symbols, `top_edge_minus` after 133,120 and `top_acq_corner_plus` after
   115,840 (124,416 from LOS). They decode at 1.34e-2 to 1.43e-2 against
   bounds of 1.16e-2 to 1.24e-2 from the model's block equalizer, so these
   five stay KNOWN.
   `top_acq_corner_minus` locks after 114,048 symbols from reset and 99,648
   from LOS and passes only on the count allowance of its 19,344 bits (237
   errors, 1.23e-2, of 275.4 allowed). The MIMO output is within 0.02 dB of the receiver's
   adaptation in double precision on the same timing output, and the
   receiver's own chain in double precision misses the same bounds
   (1.25e-2 to 1.32e-2, `model_edge_links_p16`, KNOWN), because the block
   equalizer takes the error of every symbol and has no matched filter. In
   the same way `make ber` misses 0.25 dB against the block equalizer
   (0.64 dB at the impairment corner, 0.51 dB on the earlier tree) while the
   RTL is 0.23 dB from the receiver's own chain in double precision (0.08 dB
   on the earlier tree), whose 1e-2 point is 0.41 dB above the block
   equalizer's and 0.89 dB from genie-phase detection. The RTL's second point
   decodes 9.45e-3 at 12.69 dB, where the earlier tree decoded 8.92e-3 at
   12.62 dB, so the RTL has moved away from its own algorithm. The cause was
   not looked into. In `make eqgap` on the current tree (seed 1, with the
   stream probes) `top_edge_minus` did not lock: FRAME ended in a restart
   from SCAN 4,092 cycles after its entry, and the second attempt was in DD
   when the budget ran out. On `top_edge_minus` three Y rebuilds in CMA
   leave Y behind X, and DD waits 624 cycles for it. At P = 128,
   `top_acq_corner_plus_p128`,
   `top_acq_corner_minus_p128` and `top_edge_plus_p128` do not lock within
   the budget. Timing now locks within 3 ppm of the clock on all three: the
   earlier 50 ppm came from the handover to TIMING, which raised FREQ_EST
   while the timing detector window still held samples of the set before the
   scan (`top_freq_window_p128`, timing datasheet). The loss now lies in CMA
   (760 to 888 cycles or a timeout, against 512). On the RTL's timing output
   the model's block equalizer reaches 11.5 to 11.9 dB, while the receiver's
   adaptation in double precision is as far below as the RTL (known issue
   22).
2. Ring ratios. `top_ratio_3p0` (468 errors, 531 allowed) and `top_ratio_1p5`
   (94 errors, 110 allowed) pass since the model chain estimates the carrier
   phase as the phase estimator does (ring-aware second stage, reset window
   and weights). A second stage deciding at the nearest point would gain about
   0.08 dB at ratio 1.5 (carrier datasheet). The output coupling check reads
   separated outputs of the model's superframes coupled in none of 1,152
   windows at each ratio, ratio 3 included, but it sees a mix with a crosstalk
   of 0.37 at ratio 3 in only 78 % of its windows (equalizer datasheet,
   section 9.15). With that model, `top_acq_dgd_11p7` and `top_acq_dgd_35p2`
   pass with almost no margin (100 errors of 100.5 allowed, 95 of 102.6).
   The frame term of a short superframe (about +0.03 at every lag) still
   hides a fall of the covariance smaller than about 0.09. A singularity
   rebuild in CMA holds ERROR_POWER at full scale for the CMA part of a
   recovery, so a late rebuild lengthens CMA by up to about 2,048 cycles at
   P = 16.
3. Resets, LOS, backpressure and commits under traffic pass, `top_commit_b2b`
   included since CD_RAMP resets to 10 ps/nm every 16 blocks (a step of
   20 ps/nm cost DD 0.66 dB, `model_ramp_step_p16`); that test's stimulus
   was lengthened from 35,000 to 38,000 cycles, because with the slower
   ramps 35,000 cycles delivered only 23 of its 30 superframes.
   Still KNOWN: `top_reset_mid_traffic` decoded 23 errors against 17.9
   allowed over the 4 superframes after its new lock, where the equalizer is
   still settling (Y 0.34 dB below the model equalizer) and the model itself
   makes three times its mean count. In the last `.ci/run` it locked again
   115,568 symbols after its reset and passed with 7 errors, so its count
   swings across the bound from run to run. The same link over 40 superframes passes
   (`top_reset_mid_traffic_long`).
4. Scan and dispersion commit take 1,744 cycles at P = 16 and 428 at
   P = 128 against allowances of 1,728 and 384. The split start values make
   a bank generation 5 cycles longer, which the wait for the next block
   boundary absorbs at P = 16 but which costs 8 cycles at P = 128 (420
   before). At P = 128 the handover to
   TIMING waits for the timing detector window to hold the new set alone
   (20 cycles). The scan flag enters with the
   block at the compensator input, so the first scanned block reaches the scan
   188 cycles after SCAN entry at P = 16. Taking the scanned blocks where their
   spectrum starts met the P = 16 allowance, but it changed the state from
   which CMA starts and `top_interrupts` then missed the budget, so that change
   was taken out again. The totals stay within the budget.
5. Timing recovery. The P = 128 stage has 3 to 6 beats of margin (19,712 to
   20,096 of 20,480 symbols in the unit tests), and with input gaps the trim
   constants still assume one beat per cycle. The cubic interpolator misplaces
   the band edges, where the clock tone is formed, by up to 0.018 sample, which
   the mu warp of the NCO corrects from P = 64 up; `tr_link_los_p128` passes
   again with it (0.021 T/2 against 1.25 times the model's 0.018). P = 16 takes
   no warp, because there it made no measurable difference and took
   `tr_link_soft_reset` over its bound. `tr_link_soft_reset_p128` (0.025 T/2
   against 1.25 times 0.016) and `tr_link_16db` (0.034 against 0.022) still
   miss their wander bounds, and gains, TED_GAIN and the lock gear are not the
   cause. A FREQ_EST pulse restarts the measurement at any time, but one that
   meets a jump or trim step still on its way to the detector waits up to 35
   beats at P = 128 for it to arrive. At 20 dB with FREQ_BLOCKS = 1 such
   pulses lock 161 to 165 cycles after the pulse against the 160 of the stage
   (`tr_freq_pair_50_p128`, `tr_freq_pairs_12_51_p128`,
   `tr_freq_pairs_92_170_p128`, timing datasheet, and at the top
   `top_freq_est_pair_p128`, 161 cycles). The same sweeps without that
   bound pass (`tr_freq_restart_*`). After 300 blocks of TIMING restarts
   on noise the entry on a link locks after 184 cycles at P = 128
   (`top_freq_est_relock_p128`).
6. P - 1 and P + 1 beats back to back occur at the top on the 0 ppm clean
   link, whose loop phase rests at the elastic stage's wrap
   (`top_short_long_wrap`), and on the 16 dB rotation link without its
   rotation with the lanes delayed to put the phase there
   (`top_short_long_wrap_16db`). At 4 ppm the phase crosses the wrap in
   one direction only (`top_short_long_drift`), and `top_short_long` (30 ppm)
   does not lock, while `top_short_long_step` decodes above its bound with no
   pair.
7. Mutant M33 (timing block sum) is caught only by a landing case chosen for
   it: with the mu warp the case at a stream delay of 0.068 T/2
   (`tr_jump_landing_p128`) no longer separates it, and the case at 0.2
   (`tr_jump_landing_p128_d20`, design -0.004 T/2, mutant +0.066 T/2 against
   a tolerance of 0.025) does. Across 24 realizations the design itself lands
   +0.010 to -0.035 T/2 from the reference, three of them beyond the
   tolerance, an offset the model does not reproduce.
8. The top-level testbench holds the assertions off for the first four
   reset cycles in both simulators, because every register starts at random
   and the RAM wrappers, which have no reset, see random enables and addresses
   until the reset reaches their drivers.
9. Implementation. The phase estimator's delay-line address (-13.4 ns
   unrepaired at P = 128, 52 macros) must be buffered in layout. Frame sync's
   block tick (-3,705 ps unrepaired at P = 8) is buffered in the layout of
   `fs_lines`, which takes a second hold repair with a larger buffer budget.
   Layout passes for the 106 units and stage modules of the table. Not laid
   out, because the flow cannot take laid-out modules as blocks: the own
   logic of the coefficient generator around its lookups and prefix sums
   (74,257 cells flat), of the gradient (5,252), of the adaptation update, of
   the timing-recovery top (6,338), of `gsv_fs` (5,906), and of the frequency
   estimator, the phase estimator and its second stage (`gsv_foe_est` and
   `gsv_cpe_refine` are far over 40,000 cells flat). The centering module
   (72,677 cells) has no sub-module and is laid out whole. The input delays
   count from a launch clock carrying 80 to 171 ps of insertion delay,
   measured on a laid-out stage, and every output must hold for 130 ps.
   The hold repair estimates the clock tree later than it is after
   extraction, so the deframer and 23 other units repair hold with 10 or
   20 ps in hand, and 34 units pass hold at the fast corner by less than
   5 ps, at an output port in all of them but the deframer. The framer's
   128-row register file is read from an abstract whose M4 supply straps
   end 72 nm from its pins, as those of the 64-row one do, since the
   platform's end 24 nm from them against a 40 nm spacing. The gate-level check passes for the control unit,
   the timing loop, the output port, frame-sync search, adaptation recovery,
   compensator framer and deframer (no control output of its own), elastic
   stage, ring tracker, snapshot and front-end AGC, and for the coefficient
   generator (144,796 cells, 6.8 minutes and 6.4 GB), the frequency
   estimator (159,371 cells, 36.5 minutes and 9.3 GB) and the scan (220,288
   cells, 28.5 minutes and 11.3 GB). The demapper (about 250,000 cells) was
   stopped after 18 minutes at 10.7 GB to free the machine, and the
   adaptation update (about 366,000) was not run. P = 4 does not elaborate because
   the skew history exceeds a beat. The coefficient generator's step product
   (the 16-bit scale times the 18-bit dispersion, once per bank) is a 17 by 18
   multiply, past the rule of one 16x16 multiply per stage. The fast-corner
   library lacks the A-to-Y
   arcs of XOR2x2 and XNOR2x2. The timing-recovery unit grew by 6.7 % in
   synthesis when its interpolator and detector were split, and the cause was
   not examined.
10. At P = 128 the MIMO output on the clean link is 0.9 to 1.4 dB below the
    model's block equalizer on the same timing output (`top_clean_stage_p128`,
    KNOWN; 0.32 dB at P = 16), so `top_clean_p128` passes with little margin.
    Most of that is the adaptation algorithm: on the same timing output with
    the same mode changes, the receiver's adaptation in double precision is
    within 0.24 and 0.08 dB of the MIMO output. The current tree locks after
    162,304 symbols and decodes 1 bit wrong in 508,032, within its bound of
    1.0. A build that locked after 161,280 symbols had its wrong bit at
    superframe 71, data symbol 405, Y. Two earlier builds decoded 3 and
    2 bits wrong. In each of those builds the wrong symbol is link noise carried across
    a decision (the model's own error on it ranks 24th to 146th of about
    90,000), and no unit corrupts data (verification datasheet).
11. Coverage misses no target, but the data come from the unit tests and two
    top-level cases only (`top_registers`, `top_clean`). The front-end AGC clamp
    at zero looks unreachable at P = 16 (not proved).
12. Adaptation. Centering under blind errors with a 5 ppm drift ends one tap
    short (`mimo_adapt_center_blind`). `mimo_adapt_sing` forces a
    collapse by feeding Y the errors of the X decisions and checks only the
    collapse and its rebuild, because the rebuild sends Y to blind recovery,
    which ignores those errors. The recovery is checked by
    `mimo_adapt_rebuild_cma` and `mimo_adapt_rebuild_dd`, but the unit
    rebuild case in DD does not show that DD alone would fail at 137 ps/nm. The recovery length and threshold are constants, not registers. With
    an input at 3.2 times the nominal level CMA does not separate the outputs.
    Tap analysis under rotation faster than 0.5 rad/us is untested.
13. Monitor limits: the blind noise estimate reads 10 % low at 10 dB, so the
    LLRs are about 10 % too large until the first pilot window after frame
    lock; the frequency conversion has an error of 1.2e-5 of the offset plus
    0.5 kHz; the DGD estimate folds above 46.9 ps and the residual dispersion
    saturates at plus and minus 1,097 ps/nm.
14. The frequency estimator drops the estimate in progress at each change of
    lag, so at P = 128 the lag-8 estimate arrives about 160 cycles after FIRST,
    although the word is within 20 MHz after 59.
15. A commit stays in flight while the stream is stopped after data has
    flowed, and completes once data flows again; SOFT_RST ends it, as the
    interface datasheet specifies.
16. The timing model keeps its own symbol draw (its order differs from the
    transmitter's, and the stimulus of the timing tests depends on it), and the
    frame-sync rate model keeps its own noise.
17. CI misses its aim of half an hour. The last full `.ci/run` on a clean
    clone took 2,061 s on 8 cores for 408 checks (348 passed, none failed,
    59 KNOWN failing and 1 KNOWN passing), with 12,952 processor-seconds,
    6.3 cores busy on average, while other simulations shared the machine.
    The coverage job took 1,257 s on 4 cores (2,896 processor-seconds). The
    P = 128 top-level tests plan 6 GB each, so at most three run at once,
    and the runner's queue then waits behind them with cores idle. On 2
    cores its processor time alone would take 1.8 hours. The runner plans
    memory as if CI had the machine alone.
18. MON_SNR reads the SNR at the demapper input: 1.11 dB below the channel on
    the rotation link (`top_estimates`, against a 1 dB allowance) and 0.18 dB
    below on the clean link (`top_estimates_clean`). The noise is real
    equalizer noise. At the corners (`top_estimates_corner`,
    `top_estimates_corner_minus`, KNOWN) MON_DGD reads 11.09 and 43.47 ps
    for 40 ps against 3.4 ps, and the total dispersion reads 8 ps/nm off at
    the impairment corner but 61 ps/nm off on the minus-corner link, beyond
    its bound of 52 (that link locks after 256,320 symbols). The
    model's adaptation on the same links reads 43.60 and 18.53 ps from taps
    that leave the outputs a symbol apart (`model_taps_corner`, KNOWN), a case
    that the accuracy stated for ideal inverses does not cover, and the
    monitors datasheet does not yet say what MON_DGD must read for such taps.
    Frequency and SNR have no stated accuracy against the link and are reported
    only at the corners.
19. Frame sync repairs a slip at the pilot before it or the first pilot after
    it, placed by the pair of pilots around it or by a step flag. At 9 dB QPSK
    an unflagged slip is still placed two pilots early or late often enough, as
    computed, to leave a corrupted span over one pilot interval at about 9e-5
    per slip. This is a limit of the frame format rather than of the rule: a
    quarter turn maps QPSK and ring 8QAM onto themselves, so the data between
    pilots cannot place the slip, and the best placement from the pilots alone
    still misses for 7.0e-5 to 7.5e-5 of unflagged slips (2 million counted).
    At the corner's 12 dB ring 8QAM both count no wrong placement. The
    200-seed sweep (`make fs-sweep`) saw none in 400 slips (longest span 0.99
    interval). The false-repair rate (6e-9 per window and direction) is
    computed, not measured past 4 million symbols. The slip run
    (`make slip-run`) passes on seeds 101 to 140 and 141 to 180, with all 80
    parts locked and no slip in either run, so it does not exercise the repair
    at the corner's SNR. Its span finder, measured with slips added to the
    decoded data, misjudges a slip within one symbol of the limit in about 5 %
    of cases either way.
    `top_slip_at_pilot` and `top_slip_at_pilot_minus` keep their spans within
    one interval but decode at 7.3e-4 and 1.2e-3 against 2.7e-4 and 3.0e-4, a
    loss of the link rather than of frame sync.
20. At 9 dB QPSK a settled equalizer reads about 8,250 against RDE_THRESH
    8,192, so the RDE criterion has no margin at the bottom of the SNR range.
    The DD criterion, which judges the worse output, has none either. In
    `top_qpsk_switch` the worse output reads a median of 8,246 in DD, and DD
    lasts 1,856 cycles (784 with the mean of both outputs) of its timeout of
    5,120. A higher DD_THRESH would also let two outputs that converge
    together reach LOCKED earlier at a high SNR (item 25).
21. Equalizer singularity under fast rotation is not reached on a link that
    both the model and the RTL decode. `top_singularity_burst` (KNOWN) spins
    the `top_rotation` link at 1,000 rad/us over 16,000 symbols after LOCKED.
    Frame lock is lost, the equalizer adapts blind through FRAME and LOCKED
    returns 2,744 cycles after the spin starts, with 55 slips and one header
    loss, but no singularity is counted. Bursts of 3 to 300 rad/us, turns of
    about pi/4 and longer spins, at 13 dB and on six other seeds, count none
    either (verification datasheet, corner cases). The model decodes that
    stimulus, and its bound is counted on the superframes the RTL is compared
    on. With the second input faded out over the CMA stage,
    `top_singularity_cma_fade_s22` counts a singularity during acquisition,
    raises SING ahead of LOCKED and locks within the budget, but that
    stimulus is a fade, not a rotation. The older `top_singularity*` cases
    are unchanged and KNOWN.
22. The receiver's adaptation runs in the model in double precision with the
    RTL's error slots, steps, modes, criteria, loop delays, centering,
    singularity and rebuild rules. With one error slot in 4 symbols at
    P = 16 it meets the 1.0 dB gate and the acquisition bound
    (`model_eq_corner_p16`: 0.89 dB, LOCKED after 85,072 symbols), and
    `make ber` reports the RTL against it. At P = 128, which keeps one slot in
    16 symbols, it reaches LOCKED at no SNR (`model_eq_corner_p128`, KNOWN),
    a miss carried after two rounds of attempts: the CMA loop of 32 cycles is
    4,096 symbols, and no step, update rate, DD compensation or slot count
    found acquires (32 slots per beat did not reach FREQ); only a loop of 13
    cycles, which the pipeline does not have, locked in the model. The
    top-level bounds and `model_ber_bisection` therefore still come from the
    model's block equalizer, which takes the error of every symbol, at both
    sizes. With RDE started at cycle 128 of `mimo_adapt_mixed_late` (KNOWN)
    both outputs end on one source (crosstalk 0.69). The frame allowance of
    the coupling check takes up part of their covariance rise, so four of its
    windows miss the pair and the error power stays under RDE_THRESH for 256
    updates in a row (equalizer datasheet, section 9.15).
23. `top_commit_ramp_2000` (KNOWN) moves the compensator 2,000 ps/nm off a
    fixed link, beyond the span of 15 taps, and no longer locks from reset.
    On a link whose dispersion moves with the ramp the same change passes
    (`top_commit_ramp_2000_link`). No P = 128 top-level ramp run was made.
24. The MIMO output against the model equalizer on the RTL's own timing
    output, with the model following the RTL's mode changes (`make eqgap`,
    bound 0.1 dB), is within the bound on 48 of 65 runs, among them
    `top_clean` at P = 16 and P = 128. It is over the bound on 5:
    `top_edge_minus` Y 1.15 dB, `top_singularity_rot04` X 0.58 dB,
    `top_reset_mid_traffic`, `top_singularity_rot055` and
    `top_singularity_rot06` (0.10 to 0.19 dB). The two largest follow Y
    rebuilds that the RTL and the model make at different cycles or on one
    side only, because the model runs its own singularity test; with the
    model rebuilding at the RTL's cycles the `top_edge_minus` gap falls to
    0.77 dB, and the rest was not located. The comparison does not yet follow
    the RTL's rebuilds. The model lies below the RTL on 8 runs, among them
    `top_interrupts`, where the model's Y converges slowly after its own
    rebuild, and 4 runs give no figure (`top_bringup` and `top_edge_plus` at
    P = 128 do not lock, `top_reset_access` carries no traffic and
    `top_acq_corner_plus` decodes too few symbols after its LOS window). No
    RTL defect was found in the MIMO filter or its adaptation (equalizer
    datasheet, gap table). These figures are from the tree before the
    changes to the output coupling check and the DD criterion. On the current
    tree the first 44 of the 85 cases at P = 16 were measured: 27 within the
    bound (those measured before within 0.02 dB of their earlier figures),
    the model more than 0.1 dB behind on 6, among them
    `top_acq_corner_minus`, whose model does not converge on the RTL's
    timing output (-13.31 and -15.11 dB, -0.08 and -0.14 before), 2 runs
    that hit the simulator's time-out and 9 with no figure. `top_edge_minus`
    did not lock there (known issue 1).
25. ADC gaps on a link: `top_gaps_decode` and `top_gaps_decode_p128` (KNOWN,
    the link of `top_clean` with a gap of 1 to 7 cycles every 61 cycles) lock
    after 6,432 and 1,296 cycles and raise no assertion. The model takes the
    same gaps and decodes no error at 20 dB or at 19.75 dB, so 1 error is
    allowed, and the stream is compared across the disc beat that follows each
    gap. No data symbol is lost, but the design decodes 535 bit errors in
    483,840 bits at P = 16 and 89 in 508,032 at P = 128. The compared streams
    hold 95 and 13 disc beats, and 91 and 12 bursts of 1 to 4 wrong symbols on
    either polarization, 105 to 109 data symbols after the disc beat at P = 16
    (9 symbols at 43 to 77) and 200 to 266 at P = 128, whatever the gap
    length. They follow from the front end's lane delay, which moves the
    samples by 5 but leaves `valid` with its beat (front-end datasheet,
    section 6.3.7). Every gap thus drops the last 5 samples ahead of it from
    the stream of timing recovery and puts 5 zeros after it, while the model
    skips exactly the gap samples. On the timing-recovery input of the P = 16
    run, the reference built with that delay and the compensator's matched
    filter matches every sample, those next to a gap included, to 1.2 LSB RMS
    of 170. The model with the delay decodes 2,504 bit errors in 2,358,720
    (1.06e-3) at P = 16 and 311 (1.32e-4) at P = 128. A front end whose skew
    history advances on valid beats only (with its bit-exact model) brought
    the runs down to 2 bit errors at P = 16 and none at P = 128 in a trial
    outside the suite. A block start that falls inside a gap leaves timing
    recovery with no block start of its own, and a commit whose new set starts
    on such a block is then used one block late after the compensator. In
    `top_commit_gaps_short` and `top_commit_gaps_long` (KNOWN, dispersion
    commits on the clean link after LOCKED) every gap of 1 to 8 cycles at P =
    16, and of 1 to 4 cycles at P = 128, that starts at, covers or ends at the
    block start of the new set leaves the front end and the compensator on the
    new set from that block, while timing recovery and every unit after it
    change set at the next block start (11 block starts between two such
    commits against 12 at the front-end input at P = 16, 47 against 48 at P =
    128). COMMIT_DONE then comes one block late (553 cycles after the block
    start against 489 without a gap at P = 16, 301 against 293 at P = 128).
    Each commit still completes once with the new set active and TAIL_TAG
    equal to TAG, no assertion fires, no beat of another set is seen inside a
    block, and at P = 16 the link decodes with no bit error in 483,840 bits
    after the commits. `top_commit_gaps_long_p128` did not end within the 30
    minutes of the runner on the loaded machine, and its first gapped commit
    (5 cycles from the block start) ended 301 cycles after it as well.
26. The total dispersion of the monitors (`disp`) adds the residual of the
    last tap analysis to the dispersion of the parameter set in force at the
    block start that publishes it. After a dispersion commit it therefore adds
    the new setting to a residual taken from taps adapted to the old one, and
    is off by the size of the commit until a later analysis reads taps adapted
    to the new setting. No test measures this. The DGD, residual and
    `taps_valid` of one publication always come from one analysis, as do the
    frequency and SNR from one run of the estimate engine (`mon_taps_publish`,
    `mon_est`). MON_DGD and MON_CD are read separately and
    no estimate is latched, so a block start between the two reads can pair
    two publications.
27. LOCKED does not bound the BER (control datasheet, section 5.2). DD ends
    when the worse output is at most DD_THRESH and within 3 dB of the other,
    so an output that lags the other no longer passes, but two outputs that
    still converge together do. On ring 8QAM at ratio 97/64 and 22 dB at
    P = 128 with random polarization, one link of six decoded 2 bit errors in
    508,032 after LOCKED that way, and another counted a slip repaired before
    LOCKED with either DD criterion. DD convergence at P = 128 was not made
    faster: GEAR 2 at every mode entry left CMA unable to finish on both links
    tried, and a gear of 1 or 2 in DD alone either did not shorten DD or made
    it diverge. On the four ratio 1.52 links at P = 128 (SKIP_SCAN, up to
    30 ppm) DD lasts 164 to 492 cycles, 492 on `top_ratio_1p52_s1_p128`
    against the stage allowance of 320 (control datasheet, stage table), and
    TIMING lasts 180 cycles on all four against 160. Their totals (1,044 to
    1,348 cycles) are within the 2,048 of the test.
28. The layout's port budget is two-sided for hold but not for setup. An
    output may arrive up to 2,400 ps after the edge (600 ps of output delay),
    while the next unit takes its inputs as arriving by 771 ps (171 ps of
    launch latency and 600 ps of input delay), and the units are never
    joined, so setup on the buses between units is checked on neither side.
    The latest clock arrival of `cdc_fft_sdf64` on the current layout is
    192.9 ps at the slow corner, above the 171 ps that the launch clock
    assumes (its smallest setup slack is +195.2 ps).
29. `make slip-run` and the plus corner of `make ber` were not run again to
    the end after the changes to the output coupling check and the DD
    criterion, and `make eqgap` measured only the first 44 of 85 cases at
    P = 16 and none at P = 128, so the slip-run figures in the measured
    results and in known issue 19 and the remaining eqgap figures are from
    the tree before them. On the current tree the first RTL run of the plus
    corner hit the simulator's wall-clock limit of 1,800 s on a loaded
    machine after 29 of its 40 superframes. The slip run was not started, so
    the 4-million-symbol target was not measured on this tree. `make eqgap`
    reads the probe files of a run that timed out as if it had ended, and
    printed gaps for `top_commit_ramp_2000` and `top_commit_ramp_2000_link`,
    whose simulations hit the same limit.
30. At P = 128 an output can still be converging when DD ends, or enter DD
    far behind the other, and the DD loop (168 beats) cannot close that lag
    within the DD stage. `top_converge_1p52_neg_p128` and
    `top_converge_1p52_pos_p128` (ring ratio 1.52, SKIP_SCAN, 22 dB, minus
    341 and plus 897 ps/nm) time out in DD and are not LOCKED within 2,048
    cycles. `top_converge_scan_40db_p128` (ring ratio 2.0 at 40 dB with the
    scan) times out in CMA with ERROR_POWER at 65,535, its outputs coupled,
    and is not LOCKED within 2,048 cycles either. These three are KNOWN and
    judge every bit from LOCKED on, and the same links pass at P = 16.
