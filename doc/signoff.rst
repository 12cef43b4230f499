==================================
15.8 Formal proofs and coverage
==================================

Three parts of the design are proved with SymbiYosys at small sizes, because
simulation reaches their corner cases only by chance: the elastic stage of
timing recovery, the output port and the parameter-set commit. Line and branch
coverage of the unit tests is measured in Verilator, because the simulator
counts neither. Both run in the regression queue. The proofs and the
simulator runs of their properties are lines of the test lists, and coverage
is one line of the CI checks. ``make formal`` and ``make coverage`` run them
on their own.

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

The table lists the proof lines with their run times in one ``make formal``
run on the shared build machine, one line at a time. A bounded line states
the depth to which no failure exists, and says nothing of longer traces.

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
     - 15 s, proved
   * - formal_out_stream_p2
     - P = 2, FIFO of 16
     - bounded model check
     - bounded, 21 cycles from reset
     - 16 s, no failure
   * - formal_out_cover_p2
     - P = 2
     - cover search
     - 21 cycles
     - 5 s, all reached
   * - formal_commit_t2_l3
     - FFT_T = 2, line of 3 stages, compensator output after 2
     - PDR
     - unbounded
     - 5 s, proved
   * - formal_commit_t4_l6
     - FFT_T = 4, line of 6 stages, compensator output after 3
     - PDR
     - unbounded
     - 9 s, proved
   * - formal_commit_cover
     - FFT_T = 4, line of 6 stages, compensator output after 3
     - cover search
     - 40 cycles
     - 1 s, all reached
   * - formal_commit_shift_stages
     - FFT_T = 4, line of 6 stages, compensator output after 3, shifting
       stages allowed
     - PDR
     - unbounded
     - 17 s, proved
   * - formal_commit_split
     - FFT_T = 2, line of 12 stages, compensator output after 6, shifting
       stages allowed
     - PDR
     - unbounded
     - 31 s, proved

The simulator runs of the same properties are formal_out_sim_p16 and
formal_out_sim_p2 (20,000 cycles each), formal_commit_sim_p128_l12 and
formal_commit_sim_p16_l80 (40,000 cycles each), and formal_elastic_sim_p16
and formal_elastic_sim_p2 (20,000 cycles each). All six pass in the same
``make formal`` run, which took 107 s of wall time and at most 0.14 GB in
one process.

The elastic-stage harness checks that every sample leaves once and in order.
Each input sample carries a sequence number, and the properties compare the
output slots, the buffered samples, the fill and the half-symbol flag with
the numbers taken in and given out. Its random traffic leans in turn towards
short and long input beats, so that the fill reaches both ends, and resets
the stage every 3,000 cycles. With the half-symbol flag tied low in a copy of
the stage, the slot-order property failed in the P = 16 run.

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
the input. Its last stage drives i_tail_set. The first M stages stand for the
front end and the compensator. They carry the block start as well, and their
last stage drives the compensator sideband, where a free input marks beats
invalid as the scan does. A bank counts as in use while a valid beat tagged
with it is in the line or entering it, and a coefficient bank while such a
beat is in the first M stages or entering them. The table lists the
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

Each stage after the first M is one of three kinds, fixed after reset by a
free input: a stage that clears its tag in the soft reset, a stage that keeps
shifting tags while in reset, and a stage that clears in reset and holds its
tag while its input is not valid. The units as built are of the first and
third kinds (the elastic stage is of the third). Drain detection counts only
valid beats at the tail, so a stage that carries an old tag through the soft
reset on invalid beats cannot end a commit early, and the proof holds for
every mix of the three kinds (formal_commit_shift_stages,
formal_commit_split). The first M stages are always of the first kind,
because the front end and the compensator pass the sideband through delay
lines that the reset clears, and the completion on a block start at the
compensator output relies on that.

The line of formal_commit_split is long enough on both sides of the
compensator output for a generation and a take to fit while old beats remain,
so it fails when the completion on a block start ignores valid beats that
have already left the compensator, when it accepts a beat that is not a block
start, or when a take does not wait for the tail after a sequencer commit.
Each of these faults was put into a copy of ``gsv_ctrl_commit`` and failed
the proof. The shorter lines of the other tasks do not reach these cases.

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

``make coverage`` runs every GATE line of the unit ``tests.txt`` files and the
top-level cases top_registers and top_clean with ``GSV_COVERAGE`` set to a
build folder. The simulation wrapper then builds the testbench in Verilator
with line, branch and user coverage and assertions on, runs it with the same
plusargs and seed, and keeps one coverage file per run. A model is built once
per testbench and parameter set, at most two builds at a time, each with as
many compiler jobs as the job has cores. Every model of the job is built with
the same options, so the Verilator runtime is compiled with the first model
and copied into the later ones. A model of less than 40 MB of C++ is compiled
as one file, because each further file loads the precompiled header again. The
top-level testbench (230 MB of C++) is compiled in four files per compiler job.
Its build is the longest, so its first test starts the job and the second
follows the first round of unit tests. Every run that does not add to earlier
data rebuilds its models.
The files are merged and counted per source line and per branch arm over all
instances, for the RTL under ``rtl/`` only. Proof lines, P = 128 lines, lint
lines, testbench self-tests, lines that make a Verilator build of their own
and the other top-level cases are skipped, so the figures are for the
regression size P = 16.

The tests run in a copy of ``rtl/``, ``dv/``, ``tools/``, ``mk/`` and the
Makefile inside the coverage folder. The same tests run in the simulator in
the same queue, and the copy keeps their stimulus and result folders apart.
Each test gets one thread for the numeric libraries, as in the regression
runner.

The job fails on any of the following:

- a unit under 90 % of lines or under 90 % of branches
- an RTL file that no passing run reached
- a cover point of the test plan that no passing run hit
- a test that fails or does not build in Verilator, whatever the figures

Each test line gives the wall and processor seconds of the test and the
processor seconds of its build and of its simulation runs. The job ends with
the number of models built, the totals of the builds and of the runs, its wall
and processor time and the peak resident memory of the job and every process
under it, sampled every 2 s. ``builds.txt`` in the coverage folder lists the
build time of each model.

In the CI queue the job is the line ``coverage`` of the CI checks. The
runner grants it 4 cores, or all of them on a smaller machine, and passes
the number in ``GSV_CORES``, which sets how many tests ``make coverage`` runs
at once. Its cost class plans 9 GB, starts it first and gives it a time-out
of 90 minutes. Run one test at a time, the job reached 6.7 GB while the
top-level testbench was built (verification datasheet, section 15.6.1).

The top-level runs start from a zeroed state instead of the random state they
get in the simulator. From a random state, assertions fire at the first clock
edge, before any synchronous reset has acted, and the run stops without
coverage data.

Figures are given per unit of this datasheet. The back-end folder is split by
file prefix into frame sync (``gsv_fs``), monitors (``gsv_mon``) and
demapper and output (the rest). ``dv/coverage/exclusions.txt`` lists what is
left out, each with its reason. The target is 90 % of lines and 90 % of
branches in every unit.

The cover points of the test plan are concurrent ``cover property``
statements in ``dv/coverage/gsv_cover.sv``. They are bound into the units by
module name in every coverage build, so the RTL carries none of them, and a
build without the target module simply holds no instance. Every point must be
hit at least once by a passing run.

15.8.6 Coverage results
=======================

The figures of the last ``make coverage`` run, the cover points and the
status of every unit test in Verilator are given in the verification
datasheet, section 15.6.1. The per-file figures, with the missed lines and
branch lines, are written to ``build/signoff/coverage/files.txt``.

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
boxes of the runs above it. The three spatial FFT stage runs (span 256, 16 and
1 of 512 lanes) stand for all nine stages of each transform, each counted as a
third of them. A module with runs in two units (the adder tree of frame sync
and of the timing detector) counts the instances of its own unit in each.

The timing detector keeps its modules as black boxes: the sample front, the
diagonal and off-diagonal matrix terms, the eight beat-sum adder trees of 257
terms (synthesized once as ``tr_tree``) and the window and determinant. The
off-diagonal module has two variants (one and two products per term), each
with one instance. The Farrow interpolator is synthesized as its fractional
delay pipeline and one real component, which has four instances. Its parent
holds only wiring, so timing recovery keeps the two modules below it as black
boxes directly. The largest run, the component, holds 257 coefficient sets
and 771 Horner products and peaks at 1.4 GB.

Every array over 4,096 bits goes through the RAM wrappers and maps to ASAP7
fakeram or fakeregfile macros. Synthesis refuses an array over 4,096 bits that
reaches it in registers, and the summary fails a run whose memory report lists
one. No run of the table lists one.

Two slack figures are given for each run. The estimate counts wires, clock
tree and the buffers that layout will insert. Synthesis trades every
picosecond that a path does not need for area, so a met run shows a small
positive figure whatever its margin was before sizing. The unrepaired figure
times the mapped netlist with ideal clocks and wires by fan-out, with
high-fan-out nets left unbuffered, so it is pessimistic where a register
drives many loads.

15.9.2 Results
==============

