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
  elastic stage emitting P - 1, P or P + 1 symbols.
- MIMO filter: 2x2 butterfly, 7 to 31 T/2-spaced taps, 10-bit data, 14-bit
  taps. Adaptation from a low-pass start by CMA, RDE and DD LMS on the
  programmed ring levels, each with its own step and an optional gear, taps
  held in 30-bit accumulators with a programmable leakage, latency-compensated
  error alignment, tap centering, singularity rebuild after which the rebuilt
  output alone adapts blind again, a check of the two output powers for
  coupling that holds CMA until the outputs are separated, and a normalised
  error power for the sequencer.
- Frequency estimator: ring-partitioned fourth-power differential estimate
  over a lag of 1, 4 or 8 symbols chosen from the last residual, loop gain
  geared down from 1 after the first update and restarted when the lag
  widens, 32-bit NCO, rotator on every slot, residual of each estimate
  reported to the sequencer.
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
| Automatic acquisition from reset, clean link (ring 8QAM, ratio 2.0, 20 dB), symbols per polarization to LOCKED | 100,992 at P = 16, 163,328 at P = 128 | at most 262,144 | `top_clean`, `top_clean_p128` |
| Acquisition at P = 128 from the end of LOS, clean link | 158,720 symbols (passes in the last run, KNOWN) | at most 262,144 | `top_acq_clean_p128` |
| Automatic acquisition and decode with a polarization rotation of 0.5 rad/us, 10,000 ps/nm, 10 ps, 500 MHz, 300 kHz, 50 ppm, 16 dB | LOCKED after 100,992 symbols, BER 3.4e-4 (model 5.2e-3) | within the model bound | `top_rotation` |
| Decode after automatic acquisition, clean link | no bit error in 483,840 bits at P = 16 and 508,032 at P = 128 (model: none) | within the model bound | `top_clean`, `top_clean_p128` |
| Decode of QPSK at 12 dB after automatic acquisition | BER 1.7e-4 (model 8.8e-5, bound 1.25e-4 with its count allowance) | within the model bound | `top_qpsk` |
| Switch to QPSK at 9 dB, then acquisition and decode | LOCKED 98,816 symbols after the switch, BER 3.53e-3 (model 3.09e-3, bound 3.92e-3 with its count allowance), no slip | within the model bound, no slip | `top_qpsk_switch` |
| RTL BER at the impairment corner against the model at BER 1e-2 | not measured, the corner link does not acquire (known issue 1); on the plus corner (the `top_edge_plus` link) the RTL is 0.83 dB from the model | within 0.25 dB | `make ber`, `make ber-plus` |
| Model against genie-phase AWGN detection at BER 1e-2 (60,000 ps/nm, 40 ps, 3 GHz, 300 kHz, 200 ppm) | 0.51 dB (model at 12.00 dB) | within 1.0 dB | `model_ber_bisection` |
| Dispersion filter SQNR against a double-precision overlap-save, matched filter included, plus and minus 60,000 ps/nm with plus and minus 3 GHz | 51.4 to 51.5 dB, worst block 50.9 dB | at least 35 dB | `cdc_sqnr_pos_up`, `cdc_sqnr_pos_down`, `cdc_sqnr_neg_up`, `cdc_sqnr_neg_down` |
| Same, P = 128, and commits under traffic | worst block 47.1 dB | at least 35 dB | `cdc_sqnr_p128`, `cdc_commit`, `cdc_commit_p128` |
| Coefficient generation of a full bank, matched-filter gain included | 86 cycles at P = 16, 44 at P = 128 | within 8 blocks | `cdc_gen_p16`, `cdc_gen_p128` |
| Scan and dispersion commit, cycles from SCAN to TIMING | 1,744 at P = 16, 400 at P = 128 | 1,728 and 384 (stage allowance) | `top_clean`, `top_clean_p128` |
| Frequency and phase stages, cycles | 488 at P = 16, 64 at P = 128 | 768 and 96 (stage allowance) | `top_clean`, `top_clean_p128` |
| Timing lock from the clock-frequency measurement at 12 dB, plus and minus 200 ppm, DGD 11.7 and 35.2 ps at 45 degrees, with 137 ps/nm of residual dispersion at P = 128, and with 10 % idle input cycles | 9,648 to 9,744 symbols at P = 16, 19,712 to 20,096 at P = 128 | 20,480 (stage budget) | `tr_lock_*`, `tr_lock_residual_cd_p128`, `tr_gaps`, `tr_gaps_p128` |
| Timing output on the links of the top-level cases through the model channel, and after LOS and a soft reset, against the model's timing loop on the same input | samples matched-filtered as the compensator does; edge-minus link: wander 0.061 T/2 (model 0.055), model receiver 11.32 and 11.36 dB on it (11.38 and 11.42 dB on the model timing); after LOS and reset within 0.15 dB of the model at P = 16 and 0.07 dB at P = 128, but at P = 128 the wander after LOS is 0.027 T/2 against the model's 0.018 and fails its bound (timing datasheet, section 8.11) | within the unit bounds | `tr_link_edge_minus`, `tr_link_los`, `tr_link_soft_reset`, `tr_link_los_p128` |
| Short and long beats back to back through timing recovery, nothing lost or duplicated | 2 pairs of 15- and 17-symbol beats in 4,000 beats at P = 16, parity assertion on | occur and pass | `tr_chain_back_to_back` |
| Equalizer separation at 35.2 ps of DGD with principal states at 45 degrees | outputs 0.99 and 0.98 on their own sources; the coupling check clears after 49 blocks | separated within the CMA stage | `mimo_adapt_cma_dgd_45` |
| Frequency estimator, NCO error after pull-in from plus and minus 3 GHz; at P = 128 within the stage | 7.8 MHz worst; within 8.1 MHz from 96 cycles after FIRST at P = 128; residual spread at 9 dB within half of FREQ_TOL | (unit bound 20 MHz) | `carrier_foe_*`, `carrier_foe_stage_128_pos`, `carrier_foe_stage_128_neg` |
| Phase estimator at its reset settings, ring ratio 1.5 at 9 dB with a 5 MHz residual, cycle slips | none in 188,000 symbols at P = 16 and 1.5 million at P = 128 | no uncorrected slip in 4 million symbols | `carrier_slip_ratio15_9db`, `carrier_slip_ratio15_128` |
| Frame sync at 9 dB QPSK without slips, false repairs | none in 600,000 symbols at P = 16 and 4 million at P = 128 | no uncorrected slip in 4 million symbols | `back_fs_quiet_p16`, `back_fs_quiet_p128` |
| Frame sync at 9 dB QPSK, slips with and without a step flag, repaired from the first pilot after the slip | every slip of the tests | no corrupted span over one pilot interval | `back_fs_slipmid9_p128`, `back_fs_slipnf9_p16`, `back_fs_slipnf9_p128` |
| Monitor estimates against the model | frequency 1.2e-5 of the offset plus 0.5 kHz, SNR 5/256 dB, DGD 0.3 ps, residual dispersion 3 ps/nm; taps turning at 0.5 rad/us 0.16 ps and 3 ps/nm against the taps at the middle of the read | stated in the monitors datasheet | `mon_est`, `mon_taps`, `mon_taps_moving` |
| Estimates read over APB after automatic acquisition, against the applied link (rotation link and clean link) | frequency 499,705 kHz for 499,975 and -32 kHz for 0; DGD 10.09 ps for 10 and 0.26 ps for 0; total dispersion 10,011 ps/nm for 10,000 and -16 for 0; SNR 0.62 dB below the channel on the clean link and 2.24 dB below on the rotation link (known issue 19) | monitors datasheet accuracy | `top_estimates_clean`, `top_estimates` |
| Tap analysis against the link it inverts, up to 600 ps/nm and 44 ps | 3.1 ps, 49 ps/nm | stated in the monitors datasheet | `model_taps_truth` |
| Elastic stage loses or duplicates no sample | proved, unbounded, P = 2 and P = 4 | proved formally | `tr_elastic_proof` |
| Parameter-set commit never mixes two sets in a block, stages that shift tags through a soft reset and the drain at the compensator output included | proved, unbounded, small sizes | proved formally | `formal_commit_t2_l3`, `formal_commit_t4_l6`, `formal_commit_shift_stages`, `formal_commit_split` |
| Output port: handshake rules and FIFO drain | proved, unbounded, P = 2 | (sign-off) | `formal_out_handshake_p2` |
| Output port: order, no loss or duplication | no failure to depth 21 cycles, P = 2 | (sign-off) | `formal_out_stream_p2` |
| Line and branch coverage, unit and top-level tests | front end 100 % and 98.3 %, compensator 99.4 and 95.6, timing recovery 99.6 and 96.7, MIMO and adaptation 99.1 and 94.4, carrier 99.3 and 96.7, frame sync 99.8 and 94.9, demapper and output 100 and 98.8; monitors, control and common cells met on an earlier tree (known issue 12) | 90 % | `make coverage` |
| Mutants | 31 rows in CI: 28 caught by their tests, M08 and M18 waived with reasons, M25 proved equivalent (known issue 8) | every one caught, proved equivalent or among at most two waived | `make mutants`, table in `dv/mutants/mutants.tsv` |
| Every interrupt source with its enable, write-one-to-clear and o_irq, at the top | passes; LOCKED at the second attempt after 251,200 symbols (known issue 21) | specified behaviour | `top_interrupts` |
| Control netlist from synthesis in place of the control RTL in `top_clean`, started from X | every control output known from the second clock edge after reset, LOCKED after 101,056 symbols, no bit error in 483,840 | every control output known after reset | `make gate` |
| Layout at P = 8, ASAP7, 3.0 ns, unit by unit | 14 units: every net routed, no router DRC violation, no negative setup or hold slack at either corner, routed netlist proved equal to the RTL (table below); 4 units fail (known issue 10) | no violation, no negative slack | `make pnr` |
| Synthesis, P = 128, ASAP7 slow corner, 3.0 ns, by unit | see below | no negative slack | `make synth` |

