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
per testbench and parameter set, at most two builds at a time, so that the
build of the top-level testbench (about eight minutes) does not hold up the
unit builds. Every run that does not add to earlier data rebuilds its models.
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

It ends with its wall time and the peak resident memory of the job and every
process under it, sampled every 2 s.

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

The timing detector keeps its eight beat-sum adder trees of 257 terms as
black boxes, which are synthesized once as ``tr_tree``. The Farrow
interpolator has no slot module, so it is synthesized whole at P = 128. Its
run holds 1,028 coefficient sets and 3,084 Horner products and peaks at
6.0 GB, inside the 10 GB address-space limit of a run.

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

The table gives the sums per unit of the last ``make synth`` run, in which
every run read the current RTL. ``tr_farrow`` was run alone
(``make synth SYNTH_ONLY=tr_farrow``) just before the others, on the same
timing-recovery RTL. ``adapt_grad`` was ended during the run by the
out-of-memory handler of the shared build machine at 5.3 GB resident, below
its own limit, and was repeated alone with the same settings. It was run
alone once more after its error inputs were registered (section 15.9.4). All
43 reports were then read together by ``make synth SYNTH_COLLECT=1``, which
passed.
``fe_gsop`` and ``fe_agc`` were repeated alone after the last front-end change
(section 15.9.4), and ``mon`` and ``tr`` after the latest changes to the
monitors' tap analysis and the timing loop, before that pass. Cells
and area of a unit are the sums over its runs, each multiplied by its
instance count. The estimate slack is the lowest of the unit's runs, and so
is the unrepaired slack. The ``fe_skew`` and ``carrier_rotate`` runs were
repeated alone after their constant tables were split into two halves
(section 15.10.3), and gave the same cells, area and slacks.