The tables give the last ``make synth`` pass on the current RTL. It ran every
line of the unit list except those of the control unit and the adaptation
(``ctrl``, ``adapt_error``, ``adapt_grad_taps8``, ``adapt_grad_taps7``,
``adapt_grad`` and ``adapt``), which were run afterwards as given below. All 48 runs completed
at the SDC's period and met the clock by the estimate, and the summary passed.
The ``mon`` row is from a later run of that line alone on the current monitors
RTL (``make synth`` with ``SYNTH_UNITS`` naming a list of that line), which
also met the clock by the estimate. Cells and area of a unit are the sums over
its runs, each multiplied by its instance count. The estimate slack is the
lowest of the unit's runs, and so is the unrepaired slack. The ``mimo`` unit
holds only the filter and output runs here.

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
   * - back
     - 3,652,338
     - 582,280
     - 366
     - 10
     - -2,169
     - 7
     -
   * - fe
     - 3,187,502
     - 445,050
     - 0
     - 2
     - -972
     - 6
     -
   * - cdc
     - 26,965,332
     - 3,724,374
     - 0
     - 5
     - -1,016
     - 15
     - variant runs share their instances
   * - tr
     - 3,473,678
     - 491,697
     - 0
     - 2
     - -1,024
     - 11
     - variant runs share their instances
   * - mimo
     - 23,855,469
     - 3,187,452
     - 0
     - 3
     - -589
     - 4
     - variant runs share their instances
   * - carrier
     - 8,723,286
     - 1,307,108
     - 784
     - 7
     - -13,376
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
   * - out
     - gsv_out
     - 1
     - 337,767
     - 67,062
     - 104
     - 270
     - 691
     - 65 s, 1,094 MB
   * - mon
     - gsv_mon
     - 1
     - 312,247
     - 70,174
     - 8
     - 10
     - -654
     - 48 s, 1,118 MB
   * - demap_slice
     - gsv_demap_slice
     - 258
     - 7,817
     - 1,057
     - 0
     - 12
     - -280
     - 2 s, 104 MB
   * - demap
     - gsv_demap
     - 1
     - 7,598
     - 1,123
     - 0
     - 329
     - 157
     - 2 s, 154 MB
   * - fs_tree
     - gsv_adder_tree
     - 1,032
     - 620
     - 111
     - 0
     - 2,113
     - 2,233
     - 0 s, 69 MB
   * - fs_corr
     - gsv_fs_corr
     - 2
     - 32,717
     - 2,881
     - 0
     - 127
     - 326
     - 10 s, 230 MB
   * - fs
     - gsv_fs
     - 1
     - 273,958
     - 50,905
     - 254
     - 63
     - -2,169
     - 108 s, 912 MB
   * - fe_skew
     - gsv_fe_skew
     - 4
     - 384,996
     - 54,983
     - 0
     - 24
     - -687
     - 101 s, 1,312 MB
   * - fe_dc
     - gsv_fe_dc
     - 4
     - 24,375
     - 3,640
     - 0
     - 159
     - -46
     - 6 s, 188 MB
   * - fe_gsop
     - gsv_fe_gsop
     - 2
     - 407,676
     - 56,448
     - 0
     - 3
     - -972
     - 121 s, 1,350 MB
   * - fe_agc
     - gsv_fe_agc
     - 2
     - 286,533
     - 37,381
     - 0
     - 2
     - -937
     - 104 s, 1,132 MB
   * - fe_power
     - gsv_fe_power
     - 2
     - 68,135
     - 9,656
     - 0
     - 831
     - 596
     - 16 s, 316 MB
   * - fe
     - gsv_fe
     - 1
     - 25,344
     - 3,584
     - 0
     - 446
     - 1,469
     - 5 s, 380 MB
   * - cdc_cmul
     - gsv_cdc_cmul
     - 3,584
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
     - 106 s, 1,343 MB
   * - cdc_spatial_mid
     - gsv_cdc_spatial_stage
     - 12
     - 304,855
     - 43,462
     - 0
     - 153
     - -112
     - 50 s, 888 MB
   * - cdc_spatial_last
     - gsv_cdc_spatial_stage
     - 12
     - 103,806
     - 12,217
     - 0
     - 694
     - 89
     - 24 s, 439 MB
   * - cdc_spatial
     - gsv_cdc_spatial
     - 4
     - 61
     - 10
     - 0
     - 257
     - 2,306
     - 18 s, 732 MB
   * - cdc_twiddle_group
     - gsv_cdc_twiddle_group
     - 256
     - 15,627
     - 1,980
     - 0
     - 6
     - -282
     - 7 s, 159 MB
   * - cdc_twiddle
     - gsv_cdc_twiddle
     - 4
     - 90
     - 3
     - 0
     - 125
     - 2,184
     - 4 s, 232 MB
   * - cdc_temporal
     - gsv_cdc_temporal
     - 4
     - 689,598
     - 98,490
     - 0
     - 6
     - 437
     - 179 s, 2,229 MB
   * - cdc_fft
     - gsv_cdc_fft
     - 4
     - 81
     - 13
     - 0
     - 595
     - 1,902
     - 5 s, 399 MB
   * - cdc_prefix
     - gsv_prefix_split
     - 2
     - 531,012
     - 93,037
     - 0
     - 1,404
     - 1,046
     - 118 s, 1,820 MB
   * - cdc_coef
     - gsv_cdc_coef
     - 1
     - 1,670,771
     - 229,133
     - 0
     - 5
     - -936
     - 289 s, 4,399 MB
   * - cdc_scan
     - gsv_cdc_scan
     - 1
     - 837,879
     - 111,137
     - 0
     - 6
     - -1,016
     - 262 s, 3,035 MB
   * - cdc_framer
     - gsv_cdc_framer
     - 1
     - 508,698
     - 81,685
     - 0
     - 493
     - 1,373
     - 72 s, 1,436 MB
   * - cdc_deframer
     - gsv_cdc_deframer
     - 1
     - 373,044
     - 62,519
     - 0
     - 363
     - 1,148
     - 75 s, 1,228 MB
   * - cdc
     - gsv_cdc
     - 1
     - 100,342
     - 14,992
     - 0
     - 38
     - 2,208
     - 37 s, 1,117 MB
   * - tr_farrow_mu
     - gsv_tr_farrow_mu
     - 1
     - 63,627
     - 9,687
     - 0
     - 948
     - 513
     - 11 s, 312 MB
   * - tr_farrow_comp
     - gsv_tr_farrow_component
     - 4
     - 463,309
     - 68,264
     - 0
     - 4
     - -953
     - 116 s, 1,428 MB
   * - tr_ted_front
     - gsv_tr_ted_front
     - 1
     - 110,945
     - 13,960
     - 0
     - 128
     - 109
     - 11 s, 455 MB
   * - tr_ted_diag
     - gsv_tr_ted_diag
     - 4
     - 117,429
     - 14,590
     - 0
     - 291
     - -453
     - 17 s, 464 MB
   * - tr_ted_cross_i
     - gsv_tr_ted_cross
     - 1
     - 213,046
     - 27,928
     - 0
     - 6
     - -924
     - 38 s, 811 MB
   * - tr_ted_cross_q
     - gsv_tr_ted_cross
     - 1
     - 418,276
     - 54,715
     - 0
     - 9
     - -1,024
     - 73 s, 1,566 MB
   * - tr_tree
     - gsv_adder_tree
     - 8
     - 17,078
     - 2,912
     - 0
     - 622
     - 501
     - 2 s, 164 MB
   * - tr_ted_det
     - gsv_tr_ted_det
     - 1
     - 10,732
     - 1,488
     - 0
     - 2
     - -303
     - 2 s, 123 MB
   * - tr_ted
     - gsv_tr_ted
     - 1
     - 2,164
     - 316
     - 0
     - 348
     - 860
     - 6 s, 437 MB
   * - tr_elastic
     - gsv_tr_elastic
     - 1
     - 44,626
     - 6,821
     - 0
     - 226
     - 1,674
     - 7 s, 240 MB
   * - tr
     - gsv_tr
     - 1
     - 150,709
     - 22,069
     - 0
     - 27
     - -643
     - 35 s, 708 MB
   * - mimo_fir_re
     - gsv_mimo_fir
     - 516
     - 23,092
     - 3,066
     - 0
     - 3
     - -580
     - 3 s, 179 MB
   * - mimo_fir_im
     - gsv_mimo_fir
     - 516
     - 22,677
     - 3,048
     - 0
     - 6
     - -589
     - 3 s, 179 MB
   * - mimo_out
     - gsv_mimo_out
     - 258
     - 426
     - 59
     - 0
     - 950
     - 886
     - 0 s, 70 MB
   * - mimo
     - gsv_mimo
     - 1
     - 130,047
     - 17,007
     - 0
     - 335
     - 341
     - 32 s, 1,215 MB
   * - carrier_cordic
     - gsv_cordic
     - 1,033
     - 3,431
     - 508
     - 0
     - 634
     - 535
     - 1 s, 86 MB
   * - carrier_rotate
     - gsv_carrier_rotate
     - 790
     - 2,394
     - 288
     - 0
     - 328
     - 164
     - 2 s, 80 MB
   * - foe
     - gsv_foe
     - 1
     - 591,308
     - 77,092
     - 0
     - 12
     - -672
     - 119 s, 1,617 MB
   * - cpe_pol
     - gsv_cpe_pol
     - 2
     - 1,037,347
     - 163,188
     - 207
     - 7
     - -13,376
     - 267 s, 2,833 MB
   * - cpe
     - gsv_cpe
     - 1
     - 623,626
     - 151,949
     - 370
     - 12
     - -830
     - 133 s, 1,943 MB

The control unit and the adaptation were then synthesized on their current
RTL one line at a time (``make synth`` with ``SYNTH_UNITS`` naming a list of
the ``ctrl`` and ``adapt`` lines). Both met the clock. The table gives the
runs.

==============  ====================  ==========  ==========  ===================  ===================
Run             Top                   Cells       Registers   Estimate (ps)        Unrepaired (ps)
==============  ====================  ==========  ==========  ===================  ===================
ctrl            gsv_ctrl              8,273       1,731       +4.6                 -232
adapt           gsv_adapt             819,809     111,991     +2.9                 -836
==============  ====================  ==========  ==========  ===================  ===================

The ``adapt`` run holds 332 register files (``fakeregfile_128x64``) on
194,630 um2. Its closest paths by the estimate run from the control record to
the tap adjustment of the update, and its worst unrepaired path ends at a tap
accumulator of the update. The error module and the gradient, black boxes in
that run, are synthesized as their own lines below, and their RTL has not
changed since those runs.

The gradient is synthesized as its tap groups, with ``gsv_adapt_grad_taps``
kept as a black box in ``adapt_grad`` and a run for the groups of eight and of
seven taps. At P = 128 these runs give 100,788 cells (+7 ps by the estimate)
and 88,384 cells (+14 ps) per group, and 20,925 cells (+452 ps) for the rest,
1,583,917 cells in all with 12 and 4 groups, against 1,526,878 for the earlier
flat run. Each run peaks at about 0.5 GB. The summary of ``make synth`` shares
the 16 instances evenly between the two group runs, so its sum for the unit
is 49,632 cells low. The RTL of these runs has not changed since they were
made.

``tr`` was once run on the tree before and after the normalization shift of
the detector and of the frequency measurement became one function of the
timing package. It gave 127,329 and 127,436 cells,
19,094 and 19,107 um2, an estimate slack of 0 and +6 ps and an unrepaired
slack of -1,048 and -867 ps. The worst path ended in the NCO in both runs,
and no path of the frequency measurement was among the five worst of either.
After the interpolator and the detector were split into modules, the
timing-recovery unit summed to 3,450,463 cells against 3,234,680 for the
unsplit interpolator and detector. The split modules are synthesized apart,
so nothing is shared or removed across their boundaries, but where the 6.7 %
come from was not examined. The warp stage of the 257 output samples added
24,817 cells when it was first synthesized on the unsplit design.

