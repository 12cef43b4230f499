==================================
15.8 Formal proofs and coverage
==================================

Three parts of the design are proved with SymbiYosys at small sizes, because
simulation reaches their corner cases only by chance: the elastic stage of
timing recovery, the output port and the parameter-set commit. Line and branch
coverage of the unit tests is measured in Verilator, because the simulator
counts neither. ``make formal`` and ``make coverage`` run the two.

15.8.1 Proof harnesses
======================

Each proof has a harness module in ``dv/formal/<name>/`` that instantiates the
unit, drives it from free inputs and keeps the small amount of state that the
properties need. Every property is written twice in the harness, as an
immediate assertion under ``FORMAL`` for the prover and as a concurrent SVA
assertion for the simulator. A testbench beside the harness drives the same
inputs with random traffic on a fixed seed, so the concurrent form runs in the
simulator on every regression.

The prover's SystemVerilog front end rejects concurrent assertions, so the
proof reads a copy of each RTL file with those statements blanked (line
numbers are kept). The RTL's own concurrent assertions are therefore checked
in simulation only. A proof line passes only when every task it names ends in
a pass. A failed, undecided or timed-out task fails the line. Cover tasks
search for traces that reach the scenarios the properties are about, so a
property that holds only because its trigger is unreachable shows up as an
unreached cover.

The table lists the proof lines with their run times on the build machine.

.. list-table::
   :header-rows: 1
   :widths: 28 22 16 20 14

   * - Test
     - Sizes
     - Engine
     - Depth
     - Time, result
   * - tr_elastic_proof
     - P = 2 and P = 4, 8-bit tags
     - k-induction
     - unbounded, induction depth 8
     - 3 s, proved
   * - formal_out_handshake_p2
     - P = 2, FIFO of 16
     - PDR
     - unbounded
     - 33 s, proved
   * - formal_out_stream_p2
     - P = 2, FIFO of 16
     - bounded model check
     - 21 cycles from reset
     - 31 s, no failure
   * - formal_out_cover_p2
     - P = 2
     - cover search
     - 21 cycles
     - 9 s, all reached
   * - formal_commit_t2_l3
     - FFT_T = 2, line of 3 stages
     - PDR
     - unbounded
     - 13 s, proved
   * - formal_commit_t4_l6
     - FFT_T = 4, line of 6 stages
     - PDR
     - unbounded
     - 26 s, proved
   * - formal_commit_cover
     - FFT_T = 4, line of 6 stages
     - cover search
     - 40 cycles
     - 3 s, all reached
   * - formal_commit_shift_stages
     - FFT_T = 4, line of 6 stages, shifting stages allowed
     - PDR
     - unbounded
     - proved

The simulator runs of the same properties are formal_out_sim_p16 and
formal_out_sim_p2 (20,000 cycles each) and formal_commit_sim_p128_l12 and
formal_commit_sim_p16_l80 (40,000 cycles each). All four pass.

15.8.2 Output port
==================

The harness drives ``gsv_out`` with random data masks, gaps, lock, enable,
soft reset, TREADY and FIFO depth (held after reset). Instead of numbering
every symbol, it marks two successive written symbols A and B and leaves every
other payload bit zero. A is placed at a slot picked by a free input and B at
the next data slot, in the same beat or in a later taken beat. The packer and
FIFO never look at the payload, so the order, loss and duplication of the
marked pair stand for those of any pair. This keeps the search to two payload
bits per slot, which a full sequence number did not allow past 18 cycles.

A marked symbol is excused from reaching the stream when the packed beat
holding it met a full FIFO and o_drop reported it, or when the enable or the
soft reset fell before the symbol reached the FIFO. The table lists the
properties.

=====================  ===============================================================
Property               Meaning
=====================  ===============================================================
a_hold_stable          TVALID stays high and TDATA, TUSER and TLAST stay stable while
                       a presented beat waits for TREADY
a_drop_reported        a packed beat not written while writes are allowed is reported
                       by o_drop in the next cycle
a_drain                after the FIFO depth plus 3 cycles of TREADY high with no
                       write, TVALID is low
a_mask_packed          every accepted beat has a non-zero mask of contiguous ones
                       from slot 0
a_pad_zero             slots outside the mask carry zero data
a_mark_once            A and B are each accepted at most once, and only after they
                       were written
a_pair_in_order        B directly follows A, in the next slot or in slot 0 of the next
                       accepted beat, and a missing A or B is excused and followed by
                       a beat with disc set