``tr_ted`` and ``tr`` were repeated alone (``make synth SYNTH_ONLY=tr_ted``
and ``SYNTH_ONLY=tr``) after the normalization shift of the detector and of
the frequency measurement became one function of the timing package.
``tr_ted`` gave the cells, area and slacks of the table. ``tr`` was run on
the tree before and after the change. It gave 127,329 and 127,436 cells,
19,094 and 19,107 um2, an estimate slack of 0 and +6 ps and an unrepaired
slack of -1,048 and -867 ps. The worst path ends in the NCO in both runs,
and no path of the frequency measurement is among the five worst of either.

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
     - 7,842
     - 958
     - 0
     - 39
     - -220
     - 1
     - 
   * - back
     - 3,551,609
     - 563,978
     - 299
     - 10
     - -4,965
     - 7
     - 
   * - fe
     - 3,187,551
     - 445,058
     - 0
     - 2
     - -972
     - 6
     - 
   * - cdc
     - 30,839,056
     - 4,228,725
     - 0
     - 7
     - -927
     - 14
     - variant runs share their instances
   * - tr
     - 3,234,680
     - 471,774
     - 0
     - 5
     - -948
     - 5
     - 
   * - mimo
     - 23,659,551
     - 3,429,631
     - 322
     - 6
     - -918
     - 5
     - 
   * - carrier
     - 8,671,092
     - 1,297,866
     - 784
     - 2
     - -13,362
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
     - 7,842
     - 958
     - 0
     - 39
     - -220
     - 2 s, 107 MB
   * - out
     - gsv_out
     - 1
     - 337,499
     - 67,026
     - 104
     - 484
     - 946
     - 56 s, 1,098 MB
   * - mon
     - gsv_mon
     - 1
     - 272,588
     - 64,587
     - 8
     - 10
     - -603
     - 76 s, 1,004 MB
   * - demap_slice
     - gsv_demap_slice
     - 258
     - 7,817
     - 1,057
     - 0
     - 12
     - -280
     - 2 s, 102 MB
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
     - 0 s, 72 MB
   * - fs_corr
     - gsv_fs_corr
     - 2
     - 32,717
     - 2,881
     - 0
     - 127
     - 326
     - 9 s, 234 MB
   * - fs
     - gsv_fs
     - 1
     - 213,156
     - 38,227
     - 187
     - 33
     - -4,965
     - 66 s, 758 MB
   * - fe_skew
     - gsv_fe_skew
     - 4
     - 384,996
     - 54,983
     - 0
     - 24
     - -687
     - 80 s, 1,398 MB
   * - fe_dc
     - gsv_fe_dc
     - 4
     - 24,375
     - 3,640
     - 0
     - 159
     - -46
     - 5 s, 180 MB
   * - fe_gsop
     - gsv_fe_gsop
     - 2
     - 407,676
     - 56,448
     - 0
     - 3
     - -972
     - 101 s, 1,319 MB
   * - fe_agc
     - gsv_fe_agc
     - 2
     - 286,533
     - 37,381
     - 0
     - 2
     - -937
     - 75 s, 1,053 MB
   * - fe_power
     - gsv_fe_power
     - 2
     - 68,135
     - 9,656
     - 0
     - 831
     - 596
     - 15 s, 320 MB
   * - fe
     - gsv_fe
     - 1
     - 25,393
     - 3,592
     - 0
     - 446
     - 1,444
     - 6 s, 382 MB
   * - cdc_cmul
     - gsv_cdc_cmul
     - 7,680
     - 1,986
     - 261
     - 0
     - 9
     - -127
     - 1 s, 77 MB
   * - cdc_spatial_first
     - gsv_cdc_spatial_stage
     - 12
     - 302,907
     - 44,566
     - 0
     - 73
     - -449
     - 84 s, 1,361 MB
   * - cdc_spatial_mid
     - gsv_cdc_spatial_stage
     - 12
     - 304,855
     - 43,462
     - 0
     - 153
     - -112
     - 33 s, 865 MB
   * - cdc_spatial_last
     - gsv_cdc_spatial_stage
     - 12
     - 103,806
     - 12,217
     - 0
     - 694
     - 89
     - 14 s, 411 MB
   * - cdc_spatial
     - gsv_cdc_spatial
     - 4
     - 66
     - 10
     - 0
     - 257
     - 2,306
     - 10 s, 732 MB
   * - cdc_twiddle
     - gsv_cdc_twiddle
     - 4
     - 692
     - 12
     - 0
     - 11
     - 994
     - 4 s, 247 MB
   * - cdc_temporal
     - gsv_cdc_temporal
     - 4
     - 663,208
     - 92,121
     - 0
     - 80
     - 507
     - 125 s, 2,167 MB
   * - cdc_fft
     - gsv_cdc_fft
     - 4
     - 87
     - 14
     - 0
     - 322
     - 1,864
     - 4 s, 399 MB
   * - cdc_prefix
     - gsv_prefix
     - 2
     - 504,391
     - 86,288
     - 0
     - 288
     - -64
     - 84 s, 1,677 MB
   * - cdc_coef
     - gsv_cdc_coef
     - 1
     - 1,590,928
     - 217,126
     - 0
     - 7
     - -927
     - 433 s, 4,273 MB
   * - cdc_scan
     - gsv_cdc_scan
     - 1
     - 834,087
     - 110,713
     - 0
     - 42
     - -858
     - 266 s, 2,937 MB
   * - cdc_framer
     - gsv_cdc_framer
     - 1
     - 508,698
     - 81,685
     - 0
     - 493
     - 1,373
     - 58 s, 1,433 MB
   * - cdc_deframer
     - gsv_cdc_deframer
     - 1
     - 356,393
     - 56,824
     - 0
     - 173
     - 823
     - 66 s, 1,162 MB
   * - cdc
     - gsv_cdc
     - 1
     - 100,398
     - 14,999
     - 0
     - 21
     - 2,206
     - 32 s, 1,119 MB
   * - tr_farrow
     - gsv_tr_farrow
     - 1
     - 1,832,238
     - 278,036
     - 0
     - 5
     - -696
     - 440 s, 5,960 MB
   * - tr_tree
     - gsv_adder_tree
     - 8
     - 17,078
     - 2,912
     - 0
     - 622
     - 501
     - 3 s, 164 MB
   * - tr_ted
     - gsv_tr_ted
     - 1
     - 1,093,855
     - 144,562
     - 0
     - 6
     - -948
     - 252 s, 3,429 MB
   * - tr_elastic
     - gsv_tr_elastic
     - 1
     - 44,626
     - 6,821
     - 0
     - 226
     - 1,674
     - 6 s, 247 MB
   * - tr
     - gsv_tr
     - 1
     - 127,348
     - 19,061
     - 0
     - 26
     - -624
     - 34 s, 620 MB
   * - mimo_slice
     - gsv_mimo_slice
     - 129
     - 167,027
     - 23,633
     - 0
     - 18
     - -601
     - 31 s, 684 MB
   * - mimo
     - gsv_mimo
     - 1
     - 129,944
     - 17,044
     - 0
     - 191
     - 454
     - 26 s, 667 MB
   * - adapt_error
     - gsv_adapt_error
     - 1
     - 30,653
     - 4,032
     - 0
     - 378
     - 64
     - 6 s, 205 MB
   * - adapt_grad
     - gsv_adapt_grad
     - 1
     - 1,526,878
     - 218,693
     - 0
     - 9
     - -918
     - 450 s, 4,898 MB
   * - adapt
     - gsv_adapt
     - 1
     - 425,724
     - 141,167
     - 322
     - 6
     - -725
     - 121 s, 1,491 MB
   * - carrier_cordic
     - gsv_cordic
     - 1,033
     - 3,431
     - 508
     - 0
     - 634
     - 535
     - 1 s, 88 MB
   * - carrier_rotate
     - gsv_carrier_rotate
     - 790
     - 2,394
     - 288
     - 0
     - 328
     - 164
     - 1 s, 80 MB
   * - foe
     - gsv_foe
     - 1
     - 584,510
     - 75,934
     - 0
     - 18
     - -681
     - 100 s, 1,593 MB
   * - cpe_pol
     - gsv_cpe_pol
     - 2
     - 1,036,860
     - 163,217
     - 207
     - 11
     - -13,362
     - 271 s, 2,932 MB
   * - cpe
     - gsv_cpe
     - 1
     - 579,204
     - 143,808
     - 370
     - 2
     - -812
     - 102 s, 1,792 MB