Synthesis runs unit by unit, with each replicated slice synthesized once at
full width, because the whole design at P = 128 (about 73 million cells and
10.4 mm2) is far beyond one machine. The table gives the sums per unit from
`make synth`, where all 43 runs complete and every run meets the clock by the
estimate. The estimate slack is the synthesis tool's layout-aware figure, and
the unrepaired slack is before any buffering. Synthesis spends spare time on
area, so a run that meets shows only a few picoseconds of estimate slack
whatever its real margin. The worst paths are in the sign-off section of the
datasheet. After the last changes to those units, the runs of frame sync, the
transform core, the deframer, the adaptation (with its new output coupling
check), the frequency estimator and timing recovery were repeated alone and
meet the clock by the estimate (+50, +595, +363, +6, +0.1 and 0.0 ps); the
table keeps the sums of the earlier full pass.

| Unit | Cells | Area (um2) | RAM macros | Estimate slack | Unrepaired slack |
|---|---|---|---|---|---|
| Control | 7.8 k | 958 | 0 | +39 ps | -220 ps |
| Back end (frame sync, demapper, output, monitors) | 3.55 M | 564 k | 299 | +10 ps | -4,965 ps |
| Front end | 3.19 M | 445 k | 0 | +2 ps | -972 ps |
| Dispersion compensator | 30.8 M | 4.23 M | 0 | +7 ps | -927 ps |
| Timing recovery | 3.23 M | 472 k | 0 | +5 ps | -948 ps |
| MIMO and adaptation | 23.7 M | 3.43 M | 322 | +6 ps | -918 ps |
| Frequency and phase estimators | 8.67 M | 1.30 M | 784 | +2 ps | -13,362 ps |