The coefficient generator, run alone at P = 128 after its sine table was
banked and its lookups moved into modules of eight lanes, missed the clock by
26 ps by the estimate (1,669,020 cells), in the 36-bit add of its lane
recurrence. With the recurrence split into 18-bit parts it met the clock with
56 ps to spare (1,673,344 cells, section 15.9.4), its latest path then being
the 36-bit subtraction ahead of the phase prefix sum. With the adds of the
start values and the levels of both prefix sums split the same way, it meets
the clock with 5 ps to spare in the pass of the table (413,842 registers),
and its latest paths are the gain products and the table lookups. Section
7.10 gives the figures. The split prefix sum of 512 lanes (``cdc_prefix``)
meets the clock with 1,404 ps to spare by the estimate and 1,046 ps
unrepaired, where its earlier 36-bit form gave 288 ps and -64 ps.

15.9.3 Worst paths
==================

Every run of the pass meets the clock by the layout estimate. The table lists
the latest path of the tightest runs by the estimate, with its slack.

=================  ===================================================================
Run                Latest path by the estimate
=================  ===================================================================
tr_ted_det         gain input port to the quadratic-term product (1.6 ps)
fe_agc             AGC input port to the Q gain product (2.1 ps)
mimo_fir_re        window input port to the first tap product (2.8 ps)
fe_gsop            Q gain copy register to its 16 Q products (3.0 ps)
tr_farrow_comp     cubic mu input port to the third Horner product (4.4 ps)
cdc_coef           gain register to the coefficient product (4.6 ps)
cdc_twiddle_group  position input port through the twiddle table to a lane
                   product (5.7 ps)
cdc_scan           time-domain input port to its square (6.1 ps)
mimo_fir_im        window input port to the first tap product (6.1 ps)
cdc_temporal       twiddle multiplier output to the delay line of the next SDF
                   stage, across a black-box boundary (6.4 ps)
cpe_pol            rotator output of the second stage to its error register,
                   across a black-box boundary (6.5 ps)
=================  ===================================================================

The paths of ``cdc_temporal`` and ``cpe_pol`` start at the output of a module
kept as a black box, which the estimate places at 0.4 of the period
(1,200 ps). Both outputs are registers, so in the flat design these paths
start at the clock-to-output delay instead.

The unrepaired figures are far lower in a few runs, down to -13.4 ns in
``cpe_pol``. These paths all start at a register that drives tens of loads
through a minimum-size cell, such as the write address of the phase delay
line of the refinement stage, which drives the address pins of 52 register
file macros. Layout buffers such nets. The figure is kept in the table
because it shows where the buffer trees will be.

15.9.4 Pipelined paths
======================

Five paths were closer to the clock than the rest, or missed it, in the
estimate of an earlier run. Each was pipelined in the RTL, and the clock
was left unchanged. The table gives the slack of each run before and after.

==========  ============  ===========  ================================================
Run         Before (ps)   After (ps)   Change
==========  ============  ===========  ================================================
cdc_coef    -17           +7           slope prefix output registered before the
                                       start-phase subtraction
cdc_coef    -26           +56          lane recurrence split into 18-bit parts with
                                       a registered carry
fe_gsop     0             +3           rho and g loaded into one register copy per
                                       16 lanes
fe_agc      +14           +2           gain loaded into one register copy per 16 lanes
adapt_grad  -3            +9           error, row and slot flags registered on entry
==========  ============  ===========  ================================================

The gradient path started at the error input port, which the SDC gives a
600 ps input delay, and drove 124 multipliers from each error word through
one 16x16 product. The error, the delay-line row and the slot flags of a beat
are now registered on entry to ``gsv_adapt_grad``, so the products start at a
register and the gradient reaches the accumulators one cycle later (7 cycles
after the error and row meet at P = 128, section 9.12). The block length is
counted in gradient beats, so the extra cycle only delays each update by one
cycle. The adaptation unit tests and ``top_clean`` and ``top_rotation`` pass
with the change. The run has 7,827 more registers and 6,230 fewer cells
than before.

The compensator path started at the output of a prefix network kept as a
black box, which the estimate places at 1,200 ps, and ended after a 36-bit
subtraction. The slope is now registered inside the generator, which makes
a bank generation one cycle longer (85 cycles at P = 16 and 43 at P = 128,
section 7.5.2). The latest path of the run is now the doubled phase step to
the per-lane slope recurrence.

That recurrence later missed the clock by 26 ps in its 36-bit adds. The phase
and the delta of each lane are now held in low and high parts of 18 bits with
the carry registered between them, and the low parts run one row ahead, so
the high part of the phase is ready for the table index in the same cycle as
before. The generation time and the coefficients are unchanged
(``cdc_gen_p16``, ``cdc_gen_p128``), and the run has 4,324 more cells. Its
latest path is now the 36-bit subtraction ahead of the start-phase prefix sum.

In the front end the Gram-Schmidt gain register drove the 256 Q products of a
polarization through two inverters. Each polarization now holds one register
copy of rho, of the Q gain g and of the AGC gain a per 16 lanes. The rho and
AGC copies load the next state of their loop register, so each always equals
the value that the single register gave, and the g copies load the
one-cycle-delayed gain as before. The front-end latency and the loop
latencies are unchanged.

A first attempt also registered the inputs of the Gram-Schmidt and AGC
stages, which took their products off the unit's input ports and made the
front end two cycles longer (15 cycles). The front-end unit tests still
matched the reference model bit for bit, but the clean-link test at the
shipped size (``top_clean_p128``) then decoded 2 errors in 508,032 bits
against its bound of 1, so the input registers were removed. A repeat of
that build with the stream probes found no corrupted symbol: the wrong one is
a noise peak of the link that the MIMO output, then 2.5 dB below the model,
carried across a decision boundary (section 15.4.4). The AGC products
are therefore still timed from the input ports with the 600 ps input delay of
the SDC (2 ps), although in the flat design their inputs are the output
registers of the Gram-Schmidt stage.

Synthesis sizes a met path until its spare time is spent, so the estimate of
a met run is a few picoseconds whatever its margin was before sizing. The
latest Gram-Schmidt path now starts at a register with 16 loads, and no
longer at one with 256.

==================
15.10 Layout
==================

Layout runs unit by unit at a reduced size on the OpenROAD flow scripts for
ASAP7, from one set of layout settings (``pnr/config.mk``) and one SDC
(``pnr/gsv.sdc``). ``make pnr`` synthesizes the unit from the same settings,
runs floorplan, placement, clock tree, global and detailed route and the GDS
merge, times the result at both corners and proves the routed netlist equal
to the RTL. The unit and its size are chosen by ``PNR_UNIT``, ``PNR_TOP`` and
``PNR_P`` (by default the control unit at P = 16). A module without P is
given ``PNR_SIZED=0`` and its parameters in ``PNR_PARAMS``. A unit named
alone (``make pnr PNR_UNIT=cdc_framer``) takes its top and parameters from
its line of ``syn/layout_units.txt`` or ``syn/layout_stages.txt``, at P = 8. ``tools/README.rst`` names the
tools of each step.

The RAM wrappers place ASAP7 fakeram and fakeregfile macros. Their
simulation models in the file list are kept out of the netlist as black
boxes, and the layout reads the LEF abstract and Liberty view of each macro
from the platform. The equivalence check compares the macros at their pins.

The abstract of the 128-row register file (``fakeregfile_128x64``) is read
from a copy that ``pnr/regfile_abstract.py`` writes at the start of each
layout. The platform's abstract runs its 44 M4 supply straps to 24 nm from
the column of M4 pins at its left edge, against an end-of-line spacing of
40 nm on M4, so every pin reached on M4 was a route DRC violation. The copy
ends the straps at 0.096 um and 8.264 um, as the 64-row register file of the
same platform does, 72 nm from the pins. Pins, obstructions, size and the
Liberty view are unchanged. The macros have no layout of their own (their
GDS cells are empty), so the abstract is their whole shape.

15.10.1 Corners and port timing
===============================

Setup and hold are both checked at both corners of the table, on the routed
layout with extracted parasitics and propagated clocks.

=======  ===========================  =====================================
Corner   Liberty (RVT, NLDM)          Use in the flow
=======  ===========================  =====================================
WC       SS, 0.63 V, 100 C            synthesis, placement and repair
BC       FF, 0.77 V, 25 C             hold repair
=======  ===========================  =====================================

The layout SDC gives every port a separate minimum and maximum delay, as the
table lists. ``i_rst_n`` is timed as a data input. Output delays count from
the clock port. Input delays count from a virtual launch clock
(``i_clk_launch``) of the same period, whose source latency stands for the
clock insertion delay of the register that launches the input in the
neighbouring unit. That register's clock comes through its own unit's tree,
so it reaches the register about as late as this unit's clock reaches the
capturing one. Timed from the clock port instead, every input bus that feeds a
register or a RAM write pin directly missed hold by the whole insertion delay
of the capturing side.

=========================  =========  =========
Port timing                Minimum    Maximum
=========================  =========  =========
Clock period               3,000 ps   3,000 ps
Input delay                50 ps      600 ps
Launch clock latency       80 ps      171 ps
Output delay               -130 ps    600 ps
=========================  =========  =========

The minimum output delay is the negative of the earliest launch latency plus
the minimum input delay, so every output must hold for 130 ps after the edge
at the clock port, as long as the inputs of the next unit are taken to hold.
The units are laid out apart and never joined, and this is the only check of
hold on the driving side of the buses between them. A unit whose clock tree
is shallower than that of the stage the latency was measured on launches its
outputs earlier, and its hold repair delays them.