15.9.3 Worst paths
==================

Every run meets the clock by the layout estimate. The table lists the
latest path of the tightest runs by the estimate, with its slack.

==================  ===================================================================
Run                 Latest path by the estimate
==================  ===================================================================
cpe                 CORDIC magnitude of the polarization stage to the ring-tracker
                    power register, across a black-box boundary (2 ps)
fe_agc              AGC input port to the Q gain product (2 ps)
fe_gsop             Q gain copy register to its 16 Q products (3 ps)
tr_farrow           mu/6 pipeline register to the last Horner product (5 ps)
adapt               gradient accumulator output to the tap-update rounding register,
                    across a black-box boundary (6 ps)
tr_ted              centre-sample register to the detector products (6 ps)
cdc_coef            doubled phase step to the per-lane slope recurrence (7 ps)
adapt_grad          error input register to the gradient product register (9 ps)
==================  ===================================================================

The paths of ``cpe`` and ``adapt`` start at the output of a module kept as a
black box, which the estimate places at 0.4 of the period (1,200 ps). Where
that output is a register, the path in the flat design starts at its
clock-to-output delay instead. The two modules were not read for this.

The unrepaired figures are far lower in a few runs, down to -13.4 ns in
``cpe_pol``. These paths all start at a register that drives tens of loads
through a minimum-size cell, such as the write address of the phase delay
line of the refinement stage, which drives the address pins of 52 register
file macros. Layout buffers such nets. The figure is kept in the table
because it shows where the buffer trees will be.

15.9.4 Pipelined paths
======================

Four paths were closer to the clock than the rest, or missed it, in the
estimate of an earlier run. Each was pipelined in the RTL, and the clock
was left unchanged. The table gives the slack of each run before and after.

==========  ============  ===========  ================================================
Run         Before (ps)   After (ps)   Change
==========  ============  ===========  ================================================
cdc_coef    -17           +7           slope prefix output registered before the
                                       start-phase subtraction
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
against its bound of 1, so the input registers were removed. The AGC products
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
given ``PNR_SIZED=0`` and its parameters in ``PNR_PARAMS``.
``tools/README.rst`` names the tools of each step.