a_first_disc           the first beat accepted after reset has disc set
=====================  ===============================================================

The first three are proved for every length of trace. The stream properties
are checked for every trace of 21 cycles from reset. A write reaches TDATA
about 13 cycles after the demapper beat at P = 2, so these traces hold about
eight cycles of traffic, enough for a FIFO depth of 1 to 4 to fill, drop and
drain, but not for the full 16 beats. Two faults injected into a copy of the
packer, the disc flag held low and the fill rotation turned the wrong way,
each fail the stream check within 15 cycles.

15.8.3 Parameter-set commit
===========================

The harness drives ``gsv_ctrl_commit`` with free commit requests, scan results,
staging values, generator completions and soft resets, and builds the soft
reset register as the control unit does. The datapath is a line of L stages
that carries the set tag and a valid bit of every beat, with a free valid at
the input. Its last stage drives i_tail_set. A bank counts as in use while a
valid beat tagged with it is in the line or entering it. The table lists the
properties.

=====================  ===============================================================
Property               Meaning
=====================  ===============================================================
a_tag_on_block_start   the set tag changes only on a block start
a_no_gen_in_flight     coefficient generation never starts while a commit is in flight
a_bank_not_in_use      a parameter bank never changes while it is in use
a_coef_not_in_use      the coefficient bank being generated is never in use
=====================  ===============================================================

The last two together state that a shadow commit never mixes two parameter
sets within one block. A write of the bank of a block is refused while any
beat of that block is in flight.

Each stage of the line is one of three kinds, fixed after reset by a free
input: a stage that clears its tag in the soft reset, a stage that keeps
shifting tags while in reset, and a stage that clears in reset and holds its
tag while its input is not valid. The units as built are of the first and
third kinds (the elastic stage is of the third). Drain detection counts only
valid beats at the tail, so a stage that carries an old tag through the soft
reset on invalid beats cannot end a commit early, and the proof holds for
every mix of the three kinds (formal_commit_shift_stages).

15.8.4 Adaptation delay line
============================

The window read back for an error is checked in simulation by the adaptation's
own sequence-tag assertion, not by a proof. The delay line sits inside
``gsv_adapt`` with the gradient, update, centering and singularity logic, and
its depth is the package constant of 128 rows, so a harness cannot shrink it.
Whether the read row carries the error's own tag also depends on the latency
of the MIMO filter and of the carrier-phase estimator, which lie outside the
unit. A proof needs the line split into its own module with the depth as a
parameter.

15.8.5 Coverage
===============

``make coverage`` runs every GATE line of the unit ``tests.txt`` files and of
the top-level list with ``GSV_COVERAGE`` set to a build folder. The simulation
wrapper then builds the testbench in Verilator with line, branch and user
coverage and assertions on, runs it with the same plusargs and seed, and keeps
one coverage file per run. A model is built once per testbench and parameter
set, one build at a time, and every run that does not add to earlier data
rebuilds its models. Only passing runs count. The files are merged and counted
per source line and per branch arm over all instances, for the RTL under
``rtl/`` only. Proof lines, P = 128 lines, lint lines, testbench self-tests
and lines that make a Verilator build of their own are skipped, so the figures
are for the regression size P = 16.

The top-level runs start from a zeroed state instead of the random state they
get in the simulator. From a random state, assertions fire at the first clock
edge, before any synchronous reset has acted, and the run stops without
coverage data.

Figures are given per unit of this datasheet. The back-end folder is split by
file prefix into frame sync (``gsv_fs``), monitors (``gsv_mon``) and
demapper and output (the rest). ``dv/coverage/exclusions.txt`` lists what is
left out, each with its reason. The target is 90 % of lines and 90 % of
branches in every unit.

15.8.6 Coverage results
=======================

The table gives the figures of the last ``make coverage`` run. It was taken
in parts on one tree, ahead of the split of the timing-recovery lock detector
into ``gsv_tr_lock.sv``. Of the unit tests, 73 passed and 37 failed, and the
compensator tests after its first three were not run. The seven top-level
tests all passed. A unit is met only when both its line and its branch figure
reach 90 % and every file of it was reached, so the run as a whole misses the
target.