The latency figures were measured on the 64-deep SDF stage of the transform
(``make pnr PNR_UNIT=cdc_fft_sdf64``), whose output registers feed the next
stage's inputs, when it was laid out against the clock port: the earliest
clock arrival at a register at the fast corner was 81.8 ps, rounded down to
80 ps, and the latest at the slow corner 171.1 ps, at an output register.
Both corners take both figures, so at the slow corner, where that stage's
registers saw 134 ps or more, hold is checked against an early launch. The
corner report of ``make pnr`` lists the clock arrival at each corner. Laid out
again with the port delays of the table, the same stage shows 91.9 ps at the
earliest (fast corner) and 192.9 ps at the latest (slow corner, at a
register-file clock pin), so the minimum stays on the safe side for hold,
while a launch as late as 192.9 ps would take up to 22 ps more from setup at
the inputs, against a smallest setup slack of +195.2 ps in section 15.10.3.
Other units have shallower trees (62.5 ps at an output register of
the elastic stage), and the minimum output delay holds their outputs to the
same 130 ps.
Every unit of section 15.10.3 was laid out with the port delays of the table.

A layout passes only when every signal net has a wire, the detailed router
reports no DRC violation, the worst setup and hold slack at both corners are
at or above zero, and the equivalence check ends with a proof. A missing
report or figure fails the run.

The fast-corner Liberty file of the platform lacks the A-to-Y timing arc
group of XOR2x2 and XNOR2x2 that the slow-corner cell has, so those two arcs
are not timed at the fast corner.

15.10.2 Layout sizes
====================

Layout runs at P = 8, the smallest size at which the whole design
elaborates. At P = 4 and P = 2 the skew stage of the front end keeps 11
samples of history, more than one beat holds. The FFT length (4,096) and the
MIMO tap count (31) are package constants, so they keep their shipped values
in layout. ``make synth SYNTH_UNITS=syn/layout_units.txt`` synthesizes every
unit at P = 8 with the slot modules kept as black boxes, and gives the cell
counts below. The last pass on the current RTL ran every line of that list
except the control unit and the adaptation, and all
38 runs met the clock by the estimate. The monitors line was run again alone
on the current monitors RTL and met the clock by the estimate.

A block of about 40,000 cells or fewer at P = 8 is laid out whole. A larger
block is laid out unit by unit, one layout for each run of its unit list,
with a slot module laid out once. The table gives the cells of each block at
P = 8 (slot modules counted once per instance) and how it is laid out.

==================  ==========  ===============================================
Block               Cells       Layout at P = 8
==================  ==========  ===============================================
Back end            285,844     by unit: output port 14,279, monitors 48,360,
                                frame sync 81,092, demapper 1,425 with its
                                slot module 7,817 (18 instances)
Front end           222,164     by unit: skew 29,065 (4 instances), DC 1,889
                                (4 instances), Gram-Schmidt 25,853 (2
                                instances), AGC 17,934 (2 instances), power
                                4,322 (2 instances), top 2,144
Compensator         2,746,283   by unit: FFT core 139,374 (4 instances),
                                coefficient generator 77,847, scan 50,100,
                                framer 907, deframer 10,353, top 9,008,
                                complex multiplier 1,986 (1,028 instances)
Timing recovery     257,905     by unit: interpolator component 30,859 (4
                                instances), its fractional delay 4,241,
                                detector front 7,595, diagonal terms 7,485
                                (4 instances), cross terms 13,753 and
                                27,595, window and determinant 16,283,
                                detector top with its CORDIC 2,175, adder
                                tree 1,203 (8 instances), elastic stage
                                3,797, top 19,489
MIMO                1,703,215   by unit: real and imaginary filter parts
                                23,092 and 22,677 (36 instances each),
                                outputs 426 (18 instances), top 47,953
Carrier recovery    716,175     by unit: frequency estimator 44,584, phase
                                stage 100,341 (2 instances), phase estimator
                                81,727, CORDIC 3,431 (73 instances), rotator
                                2,394 (58 instances)
==================  ==========  ===============================================

The control unit is laid out whole (8,161 cells in the netlist of its layout,
section 15.10.3), and the adaptation as its stage modules.

Several runs stay well above 40,000 cells at P = 8. These are laid out as
their stage modules, each a module of the design laid out whole from the same
settings and SDC at the parameters that its parent gives it at P = 8. Each
has a line of its own in ``syn/layout_stages.txt``, apart from the
layout-size list, whose sums count it through its parent. A module that holds
other modules is laid out flat, with its RAM macros as the only blocks,
because the flow builds no abstracts of laid-out modules yet. The parent's
own logic around its stage modules is therefore not laid out. The table lists
the stage modules of each such block and which of them were laid out. Their
results are in section 15.10.3.

==================  ===============================================================
Block               Stage modules at P = 8 and their layout
==================  ===============================================================
FFT core            SDF stages (``gsv_cdc_sdf``, 32 lanes, delays of 64 down to 1,
                    register files from delay 8 up), laid out: all seven.
                    Spatial stages (``gsv_cdc_spatial_stage``, 32 lanes, spans of
                    16 down to 1, a twiddle multiplier per lane above span 2),
                    laid out: all five. Twiddles (``gsv_cdc_twiddle``, 32 complex
                    multipliers each) hold four lane groups of eight lanes
                    (``gsv_cdc_twiddle_group``) with their tables and
                    multipliers. The four groups of the cross twiddle (79,489
                    cells flat) are laid out. The groups of a temporal twiddle
                    share one table and are alike, so one group of each is
                    laid out. The inverse transform has the same stages in the
                    other order, with the scaling on the other stages. All its
                    stages and twiddle groups are laid out.
Frequency           NCO (``foe_nco``), rotator of two symbols (``foe_rotate``),
estimator           loop CORDIC (``foe_cordic``), beat-sum tree (``foe_tree``)
                    and sine table (``carrier_sincos``), laid out. The estimator
                    (``gsv_foe_est``) holds 18 CORDICs (as ``carrier_cordic``),
                    18 sine tables, the two beat-sum trees and two slot windows
                    (``foe_window``, laid out) besides its own logic, and is not
                    laid out.
MIMO slice          Real and imaginary parts of the four filters (``gsv_mimo_fir``,
                    31 taps each) and the two outputs (``gsv_mimo_out``), laid
                    out. The slice holds nothing besides them.
Phase stage         CORDIC (``carrier_cordic``), sine table (``carrier_sincos``),
                    window (``cpe_window``) and unwrap (``cpe_unwrap``), laid
                    out. The second stage (``gsv_cpe_refine``) is 85,522 cells
                    flat. Its window (``cpe_refine_window``), CORDIC
                    (``cpe_refine_cordic``) and the slot windows of its lagged
                    symbols (``cpe_refine_sym``) and phases (``cpe_refine_phase``)
                    are laid out, and its 9 rotators are those of
                    ``carrier_rotate``. The second stage itself is not.
Phase estimator     Joint sums (``cpe_joint``), ring tracker (``cpe_tracker``),
                    realignment (``cpe_align``) and decision-directed error
                    (``cpe_dd``), laid out, each whole with the rotators, CORDIC,
                    adder trees and delay lines it holds. The estimator's own
                    logic around them and its two phase stages is not.
Coefficient         Table lookups of eight lanes (``gsv_cdc_coef_lookup``, four
generator           instances, as ``cdc_coef_lookup``) and the two prefix sums
                    of 32 lanes (``gsv_prefix_split``, as
                    ``cdc_coef_prefix``), laid out. The generator is 74,257
                    cells flat, and its sequencer, lane recurrences, gains and
                    banks around these modules are not laid out.
Adaptation          Tap groups of one filter (``gsv_adapt_grad_taps``), eight
gradient            taps (``adapt_grad_taps8``, 12 instances) and seven
                    (``adapt_grad_taps7``, 4 instances), laid out. With two
                    error slots the gradient's runs add up to about 407,000
                    cells, and its input registers and block beat (5,252
                    cells) are not laid out.
Timing recovery     NCO (``tr_nco``) and loop (``tr_loop``, with its frequency
top                 measurement, phase jump and lock detector) besides the
                    interpolator, detector and elastic stage above. The top's
                    own logic and the parents of the interpolator and detector
                    (6,338 cells with all these modules as black boxes) are not
                    laid out.
Frame sync          Block tick and the three delay lines with their 16 register
                    files (``fs_lines``) besides the stages of
                    ``syn/layout_stages.txt``. The own logic of ``gsv_fs``
                    (5,906 cells with these modules as black boxes) is not laid
                    out.
==================  ===============================================================

The Farrow interpolator and the timing detector are divided in the RTL into
modules of fewer than 40,000 cells at P = 8, along the real components, the
pipeline sections and the matrix terms (sections 8.4 and 8.5). Each module is
a line of ``syn/layout_units.txt`` and is laid out whole. The interpolator's
parent holds only wiring, and the detector's parent holds only its CORDIC,
which is laid out as ``tr_ted_cordic``. The MIMO slice is divided into the
real and imaginary parts of its four filters and its two outputs, and the
twiddle stages of the FFT core into lane groups of eight, each laid out
whole. The table lookups of the coefficient generator are divided into
groups of eight lanes (section 7.5.2) and the adaptation's gradient into
groups of eight taps of each filter (section 9.12). The adaptation's update
must still be split.

15.10.3 Results
===============

The units of about 40,000 cells or fewer at P = 8, the monitors (48,360)
and the stage modules of section 15.10.2 are laid out one at a time with
``make pnr``. The table gives the result of each unit that passes, with the
port delays of section 15.10.1. Every row is from a run on the current RTL.
Slack is that of the worst path of each check at each corner, and the die is
square. Run time is the wall time of the whole target on the shared build
machine, and memory is the peak of its largest step. Cells and registers are
those of the netlist that the layout starts from.