Layout runs at P = 8, unit by unit, because the blocks exceed 40,000 cells
(`make synth SYNTH_UNITS=syn/layout_units.txt` gives their counts). A unit
whose flat netlist is over 40,000 cells is laid out as its stage modules,
listed in `syn/layout_stages.txt`, from the same configuration and SDC. The
table lists the units and stages laid out by `make pnr PNR_UNIT=name` with
every net routed, no router DRC violation, no negative slack and the routed
netlist proved equal to its RTL, with the setup and hold slack at the slow
(WC) and fast (BC) corners. The input delays count from a launch clock that
carries the clock insertion delay of a neighbouring unit, and the 128-row
register file of the framer is read from an abstract whose M4 supply straps
end as far from its pins as those of the 64-row one (sign-off datasheet,
layout section). Regressions run at P = 16, and the lint and structural
checks cover both P = 16 and P = 128.

| Unit (`PNR_UNIT`) | Cells | Setup WC / BC (ps) | Hold WC / BC (ps) |
|---|---|---|---|
| Control (`ctrl`) | 7,606 | +615.3 / +1,451.4 | +44.4 / +26.7 |
| Output port (8 macros) (`out`) | 14,461 | +1,850.4 / +2,054.3 | +40.8 / +14.2 |
| Demapper slice (`demap_slice`) | 7,497 | +640.4 / +1,473.3 | +45.8 / +18.0 |
| Monitors (8 macros) (`mon`) | 45,552 | +432.8 / +1,405.7 | +39.2 / +12.8 |
| Front-end DC removal (`fe_dc`) | 1,608 | +1,074.9 / +1,837.7 | +52.1 / +33.6 |
| Front-end power (`fe_power`) | 4,075 | +1,424.7 / +1,922.0 | +51.6 / +21.2 |
| Front-end AGC (`fe_agc`) | 17,794 | +535.6 / +1,425.0 | +55.0 / +22.9 |
| Front-end Gram-Schmidt (`fe_gsop`) | 24,470 | +803.9 / +1,554.2 | +37.1 / +13.2 |
| Front-end skew (`fe_skew`) | 27,552 | +1,364.0 / +1,825.4 | +48.8 / +19.8 |
| Elastic stage (`tr_elastic`) | 3,507 | +2,003.8 / +2,131.5 | +40.0 / +40.8 |
| Timing-detector tree (`tr_tree`) | 1,052 | +1,260.1 / +1,759.3 | +30.9 / +18.4 |
| Compensator complex multiply (`cdc_cmul`) | 1,884 | +415.8 / +1,356.9 | +81.0 / +49.4 |
| Compensator framer (`cdc_framer`) | 906 | +1,007.6 / +1,340.5 | +62.8 / +48.6 |
| Compensator deframer (`cdc_deframer`) | 9,838 | +1,813.6 / +2,040.0 | +36.7 / +8.1 |
| Forward SDF stage, 64 (`cdc_fft_sdf64`) | 8,371 | +1,070.0 / +1,658.6 | +28.2 / +31.2 |
| Forward SDF stage, 32 (`cdc_fft_sdf32`) | 11,817 | +1,073.5 / +1,660.2 | +48.2 / +14.8 |
| Forward SDF stage, 16 (`cdc_fft_sdf16`) | 8,270 | +1,082.4 / +1,666.7 | +43.7 / +30.7 |
| Forward SDF stage, 8 (`cdc_fft_sdf8`) | 11,763 | +1,045.4 / +1,643.5 | +28.6 / +28.7 |
| Forward SDF stage, 2 (`cdc_fft_sdf2`) | 14,232 | +1,197.1 / +1,730.6 | +25.4 / +16.2 |
| Forward SDF stage, 1 (`cdc_fft_sdf1`) | 9,092 | +1,245.3 / +1,760.2 | +26.4 / +42.8 |
| Forward spatial stage, span 16 (`cdc_fft_spatial16`) | 15,913 | +1,055.7 / +1,690.6 | +40.6 / +11.7 |
| Forward spatial stage, span 8 (`cdc_fft_spatial8`) | 13,431 | +1,215.7 / +1,754.1 | +39.6 / +16.0 |
| Forward spatial stage, span 4 (`cdc_fft_spatial4`) | 12,622 | +1,155.9 / +1,718.9 | +39.8 / +13.3 |
| Forward spatial stage, span 2 (`cdc_fft_spatial2`) | 4,031 | +1,230.2 / +1,761.4 | +70.7 / +83.0 |
| Forward spatial stage, span 1 (`cdc_fft_spatial1`) | 5,316 | +1,067.2 / +1,672.7 | +82.5 / +87.2 |
| Inverse spatial stage, span 16 (`cdc_ifft_spatial16`) | 14,688 | +1,084.1 / +1,770.7 | +20.1 / +10.7 |
| Inverse spatial stage, span 8 (`cdc_ifft_spatial8`) | 14,180 | +1,148.4 / +1,720.4 | +21.1 / +11.2 |
| Inverse spatial stage, span 4 (`cdc_ifft_spatial4`) | 11,163 | +1,257.0 / +1,772.1 | +31.5 / +15.9 |
| Inverse spatial stage, span 1 (`cdc_ifft_spatial1`) | 4,031 | +1,236.8 / +1,761.3 | +65.0 / +84.3 |
| Frequency NCO (`foe_nco`) | 1,488 | +525.0 / +1,389.9 | +45.1 / +17.2 |
| Frequency rotator (`foe_rotate`) | 3,734 | +1,210.8 / +2,128.5 | +34.6 / +18.0 |
| Frequency CORDIC (`foe_cordic`) | 3,536 | +1,388.2 / +1,942.1 | +50.0 / +21.5 |
| Frequency adder tree (`foe_tree`) | 818 | +1,547.9 / +1,900.0 | +39.0 / +18.8 |
| Carrier CORDIC (`carrier_cordic`) | 2,951 | +1,665.8 / +2,048.4 | +45.9 / +18.8 |
| Carrier rotator (`carrier_rotate`) | 2,278 | +1,083.1 / +2,084.9 | +47.4 / +19.4 |
| Carrier sine-cosine table (`carrier_sincos`) | 729 | +1,040.6 / +2,019.9 | +53.1 / +22.0 |
| Phase window (`cpe_window`) | 31,047 | +1,390.0 / +1,964.3 | +41.2 / +15.8 |
| Phase unwrapping (`cpe_unwrap`) | 1,751 | +1,603.7 / +1,941.5 | +33.2 / +14.1 |
| Refinement window (`cpe_refine_window`) | 26,873 | +1,573.9 / +1,970.2 | +45.0 / +16.3 |
| Refinement CORDIC (`cpe_refine_cordic`) | 3,308 | +1,484.9 / +1,908.8 | +48.8 / +19.8 |