.. list-table::
   :header-rows: 1
   :widths: 22 14 9 14 9 32

   * - Unit
     - Lines
     - Line %
     - Branches
     - Branch %
     - Note
   * - Front end
     - 165 of 165
     - 100.0
     - 42 of 54
     - 77.8
     - missed, saturation arms never taken
   * - Dispersion compensator
     - 171 of 172
     - 99.4
     - 146 of 156
     - 93.6
     - missed, gsv_cdc_buffer.sv not reached, reached through the top-level tests only
   * - Timing recovery
     - 450 of 452
     - 99.6
     - 186 of 194
     - 95.9
     - missed, gsv_tr_lock.sv came after the run
   * - MIMO and adaptation
     - 309 of 319
     - 96.9
     - 102 of 120
     - 85.0
     - missed, adaptation reached through the top-level tests only
   * - Carrier
     - 423 of 424
     - 99.8
     - 203 of 208
     - 97.6
     - met
   * - Frame sync
     - 374 of 378
     - 98.9
     - 148 of 156
     - 94.9
     - met, reached through the top-level tests only
   * - Demapper and output
     - 191 of 191
     - 100.0
     - 79 of 80
     - 98.8
     - met
   * - Monitors
     - 548 of 562
     - 97.5
     - 215 of 218
     - 98.6
     - met
   * - Control
     - 421 of 425
     - 99.1
     - 143 of 148
     - 96.6
     - met
   * - Common cells
     - 33 of 33
     - 100.0
     - 24 of 24
     - 100.0
     - met, reached through the cell testbenches at one size each
   * - Top level
     - none
     -
     - none
     -
     - left out, instances and continuous assignments only


The compensator failures come from a fault of Verilator, not of the RTL. A
signed member of a packed struct, selected from a packed array by a loop
index, is written by ``%0d`` with the neighbouring member in its upper bits,
and ``$signed()`` does not help. The output file of ``cdc_fft_p16_forward``
read ``-734 4246865543`` where the simulator wrote ``-734 1671``. The
timing-recovery, adaptation and frame-sync testbenches print the same kind of
member and their tests failed with errors of the same size, but that cause
was not confirmed for them. All four testbenches now cast such members to
``int`` before printing, which Verilator prints right. Their tests pass in the
simulator with the change and were not run again in Verilator for these
figures.

The two control tests (``ctrl_los``, ``ctrl_commit_seq``) stopped on the
shared APB model's assertion ``a_ready_low_in_reset`` at the first clock edge.
Verilator starts every register and every ``$past()`` from a random value, so
the assertion sees a state that no reset has touched yet.

The table lists the largest areas that the passing tests leave uncovered.

=================================  ==========  ==========================================
File                               Lines       Not reached
=================================  ==========  ==========================================
fe/gsv_fe_agc.sv                   36, 37, 139 output saturation and the gain clamp
fe/gsv_fe_gsop.sv                  34, 35,     output saturation and the coefficient
                                   208, 209    clamps
fe/gsv_fe_power.sv                 86, 90      power and accumulator saturation
mimo/gsv_adapt_update.sv           311-322     re-initialization and tap-centering moves
mimo/gsv_adapt_error.sv            53-60       error and product saturation
mimo/gsv_adapt_sing.sv             29, 30, 130 determinant and energy saturation
back/gsv_mon_taps_resp.sv          38-46       every arm of ``cos_eighth``
ctrl/gsv_ctrl_seq.sv               266-269     entry into LOS from an acquisition state
ctrl/gsv_ctrl_los.sv               44, 59      saturation of both LOS counters
carrier/gsv_cpe_tracker.sv         266, 267    radius clamps of the ring tracker
carrier/gsv_foe.sv                 263         the default state arm
=================================  ==========  ==========================================

The per-file figures, with the missed lines and branch lines, are written to
``build/signoff/coverage/files.txt``.

==================
15.9 Synthesis
==================

The shipped build (P = 128) is synthesized for ASAP7 at the slow corner (SS,
RVT cells, NLDM) against one clock of 3.0 ns (333.3 MHz). ``make synth`` runs
every line of ``syn/units.txt`` through the same synthesis script and the one
SDC ``syn/gsv.sdc``. The SDC creates the clock on ``i_clk`` and places an
input delay of 600 ps on every other input and an output delay of 600 ps on
every output. ``tools/README.rst`` names the tool, the libraries and the
reports of each run.

15.9.1 Partitioning
===================

The whole design at P = 128 does not fit one build machine, so it is
synthesized unit by unit. Where a unit repeats a module per slot, lane or
polarization, that module is synthesized once at the full-width parameters of
the shipped build, and the unit is synthesized with the module kept as a black
box. The cross-slot networks (spatial FFT stages, the prefix networks inside
their units, adder trees) are synthesized as they stand at P = 128. The summary
counts each run once per instance, taking the instance count from the black
boxes of the run above it. The three spatial FFT stage runs (span 256, 16 and 1
of 512 lanes) stand for all nine stages of each transform, each counted as a
third of them.