.. list-table::
   :header-rows: 1
   :widths: 20 14 12 12 12 12 8 10

   * - Unit
     - Cells (registers)
     - Die side (um), utilization
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Route DRC, nets without wire
     - Equivalence
     - Run time, memory
   * - Control (``ctrl``)
     - 8,161 (1,736)
     - 65.7, 34 %
     - +608.7 / +1,448.0
     - +13.6 / +3.8
     - 0, 0 of 10,945
     - proved
     - 2.1 min, 428 MB
   * - Output port (``out``)
     - 14,495 (6,355), 8 macros
     - 110.2, 33 %
     - +1,845.1 / +2,056.0
     - +31.6 / +15.6
     - 0, 0 of 18,804
     - proved
     - 2.5 min, 467 MB
   * - Demapper slot (``demap_slice``)
     - 7,497 (1,281)
     - 65.4, 32 %
     - +640.8 / +1,473.3
     - +27.1 / +18.0
     - 0, 0 of 9,460
     - proved
     - 1.9 min, 420 MB
   * - Monitors (``mon``)
     - 45,558 (9,535), 8 macros
     - 340.7, 31 %
     - +405.2 / +1,381.8
     - +44.7 / +13.1
     - 0, 0 of 64,858
     - proved
     - 3.5 min, 1,230 MB
   * - Front-end DC (``fe_dc``)
     - 1,608 (440)
     - 34.2, 39 %
     - +1,074.7 / +1,837.9
     - +29.9 / +4.3
     - 0, 0 of 3,079
     - proved
     - 1.4 min, 388 MB
   * - Front-end power (``fe_power``)
     - 4,075 (1,023)
     - 50.3, 33 %
     - +1,424.0 / +1,922.0
     - +44.5 / +8.5
     - 0, 0 of 5,454
     - proved
     - 2.5 min, 398 MB
   * - AGC (``fe_agc``)
     - 17,794 (2,110)
     - 96.5, 32 %
     - +536.5 / +1,425.5
     - +22.3 / +22.9
     - 0, 0 of 23,517
     - proved
     - 4.2 min, 478 MB
   * - Gram-Schmidt (``fe_gsop``)
     - 24,470 (4,064)
     - 116.2, 33 %
     - +803.3 / +1,553.7
     - +30.5 / +13.7
     - 0, 0 of 33,171
     - proved
     - 3.3 min, 609 MB
   * - Front-end skew (``fe_skew``)
     - 27,552 (4,978)
     - 125.4, 32 %
     - +1,364.9 / +1,825.5
     - +20.9 / +19.8
     - 0, 0 of 37,311
     - proved
     - 4.0 min, 692 MB
   * - Elastic stage (``tr_elastic``)
     - 3,507 (933)
     - 46.2, 45 %
     - +1,991.6 / +2,128.5
     - +41.1 / +4.7
     - 0, 0 of 7,484
     - proved
     - 1.7 min, 406 MB
   * - Detector adder tree (``tr_tree``)
     - 1,052 (411)
     - 29.7, 37 %
     - +1,256.9 / +1,758.1
     - +18.3 / +4.4
     - 0, 0 of 2,105
     - proved
     - 1.8 min, 384 MB
   * - Complex multiplier (``cdc_cmul``)
     - 1,884 (160)
     - 34.6, 34 %
     - +415.6 / +1,356.4
     - +81.0 / +5.6
     - 0, 0 of 2,744
     - proved
     - 2.0 min, 390 MB
   * - Framer (``cdc_framer``)
     - 906 (29), 20 macros
     - 141.5, 33 %
     - +1,007.6 / +1,340.5
     - +62.8 / +48.6
     - 0, 0 of 9,147
     - proved
     - 3.2 min, 440 MB
   * - Deframer (``cdc_deframer``)
     - 9,838 (2,578), 20 macros
     - 146.0, 35 %
     - +1,813.4 / +2,038.4
     - +36.6 / +3.3
     - 0, 0 of 23,032
     - proved
     - 3.1 min, 526 MB
   * - SDF stage, delay 64 (``cdc_fft_sdf64``)
     - 8,358 (1,102), 16 macros
     - 132.1, 34 %
     - +1,037.4 / +1,652.6
     - +30.7 / +12.7
     - 0, 0 of 19,206
     - proved
     - 4.5 min, 466 MB
   * - SDF stage, delay 32 (``cdc_fft_sdf32``)
     - 11,843 (1,068), 23 macros
     - 116.9, 36 %
     - +1,016.8 / +1,634.9
     - +25.9 / +8.8
     - 0, 0 of 23,821
     - proved
     - 3.9 min, 477 MB
   * - SDF stage, delay 16 (``cdc_fft_sdf16``)
     - 8,285 (1,050), 23 macros
     - 112.2, 35 %
     - +1,099.6 / +1,666.3
     - +23.6 / +3.7
     - 0, 0 of 18,185
     - proved
     - 3.1 min, 463 MB
   * - SDF stage, delay 8 (``cdc_fft_sdf8``)
     - 11,751 (1,040), 23 macros
     - 116.7, 35 %
     - +1,043.2 / +1,650.8
     - +17.7 / +10.7
     - 0, 0 of 22,281
     - proved
     - 3.3 min, 485 MB
   * - SDF stage, delay 4 (``cdc_fft_sdf4``)
     - 20,433 (5,130)
     - 105.8, 33 %
     - +1,251.8 / +1,775.5
     - +17.9 / +13.5
     - 0, 0 of 26,290
     - proved
     - 1.9 min, 506 MB
   * - SDF stage, delay 2 (``cdc_fft_sdf2``)
     - 14,232 (3,077)
     - 86.8, 36 %
     - +1,197.1 / +1,732.5
     - +33.2 / +6.1
     - 0, 0 of 21,485
     - proved
     - 1.5 min, 454 MB
   * - SDF stage, delay 1 (``cdc_fft_sdf1``)
     - 9,092 (2,051)
     - 73.3, 36 %
     - +1,249.1 / +1,760.4
     - +24.0 / +0.2
     - 0, 0 of 15,233
     - proved
     - 2.1 min, 432 MB
   * - Spatial stage, span 16 (``cdc_fft_spatial16``)
     - 15,913 (4,125)
     - 98.8, 34 %
     - +1,055.7 / +1,702.2
     - +40.5 / +11.7
     - 0, 0 of 25,851
     - proved
     - 17.0 min, 465 MB
   * - Spatial stage, span 8 (``cdc_fft_spatial8``)
     - 13,431 (3,924)
     - 92.3, 35 %
     - +1,216.2 / +1,755.8
     - +37.1 / +8.4
     - 0, 0 of 22,243
     - proved
     - 6.7 min, 453 MB
   * - Spatial stage, span 4 (``cdc_fft_spatial4``)
     - 12,622 (3,536)
     - 88.2, 35 %
     - +1,155.8 / +1,718.9
     - +39.9 / +13.0
     - 0, 0 of 20,400
     - proved
     - 9.7 min, 448 MB
   * - Spatial stage, span 2 (``cdc_fft_spatial2``)
     - 4,031 (1,024)
     - 55.0, 41 %
     - +1,224.9 / +1,760.6
     - +71.9 / +6.1
     - 0, 0 of 10,715
     - proved
     - 1.1 min, 410 MB
   * - Spatial stage, span 1 (``cdc_fft_spatial1``)
     - 5,316 (1,024)
     - 54.7, 46 %
     - +1,074.1 / +1,675.6
     - +82.2 / +5.2
     - 0, 0 of 12,072
     - proved
     - 1.3 min, 414 MB
   * - Inverse spatial stage, span 16 (``cdc_ifft_spatial16``)
     - 14,688 (4,119)
     - 96.2, 34 %
     - +1,083.8 / +1,784.2
     - +16.0 / +4.8
     - 0, 0 of 23,379
     - proved
     - 4.5 min, 458 MB
   * - Inverse spatial stage, span 8 (``cdc_ifft_spatial8``)
     - 14,180 (3,920)
     - 93.9, 34 %
     - +1,153.2 / +1,723.7
     - +17.3 / +11.3
     - 0, 0 of 21,991
     - proved
     - 4.3 min, 454 MB
   * - Inverse spatial stage, span 4 (``cdc_ifft_spatial4``)
     - 11,163 (3,528)
     - 84.6, 36 %
     - +1,257.1 / +1,771.7
     - +33.0 / +6.2
     - 0, 0 of 19,074
     - proved
     - 2.0 min, 442 MB
   * - Inverse spatial stage, span 2 (``cdc_ifft_spatial2``)
     - 5,307 (1,024)
     - 54.7, 46 %
     - +1,071.2 / +1,673.8
     - +81.9 / +6.8
     - 0, 0 of 12,059
     - proved
     - 1.2 min, 414 MB
   * - Inverse spatial stage, span 1 (``cdc_ifft_spatial1``)
     - 4,031 (1,024)
     - 55.0, 41 %
     - +1,223.1 / +1,760.3
     - +70.3 / +7.2
     - 0, 0 of 10,888
     - proved
     - 2.4 min, 410 MB
   * - Inverse SDF stage, delay 64 (``cdc_ifft_sdf64``)
     - 11,919 (1,102), 16 macros
     - 136.1, 35 %
     - +977.2 / +1,618.8
     - +36.9 / +21.3
     - 0, 0 of 24,637
     - proved
     - 3.5 min, 495 MB
   * - Inverse SDF stage, delay 32 (``cdc_ifft_sdf32``)
     - 8,332 (1,068), 23 macros
     - 112.3, 35 %
     - +1,081.7 / +1,670.7
     - +33.1 / +5.0
     - 0, 0 of 17,920
     - proved
     - 2.3 min, 459 MB
   * - Inverse SDF stage, delay 16 (``cdc_ifft_sdf16``)
     - 11,790 (1,050), 23 macros
     - 116.8, 35 %
     - +1,019.3 / +1,629.9
     - +24.6 / +10.5
     - 0, 0 of 22,837
     - proved
     - 5.8 min, 473 MB
   * - Inverse SDF stage, delay 8 (``cdc_ifft_sdf8``)
     - 8,234 (1,040), 23 macros
     - 112.1, 35 %
     - +1,127.7 / +1,681.8
     - +24.7 / +6.7
     - 0, 0 of 18,071
     - proved
     - 6.1 min, 458 MB
   * - Inverse SDF stage, delay 4 (``cdc_ifft_sdf4``)
     - 24,000 (5,130)
     - 110.8, 33 %
     - +1,211.8 / +1,745.5
     - +21.7 / +8.9
     - 0, 0 of 29,980
     - proved
     - 5.2 min, 539 MB
   * - Inverse SDF stage, delay 2 (``cdc_ifft_sdf2``)
     - 11,030 (3,077)
     - 81.1, 37 %
     - +1,225.4 / +1,756.6
     - +34.4 / +7.4
     - 0, 0 of 18,421
     - proved
     - 2.9 min, 443 MB
   * - Inverse SDF stage, delay 1 (``cdc_ifft_sdf1``)
     - 12,636 (2,051)
     - 80.4, 37 %
     - +1,159.9 / +1,717.9
     - +35.6 / +6.4
     - 0, 0 of 19,945
     - proved
     - 2.5 min, 447 MB
   * - Cross-twiddle group, lanes 0 to 7 (``cdc_fft_cross0``)
     - 15,030 (1,143)
     - 87.7, 33 %
     - +390.5 / +1,340.1
     - +27.3 / +0.4
     - 0, 0 of 20,279
     - proved
     - 5.6 min, 470 MB
   * - Cross-twiddle group, lanes 8 to 15 (``cdc_fft_cross1``)
     - 18,146 (1,271)
     - 95.7, 32 %
     - +366.4 / +1,334.6
     - +30.0 / +3.0
     - 0, 0 of 23,908
     - proved
     - 3.0 min, 512 MB
   * - Cross-twiddle group, lanes 16 to 23 (``cdc_fft_cross2``)
     - 18,325 (1,272)
     - 96.1, 32 %
     - +361.5 / +1,323.6
     - +44.9 / +2.6
     - 0, 0 of 24,157
     - proved
     - 3.0 min, 519 MB
   * - Cross-twiddle group, lanes 24 to 31 (``cdc_fft_cross3``)
     - 18,575 (1,276)
     - 96.6, 32 %
     - +356.0 / +1,329.1
     - +46.2 / +12.7
     - 0, 0 of 24,567
     - proved
     - 4.3 min, 525 MB
   * - Inverse cross-twiddle group, lanes 0 to 7 (``cdc_ifft_cross0``)
     - 14,899 (1,143)
     - 87.2, 33 %
     - +376.3 / +1,337.1
     - +43.1 / +10.5
     - 0, 0 of 20,282
     - proved
     - 4.0 min, 469 MB
   * - Inverse cross-twiddle group, lanes 8 to 15 (``cdc_ifft_cross1``)
     - 18,167 (1,269)
     - 95.8, 33 %
     - +390.3 / +1,339.0
     - +47.9 / +14.1
     - 0, 0 of 24,265
     - proved
     - 5.5 min, 520 MB
   * - Inverse cross-twiddle group, lanes 16 to 23 (``cdc_ifft_cross2``)
     - 18,390 (1,277)
     - 96.3, 33 %
     - +372.0 / +1,334.9
     - +46.2 / +16.7
     - 0, 0 of 24,576
     - proved
     - 5.8 min, 542 MB
   * - Inverse cross-twiddle group, lanes 24 to 31 (``cdc_ifft_cross3``)
     - 18,725 (1,276)
     - 96.7, 32 %
     - +339.8 / +1,318.2
     - +46.5 / +2.5
     - 0, 0 of 24,501
     - proved
     - 4.7 min, 529 MB
   * - Temporal twiddle group, span 128 (``cdc_fft_twiddle128``)
     - 15,594 (1,272)
     - 91.4, 33 %
     - +381.5 / +1,342.0
     - +41.4 / +13.5
     - 0, 0 of 21,924
     - proved
     - 3.1 min, 492 MB
   * - Temporal twiddle group, span 64 (``cdc_fft_twiddle64``)
     - 14,352 (1,272)
     - 89.2, 33 %
     - +378.7 / +1,331.5
     - +68.7 / +2.3
     - 0, 0 of 20,571
     - proved
     - 2.7 min, 481 MB
   * - Temporal twiddle group, span 32 (``cdc_fft_twiddle32``)
     - 13,899 (1,269)
     - 87.8, 33 %
     - +363.6 / +1,332.8
     - +64.8 / +2.2
     - 0, 0 of 20,175
     - proved
     - 2.4 min, 471 MB
   * - Temporal twiddle group, span 16 (``cdc_fft_twiddle16``)
     - 13,382 (1,269)
     - 83.8, 33 %
     - +409.9 / +1,362.0
     - +52.1 / +1.0
     - 0, 0 of 18,828
     - proved
     - 2.1 min, 453 MB
   * - Temporal twiddle group, span 8 (``cdc_fft_twiddle8``)
     - 8,673 (1,218)
     - 69.8, 33 %
     - +545.5 / +1,428.1
     - +37.2 / +0.2
     - 0, 0 of 12,839
     - proved
     - 5.6 min, 423 MB
   * - Temporal twiddle group, span 4 (``cdc_fft_twiddle4``)
     - 961 (256)
     - 25.2, 54 %
     - +1,692.7 / +1,971.9
     - +52.9 / +1.6
     - 0, 0 of 2,405
     - proved
     - 1.2 min, 385 MB
   * - Inverse temporal twiddle group, span 128 (``cdc_ifft_twiddle128``)
     - 15,556 (1,272)
     - 91.4, 33 %
     - +388.6 / +1,339.8
     - +48.3 / +10.7
     - 0, 0 of 21,823
     - proved
     - 3.3 min, 484 MB
   * - Inverse temporal twiddle group, span 64 (``cdc_ifft_twiddle64``)
     - 14,299 (1,272)
     - 89.1, 33 %
     - +378.1 / +1,340.5
     - +56.7 / +2.7
     - 0, 0 of 20,527
     - proved
     - 3.9 min, 479 MB
   * - Inverse temporal twiddle group, span 32 (``cdc_ifft_twiddle32``)
     - 14,020 (1,272)
     - 88.2, 33 %
     - +439.9 / +1,368.3
     - +60.1 / +2.0
     - 0, 0 of 20,173
     - proved
     - 3.8 min, 471 MB
   * - Inverse temporal twiddle group, span 16 (``cdc_ifft_twiddle16``)
     - 12,732 (1,268)
     - 82.3, 33 %
     - +503.6 / +1,395.3
     - +74.8 / +0.7
     - 0, 0 of 17,964
     - proved
     - 2.8 min, 450 MB
   * - Inverse temporal twiddle group, span 8 (``cdc_ifft_twiddle8``)
     - 9,071 (1,226)
     - 71.2, 33 %
     - +613.8 / +1,446.5
     - +72.0 / +0.8
     - 0, 0 of 13,649
     - proved
     - 3.7 min, 425 MB
   * - Inverse temporal twiddle group, span 4 (``cdc_ifft_twiddle4``)
     - 962 (256)
     - 25.2, 52 %
     - +1,669.8 / +1,963.4
     - +41.6 / +0.9
     - 0, 0 of 2,290
     - proved
     - 1.3 min, 385 MB
   * - MIMO filter, real part (``mimo_fir_re``)
     - 21,658 (3,094)
     - 107.9, 32 %
     - +816.9 / +1,555.6
     - +36.4 / +16.5
     - 0, 0 of 30,752
     - proved
     - 2.3 min, 534 MB
   * - MIMO filter, imaginary part (``mimo_fir_im``)
     - 21,567 (3,094)
     - 107.8, 32 %
     - +838.1 / +1,562.6
     - +38.8 / +17.1
     - 0, 0 of 30,634
     - proved
     - 2.4 min, 534 MB
   * - MIMO output (``mimo_out``)
     - 394 (114)
     - 18.2, 41 %
     - +764.8 / +1,519.1
     - +30.6 / +6.7
     - 0, 0 of 781
     - proved
     - 1.1 min, 380 MB
   * - Frequency NCO (``foe_nco``)
     - 1,488 (548)
     - 34.3, 38 %
     - +524.6 / +1,388.5
     - +44.9 / +6.8
     - 0, 0 of 2,517
     - proved
     - 1.2 min, 387 MB
   * - Two-symbol rotator (``foe_rotate``)
     - 3,734 (530)
     - 46.7, 33 %
     - +1,215.4 / +2,125.8
     - +18.0 / +3.9
     - 0, 0 of 4,923
     - proved
     - 1.7 min, 400 MB
   * - Loop CORDIC (``foe_cordic``)
     - 3,536 (1,041)
     - 50.2, 32 %
     - +1,388.0 / +1,957.7
     - +19.9 / +4.2
     - 0, 0 of 4,666
     - proved
     - 1.5 min, 396 MB
   * - Beat-sum tree (``foe_tree``)
     - 818 (315)
     - 26.7, 37 %
     - +1,548.0 / +1,900.0
     - +37.2 / +3.3
     - 0, 0 of 1,659
     - proved
     - 1.2 min, 383 MB
   * - CORDIC (``carrier_cordic``)
     - 2,951 (849)
     - 45.7, 32 %
     - +1,663.0 / +2,047.6
     - +17.1 / +6.3
     - 0, 0 of 3,866
     - proved
     - 1.3 min, 392 MB
   * - Rotator (``carrier_rotate``)
     - 2,278 (298)
     - 36.5, 33 %
     - +1,084.0 / +2,085.2
     - +24.5 / +7.4
     - 0, 0 of 2,934
     - proved
     - 1.6 min, 390 MB
   * - Sine table (``carrier_sincos``)
     - 729 (38)
     - 19.7, 35 %
     - +985.6 / +2,021.6
     - +53.1 / +13.7
     - 0, 0 of 838
     - proved
     - 1.5 min, 382 MB
   * - Phase window (``cpe_window``)
     - 31,025 (6,797)
     - 133.4, 33 %
     - +1,289.7 / +1,938.9
     - +24.7 / +15.7
     - 0, 0 of 37,260
     - proved
     - 3.8 min, 773 MB
   * - Phase unwrap (``cpe_unwrap``)
     - 1,754 (1,161)
     - 40.2, 36 %
     - +1,653.2 / +1,962.0
     - +14.2 / +2.9
     - 0, 0 of 2,675
     - proved
     - 1.3 min, 389 MB
   * - Second-stage window (``cpe_refine_window``)
     - 26,875 (5,825)
     - 124.2, 33 %
     - +1,491.8 / +1,977.0
     - +26.0 / +13.3
     - 0, 0 of 31,823
     - proved
     - 3.9 min, 684 MB
   * - Second-stage CORDIC (``cpe_refine_cordic``)
     - 3,308 (981)
     - 48.7, 32 %
     - +1,474.1 / +1,909.2
     - +18.1 / +4.4
     - 0, 0 of 4,344
     - proved
     - 1.9 min, 395 MB
   * - Interpolator component (``tr_farrow_comp``)
     - 27,959 (6,224)
     - 128.5, 32 %
     - +610.8 / +1,444.3
     - +19.6 / +9.8
     - 0, 0 of 38,405
     - proved
     - 3.5 min, 658 MB
   * - Interpolator fractional delay (``tr_farrow_mu``)
     - 3,043 (1,445)
     - 48.8, 42 %
     - +1,145.4 / +1,715.3
     - +40.6 / +10.6
     - 0, 0 of 6,375
     - proved
     - 1.3 min, 398 MB
   * - Detector front (``tr_ted_front``)
     - 5,844 (1,832)
     - 65.5, 38 %
     - +1,618.7 / +1,941.3
     - +39.7 / +1.1
     - 0, 0 of 12,546
     - proved
     - 1.5 min, 425 MB
   * - Detector diagonal terms (``tr_ted_diag``)
     - 7,341 (884)
     - 62.5, 35 %
     - +1,080.2 / +1,685.1
     - +74.0 / +8.8
     - 0, 0 of 11,456
     - proved
     - 1.4 min, 420 MB
   * - Detector in-phase cross terms (``tr_ted_cross_i``)
     - 13,015 (1,768)
     - 84.4, 34 %
     - +978.1 / +1,633.7
     - +37.9 / +6.0
     - 0, 0 of 19,295
     - proved
     - 1.8 min, 455 MB
   * - Detector quadrature cross terms (``tr_ted_cross_q``)
     - 26,555 (2,958)
     - 117.4, 32 %
     - +900.8 / +1,606.6
     - +22.2 / +10.3
     - 0, 0 of 37,514
     - proved
     - 5.0 min, 617 MB
   * - Detector window and determinant (``tr_ted_det``)
     - 18,751 (4,820)
     - 101.4, 32 %
     - +921.2 / +1,616.9
     - +28.3 / +17.0
     - 0, 0 of 22,376
     - proved
     - 4.4 min, 471 MB
   * - Detector CORDIC (``tr_ted_cordic``)
     - 2,031 (590)
     - 38.6, 33 %
     - +1,732.8 / +2,038.3
     - +15.3 / +5.4
     - 0, 0 of 2,676
     - proved
     - 2.1 min, 387 MB
   * - Frequency slot window (``foe_window``)
     - 1,202 (232)
     - 26.8, 47 %
     - +1,568.2 / +1,600.6
     - +42.3 / +2.8
     - 0, 0 of 2,464
     - proved
     - 2.1 min, 386 MB
   * - Joint sums (``cpe_joint``)
     - 31,353 (10,227)
     - 142.3, 34 %
     - +846.3 / +1,954.7
     - +33.4 / +11.8
     - 0, 0 of 45,907
     - proved
     - 4.3 min, 768 MB
   * - Ring tracker (``cpe_tracker``)
     - 12,847 (2,939)
     - 87.3, 32 %
     - +880.0 / +1,590.8
     - +13.4 / +14.3
     - 0, 0 of 16,486
     - proved
     - 2.9 min, 448 MB
   * - Realignment (``cpe_align``)
     - 26,168 (8,104)
     - 119.4, 35 %
     - +1,817.9 / +2,034.2
     - +36.7 / +18.1
     - 0, 0 of 33,117
     - proved
     - 3.3 min, 582 MB
   * - Decision-directed error (``cpe_dd``)
     - 15,149 (4,480)
     - 96.3, 34 %
     - +1,232.2 / +1,757.0
     - +31.6 / +4.0
     - 0, 0 of 21,032
     - proved
     - 2.7 min, 469 MB
   * - Second-stage symbol window (``cpe_refine_sym``)
     - 3,443 (800)
     - 44.4, 44 %
     - +1,568.1 / +1,600.6
     - +42.4 / +11.6
     - 0, 0 of 6,250
     - proved
     - 1.3 min, 402 MB
   * - Second-stage phase window (``cpe_refine_phase``)
     - 2,481 (576)
     - 38.2, 45 %
     - +1,568.7 / +1,600.8
     - +42.2 / +0.7
     - 0, 0 of 4,608
     - proved
     - 1.7 min, 395 MB
   * - Frame-sync front (``fs_front``)
     - 34,524 (12,591)
     - 149.1, 31 %
     - +833.9 / +1,242.1
     - +43.4 / +18.2
     - 0, 0 of 44,523
     - proved
     - 3.3 min, 721 MB
   * - Frame-sync repair (``fs_repair``)
     - 30,413 (8,310)
     - 126.3, 32 %
     - +380.4 / +1,175.6
     - +52.9 / +36.2
     - 0, 0 of 32,975
     - proved
     - 2.7 min, 667 MB
   * - Frame-sync apply (``fs_apply``)
     - 5,961 (1,232)
     - 57.8, 38 %
     - +1,838.9 / +2,046.3
     - +21.2 / +2.0
     - 0, 0 of 8,872
     - proved
     - 1.4 min, 419 MB
   * - Frame-sync search (``fs_search``)
     - 3,983 (733)
     - 47.7, 33 %
     - +195.2 / +931.9
     - +11.8 / +10.8
     - 0, 0 of 4,955
     - proved
     - 1.4 min, 399 MB
   * - Frame-sync alignment (``fs_align``)
     - 2,269 (416)
     - 36.5, 42 %
     - +1,871.3 / +2,058.9
     - +50.6 / +3.4
     - 0, 0 of 3,870
     - proved
     - 1.3 min, 394 MB
   * - Frame-sync pilots (``fs_pilot``)
     - 423 (60)
     - 18.4, 52 %
     - +1,712.1 / +1,982.9
     - +45.0 / +6.3
     - 0, 0 of 1,304
     - proved
     - 1.1 min, 381 MB
   * - Adaptation error (``adapt_error``)
     - 6,232 (1,559)
     - 62.1, 34 %
     - +1,331.2 / +2,137.6
     - +20.8 / +1.4
     - 0, 0 of 9,004
     - proved
     - 1.4 min, 415 MB
   * - Adaptation recovery (``adapt_recover``)
     - 1,109 (119)
     - 26.1, 30 %
     - +500.6 / +1,400.9
     - +31.8 / +28.5
     - 0, 0 of 1,410
     - proved
     - about 4 min with the proof
   * - Adaptation centering (``adapt_center``)
     - 72,677 (14,831)
     - 199.6, 37 %
     - +841.0 / +1,578.7
     - +36.9 / +12.4
     - 0, 0 of 121,832
     - proved
     - 5.5 min, 1,422 MB
   * - Adaptation singularity check (``adapt_sing``)
     - 16,482 (4,494)
     - 100.6, 37 %
     - +759.3 / +1,539.4
     - +40.5 / +22.6
     - 0, 0 of 32,540
     - proved
     - 1.9 min, 508 MB
   * - Adaptation coupling check (``adapt_xcorr``)
     - 14,510 (2,487)
     - 89.1, 32 %
     - +700.1 / +1,496.2
     - +50.6 / +21.3
     - 0, 0 of 18,443
     - proved
     - 2.1 min, 458 MB
   * - Adaptation error power (``adapt_power``)
     - 5,246 (1,003)
     - 55.3, 32 %
     - +476.3 / +1,384.3
     - +34.4 / +19.1
     - 0, 0 of 6,559
     - proved
     - 1.2 min, 407 MB
   * - Coefficient lookups, eight lanes (``cdc_coef_lookup``)
     - 14,486 (256)
     - 72.6, 33 %
     - +527.1 / +1,424.2
     - +85.6 / +1.1
     - 0, 0 of 15,850
     - proved
     - 2.5 min, 466 MB
   * - Coefficient prefix sums (``cdc_coef_prefix``)
     - 13,911 (7,041)
     - 105.5, 35 %
     - +1,375.5 / +1,824.1
     - +27.3 / +14.7
     - 0, 0 of 25,013
     - proved
     - 1.9 min, 491 MB
   * - Gradient, eight taps (``adapt_grad_taps8``)
     - 25,768 (3,488)
     - 117.6, 33 %
     - +619.2 / +1,465.0
     - +18.6 / +29.7
     - 0, 0 of 35,176
     - proved
     - 2.8 min, 661 MB
   * - Gradient, seven taps (``adapt_grad_taps7``)
     - 22,274 (3,052)
     - 110.2, 33 %
     - +666.8 / +1,490.2
     - +17.3 / +21.6
     - 0, 0 of 30,435
     - proved
     - 2.7 min, 596 MB
   * - Frame-sync delay lines (``fs_lines``)
     - 74 (9), 16 macros
     - 108.1, 35 %
     - +1,934.7 / +2,049.6
     - +38.9 / +31.4
     - 0, 0 of 7,480
     - proved
     - 2.4 min, 417 MB
   * - Timing loop (``tr_loop``)
     - 9,503 (2,073)
     - 74.6, 32 %
     - +549.6 / +1,632.7
     - +20.9 / +20.6
     - 0, 0 of 11,830
     - proved
     - 2.6 min, 426 MB
   * - Timing NCO (``tr_nco``)
     - 2,606 (976)
     - 44.4, 35 %
     - +653.8 / +1,491.1
     - +25.9 / +2.4
     - 0, 0 of 4,022
     - proved
     - 1.6 min, 392 MB

