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
  coefficients generated from one dispersion value, double-buffered and
  swapped on a block boundary.
- Timing recovery: cubic Farrow interpolator, polarization-diverse Gardner
  detector on the determinant of the 2x2 clock-tone matrix, PI loop with a
  clock-frequency preload, elastic stage emitting P - 1, P or P + 1 symbols.
- MIMO filter: 2x2 butterfly, 7 to 31 T/2-spaced taps, 10-bit data, 14-bit
  taps. Adaptation by CMA, ring-aware RDE and DD LMS with latency-compensated
  error alignment, tap centering and singularity rebuild.
- Frequency estimator: ring-partitioned fourth-power differential estimate,
  32-bit NCO, rotator on every slot.
- Carrier-phase estimator: ring tracker with collapse recovery, weighted
  fourth-power window of 8 to 64 symbols, parallel prefix unwrapping, second
  stage with ring-aware decisions, joint-polarization option.
- Frame sync: header search at every slot, swap and quadrant removal, lock on
  two headers, pilot-aided slip repair from one pilot interval of delay.
- Soft demapper: ring-aware max-log LLRs scaled by the pilot noise variance;
  output port packing data symbols into full beats ahead of a skid FIFO.
- Monitors: pilot BER, EVM, noise variance and its reciprocal, event
  counters latched together, 64 KiB snapshot readable over APB.
- Control: APB4 register file, shadowed parameter sets committed on block
  boundaries, acquisition sequencer with software hold and force, LOS,
  interrupts. The C register header is `sw/gsv_regs.h`.

The datasheet is in `doc/` (reStructuredText), starting at `doc/index.rst`.
Ports and registers are specified in `doc/interface.rst`.

## Running the checks

The test command, which CI runs through `.ci/run` after installing what it
needs, is:

```
make lint elab mutants test
```

`make test T='cdc_*'` runs the tests whose names match a pattern. The
commands of the simulator and of synthesis are kept in `tools/` (see
`tools/README.rst`).

## Measured results

The table lists the figures measured so far, each with the test (run by
`make test T=NAME`) or target that measured it, against the requirement.

| Figure | Measured | Requirement | Measured by |
|---|---|---|---|
| Dispersion filter SQNR against a double-precision overlap-save, plus and minus 60,000 ps/nm with plus and minus 3 GHz | 51.7 dB, worst block 51.1 dB | at least 35 dB | `cdc_sqnr_pos_up`, `cdc_sqnr_pos_down`, `cdc_sqnr_neg_up`, `cdc_sqnr_neg_down` |
| Same, P = 128, and commits under traffic | worst block 45.4 dB | at least 35 dB | `cdc_sqnr_p128`, `cdc_commit_p128` |
| Model against genie-phase AWGN detection at BER 1e-2 (60,000 ps/nm, 40 ps, 3 GHz, 300 kHz, 200 ppm) | 0.51 dB (model at 12.00 dB) | within 1.0 dB | `model_ber_bisection` |
| Interpolated symbols after timing lock at plus and minus 200 ppm, error power | -28.9 dB and -29.0 dB (-28.0 dB at P = 128) | (unit bound -24 dB) | `tr_ppm_plus`, `tr_ppm_minus`, `tr_p128_ppm_minus` |
| Frequency estimator pull-in from plus and minus 3 GHz, NCO error | 11.3 MHz worst | (unit bound 20 MHz) | `carrier_foe_pull_pos`, `carrier_foe_pull_neg`, `carrier_foe_pull_128` |
| Elastic stage loses or duplicates no sample | proved, unbounded, P = 2 and P = 4 | proved formally | `tr_elastic_proof` |
| Parameter-set commit never mixes two sets in a block | proved, unbounded, small sizes | proved formally | `formal_commit_t2_l3`, `formal_commit_t4_l6` |
| Line and branch coverage of unit tests | ctrl 100 / 98.5 %, carrier 99.3 / 97.1 %, demapper and output port 100 / 98.7 %, common cells 100 / 100 %; other units not measured | 90 % | `make coverage` |
| Output port: handshake rules and FIFO drain | proved, unbounded, P = 2 | (sign-off) | `formal_out_handshake_p2` |
| Output port: order, no loss or duplication | no failure to depth 21 cycles, P = 2 | (sign-off) | `formal_out_stream_p2` |
| Mutants: 30 one-line faults | 27 caught by their tests, M08 and M18 waived with reasons, M25 proved equivalent | every one caught, proved equivalent or among at most two waived | `make mutants`, table in `dv/mutants/mutants.tsv` |
| RTL BER within 0.25 dB of the model | not measured, the RTL does not lock (known issue 1) | within 0.25 dB | `make ber` |
| Acquisition time from reset, automatic | 101,184 symbols in `top_clean`; most other top-level tests not locked within 2^18 (known issue 1) | at most 2^18 symbols | `top_acq_*` and every top-level traffic test |
| Cycle slips in 4 million symbols at that SNR | not measured | none | not written (known issue 2) |