Every array over 4,096 bits goes through the RAM wrappers and maps to ASAP7
fakeram or fakeregfile macros. Synthesis refuses an array over 4,096 bits that
reaches it in registers, and the summary fails a run whose memory report lists
one.

Two slack figures are given for each run. The estimate counts wires, clock
tree and the buffers that layout will insert, and synthesis sizes the logic
to meet the clock by it, so a met run shows a small positive figure. The
unrepaired figure times the mapped netlist with ideal clocks and wires by
fan-out, with high-fan-out nets left unbuffered, so it is pessimistic where a
register drives many loads.

15.9.2 Results
==============

The table gives the sums per unit of the last ``make synth`` run, in which
four runs (``cdc_prefix``, ``cdc_coef``, ``cdc_scan``, ``cdc_temporal``) were
repeated alone (section 15.9.4). All reports were then read again by
``make synth SYNTH_COLLECT=1``, which fails, as it must, because two runs are
missing. The control, back-end and front-end runs read the RTL before the
latest frame-sync and monitor changes were merged, so the figures of those two
units are of their earlier version. All other runs read the current RTL. Cells and area of a unit are the sums over its
runs, each multiplied by its instance count. The estimate slack is the lowest
of the unit's runs, and so is the unrepaired slack. A unit marked incomplete
lacks the runs named in its note, so its sums are short by those runs.

.. list-table::
   :header-rows: 1
   :widths: 10 12 12 8 10 10 6 32

   * - Unit
     - Cells
     - Area (um2)
     - Macros
     - Estimate slack (ps)
     - Unrepaired slack (ps)
     - Runs
     - Note
   * - ctrl
     - 6,635
     - 809
     - 0
     - 4
     - -129
     - 1
     -
   * - back
     - 3,490,932
     - 556,409
     - 288
     - 23
     - -1861
     - 7
     -
   * - fe
     - 3,188,996
     - 445,070
     - 0
     - 0
     - -957
     - 6
     -
   * - cdc
     - 30,845,943
     - 4,224,982
     - 0
     - -17
     - -970
     - 14
     - variant runs share their instances
   * - tr
     - 169,641
     - 25,445
     - 0
     - 9
     - -535
     - 4
     - incomplete, failed: tr_farrow, tr_ted
   * - mimo
     - 23,657,216
     - 3,427,478
     - 322
     - 1
     - -926
     - 5
     -
   * - carrier
     - 8,679,090
     - 1,298,276
     - 784
     - 1
     - -13362
     - 5
     -

The table lists every run with its instance count in the design.