The RAM wrappers place ASAP7 fakeram and fakeregfile macros. Their
simulation models in the file list are kept out of the netlist as black
boxes, and the layout reads the LEF abstract and Liberty view of each macro
from the platform. The equivalence check compares the macros at their pins.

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

The layout SDC gives every port a separate minimum and maximum delay against
the one clock, as the table lists. ``i_rst_n`` is timed as a data input.

=======================  =========  =========
Port timing              Minimum    Maximum
=======================  =========  =========
Clock period             3,000 ps   3,000 ps
Input delay              50 ps      600 ps
Output delay             0 ps       600 ps
=======================  =========  =========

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
counts below. All 23 runs of the last full pass met the clock by the
estimate, and so do the 11 front-end and timing-recovery runs that were
added since and run alone (``make synth SYNTH_UNITS=syn/layout_units.txt
SYNTH_ONLY='fe*,tr*'``).

A block of about 40,000 cells or fewer at P = 8 is laid out whole. A larger
block is laid out unit by unit, one layout for each run of its unit list,
with a slot module laid out once. The table gives the cells of each block at
P = 8 (slot modules counted once per instance) and how it is laid out.

==================  ==========  ===============================================
Block               Cells       Layout at P = 8
==================  ==========  ===============================================
Control             7,765       whole
Back end            263,180     by unit: output port 14,260, monitors 47,244,
                                frame sync 59,563, demapper 1,425 with its
                                slot module 7,817 (18 instances)
Front end           222,224     by unit: skew 29,080 (4 instances), DC 1,889
                                (4 instances), Gram-Schmidt 25,853 (2
                                instances), AGC 17,934 (2 instances), power
                                4,322 (2 instances), top 2,144
Compensator         3,081,985   by unit: FFT core 140,226 (4 instances),
                                coefficient generator 95,101, scan 49,956,
                                framer 907, deframer 7,906, top 9,039,
                                complex multiplier 1,986 (1,188 instances)
Timing recovery     243,444     by unit: interpolator 121,442, detector
                                90,262 with its adder tree 1,203 (8
                                instances), elastic stage 3,797, top 18,330
MIMO, adaptation    2,020,418   by unit: MIMO slice 167,027 (9 instances),
                                filter 47,822, adaptation 469,362
Carrier recovery    702,961     by unit: frequency estimator 41,883, phase
                                stage 100,177 (2 instances), phase estimator
                                76,328, CORDIC 3,431, rotator 2,394
==================  ==========  ===============================================

The monitor count at P = 8 was taken before the latest change to the
monitors' tap analysis, and the frame-sync count before its header
correlators moved into a module of their own.

Several runs stay well above 40,000 cells at P = 8. The MIMO slice does not
depend on P, and a smaller tap count (7 for layout) needs the tap count as a
parameter in place of the package constant. The FFT core
holds its 128-point temporal pipeline at P = 8, and a shorter FFT needs the
FFT length as a parameter. The coefficient generator, the adaptation, the
phase stage, the Farrow interpolator and the timing detector must be split
further before layout.

15.10.3 Results
===============