## Known issues

Each line is a missing feature, a missed or unmeasured target, or a weakness
found by a test or by reading, with its reason. Tests marked KNOWN in the
`tests.txt` lists run in every regression without failing it.

1. Acquisition at the edges of the range is incomplete, and the corner links
   that lock decode above the model bound. `make ber` fails because the
   impairment corner (60,000 ps/nm, 40 ps, 3 GHz, 300 kHz, 200 ppm, at the
   model's 1e-2 point of 11.92 dB) does not lock. Its plus-corner sub-case
   (`make ber-plus`, the `top_edge_plus` link) locked after 185,664 symbols
   and decoded at 1.71e-2, a gap of 0.83 dB against the 0.25 dB limit.
   On the plus edge `top_edge_plus` locks at its first attempt after
   101,120 symbols but repairs 6 slips in a slip-free run (with the timing
   loop's gear off it locked after 183,680 symbols without slips, at
   1.75e-2 against 1.19e-2). `top_acq_corner_plus` did not lock on the
   stimulus of the current case length (it reached PHASE, then restarted
   from SCAN), and `top_acq_dgd_11p7` locks after 185,792 symbols from
   reset and 183,936 from LOS, at BER 5.1e-4 against 1.5e-4. The minus edge
   (`top_edge_minus`, `top_acq_corner_minus`) times out in FREQ at every
   attempt: the timing wander now matches the model within the unit test
   of that link (`tr_link_edge_minus`, 0.063 T/2 against 0.056), and the
   model equalizer on the RTL timing output reaches 11.5 dB, but the RTL
   equalizer output stays below 1 dB. At P = 128 the corner stops in FREQ
   with the equalizer outputs at -19 and -3 dB (model 11.6 dB), and on the
   minus-edge link the clock-frequency measurement scatters by about 10 ppm
   with the laser phase noise once 60,000 ps/nm is removed, so timing lock
   takes 24,320 symbols against 20,480 (`tr_link_edge_minus_p128`). At
   35.2 ps of DGD with principal states at 45 degrees the unit test now
   separates the outputs, but `top_acq_dgd_35p2` locked in one run of this
   landing and not in the last. The slip-free run of 4 million symbols at
   the corner is not measured.
2. Ring ratios 1.5 and 3.0. With the CMA step doubled for ratios up to 1.56
   and QPSK, `top_ratio_1p5` locks after 86,144 symbols and decodes at
   6.6e-4 against 2.2e-4 (5.3e-2 before); in the unit case
   (`mimo_adapt_blind_1p5`, KNOWN) output Y ends at 16.0 dB against the
   model equalizer's 18.2 dB and CMA rebuilds the Y taps five times.
   `top_ratio_3p0` decodes at 3.9e-3 against 4.1e-4, with the MIMO unit
   2.5 and 4.5 dB below the model. A doubled CMA step leaves ratio-3 links
   mixed, which is why the step depends on the ratio. False alarms of the
   output coupling check at ratio 3 are not measured; the 1/16 threshold is
   estimated at only 2.2 standard deviations above its noise there.
3. Decoding at 12 to 16 dB falls short of the model, and the loss sits in
   the MIMO filter and its adaptation. Against the model equalizer run on
   the RTL's own timing output (probes and `dv/tb/stage_error.py`) the MIMO
   unit loses 1.3 dB on `top_qpsk` (1.7e-4, inside its count allowance),
   1.3 to 1.6 dB on `top_edge_plus`, 3.7 to 5.8 dB on `top_commit_b2b`, and 7.2 dB on one
   polarization after LOS (`top_los_tready_low`, 3.1e-2 against 1.1e-4);
   0.5 dB on the clean link. The timing output itself is 0.3 to 1.0 dB below
   the model on the plus edge, after commits, after LOS and after a soft
   reset (`top_soft_reset_tready`, 7.7e-4 against 1.1e-4), with wander 1.4
   to 1.6 times the model's. In `top_commit_traffic` the equalizer output
   is at 15.1 to 15.4 dB until the commit moves the dispersion 120 ps/nm
   off the link, then falls to 6.3 dB and needs about 2,800 cycles of DD to
   recover. The commit tests now take their bound from a model run that
   applies the same commits from the same input beats, and the RTL decodes
   at 1.8e-2 against 4.4e-4 (`top_commit_traffic`), 3.4e-2 against 6.5e-4
   (`top_commit_b2b`) and 9.3e-4 against 1.3e-4 (`top_commit_soft_reset`),
   so the model equalizer absorbs the step and the RTL's does not. Their
   checks of one set per block, completion and slips pass. The
   specification does not say what a dispersion change under traffic may
   cost. `top_backpressure`, `top_reset_mid_traffic` and
   `top_soft_reset_mid` did not lock in the last runs. `top_rotation`
   passes its bound only because the model loses about 3.5 dB under
   rotation.
4. Scan and dispersion commit take 1,744 cycles at P = 16 and 400 at
   P = 128 against allowances of 1,728 and 384. The scan flag enters with
   the block at the compensator input, so the first scanned block reaches
   the scan 188 cycles after SCAN entry at P = 16; coefficient generation,
   one block boundary and the compensator latency make up the rest. Taking
   the scanned blocks where their spectrum starts met the P = 16 allowance
   (1,680 cycles, and 392 at P = 128), but it changed the state from which CMA
   starts, and on the 16 dB link of `top_interrupts` the first attempt then
   held CMA to its timeout and the second missed the budget, so that change
   was taken out again. At P = 128 scan_done comes about 95 cycles after the
   last scanned block against 92 in the budget. The peak search compares
   six pairs side by side in one stage, each path through one 32-bit
   compare. The totals stay within the budget.
5. The P = 128 timing stage has 3 to 6 beats of margin (19,712 to 20,096 of
   20,480 symbols in the unit tests). With input gaps the trim constants
   still assume one beat per cycle, and the idle count misses gaps in the
   last few cycles before the frequency load (`tr_gaps_p128` locks after
   19,968 symbols with 10 % idle cycles). The loop's lower gains after lock
   are chosen from the one block that sets LOCKED, so a link whose detector
   noise is near the 1/16 T/2 threshold can go either way, and the gear is
   off at P = 128.
6. Back-to-back P - 1 and P + 1 beats are not produced at the top level
   (`top_short_long`, `top_short_long_step`). In timing recovery alone they
   occur only with the loop phase held at the wrap near 0 ppm
   (`tr_chain_back_to_back`); no clock offset from 0 to 30 ppm, jitter of
   0.02 to 0.25 symbol or clock step tried at the top produced them.
7. In `top_qpsk_switch` the ring tracker does not enter collapse at 9 dB. No
   requirement needs the collapse, so the test reports it and checks the
   decode after the switch.
8. Mutant M33 (timing block sum) is caught by `tr_jump_landing_p128` only
   with its stimulus: across other realizations the mutant moves the jump's
   landing by -0.025 to +0.04 T/2, and the design itself lands 0.005 to
   0.017 T/2 late, an offset the model does not reproduce.
9. The Verilator build of the whole testbench (`top_registers_verilator`)
   holds its assertions off for the first four reset cycles, because
   Verilator starts the `$past` values at random too.
10. Implementation. Frame sync's block tick (-4,965 ps unrepaired) and the
    phase estimator's delay-line address (-13.4 ns unrepaired, 52 macros)
    must be buffered in layout. The frequency estimator and timing recovery
    meet the clock by only 0.1 and 0.0 ps in the estimate (synthesis spends
    spare time on area, so this is no measure of their margin). Layout
    passes for 14
    units at P = 8 (table above). `cdc_deframer` routes with setup met but
    misses hold from its input ports by 57.4 ps (slow corner) and 25.8 ps
    (fast corner), because the clock reaches the write-data registers 110
    to 169 ps after the clock port against a 50 ps minimum input delay and
    hold repair runs out of buffers. `cdc_framer` does not route (3,672 DRC
    violations at 30 % utilization, mostly on M4): the M4 power straps of
    the 128-row register-file abstract end 24 nm from its pin column against
    a 40 nm end-to-end spacing (analysis only). Frame sync (85,000 cells at
    P = 8) routes with 556 DRC violations, and timing and equivalence were
    not reached. The frequency estimator (128,618 cells) and the phase stage
    (214,360) are not laid out, the tops that keep slot modules as black
    boxes are not built, and the MIMO slice, FFT core, coefficient
    generator, adaptation, Farrow interpolator and timing detector exceed
    40,000 cells at P = 8. P = 4 does not elaborate because the skew history
    exceeds a beat. The gate-level check (`make gate`) covers only the
    synthesized control netlist at zero delay, not a routed one. The
    fast-corner library lacks the A-to-Y arcs of XOR2x2 and XNOR2x2, so
    those arcs are not timed there.
11. At P = 128 the clean link once decoded 3 bits wrong in 508,032, always
    at the same two symbols, when a control change made it lock earlier, and
    once 2 bits wrong when the front-end latency grew by two cycles. The
    P = 16 run decodes the same superframes correctly, and the cause is not
    found. The final tree decodes the link without error.
12. Coverage: the figures of the front end, compensator, timing recovery,
    carrier, frame sync and demapper were taken before the last merge, and
    those of the monitors, control and common cells on an older tree; a full
    `make coverage` has not run on this tree. 21 of the 26 cover points were
    hit: `c_adapt_center_newer` has no GATE test, and four frame-sync and
    sequencer points were hit by tests not run again after the points were
    added. The front-end AGC clamp at zero is not reached (it looks
    unreachable at P = 16, not proved). In the MIMO the error, gradient and
    step saturation, centering toward newer taps, zero-beat blocks and a
    tap read past the last tap are not reached. `mimo_adapt_tag_overrun`
    cannot pass in Verilator, which stops at the first failed assertion
    before the summary that the test also reads.
13. The adaptation has no tap leakage. Centering under blind errors with a
    5 ppm drift ends one tap short (`mimo_adapt_center_blind`, KNOWN).
    Tap analysis under rotation faster than 0.5 rad/us is untested. With an
    input at 3.2 times the nominal level (outside what the AGC delivers) CMA
    does not separate the outputs and the error power sticks at 65,535.
14. Monitor limits: the blind noise estimate reads 10 % low at 10 dB, so the
    LLRs are about 10 % too large until the first pilot window after frame
    lock; the frequency conversion has an error of 1.2e-5 of the offset
    plus 0.5 kHz; the DGD estimate folds above 46.9 ps and the residual
    dispersion saturates at plus and minus 1,097 ps/nm.
15. The frequency estimator drops the estimate in progress at each change
    of lag, so at P = 128 the lag-8 estimate arrives about 160 cycles after
    FIRST, although the word is within 20 MHz after 59.
16. A commit stays in flight while the stream is stopped after data has
    flowed, and completes once data flows again; SOFT_RST ends it, as the
    interface datasheet specifies.
17. The symbol, rotation and pulse code of the timing model and the symbol,
    noise and fixed-point code of the carrier model repeat functions of the
    transmitter and channel modules of the reference package.
18. CI misses its 10-minute aim. The last `.ci/run` on a clean clone, with no
    other work on the machine, took 16 min 42 s on 8 cores (7,066
    test-seconds with 7 jobs running on average). Its longest jobs are the
    P = 128 Verilator lint (534 s, about 7.5 GB) and the Verilator build of
    the whole testbench (478 s), which start first and overlap the rest.
    This Verilator runs its whole scheduling pipeline for `--lint-only` and
    emits code for every instance, so its lint and build time grow with P.
    The model now takes about a third of its former time in each top-level
    test. On 2 cores the same work would take about an hour. The runner
    plans memory as if CI had the machine alone: in two runs beside other
    work, the P = 128 lint and the Verilator build were killed for memory.
19. MON_SNR reads the SNR at the demapper input. On the rotation link it is
    1.84 dB below the channel (`top_estimates`, KNOWN against a 1 dB
    allowance), on the clean link 0.62 dB (`top_estimates_clean`). The noise
    is real: the MIMO taps pass noise above 0.6 Rs, which the low-pass start
    reduced but did not remove. The estimates are not tested at the corners
    of the range, which do not acquire.
20. Frame sync repairs a slip from the first pilot after it, found on a
    window of three pilots. At 9 dB QPSK a slip that no step flag places is
    repaired one pilot late with a probability of 2e-4 (a corrupted span of
    up to two intervals) and one pilot early with 2e-2 (shorter than one
    interval, which the requirement allows but the unit check does not: 2
    of 60 slips in a 30-seed sweep of `back_fs_slipnf9_p16`, outside the
    suite). The false-repair rate (6e-9 per window and direction) is
    computed, not measured past 4 million symbols. The margin starts from a
    fixed 704 codes after reset and settles after about 16 beats with
    pilots. `top_slip_at_pilot` repairs its first step with one corrupted
    symbol and decodes at 8e-4, a loss of the link rather than of frame
    sync, and its second step falls outside the compared superframes.
21. Acquisition at 16 dB with 1 GHz and 100 ppm is marginal. FREQ now passes
    at the first attempt, but the equalizer's Y output is still unseparated
    in FRAME (-2.2 dB genie SNR where the model equalizer on the same timing
    output reaches 15.5 dB), and since the RDE and DD criteria wait for one
    window of the coupling check after each mode change, `top_interrupts`
    locks at its second attempt after 251,328 symbols, 10,816 inside the
    budget. At 9 dB QPSK a settled equalizer reads about 8,250 against
    RDE_THRESH 8,192, so the RDE criterion has no margin at the bottom of
    the SNR range. The sequencer reads coupled outputs from ERROR_POWER at
    full scale, so a saturated error power also holds CMA.
22. `top_singularity` has no valid BER bound: the reference model does not
    decode its link without the fade (model BER 0.50), so the test now fails
    with "no bound". After the fade the RTL relocks (62,464 symbols) but
    repairs 248 slips, loses a header once and decodes at 1.6e-1.
23. `top_short_long` did not lock in its last run (FRAME, then FREQ, then a
    restart from SCAN), and in `top_short_long_step` the 12 P - 1 and 12
    P + 1 beats are never back to back, so its stimulus misses the case it is
    for.
24. `top_acq_clean_p128` (acquisition at P = 128 from reset, 163,328 symbols,
    and from the end of LOS, 158,720) passed in the last run but stays KNOWN
    until it has passed on more than one tree; the corner links do not
    reach LOS at P = 128.
25. `top_soft_reset_tready` passed in the last run but stays KNOWN until it
    has passed on more than one tree. `top_qpsk` passes within its bound by
    6 errors (55 against 60.5 allowed).