.. list-table::
   :header-rows: 1
   :widths: 14 16 8 10 10 6 8 8 20

   * - Run
     - Top
     - Instances
     - Cells
     - Area (um2)
     - Macros
     - Estimate (ps)
     - Unrepaired (ps)
     - CPU, peak memory
   * - ctrl
     - gsv_ctrl
     - 1
     - 6,635
     - 809
     - 0
     - 4
     - -129
     - 3 s, 100 MB
   * - out
     - gsv_out
     - 1
     - 337,499
     - 67,026
     - 104
     - 484
     - 946
     - 77 s, 1316 MB
   * - mon
     - gsv_mon
     - 1
     - 254,803
     - 62,653
     - 8
     - 65
     - -624
     - 82 s, 1058 MB
   * - demap_slice
     - gsv_demap_slice
     - 258
     - 7,805
     - 1,056
     - 0
     - 27
     - -338
     - 3 s, 108 MB
   * - demap
     - gsv_demap
     - 1
     - 7,597
     - 1,123
     - 0
     - 329
     - 364
     - 3 s, 176 MB
   * - fs_tree
     - gsv_adder_tree
     - 1032
     - 620
     - 111
     - 0
     - 2113
     - 2233
     - 0 s, 74 MB
   * - fs_corr
     - gsv_fs_corr
     - 2
     - 32,717
     - 2,881
     - 0
     - 127
     - 326
     - 11 s, 236 MB
   * - fs
     - gsv_fs
     - 1
     - 173,361
     - 32,772
     - 176
     - 23
     - -1861
     - 239 s, 693 MB
   * - fe_skew
     - gsv_fe_skew
     - 4
     - 384,996
     - 54,983
     - 0
     - 24
     - -687
     - 286 s, 1560 MB
   * - fe_dc
     - gsv_fe_dc
     - 4
     - 24,375
     - 3,640
     - 0
     - 159
     - -46
     - 6 s, 210 MB
   * - fe_gsop
     - gsv_fe_gsop
     - 2
     - 408,351
     - 56,458
     - 0
     - 0
     - -957
     - 125 s, 1600 MB
   * - fe_agc
     - gsv_fe_agc
     - 2
     - 286,605
     - 37,382
     - 0
     - 14
     - -929
     - 88 s, 1198 MB
   * - fe_power
     - gsv_fe_power
     - 2
     - 68,135
     - 9,656
     - 0
     - 831
     - 596
     - 15 s, 373 MB
   * - fe
     - gsv_fe
     - 1
     - 25,344
     - 3,584
     - 0
     - 446
     - 1469
     - 6 s, 412 MB
   * - cdc_cmul
     - gsv_cdc_cmul
     - 7680
     - 1,986
     - 261
     - 0
     - 9
     - -127
     - 1 s, 79 MB
   * - cdc_spatial_first
     - gsv_cdc_spatial_stage
     - 12
     - 302,907
     - 44,566
     - 0
     - 73
     - -449
     - 94 s, 1617 MB
   * - cdc_spatial_mid
     - gsv_cdc_spatial_stage
     - 12
     - 304,855
     - 43,462
     - 0
     - 153
     - -112
     - 40 s, 1027 MB
   * - cdc_spatial_last
     - gsv_cdc_spatial_stage
     - 12
     - 103,806
     - 12,217
     - 0
     - 694
     - 89
     - 17 s, 459 MB
   * - cdc_spatial
     - gsv_cdc_spatial
     - 4
     - 66
     - 10
     - 0
     - 257
     - 2306
     - 16 s, 860 MB
   * - cdc_twiddle
     - gsv_cdc_twiddle
     - 4
     - 692
     - 12
     - 0
     - 11
     - 994
     - 6 s, 277 MB
   * - cdc_temporal
     - gsv_cdc_temporal
     - 4
     - 663,208
     - 92,121
     - 0
     - 80
     - 507
     - 181 s, 2742 MB
   * - cdc_fft
     - gsv_cdc_fft
     - 4
     - 87
     - 14
     - 0
     - 322
     - 1864
     - 6 s, 450 MB
   * - cdc_prefix
     - gsv_prefix
     - 2
     - 504,391
     - 86,288
     - 0
     - 288
     - -64
     - 100 s, 2437 MB
   * - cdc_coef
     - gsv_cdc_coef
     - 1
     - 1,597,815
     - 213,383
     - 0
     - -17
     - -970
     - 686 s, 5149 MB
   * - cdc_scan
     - gsv_cdc_scan
     - 1
     - 834,087
     - 110,713
     - 0
     - 42
     - -858
     - 292 s, 3482 MB
   * - cdc_framer
     - gsv_cdc_framer
     - 1
     - 508,698
     - 81,685
     - 0
     - 493
     - 1373
     - 105 s, 1427 MB
   * - cdc_deframer
     - gsv_cdc_deframer
     - 1
     - 356,393
     - 56,824
     - 0
     - 173
     - 823
     - 115 s, 1385 MB
   * - cdc
     - gsv_cdc
     - 1
     - 100,398
     - 14,999
     - 0
     - 21
     - 2206
     - 40 s, 1408 MB
   * - tr_farrow
     - gsv_tr_farrow
     - -
     - -
     - -
     - -
     - -
     - -
     - not run to its end
   * - tr_ted
     - gsv_tr_ted
     - -
     - -
     - -
     - -
     - -
     - -
     - not run to its end
   * - tr_elastic
     - gsv_tr_elastic
     - 1
     - 44,626
     - 6,821
     - 0
     - 226
     - 1674
     - 10 s, 267 MB
   * - tr
     - gsv_tr
     - 1
     - 125,018
     - 18,624
     - 0
     - 9
     - -535
     - 38 s, 776 MB
   * - mimo_slice
     - gsv_mimo_slice
     - 129
     - 167,027
     - 23,633
     - 0
     - 18
     - -601
     - 54 s, 726 MB
   * - mimo
     - gsv_mimo
     - 1
     - 129,944
     - 17,044
     - 0
     - 191
     - 454
     - 46 s, 844 MB
   * - adapt_error
     - gsv_adapt_error
     - 1
     - 30,096
     - 3,936
     - 0
     - 225
     - -100
     - 25 s, 186 MB
   * - adapt_grad
     - gsv_adapt_grad
     - 1
     - 1,528,412
     - 216,507
     - 0
     - 1
     - -926
     - 437 s, 5438 MB
   * - adapt
     - gsv_adapt
     - 1
     - 422,412
     - 141,296
     - 322
     - 3
     - -465
     - 158 s, 1635 MB
   * - carrier_cordic
     - gsv_cordic
     - 1033
     - 3,431
     - 508
     - 0
     - 634
     - 535
     - 2 s, 92 MB
   * - carrier_rotate
     - gsv_carrier_rotate
     - 790
     - 2,394
     - 288
     - 0
     - 328
     - 164
     - 1 s, 82 MB
   * - foe
     - gsv_foe
     - 1
     - 584,510
     - 75,934
     - 0
     - 18
     - -681
     - 112 s, 1850 MB
   * - cpe_pol
     - gsv_cpe_pol
     - 2
     - 1,036,860
     - 163,217
     - 207
     - 11
     - -13362
     - 364 s, 3357 MB
   * - cpe
     - gsv_cpe
     - 1
     - 587,202
     - 144,218
     - 370
     - 1
     - -516
     - 149 s, 2165 MB