The units of about 40,000 cells or fewer at P = 8, and the monitors
(47,244), are laid out one at a time with ``make pnr``. The table gives the
result of each unit that passes, on the RTL of this release. Slack is that
of the worst path of each check at each corner, and the die is square. Run
time is the wall time of the whole target on the shared build machine, and
memory is the peak of its largest step. Cells and registers are those of the
netlist that the layout starts from.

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
     - 7,527 (1,606)
     - 63.3, 37 %
     - +870.1 / +1,835.2
     - +28.9 / +20.2
     - 0, 0 of 11,231
     - proved
     - 3.1 min, 426 MB
   * - Output port (``out``)
     - 14,458 (6,346), 8 macros
     - 110.1, 34 %
     - +1,874.3 / +2,167.1
     - +37.6 / +12.1
     - 0, 0 of 19,912
     - proved
     - 3.1 min, 470 MB
   * - Demapper slot (``demap_slice``)
     - 7,495 (1,281)
     - 65.4, 32 %
     - +742.5 / +1,609.3
     - +35.8 / +15.8
     - 0, 0 of 9,633
     - proved
     - 3.1 min, 420 MB
   * - Monitors (``mon``)
     - 46,810 (9,492), 8 macros
     - 341.1, 31 %
     - +587.1 / +1,574.1
     - +41.0 / +12.8
     - 0, 0 of 64,771
     - proved
     - 29.1 min, 1863 MB
   * - Front-end DC (``fe_dc``)
     - 1,607 (440)
     - 34.2, 36 %
     - +1,075.6 / +1,982.2
     - +21.5 / +26.4
     - 0, 0 of 2,702
     - proved
     - 2.8 min, 388 MB
   * - Front-end power (``fe_power``)
     - 3,956 (1,023)
     - 50.2, 33 %
     - +1,472.5 / +2,064.2
     - +24.7 / +19.1
     - 0, 0 of 5,431
     - proved
     - 4.0 min, 398 MB
   * - AGC (``fe_agc``)
     - 17,480 (2,110)
     - 96.1, 32 %
     - +521.2 / +1,512.3
     - +56.4 / +23.4
     - 0, 0 of 23,320
     - proved
     - 3.8 min, 761 MB
   * - Gram-Schmidt (``fe_gsop``)
     - 24,461 (4,064)
     - 116.1, 34 %
     - +722.5 / +1,609.4
     - +36.8 / +10.8
     - 0, 0 of 34,820
     - proved
     - 4.1 min, 970 MB
   * - Elastic stage (``tr_elastic``)
     - 3,507 (933)
     - 46.2, 43 %
     - +2,055.1 / +2,216.6
     - +20.7 / +21.2
     - 0, 0 of 7,005
     - proved
     - 4.9 min, 406 MB
   * - Detector adder tree (``tr_tree``)
     - 1,052 (411)
     - 29.7, 38 %
     - +1,322.8 / +1,882.8
     - +9.9 / +18.0
     - 0, 0 of 2,186
     - proved
     - 3.7 min, 385 MB
   * - Complex multiplier (``cdc_cmul``)
     - 1,865 (160)
     - 34.6, 33 %
     - +479.9 / +1,474.3
     - +43.2 / +42.7
     - 0, 0 of 2,624
     - proved
     - 2.7 min, 390 MB
   * - CORDIC (``carrier_cordic``)
     - 2,951 (849)
     - 45.7, 32 %
     - +1,657.8 / +2,191.4
     - +32.2 / +17.9
     - 0, 0 of 3,837
     - proved
     - 3.4 min, 392 MB
   * - Rotator (``carrier_rotate``)
     - 2,278 (298)
     - 36.5, 33 %
     - +1,080.6 / +2,080.2
     - +34.6 / +20.3
     - 0, 0 of 2,911
     - proved
     - 4.9 min, 392 MB
   * - Front-end skew (``fe_skew``)
     - 27,620 (4,978)
     - 125.5, 33 %
     - +1,043.5 / +1,763.8
     - +45.0 / +19.6
     - 0, 0 of 37,863
     - proved
     - 24.3 min, 683 MB

Every unit in the table has all of its signal nets routed, no route DRC
violation, no negative setup or hold slack at either corner and its routed
netlist proved equal to its RTL.

The worst setup path at the slow corner is in most units a port or a
register that feeds a product or an adder chain: the sequencer's chain from
``judge_estimates_r`` to ``allowed_r`` in the control unit, the tap-analysis
product (``mstep_d1_r`` to ``mul_r``) in the monitors, and the input ports
that feed the products of the AGC, the Gram-Schmidt stage, the complex
multiplier and the demapper slot. Hold is closest at the fast
corner, on paths into the write pins of the RAM macros (output port,
monitors) and from input ports, which have a minimum delay of 50 ps.

The table lists the units of about 40,000 cells or fewer that have no passing
layout, with the reason.

======================  ==========  ===============================================
Unit                    Cells       Result at P = 8
======================  ==========  ===============================================
Deframer                7,906       routed with no DRC violation and setup met
(``cdc_deframer``)                  (+1,348.2 ps WC), but hold missed by 133.7 ps
                                    at WC (``i_start`` to ``running_r``) and by
                                    74.6 ps at BC (``i_y`` to the write data of a
                                    register file)
