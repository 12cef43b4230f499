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
     - 7 s, fails (KNOWN, 15.8.3)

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
third kinds (the elastic stage is of the third), and the proof holds for every
mix of those two. With shifting stages allowed, the proof fails. A shifting
stage can carry the old tag through the soft reset between cleared stages, so
the tail shows the old tag and then a cleared zero that equals the new tag.
Drain detection then ends the commit while valid beats of the old set are
still in the line, and the next generation writes their bank. Every unit must
therefore clear its sideband tag in the soft reset, as all do now. The failing
case is kept as formal_commit_shift_stages.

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

``make coverage`` runs every GATE line of the unit ``tests.txt`` files with
``GSV_COVERAGE`` set to a build folder. The simulation wrapper then builds the
testbench in Verilator with line, branch and user coverage and assertions on,
runs it with the same plusargs and seed, and keeps one coverage file per run.
The files are merged and counted per source line and per branch arm over all
instances, for the RTL under ``rtl/`` only. Proof lines and P = 128 lines are
skipped, so the figures are for the regression size P = 16.
``dv/coverage/exclusions.txt`` lists what is left out, each with its reason.

15.8.6 Coverage results
=======================

The table gives the figures of the last ``make coverage`` run, which was
stopped before every unit had built. Forty unit tests ran under Verilator and
passed, and the nine frame-sync tests did not build. A unit is met only when
both its line and its branch figure reach 90 percent, and an unmeasured unit
counts as missed, so the run as a whole misses the target.

.. list-table::
   :header-rows: 1
   :widths: 14 16 10 16 10 34

   * - Unit
     - Lines
     - Line %
     - Branches
     - Branch %
     - Note
   * - back
     - 187 of 187
     - 100.0
     - 77 of 78
     - 98.7
     - demapper and output port only, frame sync and monitors not measured
   * - carrier
     - 399 of 402
     - 99.3
     - 200 of 206
     - 97.1
     - met
   * - common
     - 32 of 32
     - 100.0
     - 26 of 26
     - 100.0
     - met, reached through the cell testbenches at one size each
   * - ctrl
     - 405 of 405
     - 100.0
     - 128 of 130
     - 98.5
     - met
   * - cdc
     - none
     -
     - none
     -
     - not measured, its models had not built after 7 minutes
   * - fe, mimo
     - none
     -
     - none
     -
     - not measured, their models had not built after 12 minutes
   * - tr
     - none
     -
     - none
     -
     - not measured, not reached before the run was stopped
   * - top
     - none
     -
     - none
     -
     - not measured, no unit test instantiates it

The frame-sync testbench (``tb_fs``) does not build under Verilator with
coverage on. The Verilator process grows past 17 GB while it elaborates the
header correlator and is killed on a 24 GB build machine, so none of the nine
frame-sync tests ran. The measured RTL contains no cover statements, so there
are no user cover points to report yet. The per-file figures and the missed
lines are written to ``build/signoff/coverage/files.txt``.