Every unit in the table has all of its signal nets routed, no route DRC
violation, no negative setup or hold slack at either corner and its routed
netlist proved equal to its RTL.

The worst setup path at the slow corner is in most units an input port or a
register that feeds a product or an adder chain. Setup is closest in
frame-sync search (+195.2 ps from the length input through to the lock
output), the twiddle lane groups (+339.8 ps to +613.8 ps above span 4, from
the position input through the twiddle table to a product), frame-sync repair
(+380.4 ps from a read register to an output), the monitors (+405.2 ps from
the tap read data to the tap-analysis product), the complex multiplier
(+415.6 ps from an input port to a product), adaptation recovery (+500.6 ps
from an input port to a product), the frequency NCO (+524.6 ps from the beat
count to the base phase), the coefficient lookups (+527.1 ps), the AGC
(+536.5 ps from an input port to a product), the interpolator component
(+610.8 ps from the delayed mu to a Horner product) and the demapper slot
(+640.8 ps).

Hold is closest at the fast corner, where 34 units are within 5 ps. In all
of them but the deframer the worst hold path runs from a register straight
to an output port, which the minimum output delay of -130 ps holds for
130 ps after the edge. The closest are the forward SDF stage of delay 1 and
the forward temporal twiddle of span 8 (+0.2 ps each), the forward cross
twiddle of lanes 0 to 7 (+0.4 ps), the inverse temporal twiddle of span 16
and the refinement phase window (+0.7 ps each). The deframer is closest
(+3.3 ps) from its write-data registers to its register files.