Framer                  907         3,672 route DRC violations at a core
(``cdc_framer``)                    utilization of 30 %, and 3,398 at 15 %
                                    (2,492 of them on M4, the pin layer of its
                                    20 register files, and 1,564 with a supply
                                    net)
Frame sync              85,000      556 route DRC violations at a core
(``fs``)                            utilization of 33 % (431 on M4, 401 with a
                                    supply net, 5 shorts), after which the
                                    extraction refused 10 nets that touch
                                    another, so neither timing nor equivalence
                                    was reached
======================  ==========  ===============================================

The deframer writes its input bus straight into 20 register files, whose clock
pins are about 120 ps after the clock port at the fast corner, so every bit of
the bus needs hold buffers. The flow's hold repair found 1,348 endpoints that
missed hold and stopped at its limit of 3,153 buffers before all were met. A
trial with a second repair after the clock tree, which allowed 60 % of the
instances as buffers, ran out of buffers as well and was dropped. A register
stage on the write data in the RTL would remove these paths.

The layout synthesis counts tables of constants against its limit of 4,096
bits on an array, which the synthesis of section 15.9 does not. The sine
table of ``gsv_carrier_sincos`` (6,656 bits) and the tap table of
``gsv_fe_skew`` (64 phases of eight 12-bit taps) are therefore read as two
constant halves, selected by the top address bit in front of the register
that already took the read. Outputs and latency are unchanged, and the
carrier and front-end unit tests at P = 16 pass on the split tables.

Laid out whole, the frequency estimator and the phase stage are far over the
guide of 40,000 cells. The table gives their counts, which are the sums of
the runs of section 15.10.2 with each CORDIC and rotator counted once per
instance. Laid out by unit, they need abstracts of the CORDIC and the
rotator, which the flow does not build yet.

======================  ==========  ===============================================
Unit                    Cells       Content at P = 8
======================  ==========  ===============================================
Frequency estimator     128,618     41,883 of its own, 19 CORDICs and 9 rotators
(``foe``)
Phase stage             214,360     100,177 of its own, 27 CORDICs and 9 rotators
(``cpe_pol``)
======================  ==========  ===============================================

Most of the framer's violations are on M4, the pin layer of its register
files, and nearly half involve a supply net. A sparser core did not clear
them, and their cause is not found yet. Frame sync, with its 9 RAM macros,
fails in the same way. Its layout netlist holds 85,000 cells, against the
59,563 of section 15.10.2, which were counted before the header correlators
moved into a module of their own. A split into the search with its header
correlators and the rest has not been tried, and would not by itself remove
the violations at the macros.

The tops of the demapper, front end, timing recovery and compensator keep
their slot modules as black boxes, and the flow does not yet build the
abstracts that their layout needs, so they are not laid out.

15.10.4 Gate-level run
======================

``make gate`` synthesizes the control unit at P = 16 with the layout
settings, as ``make pnr`` does, and runs ``top_clean`` with that netlist in
place of the control RTL. The cells are simulated by their ASAP7 models at
zero delay. The netlist starts from X, while the other units start from a
random two-state value as in the RTL runs. The netlist keeps the port names
of ``gsv_ctrl``, and its struct ports become vectors of the same width, so
the testbench connects to it unchanged. The run is outside CI.

A checker (``dv/tb/tb_ctrl_known.sv``) is bound to every output of
``gsv_ctrl``. It asserts that no bit is X or Z at any clock edge from the
second edge after the reset is first sampled asserted, and it fails the run
when the reset was never seen. The run passes only when no assertion fails
and the case passes its own checks, which are those of the RTL run: lock
within the budget and decode within the model bound. A checker fed with an
output register that has no reset failed at the second edge, as intended.

The table gives the result of the last run.

=======================  =====================================================
Item                     Result
=======================  =====================================================
Netlist                  7,539 cells, 1,607 registers
Outputs known            all 20 outputs at each of 11,779 edges, from the
                         second edge after reset
Acquisition              LOCKED after 101,056 symbols per polarization, as in
                         the RTL run of ``top_clean``
Decode                   no bit error in 483,840 bits (model: none)
Run time                 8.0 min for ``make gate`` on the shared build
                         machine
=======================  =====================================================
