=================
16. Design review
=================

Before design work the plan was reviewed by reviewers who had no part in it
and who had only the requirements and the plan. They worked concrete cases
through it and reported only faults that they could show with a failing case.
A second reading of the plan later added cases R-15 to R-19, and a review of
the change that folds the matched filter into the dispersion coefficients and
widens the equalizer taps added ER-01 to ER-04. The plan was fixed for every
finding below.

The table lists each finding with its severity, the fix now in the design,
and the test or run that covers it. A test marked KNOWN runs in every
regression but is a listed known issue (README, known issues) that does not
yet pass. Tests are named as in the ``tests.txt`` lists under ``dv/``.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 32 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - At a DGD of T/2 or 3T/2 the sum of the X and Y Gardner outputs is zero
       for every polarization state, and with principal states at 45 degrees
       the per-polarization clock tone also vanishes, so neither timing nor
       the scan can lock.
     - high
     - The timing detector uses the phase of the determinant of the 2x2
       clock-tone matrix. The scan metric sums the power of all four
       polarization products.
     - tr_ted_scurve, tr_ted_scurve_p128 (detector S-curve at 11.7 ps and
       35.2 ps, 45 degrees); cdc_scan_dgd (scan peak at 11.7 ps, 45 degrees);
       tr_lock_qpsk_12db, tr_lock_8qam_12db and their P = 128 versions
       (timing lock at 11.7 and 35.2 ps, 45 degrees); top_acq_dgd_11p7,
       top_acq_dgd_35p2 (KNOWN, timing locks but FREQ times out)
   * - DR-02
     - A QPSK pilot at pi/4 + k pi/2 is classed outer at ring ratio 3.0 and
       rotated to the opposite fourth-power sign, so the header phase jumps
       and header search fails.
     - high
     - Header and pilot symbols are outer-ring points at k pi/2, and QPSK
       mode places every symbol at k pi/2 and classes it outer.
     - back_fs_r15_p16, back_fs_r30_p16, back_fs_qpsk_p16,
       carrier_tracker_ratio15, carrier_tracker_ratio30,
       carrier_tracker_qpsk; top_ratio_1p5, top_ratio_3p0, top_qpsk
   * - DR-03
     - With the NFFT/4 delay of the coefficients the kept half of one FFT
       block straddled two input blocks, so a commit filtered 1,024 samples
       with the wrong set.
     - high
     - The FFT window of block b starts NNEW/2 samples before the block, so
       the kept half is exactly block b.
     - cdc_commit, cdc_commit_p128
   * - DR-04
     - CMA leaves the two outputs with unrelated constant rotations, so the
       joint phase estimate cancels at a difference of pi/4.
     - medium
     - The Y window sum is rotated by a tracked inter-polarization offset
       before the sums are added.
     - carrier_joint_pi8, carrier_joint_pi4
   * - DR-05
     - A detector that pairs samples by index within the beat changes sign
       after every odd-length beat.
     - high
     - Samples are paired by a running parity of samples emitted, asserted
       equal to the elastic stage's held-sample state.
     - tr_ppm_plus, tr_ppm_minus, tr_ppm_plus_dither, tr_ppm_minus_dither,
       tr_p128_ppm_minus
   * - DR-06
     - At P = 128 the timing loop delay of about 21 beats cannot pull in
       200 ppm within the budget and slips a symbol.
     - high
     - Acquisition measures the clock frequency from the rotation of the
       tone determinant and preloads the loop frequency.
     - tr_p128_ppm_minus, tr_lock_qpsk_12db_p128, tr_lock_8qam_12db_p128
       (18,048 to 18,432 symbols to lock against 20,480); top_clean_p128;
       top_edge_plus_p128 (KNOWN)
   * - DR-07
     - The acquisition budget left out about 50,000 symbols of latency at
       P = 128.
     - high
     - The budget is rebuilt with latencies and overlapping stages and kept
       in cycles for both builds.
     - top_clean and top_clean_p128 report the symbols to LOCKED against
       2^18; top_acq_corner_plus, top_acq_corner_minus, top_acq_dgd_11p7,
       top_acq_dgd_35p2 (KNOWN, not locked at the corners)
   * - DR-08
     - A DD error returns about 75 beats after its window, but the delay
       line had 64 rows.
     - high
     - A 1R1W RAM with a sequence-tag check of every window. The whole chain
       at P = 16 returns a DD error about 135 beats late, beyond the planned
       128 rows, so the line has 256 rows and a 9-bit tag.
     - mimo_adapt_dd, mimo_adapt_dd_chain (140-cycle latency),
       mimo_adapt_dd_p128, mimo_adapt_tag_overrun
   * - DR-09
     - A second commit let the coefficient generator overwrite the inactive
       bank while blocks tagged with it had not yet reached the multiply.
     - high
     - Generation into the inactive bank runs only while no commit is in
       flight.
     - ctrl_commit_b2b, ctrl_commit_b2b_short, cdc_commit (three commits
       under traffic), formal_commit_t2_l3, formal_commit_t4_l6,
       formal_commit_split; top_commit_b2b
   * - DR-10
     - A soft reset during generation or during an in-flight commit left
       the commit pending forever.
     - high
     - Soft reset clears the in-flight state, keeps the tag and both banks,
       and restarts generation for a pending commit.
     - ctrl_commit_reset, ctrl_commit_reset_p128, ctrl_commit_soft_edge,
       ctrl_commit_empty; top_commit_soft_reset (KNOWN)
   * - DR-11
     - LOS or soft reset dropped TVALID while a beat waited for TREADY, and
       the first beat after re-lock carried no gap mark.
     - medium
     - The output FIFO is outside the soft reset and holds a presented beat
       until accepted. The first beat after any gap carries a discontinuity
       flag.
     - back_out_dr11_p16, back_out_dr11_p128, formal_out_handshake_p2;
       top_los_tready_low,
       top_soft_reset_tready (KNOWN)
   * - DR-12
     - After the elastic stage a block starts at any slot, so a beat-level
       tag gives up to P symbols of one block to the other set.
     - high
     - The boundary after the elastic stage is the first beat that starts at
       or after the boundary symbol. No shadowed parameter is used on both
       sides of the elastic stage.
     - ctrl_commit (tag flips only on a block start); the set checker of
       every top-level test, which requires one set per block on every
       inter-unit stream; top_commit_traffic (KNOWN)
   * - DR-13
     - The whole design at P = 128 is about 25 million cells, beyond one
       machine.
     - medium
     - Full-size synthesis unit by unit with slices once at full width, and
       layout unit by unit at reduced sizes.
     - make synth, by unit at P = 128 (the timing-recovery runs did not
       complete); layout not run yet
   * - DR-14
     - At 60,000 ps/nm and roll-off 0.2 the response is about 2,100 samples
       against an overlap of 2,048, so about -37 dB wraps.
     - low
     - SQNR is measured against a double-precision overlap-save of the same
       blocks with exact coefficients, so the wrap is common to both.
     - cdc_sqnr_pos_up, cdc_sqnr_pos_down, cdc_sqnr_neg_up,
       cdc_sqnr_neg_down, cdc_sqnr_p128
   * - R-15
     - A slip that the unwrapping does not flag, or whose first pilot reads
       correct, was never repaired, because repair needed matching step
       flags.
     - high
     - Frame sync delays the stream by one pilot interval and repairs from
       the first of two successive pilots with the same quadrant error. Step
       flags are only counted.
     - back_fs_slipat_p16, back_fs_slipat_p128, back_fs_slipmid_p16,
       back_fs_slipmid_p128, back_fs_noise_p16, back_fs_noise_p128;
       top_slip_at_pilot (KNOWN)
   * - R-16
     - At P = 128 every beat after lock holds data, so the output FIFO never
       drained after a stall and eight single-cycle TREADY lows filled it.
     - high
     - Data symbols are packed into full beats before the FIFO, so removed
       header and pilot slots leave idle write cycles.
     - back_out_nodrop_p16, back_out_nodrop_p128
   * - R-17
     - The sequencer's dispersion commit copied software's half-written
       staging set into the datapath.
     - high
     - The sequencer commit is built from the active bank with only the
       dispersion replaced. The scanned value is held outside staging.
     - ctrl_commit_seq
   * - R-18
     - The ring tracker held its collapsed radii forever, because the held
       ratio stayed below the minimum.
     - medium
     - On collapse the radii come from the programmed ring ratio and the
       measured power, measuring continues apart, and tracking resumes after
       a programmed number of blocks above the minimum.
     - carrier_tracker_collapse
   * - R-19
     - A TLAST beat at P = 128 could also hold the start of the next
       superframe, which a sink would assign to the old one.
     - medium
     - TUSER carries split, the first slot of the next superframe, valid
       with TLAST.
     - back_out_tlast_p128
   * - ER-01
     - At P = 128 an update every 8 beats spans 1,024 symbols and the DD
       error returns about 9 updates after its window, so delayed LMS
       converges at best one e-fold per about 10 updates, and more error
       slots per beat change none of this.
     - high
     - The adaptation takes an update down to every beat (ACC_BEATS = 1)
       with the step scaled to the errors per update, and the datasheet
       gives the loop delay of each mode in beats at both sizes. The model
       runs the receiver's own adaptation at P = 16 and P = 128 to size the
       rate. At the reset settings it acquires the impairment corner at
       P = 16 with four error slots per beat but not yet at P = 128, so the
       rate and a compensation of the DD error are still open there.
     - mimo_adapt_dd_p128_acc1, model_eq_corner_p16; model_eq_corner_p128
       (KNOWN)
   * - ER-02
     - With leakage on, RDE radii and DD decisions taken from the ring
       tracker scale with the output, so nothing holds the common gain and
       leakage of 2^-16 per update shrinks it by one e-fold in about 67
       million symbols.
     - medium
     - RDE radii and DD decision points are the programmed levels. The ring
       tracker serves only the ring threshold. Leakage resets to 2^-18 per
       update.
     - mimo_adapt_leak_drift (2 million symbols of DD, output level against
       the programmed radius), carrier_dd_error, carrier_dd_error_128
   * - ER-03
     - In DD a committed dispersion change of 137 ps/nm leaves the equalizer
       about 5 dB of SINR for far longer than a pilot interval, and a model
       of the same algorithm loses the same.
     - high
     - A change committed in DD moves in steps of at most CD_RAMP.STEP
       (20 ps/nm), one per CD_RAMP.BLOCKS blocks, each a commit of its own.
       The other fields go with the first step and the commit completes with
       the last.
     - ctrl_commit_ramp, ctrl_commit_ramp_short, ctrl_commit_ramp_p128,
       ctrl_commit_ramp_break, ctrl_commit_ramp_break_p128,
       formal_commit_*, top_commit_ramp_soft_reset; top_commit_ramp_137,
       top_commit_ramp_2000, top_commit_ramp_recommit_link137 (KNOWN)
   * - ER-04
     - With a scan residual in the taps, a singularity rebuild in DD
       conjugates the common dispersion phase, so output Y carries twice the
       residual and DD on Y cannot recover.
     - high
     - A rebuild in RDE or DD sends the rebuilt output alone back through
       CMA and then RDE until its own criterion is met, while the other
       output keeps its mode. No new rebuild is taken during that recovery.
     - mimo_adapt_rebuild_cma, mimo_adapt_rebuild_dd (137 ps/nm residual)