The hold repair works from wires estimated after global routing, and the
extracted clock tree reaches the registers earlier at the fast corner than
that estimate (by 12.5 ps at an output register of the inverse SDF stage of
delay 1). An output launched from such a register then misses hold after
routing although the repair met it. With no time in hand, 23 units missed by
0.3 ps to 7.0 ps at an output port. The layout settings repair hold with
10 ps in hand on four of them (``tr_elastic``, ``cdc_fft_sdf1``,
``cdc_fft_cross1``, ``cdc_fft_cross2``) and with 20 ps on the other 19,
among them eight on which 10 ps still left misses of up to 2.8 ps. Every one
of them passes.

The SDF stage of delay 4 holds its three rows in flops at P = 8, read and
written at a pointer that counts from 0 to 2 after reset. From a power-up
with the pointer at 3 the RTL read an unknown value, and the equivalence check
found no relation between the registers of the two netlists, so it ended
undecided. The read address of the delay line is now held to the last row
from such a state, which costs one cell, and the check proves the stage. The
stages of delay 8 and more read register files, which have rows at every
pointer value.

The table lists the units that were laid out without passing, with the
reason.

======================  ==========  ===============================================
Unit                    Cells       Result at P = 8
======================  ==========  ===============================================
Frame sync              85,000      556 route DRC violations at a core
(``fs``)                            utilization of 33 % (431 on M4, 401 with a
                                    supply net, 5 shorts), after which the
                                    extraction refused 10 nets that touch
                                    another, so neither timing nor equivalence
                                    was reached