15.9.3 Worst paths
==================

Every completed run meets the clock by the layout estimate, with less than
30 ps to spare in the runs that hold the wide multiplier arrays, because
synthesis sizes the logic until the clock is just met. The table lists the
latest path of the tightest runs by the estimate, with its slack.

==================  ===================================================================
Run                 Latest path by the estimate
==================  ===================================================================
adapt_grad          gradient error input to the gradient product register (1 ps)
cpe                 rank delay-line macro read data to the DD decision pick (1 ps)
fe_gsop             Gram-Schmidt gain register to the 256 Q products (0 ps)
fe_skew             registered skew window to the tap products (24 ps)
fe_agc              AGC input sample to the gain product (14 ps)
mimo_slice          window input to the real tap products (18 ps)
foe                 weighted phasor register to the estimator product (18 ps)
tr                  NCO beat step register to the per-slot phase products (9 ps)
==================  ===================================================================

One run misses by the estimate. ``cdc_coef``, the dispersion coefficient
generator with its two phase prefix networks kept as black boxes, misses by
17 ps on the path from the slope prefix output to the phase register. A black
box output is taken to arrive at 0.4 of the period (1,200 ps), but the prefix
output is the register of its last level, so in the flat design this path
starts at the clock-to-output delay of that register. The prefix network
itself (``cdc_prefix``) meets the clock by 288 ps.

The unrepaired figures are far lower in a few runs, down to -13.4 ns in
``cpe_pol``. These paths all start at a register that drives tens of loads
through a minimum-size cell, such as the write address of the phase delay
line of the refinement stage, which drives the address pins of 52 register
file macros. Layout buffers such nets. The figure is kept in the table
because it shows where the buffer trees will be.

The front-end skew stage was the worst front-end path before this run. Its
integer-delay select and the tap products sat in one stage, 692 ps short of
the clock with unbuffered wires. The selected window is now registered before
the products, which adds one cycle to the front-end latency (13 cycles, section
6.2.2) and leaves the loop latencies unchanged.

15.9.4 Runs that did not complete
=================================

The build machine is shared, and its memory ran out several times during the
run. The runs below were ended by a kill signal that none of them sent
itself: none reached its time-out or its address-space limit, and none
reported an error in the design. The kernel log names the out-of-memory
handler for most of them.

================  =============================================================
Run               State when it ended
================  =============================================================
tr_farrow         optimizing, 1.9 GB resident (out-of-memory handler)
tr_ted            optimizing, 3.8 GB resident (out-of-memory handler)
================  =============================================================

Four further runs ended in the same way (``cdc_prefix``, ``cdc_coef``,
``cdc_scan`` and ``cdc_temporal``, the last while writing its reports) and
were run again alone with the same settings, and their reports are the ones
in the tables. The timing-recovery sums lack the Farrow
interpolator and the timing detector, which at P = 128 hold 1,028 products of
up to 11 by 21 bits and 5,140 products of up to 9 by 9 bits, with no slice
module that could be synthesized once.

The carrier units time one CORDIC variant (12-bit input, 16-bit angle) and
one rotator variant for all CORDIC and rotator instances. The CORDICs of the
window sums have wider inputs, so the carrier sums are short by that
difference.