Synthesis and layout have not been run, so no timing, area or layout figure
is claimed, and no reduced layout size is chosen yet. Regressions run at
P = 16, and `make lint` and `make elab` cover both P = 16 and P = 128.

## Known issues

Each line is a missing feature, a missed or unmeasured target, or a weakness
found by a test or by reading, with its reason. Tests marked KNOWN in the
`tests.txt` lists run in every regression without failing it.

1. End-to-end decode at the top level is not yet shown by the regression. The
   top-level decode, acquisition, backpressure and reset tests (`top_clean`,
   `top_qpsk`, `top_edge_*`, `top_acq_dgd_*`, `top_ratio_*`, `top_rotation`,
   `top_backpressure`, `top_fifo_full`, `top_los_tready_low`,
   `top_soft_reset_*`, `top_reset_mid_traffic`, `top_slip_at_pilot`,
   `top_edge_plus_p128`) are KNOWN. Following the bring-up procedure
   (control, section 5.8), `top_ratio_1p5` reaches LOCKED but its BER is
   8.0e-3 against a bound of 2.1e-4 with 30 singularity events, `top_clean`
   and `top_ratio_3p0` stop in the frequency stage because the NCO word moves
   by more than FREQ_TOL between estimates, and `top_qpsk` never reports
   timing lock although its clock estimate is right. With the stage limits
   tripled, `top_clean` locks with a BER of 9.8e-5 where the model has no
   error. A hand-driven bring-up decoded QPSK without error under single
   impairments, so the faults lie in the lock criteria, the frequency loop and
   the equalizer, not in the data path order.
2. Acquisition time, the slip-free run of 4 million symbols and the RTL BER
   against the model are not measured, because the tests of item 1 do not
   pass yet. The acquisition-time tests (DR-07, `top_acq_*`) and `make ber`
   are written and fail at lock.
3. The reset values of the sequencer's lock thresholds (RDE_THRESH,
   DD_THRESH) are met by any equalizer state, the DD criterion can be met by
   an update left over from RDE, and the reset STEP_SHIFT of 10 is too slow
   for CMA at P = 16 (6 or 7 works) while DD needs 8 to 10 from the same
   field. Automatic acquisition with reset values is therefore not shown.
4. Ring 8QAM CMA converges in about 100 blocks at P = 16, beyond the 64
   blocks that the acquisition budget gives CMA and RDE together.
5. RDE and the ring tracker shrink the signal level together, because the
   tracker averages abs(z) while RDE drives abs(y) squared to the square of
   that radius. Nothing anchors the level yet.
6. The LLRs are zero after lock until the first noise-variance window of
   1,024 pilots closes (up to 8,192 cycles at N = 256).
7. Timing acquisition at P = 128 takes about 63,000 symbols with the reset
   FREQ_BLOCKS of 8 and about 24,000 with 2, against 20,480 in the budget.
   The detector also leaves a half-symbol ambiguity that the MIMO taps absorb.
8. In the full timing-recovery unit the loop never produces back-to-back
   P - 1 and P + 1 beats at plus and minus 200 ppm with the reset gains
   (`tr_chain_back_to_back` is KNOWN); the elastic stage's handling of them is
   covered by `tr_elastic` and its proof.
9. Commit drain detection relies on every unit clearing or carrying its set
   tag in order. The carrier-phase estimator gives valid beats an older tag
   than the invalid beats around them, and a unit that kept shifting tags
   through a soft reset would let a commit complete early
   (`formal_commit_shift_stages` is KNOWN).
10. The monitors' tap analysis (frequency-offset, dispersion and DGD
    estimates from the taps) is not built. Frame sync counts flagged CPE steps
    internally but does not yet report them in a register.
11. The full Verilator build of the top-level testbench runs out of memory on
    a 24 GiB machine (`top_registers_verilator` is KNOWN and capped at 12 GB),
    and line and branch coverage is not
    yet measured for the front end, dispersion compensator, timing recovery,
    MIMO, frame sync and monitors. Verilator runs out of memory on the frame
    sync testbench.
12. Some stages hold more than one 32-bit add or a single-cycle loop of
    several narrow steps (front-end DC and skew sums, monitor noise
    accumulator and reciprocal check, dispersion coefficient generator and SDF
    feedback, frame-sync label function, CPE window-length mux and sine
    lookup). Synthesis has not been run to time them.
13. Synthesis, layout, equivalence checking and the gate-level test are not
    run (DR-13).
14. The adaptation has no tap leakage, so centering works only with
    data-aided errors in the unit tests, and its step size depends on the
    build. The MIMO error-power status reads zero once DD converges.
15. The dispersion compensator's 10-bit output saturates above about 100 LSB
    RMS, so the AGC target must keep the level below it. Scan metrics are
    readable only while no scan runs, and a candidate's value is about half a
    step (137 ps/nm) low.
16. A snapshot read is refused while a capture runs, and the snapshot is
    tested at P = 16 only.