======================  ==========  ===============================================

The deframer registers its rounded input bus and writes it into 20 register
files, whose write pins have a hold time of 50 ps at the fast corner. With
input delays counted from the clock port, its inputs missed hold by 57.4 ps
(WC) and 25.8 ps (BC), because the clock reaches the write-data registers 110
to 169 ps after the port, and the hold repair ran out of buffers. Against the
launch clock of section 15.10.1 the inputs meet hold (+36.6 ps at WC). The
paths from the write-data registers to the register files then still missed
by up to 4.4 ps at BC after routing (75 endpoints), where the repair had
left them met by the estimate. The deframer's hold repair therefore keeps
10 ps in hand (``HOLD_SLACK_MARGIN`` for this unit in the layout settings).
Its repair after the clock tree still stops at the buffer limit, and the
repair after global routing completes it. Laid out without the margin on the
port delays of section 15.10.1, the deframer misses hold at the fast corner
by 4.8 ps into its register files, so the margin stays.

The framer's 3,672 violations came from the abstract of its 20 register
files of 128 rows. With the abstract of section 15.10 it routes with no
violation at the usual utilization. Frame sync failed with violations of
the same kinds before that change. It has not been laid out again, because it
is being changed and its 85,000 cells are over the guide, so whether the
abstract also clears its violations is not known.

The delay lines of frame sync (``fs_lines``) take 812 input bits straight to
the write pins of 16 register files and hold only the block tick besides. The
flow's hold repair after the clock tree stopped at its limit of 20 % of the
instances in buffers (1,056), and the layout missed hold by 44.7 ps at WC from
an input to the symbol line on the port delays of section 15.10.1. A second
repair after the clock tree with a limit of 100 % (``pnr/hold_buffers.tcl``,
for this unit only) inserted 1,814 more buffers, and the unit then passes. The
block tick, which reaches every address pin of the 16 register files and was
3,705 ps short before any buffering in synthesis, is buffered by the flow and
meets setup and hold.

The forward spatial stage of span 2 and the inverse one of span 1 have 2,049
ports on 650 um2 of cells. At a core utilization of 30 % their edge had 2,044
pin positions, and pin placement stopped, so these two units are laid out at
25 %. The detector front has 2,525 ports on 946 um2. At 30 % its edge had
2,444 positions, and it is laid out at 25 % as well.

The second phase stage (``gsv_cpe_refine``) was started whole and stopped
during placement, because its netlist holds 85,522 cells. Its window and
CORDIC are laid out instead (section 15.10.2).

The layout synthesis counts tables of constants against its limit of 4,096
bits on an array, which the synthesis of section 15.9 does not. The sine
table of ``gsv_carrier_sincos`` (6,656 bits) and the tap table of
``gsv_fe_skew`` (64 phases of eight 12-bit taps) are therefore read as two
constant halves, selected by the top address bit in front of the register
that already took the read. Outputs and latency are unchanged, and the
carrier and front-end unit tests at P = 16 pass on the split tables. The
sine table of the coefficient generator (1,025 entries of 16 bits) is read
through four banks of 4,096 bits and its last entry (section 7.5.2). The
decision radius table of ``gsv_cpe_dd`` (256 entries) is read in the same
way. A short delay line of ``gsv_carrier_delay`` was also counted as an array
(6,048 bits in the joint sums), so its registers are declared as one packed
vector. Every carrier unit test and ``top_clean`` give the same log figures
with both changes as before them.

Laid out whole, the frequency estimator and the phase stage are far over the
guide of 40,000 cells, so they are laid out as their stage modules (section
15.10.2). The table gives their counts, which are the sums of the runs of
section 15.10.2 with each CORDIC and rotator counted once per instance.

======================  ==========  ===============================================
Unit                    Cells       Content at P = 8
======================  ==========  ===============================================
Frequency estimator     131,319     44,584 of its own, 19 CORDICs and 9 rotators
(``foe``)
Phase stage             214,524     100,341 of its own, 27 CORDICs and 9 rotators
(``cpe_pol``)
======================  ==========  ===============================================

The tops of the demapper, front end, timing recovery and compensator keep
their slot modules as black boxes, and the flow does not yet build the
abstracts that their layout needs, so they are not laid out.

15.10.4 Gate-level run
======================

``make gate GATE_UNIT=NAME`` synthesizes one unit at P = 16 with the layout
settings, as ``make pnr`` does, and runs ``top_clean`` with that netlist in
place of the unit's RTL. The cells are simulated by their ASAP7 models at
zero delay. The netlist starts from X, while the other units start from a
random two-state value as in the RTL runs. A random start covers a module
with everything below it, so for a unit inside another (the timing loop
inside timing recovery) it is given to the parent's other modules, and the
parent's own registers start from X as the netlist does. The netlist keeps
the port names of its module, and its struct ports become vectors of the same
width, so the parent connects to it unchanged. The runs are outside CI.

A checker (``dv/tb/tb_known.sv``) asserts that no bit of an output is X or Z
at any clock edge from the second edge after the reset is first sampled
asserted, and it fails the run when the reset was never seen. For the control
unit ``dv/tb/tb_ctrl_known.sv`` binds it to every output. For the other units
the test driver writes the binds for the outputs that it lists for the unit,
after checking that the netlist has them. A run passes only when no assertion
fails and the case passes its own checks, which are those of the RTL run: lock
within the budget and decode within the model bound. A checker fed with an
output register that has no reset failed at the second edge, as intended.

The table lists the units and the outputs checked.

================  ====================  ===================================================
Unit              Module                Outputs checked
================  ====================  ===================================================
``ctrl``          ``gsv_ctrl``          all 20, at every edge
``tr_loop``       ``gsv_tr_loop``       all 5 (``o_delta``, ``o_corr_valid``, ``o_corr``,
                                        ``o_freq_done``, ``o_locked``), at every edge
``out``           ``gsv_out``           ``o_tvalid`` and ``o_drop`` at every edge,
                                        ``o_tuser`` and ``o_tlast`` while ``o_tvalid`` is
                                        high
``cpe_tracker``   ``gsv_cpe_tracker``   ``o_status``, at every edge
``adapt_recover`` ``gsv_adapt_recover`` all 4 (``o_active``, ``o_hold``, ``o_mode_y``,
                                        ``o_flush``), at every edge
================  ====================  ===================================================

The rows of the output FIFO have no reset, so ``o_tuser`` and ``o_tlast`` are
X while ``o_tvalid`` is low until the first beats have been written. AXI4-Stream
gives them no meaning without TVALID, so they are checked only with it. A
first run that checked them at every edge failed on them at 6,340 edges from
the second edge after reset, while ``o_tvalid`` and ``o_drop`` were known at
every edge, until the driver's limit of 30 minutes ended it. Gate-level runs
now have a limit of two hours.

The table gives the result of the last run of each unit, all on the current
RTL. Every run locks after 100,992 symbols per polarization, as the RTL run
does, and decodes no bit error in 483,840 bits (model: none). Run time is the
wall time of ``make gate`` on the shared build machine, netlist included.

=================  ================  ======================================  ========
Unit               Netlist cells     Outputs known                           Run time
=================  ================  ======================================  ========
``ctrl``           8,151             all 20 at each of 11,774 edges          9 min
``tr_loop``        9,456             all 5 at each of 11,774 edges           2 min
``out``            31,536            all 4 checks at each of 11,774 edges    6 min
``cpe_tracker``    19,094            ``o_status`` at each of 11,774 edges    6 min
``adapt_recover``  1,064             all 4 at each of 11,774 edges           1 min
=================  ================  ======================================  ========

The monitors, whose counters sit in ``gsv_mon`` itself, were not run, because
they are larger at P = 16 than the output port.

The coefficient generator, the frequency estimator and the scan were run on
the current tree beside lighter work. The next table gives their results.

=======================  ===============================  ===============================  ===============================
Item                     ``cdc_coef``                     ``foe_est``                      ``cdc_scan``
=======================  ===============================  ===============================  ===============================
Netlist                  144,796 cells, 21,413 registers  159,371 cells, 36,376 registers  220,288 cells, 24,619 registers
Outputs checked          ``o_gen_busy``, ``o_gen_done``,  ``o_valid`` at every edge,       ``o_select``, ``o_tag``,
                         ``o_bank_ready`` at every edge   ``o_count``, ``o_re``, ``o_im``  ``o_done``, ``o_peak`` at every
                                                          while ``o_valid`` is high        edge
Outputs known            at each of 11,774 edges          at each of 11,774 edges          at each of 11,774 edges
Acquisition              LOCKED after 100,992 symbols     LOCKED after 100,992 symbols     LOCKED after 100,992 symbols
Decode                   no bit error in 483,840 bits     no bit error in 483,840 bits     no bit error in 483,840 bits
Run time, memory         6.8 min, 6.4 GB                  36.5 min, 9.3 GB                 28.5 min, 11.3 GB
=======================  ===============================  ===============================  ===============================

An earlier run of the coefficient generator ended when the operating
system's out-of-memory handler stopped the simulator at 5.0 GB while other
simulations filled the shared machine. No memory limit of the project applies
to the simulator, so that was the size of the run when the machine's memory
ran out, not a cap. A run of the demapper (about 250,000 cells) was stopped
after 18 minutes at 10.7 GB to free the machine, and the adaptation update
(about 366,000 cells) has not been run.
