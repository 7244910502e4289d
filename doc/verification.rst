Verification
============

The testbench is SystemVerilog under Verilator with one C reference model
behind DPI-C. The model holds the contents and faults of every physical array,
predicts the failure records of a March from the specification, solves
fault maps exhaustively and runs the bitmap-sizing sweep. It and the tests
were written from ``doc/interface.rst`` and ``doc/architecture.rst``. Where a
test and the design disagree, the specification decides which is fixed.

Every test is self-checking, runs on a fixed seed from a random initial state
(``+verilator+rand+reset+2``) with assertions on, and prints one
``TEST PASSED`` or ``TEST FAILED`` line. A watchdog fails a run that hangs.
It counts cycles in most benches and simulated time in the collar, lane,
walker and TAP benches. The repair-rate bench has none and bounds each wait
for an analysis instead. ``make test`` builds every bench, runs every listed test and
ends with the tally.

A test passes only with no error and at least one check of its own. Every
comparison is counted by kind, and the counts are printed before the verdict.
The checks of the test are those its body makes, such as register reads
against expected values, data read back against the home-node model and
records against the C model's predictions. The cycle monitors and the bench's
access tasks compare in every cycle or access whatever the test does, so their
checks are shown apart and never satisfy the rule. An error response that the
test did not ask for is such an access check. A test that ends with no error
and no check of its own fails with "nothing checked". The unit benches apply
the same rule through ``dv/tb/abr_verdict.svh``. The chain, TAP, engine, ECC
log, register, lane, fuse, Vmin and ROM and CAM benches count their monitor
checks apart, and the TAP and register benches their access-task checks as
well.

Thirteen ECC log unit tests had only scenario checks on the model. Their
helpers now also check the design's entry state, entry count and
``ECC_COUNT0.DROPPED`` as the specification gives them, and the random test
ends by reading every entry back against the model. The functional traffic
test ``repair_fn_traffic`` checked only that the monitor had seen enough reads,
so it now reads back every word the traffic wrote.

We checked the rule on a scratch copy in which seven test bodies kept their
stimulus and skipped their comparisons. Each failed with "nothing checked":

.. list-table::
   :header-rows: 1

   * - Test
     - Checks of the test
     - Access-task checks
     - Monitor checks
   * - ``regs_stop_idle``
     - 0
     - 41
     - 9,729
   * - ``spec_run_no_memories``
     - 0
     - 90
     - 9,888
   * - ``repair_fn_traffic``
     - 0
     - 3
     - 53,088
   * - ``chain_unit_readout``
     - 0
     - not counted
     - 3,840
   * - ``tap_unit_idcode``
     - 0
     - 226
     - 108
   * - ``regs_commands``
     - 0
     - 20
     - 300
   * - ``ecclog_confirm``
     - 0
     - not counted
     - 1,612

Unchanged, the 224 top-level tests and every unit bench pass under the rule.

Each list in ``dv/tests/top`` is a family of top-level tests. The families
share one build of the default design (``top``), in which every family's
dispatch task runs in a process of its own and is asked in turn for the test.
Verilator inlines every task into the process that calls it, so each family
becomes one large generated function, and with a process per family these
land in separate files that compile in parallel. A list line may carry
``-G`` parameters, and each set of them is a further build of the family that
uses it (the build options, one lane, four lanes and the short analysis
deadline), which calls only that
family's dispatch. The single-lane build without the optional units is the
``minimal`` family, which runs a selection of the March, register, repair and
group tests on that build under names of its own (``minimal_*``). A run of
``scripts/run_tests.py`` with ``--only`` or ``--bench top_<family>`` builds
each family it reaches alone, which is
quicker for a local run, and ``make mutants`` builds a top-level test the
same way.

Generated files over 4 MB hold test processes and are compiled without
optimization, and so are the files of code that runs once (construction and
the registration of the coverage points, which alone took GCC over ten
minutes at ``-O1``). The rest is compiled at ``-O1``. The tests run about as
fast as with every file at ``-O1`` (``fuse_round_trip`` took 87.5 s against
84.2 s of CPU time on the same machine). With the coverage counters the
shared build took 11 minutes of CPU time (101 s in Verilator and 562 s in
GCC, the largest file 65 s), each build of a parameter set about 6 minutes,
and the whole of ``make test`` 90 minutes.

A build of one family skips Verilator's gate pass (``-fno-gate``). On the
``ecc`` family's build without the option that pass took 822 of the 870 s
of Verilation, and without it Verilator took 35 s of CPU time instead of
426 s. The generated C++ grows by up to 15%, which costs the build of one
option about 20 s of CPU time, and the tests run as fast (the 18 ``minimal``
tests took 72.7 s of CPU time, 76.6 s with the pass). The shared build keeps
the pass, since most tests run on it. These figures were taken at the commit
before the Vmin sweep, on a machine shared with other builds.

CI time
-------

``make ci`` starts lint, elab and formal in three processes of their own,
each running one tool at a time, and runs test, coverage and mutants in turn
beside them, all at the normal priority. ``make test`` starts the top-level
builds first, since they take longest, and runs a bench's tests as soon as
its build ends. In a build, the tests of the random families (``eccrand``,
``vminrand``) are queued first, because they are among the longest runs and
one of them left for the end would hold the stage while cores stand idle.
``make mutants`` runs ``JOBS`` rows at once. The rows on a
top-level build and the rows expected to survive (a proof or a waiver, so
every test of the bench runs) start first, and the rows are reported in
table order.

With ccache on, as ``.ci/run`` sets it, a mutant's bench is built with the
flags of the test stage's build of the same bench, and ccache hashes paths
relative to the clone, so a mutant compiles only the generated files that
its line changes. Scheduler
mutant 29 changed 2 of the 79 files of ``top_options_HasDump0``, and its
build took 41 s of CPU time against 229 s for the clean build. Eight rows on
the engine, chain and analyzer benches took 258 s of CPU time, with 259 of
315 compilations served from the cache. This holds only while the mutant
leaves the model's class layout alone. Self-test mutant 38 on the shared
build changed 17 of its 91 files and the root header, so every file was
compiled again (689 s against 666 s clean). A top-level mutant is therefore
built with its family alone, as before, and without the counters where the
test stage makes no such build.

The times below are wall times of ``bash .ci/run`` on a clean clone with an
empty HOME on eight cores. The run before the change was made at the commit
before the Vmin sweep, beside other builds that ran at lower priority, and
ended "481 passed, 0 failed". Its stage ends are the modification times of
the stage outputs in the build folder. Lint, elab and formal then ran in
turn at low priority, and that chain ended last, 14 s after the mutants.
``make ci`` now prints the wall time of each stage on a ``TIME`` line.

The run after the change was made alone on the machine at commit 05ed152,
with 81 more results than the run before (the Vmin sweep's tests, cover
points and mutant rows among them) and one more top-level build
(``HasVmin=0``). It ended "556 passed, 6 failed": five top-level tests
(``eccrand_command``, ``eccrand_mixed``, ``eccrand_tag``, ``regs_access``
and ``tap_all_registers``) still expected the old quiesce rule or a settle
time-out exponent of 4, and the coverage stage failed for their missing data
files. The tests were brought in line with the specification after the run
and pass in their family builds; the whole run was not repeated. The test
stage grew by 341 s, most of it the larger shared top-level build (510 s
against 282 s) with the two Vmin families in it. The mutant stage ended on
row 58, whose mutant leaves the sequencer's bench waiting until its cycle
watchdog of 80 million cycles (about 340 s). The bench now stops every test
but the long time-out one at 8 million cycles.

The closing run was made the same way, alone on the machine, at commit
128a85e, after the watchdog change, the five test fixes, the random abandons,
the quiesce reset tests and mutant row 62. It ended "567 passed, 0 failed"
with exit 0 in 1,677 s (28.0 minutes), under the half hour. The mutant stage
fell to 507 s with the shorter watchdog, and the test stage grew by 117 s with
the new tests and the unit benches' counted checks.

With the ROM and CAM tests the first measured run, at commit d56516a, ended
"610 passed, 9 failed" in 3,470 s (57.8 minutes): test 2,250 s, coverage 9 s,
mutants 1,187 s, lint 568 s, elab 946 s and formal 50 s. Its failures were the
``FEATURE`` expectation of four option tests and others the run did not
print. The mutant stage then ran the six ROM and CAM rows on top-level
builds, which now run on the unit bench, and the builds without the later
options were three where one now serves.

The closing run of the ROM and CAM tests, at commit ffd5e4b, ended "647
passed, 0 failed" with exit 0 in 1,861 s (31.0 minutes), over the half hour.
The gate-level run took one core beside it for its first 20 minutes. The
register unit bench is on the critical path of both long stages. Its build
took 618 s and ended 32 s before the test stage, because the bench's whole
test process lands in one generated file of 65 MB that GCC compiles alone.
Its mutant row 31 took 528 s of the mutant stage, since the mutant changes
that file and misses the compiler cache. We tried asking the tests from ten
processes, three each, as the top-level bench does by family. The largest
file was still 20 MB and the build took 830 s, so the change was not kept.

The run with the reset and crossing fixes, at commit 9f1a44b on a clean clone
with an empty HOME, ended "657 passed, 0 failed" with exit 0 in 2,236 s (37.3
minutes). The gate-level run took one core beside it for its first 12
minutes. The test stage took 1,307 s, with the register unit bench's build
again the longest, and the mutant stage 919 s.

The run with the group edges test and the shared reset window of the array
models, at commit 9d34f03 on a clean clone with an empty HOME and nothing
else on the machine, ended "658 passed, 0 failed" with exit 0 in 2,200 s
(36.7 minutes).

.. list-table::
   :header-rows: 1

   * - Stage
     - Before
     - After
     - Closing run
     - ROM and CAM tests
     - Reset and crossing fixes
     - Group edges test
   * - test
     - 706 s
     - 1,047 s
     - 1,164 s
     - 1,120 s
     - 1,307 s
     - 1,413 s
   * - coverage
     - 3 s
     - 4 s
     - 5 s
     - 5 s
     - 6 s
     - 5 s
   * - mutants
     - 1,026 s
     - 782 s
     - 507 s
     - 731 s
     - 919 s
     - 782 s
   * - lint
     - 696 s
     - 374 s
     - 368 s
     - 225 s
     - 193 s
     - 217 s
   * - elab
     - 942 s
     - 504 s
     - 539 s
     - 359 s
     - 275 s
     - 317 s
   * - formal
     - 111 s
     - 40 s
     - 42 s
     - 28 s
     - 25 s
     - 27 s
   * - whole run
     - 1,749 s (29.2 minutes)
     - 1,833 s (30.6 minutes)
     - 1,677 s (28.0 minutes)
     - 1,861 s (31.0 minutes)
     - 2,236 s (37.3 minutes)
     - 2,200 s (36.7 minutes)

Benches
-------

.. list-table::
   :header-rows: 1

   * - Bench
     - Top
     - Scope
   * - Top level
     - ``dv/tb/abr_tb.sv``
     - The whole subsystem with the 48 array models, APB master, fuse macro
       model, home-node model (quiesce and functional traffic with a shadow
       copy), supply regulator model, record monitor at the lane record
       interface, monitor of the self-test outcome against the rise of
       ``ready_o``
   * - Repair rate
     - ``dv/tests/rate/abr_rate_tb.sv``
     - One local analyzer fed 10,000 clustered fault maps per shape, and four
       analyzer slots with the group allocator fed 10,000 maps of whole tag
       groups, checked against the exhaustive local and group solvers
   * - Analyzer
     - ``dv/tests/unit/analyzer/abr_analyzer_tb.sv``
     - Directed and random cases of the merge pipeline, spare defects and the
       search, and the failure-collection unit
   * - March engine
     - ``dv/tests/unit/engine/abr_engine_tb.sv``
     - Command stream against a generator written from the specification, with
       the engine on the last of four fetch ports of the microcode store and
       the register address changing at random to take its turns
   * - Collar
     - ``dv/tests/unit/collar/abr_collar_tb.sv``
     - Steering, compare, repair and group registers with fused flags and
       marks, chain shifting, the repair bus, and a core reset that falls
       between clock edges during a write to a spare row
   * - Register block
     - ``dv/tests/unit/regs/abr_regs_tb.sv``
     - Every register, every error case, TAP port ordering
   * - TAP
     - ``dv/tests/unit/tap/abr_tap_tb.sv``
     - TAP controller and bridge driven at 50 MHz TCK against a 400 MHz
       register-block stand-in at a random clock phase
   * - Run-time repair sequencer
     - ``dv/tests/unit/eccseq/abr_eccseq_tb.sv``
     - Every output of ``abr_ecc_seq`` in every cycle against a cycle model
       written from the specification: the two-cycle grant and its losses,
       the 4,096-cycle quiesce time-out, stop against acknowledge, the launch,
       the lane's stop, step and end, and core resets in each step; directed
       tests and 40,000 random cycles within the input contract
   * - ECC log
     - ``dv/tests/unit/ecclog/abr_ecclog_tb.sv``
     - ``abr_ecc_log`` against the C log model, with the bench acting as
       register block, home node and repair owner (`ECC error log`_, 17 tests)
   * - Collar without copy path
     - ``dv/tests/unit/collar_nocopy/abr_collar_nocopy_tb.sv``
     - The collar bench's tests other than the copy tests, on collars built
       with ``HasCopy`` at 0 (9 tests)
   * - Repair chain
     - ``dv/tests/unit/chain/abr_chain_tb.sv``
     - ``abr_repair_chain`` on a 1,920-bit chain model with random images,
       ``CHAIN_DATA`` reads after random waits and the repair bus busy before
       a pass. Readouts, loads and abandoned passes are checked against the
       image written, the number of shifts, the bus lock, the zero fill and
       the rebroadcast (4 tests)
   * - Fuse controller
     - ``dv/tests/unit/fuse/abr_fuse_tb.sv``
     - ``abr_fuse_ctrl`` with a fuse macro model that can hold bits that never
       blow, and a spare table behind a repair bus model with the refusal
       rules of the repair registers. Store words come from an encoder and
       broadcast records from a power-up walk, both written from the
       specification in the bench: good and broken insertions, a full store,
       three program rounds, bits that fail to blow and core resets during a
       program command (6 tests)
   * - Lane
     - ``dv/tests/unit/lane/abr_lane_tb.sv``
     - One lane on a tracker group and a tag group of real collars over the C
       array model, with an ECC log feed model and the repair bus. Run-time
       repairs and Vmin level runs with stuck cells, defective spares and
       stops in each step. The spares sent, the steps, the migrated words,
       every logical cell and the contents of each new spare are checked
       against the cases worked from the specification, and a level run's
       passes, commands and status writes against the run settings (13 tests)
   * - Log walker
     - ``dv/tests/unit/walk/abr_walk_tb.sv``
     - ``abr_log_walk`` on every shape, its command in every cycle against
       command lists built in the bench from the walk programs (report, spare
       test and migration), with stops at chosen commands and a core reset in
       mid-walk (3 tests)
   * - Vmin sweep sequencer
     - ``dv/tests/unit/vmin/abr_vmin_tb.sv``
     - ``abr_vmin`` behind the top level's acknowledge synchronizer, with a
       regulator model and a scheduler model. Every output in every cycle
       against a cycle model written from the specification: level
       arithmetic, stops, supply losses and time-outs in every step, the
       supply-nominal status and core resets in each step. Directed tests and
       1.5 million random cycles (11 tests)
   * - ROM and CAM test unit
     - ``dv/tests/unit/romcam/abr_romcam_tb.sv``
     - ``abr_romcam`` with its two ROM collars, four CAM collars and their
       wrappers over the array models and the C ROM and CAM model, the bench
       acting as scheduler, register block and home node. The operation
       trace, every output in every cycle and the CAM contents against the
       model, for whole, stopped and reset runs, and 3,000 random runs
       (`Unit bench`_, 10 tests)
   * - Gate level
     - ``dv/gate/abr_gate_tb.sv``
     - The synthesized netlist of ``abr_top`` with the ASAP7 cell models, the
       fakeram7 models and a model of the CAM macro in Icarus, from unknown
       state (``make gate``, outside CI)

The analyzer and repair-rate benches instantiate ``abr_lane_analysis``, the
module in which the lane wires its four bitmap slots, the search and the
group allocator, so the benches and the lane share one wiring. The benches
clear, restart and commit every slot together, while the lane's control
restarts and commits only the slots of the current pass.

The fuse macro model in ``dv/tb/abr_fuse_macro.svh`` holds 128 words that
survive a core reset. It answers a read in the next cycle only and drives a
random word in every other cycle. It checks every program strobe against the
``FUSE_PULSE`` value the test wrote, with address and data stable, and flags a
strobe into a word that already holds blown bits or one sent with no program
command. Tests can mark bits that never blow and can cut the core reset into
the middle of a chosen strobe, which then blows half of its bits. The C model
in ``dv/model/abr_fuse.c`` encodes and decodes insertions, walks a store as a
power-up does, predicts a program command bit for bit (header retries, verify,
marks and the append pointer) and builds the repair chain image of a spare
state.

The top-level bench watches the outcome of every power-on self-test. From a
core release with the strap set, held until the broadcast has ended, an APB
read of ``IST_STATUS`` before the first rise of ``ready_o`` must show neither
``SELFTEST_DONE`` nor ``SELFTEST_FAIL``, and one of ``IRQ_STATUS`` must not
show ``DONE``. From the rise on ``SELFTEST_DONE`` reads set, and a read of
``IRQ_STATUS`` in the cycle of the rise shows ``DONE``. ``irq_o`` is held to
the same rule while ``IRQ_ENABLE``, as written over APB since the release,
enables ``DONE`` alone or nothing. A TCK edge with TMS low may begin a TAP
write of ``IRQ_ENABLE`` that the bench does not see, so it ends the ``irq_o``
check until the next release. The reads and ``irq_o`` are sampled at the
falling clock edge, as the APB driver samples its response.

The SRAM, ROM and CAM array models watch their own pins across a core reset.
From each fall of ``rst_ni`` to the next rising edge of ``clk_i`` no enable,
write enable, row, address, column, write data, entry, valid bit or key may
move, and a move found in that window is an error of the test that names the
model, the pins and the time. The models learn the fall from
``dv/tb/abr_pin_watch_pkg.sv``, which the top-level bench drives and every
other bench leaves high. The power-up reset falls before the first edge and is
not judged. The home-node model of the bench follows the same reset rule. The
access that the macros sample at the first edge in reset is carried out, so a
write there updates the shadow copy and a read there must return zero. Later
accesses are dropped until the release. The bench leaves open an access
sampled while the synchronized release is in progress, and the tests that
write every cycle through a reset take it as dropped, because it was presented
while ``pready_o`` was low.

The gate-level bench takes its expected values from the specification and the
C model. ``dv/gate/abr_gate_fuse.c`` writes the fuse image with the model's
encoder and the spare state after the model's power-up walk. It solves the
bench's stuck bit with the model's local allocator, and from the repaired
state it builds the chain image, programs the store and walks it again. For
the run-time repair it feeds the bench's records to the log model, starts the
repair on the spare state of the second power-up, and lists every set of new
spares that the run-time repair model's check accepts with the fewest spares.
For a single cell of a tracker with every spare free these are local row 0 and
local column 0, since the specification leaves the choice free. For each it
writes the spares, the table, the counts and the causes after the end and
after the release. For the Vmin sweep it places one weak cell each in trackers
41 and 43 of the array model, on rows and bits that no spare serves, loads the
spares of trackers 41 to 43 from the second power-up and runs the sweep model
with the bench's settings. It writes the levels, ``VMIN_STATUS``, the
summaries, and ``VMIN_LOG`` and the ``MEM_STATUS`` state of trackers 40 to 43.
For the ROM and CAM tests it writes the two named ROM images of the ROM and
CAM model and places two of the model's faults: bit 13 of word 321 of ROM 1
read inverted, and bit 20 of entry 37 of CAM 3 stuck at 1. With every CAM
entry invalid, as the bench leaves them, it predicts a run of both ROMs and
then a run of CAMs 2 and 3. It writes ``RC_EN``, ``RC_STATUS``, ``RC_FIRST``,
``RC_COUNT``, ``RC_SIG0`` and ``RC_SIG1`` after each run, six ROM port reads
and the match vector of a search of zero in each CAM after the runs.

Icarus has no DPI, so the ROM and CAM array models of the RTL testbench
cannot run on the netlist. The bench loads the ROM images into the two
fakeram7_256x256 macros before the reset, four words to a row as the ROM
wrapper places them. The ROM fault is a stored bit inverted in the macro,
which reads exactly as the model's inverted cell because the ROM is never
written. The CAM macro is ``dv/gate/abr_cam_macro_model.v``, a plain-Verilog
model written from the macro behaviour in the specification (one-cycle read
and search, a search blind to the write of its own cycle, an invalid entry
never matching). Its fault hook holds one stuck storage or valid cell, one
stuck compare cell or one stuck match line, and the bench sets it from the
model's fault. An unknown enable makes the read word or the match vector
unknown, and an unknown write makes the entries it could reach unknown.
``dv/gate/gate_rams.py`` finds the ROM and CAM macros of the netlist by their
generate loops and writes the bench's access to them.

The bench checks in this order:

* every control output known in reset and at every falling edge after the
  release
* the power-up from the image, the registers after it, and every spare of the
  image by ``REP_SEL`` query
* IDCODE through the TAP
* March C- on four trackers while a REGACC scan reads ``FUSE_STATUS`` through
  the TAP, then a stuck bit placed in one macro cell, March C- in
  repair mode, the new spare as the model allocates it, and a retest
* a chain readout over ``CHAIN_DATA``, each word against the model's image
  under its mask (the fused flag and address of a free spare have no reset,
  so those bits may read unknown)
* a fuse programming with a short strobe, with ``FUSE_STATUS``, the strobe
  count and width and the whole store against the model's
* a second core reset with the stuck bit in place, with ``FUSE_STATUS`` and
  every spare after the walk, the stuck bit repaired at the functional port,
  and a March C- retest that passes
* a run-time repair: the stuck bit is moved under a known word of tracker 40,
  two corrected records leave its entry counting at a threshold of 3, the
  third confirms it, and ``ECC_CTRL.AUTO`` starts the repair, which the bench
  acknowledges one cycle after the request. A record for tracker 41 during the
  repair must be dropped, ``CMD.START`` refused and ``ECC_STATUS`` busy on
  group 10. After the interrupt the bench checks one quiesce request,
  ``ecc_ready_o`` high and every control output known throughout, the new
  spare against the model's outcomes by ``REP_SEL`` query, every other spare
  unchanged, the eight entries, the counts, ``ECC_MEM`` and the causes against
  that outcome, the run results unchanged, and the words of the row and of
  another row as written (the stuck bit copied as it was read). A corrected
  write then reads back through the new spare, and ``ECC_CMD.RELEASE`` frees
  the scrub-pending entry
* a Vmin sweep of trackers 41 to 43 under a checkerboard, ``FIRST`` 40,
  ``LAST`` 20, ``STEP`` 10 and ``TIMEOUT`` 7, started under the quiesce. The
  bench's regulator samples the level at the rising request, raises the
  acknowledge 24 cycles later and drops it 12 cycles after the request falls.
  A bench hook on the macro's read data makes each weak cell read a fixed
  value while the regulator's level is below its threshold (25 in tracker 41,
  45 in tracker 43), and the hook is checked at the functional port first.
  After the interrupt the bench checks ``VMIN_STATUS``, ``IRQ_STATUS``, the
  summaries, ``VMIN_LOG`` and ``MEM_STATUS`` against the model, the levels
  requested, a stable level while the request is high, no rise with the
  acknowledge high or within 19 cycles of the last fall, and a nominal supply
  at the end
* the ROM and CAM tests: the model's ROM port reads (the faulty word among
  them) and a held read word, every CAM entry written invalid at the port
  with no match on a search of zero, and a valid and an invalid write each
  seen by the next search. Then a run of ROMs 0 and 1 and a run of CAMs 2 and
  3, each with ``MEM_EN`` zero, against the model's six registers, and a
  search of zero in every CAM after the runs

The dump, the self-test and the in-system test do not run on the netlist.

``make gate`` ran this bench on the netlist of the present RTL with the Vmin
sweep (``make synth``): 299 passed, 0 failed in 28,274 cycles, 35 minutes in
Icarus beside layout runs with a peak of 2.5 GB. The model's outcome that the
netlist took is local column 0 at bit 61 of tracker 40. The run-time repair
held ``quiesce_req_o`` for 2,313 cycles, and ``quiesce_req_o`` rose 2 cycles
after the write of ``ECC_CTRL.AUTO``. The sweep took 3,551 cycles for its
three levels, and the request stayed low for at least 20 cycles between
levels. The first run on this netlist failed one check, ``FEATURE``, because
the bench left out ``FEATURE.VMIN`` from its expected value. The expectation
was corrected and the run repeated.

``make gate`` ran again on the netlist of the closing synthesis of the ROM
and CAM tests (commit ec489bd): 335 passed, 0 failed in 36,066 cycles, 40
minutes in Icarus beside the CI run. The run of both ROMs took 4,118 cycles
and found the inverted bit of ROM 1, and the run of CAMs 2 and 3 took 3,420
cycles and found the stuck cell of CAM 3, each with the six registers the
model predicted. The other parts gave the same cycle counts as above.

``make gate`` ran again on the netlist of the closing synthesis of the reset
and crossing fixes (commit a4710aa): 335 passed, 0 failed in 36,066 cycles,
42 minutes in Icarus beside two unit layouts and the CI run, with the same
cycle counts in every part as the run before. The gate-level bench does not
cut a core reset into a macro access or stop a self-test before the
broadcast ends, so the macro reset and the held stop are run on the netlist
only as far as every power-up and reset of the bench goes through them.

The gate-level sweep covers only the done outcome. Stops, supply losses,
time-outs and a withdrawn request run in the RTL benches alone.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Figure
     - Measured by
   * - Repair rate
     - at least 98% of the maps the exhaustive solver repairs, no repair that
       leaves a faulty cell uncovered
     - ``make test`` (``rate_tag_local``, ``rate_dbuf``, ``rate_trk``,
       ``rate_tag_group``)
   * - Analysis time
     - solution within 2,000 cycles of the last element
     - ``make test`` (worst case printed by the rate tests)
   * - Bitmap depth
     - smallest depth reaching the repair-rate target on every shape
     - ``make sweep``
   * - Power-up
     - fuse read, decode and broadcast within 8,000 cycles of reset release
     - ``make test`` (``fuse_powerup_full`` prints the cycles for a full store
       of the largest record mix)
   * - Area
     - under 4% of the served macro area at bit density
     - ``make synth``
   * - Core clock
     - 400 MHz at the ASAP7 slow corner
     - ``make synth``
   * - Coverage
     - at least 90% of the RTL's lines and of its branches, every cover point
       of the test plan hit
     - ``make coverage`` after ``make test``

Test plan
---------

Cover points are the cases each test must reach.

.. list-table::
   :header-rows: 1

   * - Area
     - Cover points
     - Tests
   * - Fault detection
     - stuck-at, transition, coupling (inversion, idempotent, state) and
       address-decoder faults in every shape, in normal cells, spare rows and
       spare column slots, for every built-in algorithm, both orders, with and
       without complement, several backgrounds; records equal to the C
       prediction
     - ``march_cm_*``, ``march_ss_*``, ``march_chk_*``, ``march_ret_*``,
       ``march_all_mems``
   * - March control
     - programmed algorithm, retention pause length, stop at an element
       boundary, stop during the reports that open a group, a paused first
       element after the reports, hold, all four memories of a group failing
       in one cycle
     - ``march_program``, ``march_retention_pause``, ``march_stop``,
       ``march_stop_reports``, ``march_same_cycle``, ``engine_*``
   * - Steering
     - rows on spare rows and bits on spare columns seen at their logical
       address, functional data kept through repairs
     - ``march_steering``, ``repair_fn_traffic``, ``repair_rep_wr_traffic``,
       ``collar_*``
   * - Core reset at the macros
     - ``rst_ni`` falling 0.4 of a period after an edge while each collar takes
       a functional write to a row on a local spare row, and on a global row
       of the tag bank's group. The macro pins hold until the next edge, which
       stores the word, accesses in reset reach no macro, and after the
       release the spares are free and every other cell of the array holds
       what it held before
     - ``collar_reset_write``, ``collar_nocopy_reset_write``
   * - Repair flow
     - zero failures on retest after repair on all 48 memories, defective
       spare row and spare column slot, early verdict, budgets 1, 3, 4 and a
       change in mid-run, a fault that appears in the retest and takes a
       second repair pass, a stop while the records drain and in mid-analysis
     - ``repair_*``
   * - Analysis
     - back-to-back records on different rows, bit-line faults in both
       orders, three failing words on one tag word line, bitmap overflow,
       spare defects, retest analysis, analysis deadline
     - analyzer bench, ``rate_*``
   * - Analysis
     - a failing spare row kept through a restart only when a spare column
       in use for the block (local, common 0 or common 1) serves its bit, and
       rejected for a column on another bit or another block
     - ``restart_spare_row_kept``
   * - Registers
     - every reset value and access, every error case, first access after
       reset, reset under traffic, start gating by broadcast and quiesce,
       ``FUSE_STATUS.REFUSED`` set by refused program commands over APB and
       the TAP and in the build without fuse programming, kept by writes
       without ``PROGRAM`` and cleared by an accepted command and by reset,
       ``REP_STATUS.FUSED`` for fused and free spares
     - ``regs_*``
   * - TAP
     - Capture-IR value, IR and IDCODE lengths, IDCODE after ``trst_ni``, the
       five-TMS reset and its code, BYPASS for every unused code, register
       write and read, refused accesses, a repair-chain load through
       ``CHAIN_DATA``, completion bound, busy capture with
       the request dropped, polling, ``tdo_o`` timing, ``trst_ni`` and the
       five-TMS reset in mid-access, ``rst_ni`` pulses in mid-access, an
       access while ``rst_ni`` is low, launches on the edges after ``rst_ni``
       rises, instruction and data scans paused in Pause-IR and Pause-DR and
       resumed through Exit2 to Shift and to Update
     - ``tap_*``
   * - Fuse store
     - round trip across three insertions with lane repairs and a new fault
       on a used spare, reset during header, payload and trailer programming,
       a header bit and a payload bit that fail to blow, no room left, program
       command refused while busy (``FUSE_STATUS.REFUSED`` set, store
       unchanged, cleared by the next accepted command), power-up target on a
       full store; every store word and strobe against the C model's
       encoding, the enable and ``REP_STATUS.FUSED`` of every spare against
       the C model's spare state, a programmed spare read as fused and a
       spare enabled over ``REP_WR`` as not fused, the same power-up walk of
       a full store and of a store with skipped words in the builds without
       fuse programming, where a program command blows nothing
     - ``fuse_*``, ``opt_no_fuseprog_powerup``, ``opt_minimal_powerup``
   * - Repair chain
     - readout equal to the C model's image and leaving the state unchanged,
       readout word left unread (an early one and the last), load steering
       functional data, load
       abandoned after 20 words, chain request refused while busy or while
       the home node runs unquiesced
     - ``chain_*``
   * - Leaving quiesce
     - ``CHAIN_CTRL`` readout and load, ``REP_WR``, ``REP_SEL``,
       ``CMD.START`` and ``DUMP_CTRL.START`` written while ``quiesce_req_o``
       is low and ``quiesce_ack_i`` still high, in a window of a few cycles
       and in a long one, and a readout in the first cycle after the
       acknowledge falls. Every one is refused with ``STATUS.OPEN`` low and
       starts no chain operation, record, run or array access. The same
       readout and record write are taken with request and acknowledge both
       high.
     - ``spec_quiesce_leave``
   * - Quiesce re-request
     - ``CTRL.SWQ`` set again while the home node still holds the
       acknowledge of the last quiesce: ``STATUS.OPEN`` low and ``CMD.START``
       refused, with nothing started, until the acknowledge has fallen and
       risen again; the old acknowledge dropped at the edge that raises the
       new request and up to three edges either side, refused while low and
       granted once it is back
     - ``spec_quiesce_rerequest``, ``spec_quiesce_same_cycle``
   * - Quiesce through a core reset
     - the acknowledge of a granted quiesce held through a core reset, with
       ``CTRL.SWQ`` set by a write served in the first cycle after the
       release, a few cycles later or after the power-up broadcast.
       ``STATUS.OPEN`` stays low and ``CMD.START`` is refused before and
       after ``STATUS.LOADED``, with no array access, until the acknowledge
       has fallen and risen again. With the acknowledge low through the reset,
       ``STATUS.QACK`` reads 1 in the first cycle after the release and 0
       once the acknowledge is synchronized, and the first request is
       granted by the first acknowledge, whenever it is set.
     - ``spec_quiesce_reset_held``, ``spec_quiesce_reset_low``
   * - Core reset at the macro pins
     - ``rst_ni`` falling 0.4 of a cycle after a rising edge and 0.05 of a
       cycle before one: while the home node writes a tag row on local spare
       row 0 in every cycle, and a row on global row 0 with a common column
       serving one bit; in element 0 of March C- on a tag group and on a
       data-buffer group; in the migration of a run-time repair; in the
       writes of a CAM test in group 12. No pin of any array moves before
       the edge, ``pready_o`` and the read data fall with ``rst_ni``, the
       access or operation of the first edge in reset is carried out and no
       later one, every other physical word keeps its contents, the spare and
       main rows read back at the functional port, a write in the first cycle
       after the release is carried out, and the CAM operations and contents
       match the C model's sequence up to that edge
     - ``spec_reset_macro_local_row``, ``spec_reset_macro_global_row``,
       ``spec_reset_macro_march``, ``spec_reset_macro_copy``,
       ``spec_reset_macro_cam``
   * - Functional port at the edges of a group
     - tracker 43 read in every cycle across a March with writes, and written
       in the launch decision D, in D + 1, in the finish F and in F + 1 under
       a read-only March. Read data is the stored word up to D, zero from
       D + 1 to F and the March's word from F + 2, and only the writes in D
       and F + 1 are stored. D comes from the ``CMD.START`` access and the
       first array operation, F from the last operation plus 8 + A, from
       ``irq_o`` and from ``DONE1`` read in F and in F + 1.
     - ``spec_fn_group_edges``
   * - Group allocation
     - global rows only with the whole tag group in the run and live data
       kept in the other blocks, word line across four blocks on one global
       row, common columns, slot failures on a global word line with both
       common columns needed, re-repair of a used global row and common
       column, four blocks failing in every cycle of an element with records
       equal to the C prediction, analysis deadline, early verdict with must-repair
       lines of the other kind; outcomes from the exhaustive group solver
     - ``group_*`` (top level), analyzer bench ``group_*``,
       ``early_other_kind``, ``rate_tag_group``
   * - Group allocation
     - random tag groups with shared word lines, bit lines, defective common
       slots, spares in use and partial runs, each repair checked by the C
       group solver; leftover global rows as extra rows of one or two blocks;
       common columns swapped for a defective slot and refused when both
       blocks lose slot 0; every line choice tried before a verdict and a
       later choice taken when the first fails; a direct read of a global row
       failing at a logical bit and at a slot only; back-to-back analyses
       with commits and re-repair by the next global row and common column;
       data-buffer and tracker groups searched slot by slot with slots left
       out and the deadline reached in a search; a one-block run under the
       cap; tag groups on a one-lane build
     - analyzer bench ``group_random``, ``group_extra_rows``,
       ``group_common_slots``, ``group_partial_commons``, ``group_no_fit``,
       ``group_choice_later``, ``group_bad_global_row``,
       ``group_retest_reuse``, ``group_local_slots``; top level
       ``group_cap_one_block``, ``group_one_lane_*``
   * - Flow edges
     - failures that appear only on a retest with one to three repair passes
       (the self-test's three passes too), a tag group in budget passes with
       a global row, a second repair pass of one tag block without global
       rows, an early verdict in one tag block, launches of partly enabled
       groups, four lanes, status and summaries over runs without a reset, a
       run with no memory, stops in a pause, in the last element and across a
       launch, settings written in mid-run, the functional port of a memory
       under test, self-test stopped and reset, dump FIFO depth, words left
       after a dump, dump stopped and reset, in-system test with ``CTRL.SWQ``
       held and with either reset, commands refused during a dump and an
       in-system test, fuse programming with the home node running, an
       insertion that fills the store exactly, one- and two-cycle strobes,
       ``POWERUP_CYCLES`` after chain operations, a chain image loaded with
       fused flags and then programmed, absent spares in ``REP_STATUS``,
       steering priority of rows and columns at the functional port, an
       interrupt cause cleared in the cycle it arrives, the in-system
       acknowledge swept against ``CMD.STOP``, a ``DUMP_DATA`` read over the
       TAP cut by ``trst_ni``
     - ``spec_*``
   * - Self-test stop before the broadcast
     - ``CMD.STOP`` with the strap set, written as soon as the register block
       answers after a core reset with a blank store and with the C model's
       full store, half way through the full store's broadcast and 4, 3, 2, 1
       and 0 cycles before ``repair_loaded_o`` rises. No ``IST_STATUS`` or
       ``IRQ_STATUS`` read before the rise of ``ready_o`` shows
       ``SELFTEST_DONE``, ``SELFTEST_FAIL`` or ``DONE``, every read from the
       rise on shows all three, and ``irq_o`` with ``DONE`` enabled rises in
       the cycle ``ready_o`` rises. Each stop is repeated with the reads
       moved by one cycle at a time, so that both registers are read in the
       cycle before the rise and in the cycle of the rise. A stop at least
       two cycles before the broadcast ends tests no memory, ROM or CAM and
       leaves the full store's broadcast whole.
     - ``spec_selftest_stop_broadcast_blank``,
       ``spec_selftest_stop_broadcast_full``
   * - Run-time repair
     - a repeated cell error, an uncorrectable word and a bit line in every
       shape, a single record below the threshold, a full table with
       replacement and drops, a fault on a spare row in use, a tag word line
       in four blocks, a common column, the scrub and release of findings 24
       to 27, every refused start command, the quiesce time-out, a core
       reset and ``CMD.STOP`` in every step, a falling acknowledge, fuse
       programming and power-up of run-time repairs, the build without the
       option
     - ``ecc_*``
   * - Run-time repair
     - random ECC log records over four test groups (hot cells and words on
       shared word lines and bits, cold locations, records out of range),
       random thresholds, ``AUTO`` on and off, logging off, repair, release,
       unblock and clear commands, spares in use from ``REP_WR`` and from
       earlier repairs, spare defects in spare rows and column slots,
       repairs abandoned by the quiesce time-out and by ``CMD.STOP``, one
       memory steered out of row spares by words on distinct rows. Every
       entry, count, ``ECC_STATUS`` field, ``ECC_MEM`` of every memory and
       ECC cause against the C model, the new spares by ``REP_SEL`` query
       against the exhaustive solver with the spares in use and the spare
       defects, the written words read back after each repair, the time from
       the last log record to the solution
     - ``eccrand_mixed``, ``eccrand_command``, ``eccrand_tag``,
       ``model_ecc_repair``
   * - Vmin sweep
     - one weak cell in each shape; weak cells in a row and a bit that
       spares replace, in spare rows and columns in use (an overridden spare
       row too) and in unused spares; a tag group with a global row and a
       common column in use; a memory failing at the first level, every
       memory passing, an early end, a whole group failing in one cycle;
       steps that end with a borrow or exceed the range, first level equal
       to last; every refused setting and the whole-write rule; every
       request of the specification's table during a sweep and with the
       supply not nominal, and each accepted once it is; a run-time repair
       waiting for the sweep's end and for the supply; a budget below a
       group and one changed in mid-sweep; ``CMD.STOP`` in every step and
       over the TAP, the acknowledge falling in mid-run, both moved cycle
       by cycle across the commit; time-outs at the rise and the fall, a
       late answer at the response bound; a core reset in every step with
       an access in its first cycle and the self-test held; a TAP reset in
       mid-sweep; the build without the option. Every log entry, outcome,
       count, level, requested level and summary against the C sweep model
     - ``vmin_*``
   * - Vmin sweep
     - random weak-cell maps over all 48 memories (thresholds among and
       around the levels, either value, normal cells, spare rows and column
       slots in use and unused, rows and bits that a spare replaces), soft
       repairs of every kind over ``REP_WR`` with the refused ones, random
       ``MEM_EN``, levels, steps with and without a borrow, time-out, March
       C- and March SS, orders, backgrounds and budgets, random regulator
       delays, one early end per test; ``VMIN_STATUS``, every ``VMIN_LOG``
       entry and ``MEM_STATUS``, ``DONE`` and ``FAIL`` of the last level and
       the levels at the regulator port against the C sweep model, every
       spare unchanged by ``REP_SEL`` query, the cycles of each level and of
       a full sweep. About half the sweeps of the two abandon tests end by
       one random event at a random level: ``CMD.STOP`` in the request, the
       run, at its end or after the commit, an acknowledge that falls in the
       run or at its end, no acknowledge, or an acknowledge held past a
       small time-out after the fall. The test places the event and
       derives the committed levels from the regulator's stamps and the
       array activity, then checks the outcome, the log, the summaries (as
       before the sweep, the last committed run, or whole groups of a
       stopped run), ``VMIN_STATUS.NOMINAL`` against the supply's return,
       and that the next sweep runs to its end
     - ``vminrand_mixed``, ``vminrand_spares``, ``vminrand_figures``,
       ``vminrand_abandon``, ``vminrand_abandon_mixed``, ``model_vmin``

Formal
------

``make formal`` runs every SymbiYosys proof in ``dv/formal`` and fails when a
proof fails, is left undecided or cannot run. It is a stage of ``make ci``. Its output goes to
``build/formal``. The properties of the failure-collection, ECC log and Vmin
proofs are also written as concurrent SVA in a module bound into the unit,
which the top-level bench compiles, so they are checked in every top-level
test. The repair chain has no such module. Its length and zero-fill
properties are concurrent assertions in ``abr_repair_chain`` itself, and its
readout and load images are checked by the chain unit bench.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Environment
     - Method
   * - ``abr_fail_collect``
     - Each of the four slots gives exactly one record for every failing read
       and every report command, ``RecLat`` cycles after the engine issued
       it, with that command's row, column select and flags, the memory of
       the slot and the collar's summary, and no record otherwise
     - A collar raises its fail bit only in the summary of a read or report
       of the lane's group, ``RecLat`` - 1 cycles after the command. The
       group is below 12 and may change in any cycle.
     - k-induction at depth 8 (not bounded), with cover traces of four
       failures in one cycle, four reports in one cycle and four failures in
       two cycles in a row
   * - ``abr_repair_chain``
     - A pass shifts exactly the chain length and never more. A readout is a
       rotation of the image it began with and ends with that image. A load
       shifts in the written words bit 0 first, and an abandoned load fills
       the chain with zeros before the rebroadcast.
     - A 64-bit chain with a time-out of 4 cycles. The register block sends
       one command at a time, and only to an idle controller.
     - k-induction at depth 4 (not bounded) with Bitwuzla, with cover traces
       of a readout, a readout that fails, a load and a rebroadcast on a
       32-bit chain
   * - ``abr_ecc_log``
     - Locations unique, every handled record counted once, every taken
       record counted in ``TAKEN`` (`ECC error log`_)
     - Eight entries, inputs free within the unit's contract
     - k-induction at depth 3 (not bounded) with Bitwuzla and helper
       invariants, with cover traces at depth 11 on three entries
   * - ``abr_vmin``
     - The request rises only when the supply has been nominal in the cycle
       before (the request low for at least 19 cycles since its last fall or
       the reset release, and the acknowledge low). The level holds while the
       request is high. A level is committed only two cycles after a run
       that the unit started has ended normally, with the acknowledge high
       and no stop in every cycle from the run's start to the commit. The
       supply-nominal output and status follow the same rule.
     - Every input is free in every cycle (settings, start, stop, enables,
       the run's end and results, the acknowledge). The proof starts in
       reset.
     - k-induction at depth 4 (not bounded) with Bitwuzla and helper
       invariants on the nominal wait, the step against the request and the
       run in progress, with cover traces at depth 32 of a committed level
       and of a run that ends without the acknowledge held

Coverage
--------

Every test build of ``make test`` carries Verilator's line and branch counters
(``--coverage-line``) and its cover-point counters (``--coverage-user``), and
every test writes its own data file into ``build/coverage/data``.
``scripts/run_tests.py`` adds the counters with ``--coverage``, which
``make test`` always passes; a local run without it builds faster. With the
counters the ``top_regs`` build took 509 s of CPU time instead of 274 s and
the nine tests it then had 13.7 s instead of 9.2 s, and the engine unit bench 77 s
instead of 64 s to build. The
counters are turned off in the testbench sources by
``dv/coverage/abr_coverage.vlt``, because in the inlined test tasks of a
top-level build they made the largest generated C++ file 45% larger.
``make coverage`` merges the files of every listed test with
``verilator_coverage`` and then keeps one point per source location (file,
line, column, type and comment), with the counts of all its copies added.
Every instance of a module and every build variant of it holds its own copy
of each point, and a parameter or a build option gives the module a name of
its own, so without this step the same branch was counted once for each
bench and option build that holds the module, and the copies in the option
builds, each run by one or two tests, stayed mostly unhit. Code that only one variant
elaborates (a generate branch) has source locations of its own, so its points
stay counted. A point is hit when any test of any build hits it. The merged
points are written as ``build/coverage/source.dat``, as an lcov file and as
annotated sources. A line counts as hit when any point on it is hit. The
branch points are the arms of every decision: the taken and the not-taken
outcome of each ``if``, both outcomes of each conditional operator and each
case item, one point each. Only the points of ``rtl/`` count, and the line
and the branch figure are each compared with the 90% target. The script
prints one line per cover point and ends with a tally in the form of
``make test``. A listed test
without a data file, an RTL module in no data, an empty merge, a stale
exclusion and an unhit cover point fail the target. A known failing test may
lack its data file.

Exclusions are listed in ``dv/coverage/exclusions.txt``, one line each with
the file and line, a piece of the statement's text and the reason. An entry
whose line no longer holds its text, that matches no point, or whose point a
test reaches fails the target, so the list holds only points that no test can
reach. Two more kinds of entry exist: ``file:line:else`` excludes one branch
of a line, and ``file:all`` a whole file. The list holds four kinds of
entry:

- the RAM, ROM and CAM wrappers as a whole, whose simulation build is only
  the array model's instance and continuous assignments, which carry no
  coverage point, while their macro branch is built for synthesis only;
- the modules that hold only instances, port connections and continuous
  assignments (``abr_apb_regs``, ``abr_memories``, ``abr_lane_analysis`` and
  ``abr_tap_unit``);
- the ``default`` arm of the TAP state machine, since its sixteen states use
  every code of the state register;
- the constant functions of the collar and the top level, which are
  evaluated at elaboration for parameters only.

Assertion macros need no entry, since Verilator counts no line inside an
assertion. The ``default`` arms of the other state machines are reached
before the first reset from a random initial state, so they are counted.

The cover points are ``cover property`` statements in ``dv/tb/abr_cover.sv``,
bound into the units of every bench. Reset cover points are immediate covers
at the falling edge of the reset. A point counts as hit when any instance of
it is hit in any test.

.. list-table::
   :header-rows: 1

   * - Area
     - Cover points
   * - March control
     - ``cover_march_fast_col``, ``cover_march_complement`` (start with
       either option), ``cover_march_program`` (operations from the
       programmed area), ``cover_march_pause`` (a retention pause runs out),
       ``cover_march_stop`` (stop taken at a boundary), ``cover_march_hold``,
       ``cover_march_hold_pause`` (hold during operations and during a pause),
       ``cover_collect_all_fail``, ``cover_collect_all_report`` (all four
       slots of a lane give a record in one cycle)
   * - Steering
     - ``cover_collar_direct_spare_row`` (test access to an unused spare
       row), ``cover_collar_fn_spare_row``, ``cover_collar_fn_spare_col``
       (functional access steered to a spare row or column slot)
   * - Repair flow
     - ``cover_lane_early_verdict``, ``cover_lane_retest``,
       ``cover_budget_1``, ``cover_budget_3``, ``cover_budget_4`` (a launch
       under that budget), ``cover_budget_change`` (budget written during a
       run)
   * - Analysis
     - ``cover_analysis_early``, ``cover_analysis_cap`` (a local-only
       analysis cut by the deadline), ``cover_analysis_group``,
       ``cover_analysis_spare_row_defect``,
       ``cover_analysis_spare_col_defect``,
       ``cover_analysis_global_slot_fail`` (a slot failure on an unused
       global row), ``cover_merge_back_to_back`` (records in consecutive
       cycles on different rows), ``cover_merge_overflow``
   * - Group allocation
     - ``cover_group_global_row``, ``cover_group_common_col``,
       ``cover_group_both_common_cols`` (a solution with them),
       ``cover_group_cap`` (a tag-group analysis cut by the deadline)
   * - Registers
     - ``cover_regs_pslverr``, ``cover_regs_first_access`` (a setup phase in
       the first cycle after reset), ``cover_regs_start_in_broadcast``,
       ``cover_regs_start_unquiesced`` (start written while gated),
       ``cover_regs_program_busy``, ``cover_regs_chain_refused``,
       ``cover_regs_reset_traffic`` (core reset during an APB transfer)
   * - TAP
     - ``cover_tap_tms_reset``, ``cover_tap_bypass``, ``cover_tap_idcode``,
       ``cover_tap_busy_capture``, ``cover_bridge_tms_reset_pending``,
       ``cover_bridge_trst_pending``, ``cover_bridge_core_reset_pending``
       (each reset with an access in flight),
       ``cover_bridge_launch_core_down`` (an access while the core is in
       reset)
   * - Fuse store
     - ``cover_fuse_header_retry``, ``cover_fuse_verify_fail``,
       ``cover_fuse_full``, ``cover_fuse_reset_strobe`` (core reset during a
       program strobe)
   * - Repair chain
     - ``cover_chain_readout_abandon``, ``cover_chain_load_abandon``,
       ``cover_chain_rebroadcast``
   * - ECC log
     - ``cover_ecc_absorb`` (a record absorbed by a scrub-pending or
       unrepairable entry), ``cover_ecc_replace`` (a counting entry
       replaced), ``cover_ecc_full`` (a record dropped with no entry to take
       it), ``cover_ecc_scrub`` (a new spare makes a scrub-pending entry),
       ``cover_ecc_unrep`` (a repair makes an unrepairable entry),
       ``cover_ecc_abandon``
   * - Run-time repair
     - ``cover_ecc_seq_timeout`` (the quiesce time-out), ``cover_ecc_seq_stop_quiesce``
       and ``cover_ecc_seq_stop_run`` (``CMD.STOP`` while waiting for the
       acknowledge and after it), ``cover_walk_migrate_row``,
       ``cover_walk_migrate_col`` (a migration of each kind),
       ``cover_walk_stop_sweep`` (a stop taken in a read-and-write-back sweep)
   * - Vmin sweep
     - ``cover_vmin_commit`` (a level committed), ``cover_vmin_done``,
       ``cover_vmin_stopped``, ``cover_vmin_timeout``, ``cover_vmin_lost``
       (a sweep ending with each outcome), ``cover_vmin_stop_rise``,
       ``cover_vmin_stop_run``, ``cover_vmin_stop_commit``,
       ``cover_vmin_stop_fall`` (a stop in each step, in step 2 while the
       level's run is going), ``cover_vmin_lost_run``,
       ``cover_vmin_lost_commit`` (the acknowledge low without a stop in the
       run and in the commit wait), ``cover_vmin_timeout_rise``,
       ``cover_vmin_timeout_fall`` (a time-out in steps 1 and 4),
       ``cover_vmin_borrow_end`` (the sweep ends on the borrow of the next
       level), ``cover_vmin_early_end`` (no memory left in the sweep),
       ``cover_vmin_fail_later``, ``cover_vmin_fail_first`` (a commit at
       which a memory fails after passing an earlier level, and one at which
       it fails at the first level), ``cover_vmin_start_none`` (a start
       with no memory enabled), ``cover_vmin_reset_busy`` (core reset during
       a sweep)
   * - ROM and CAM tests
     - ``cover_romcam_rom_ascending``, ``cover_romcam_rom_descending``,
       ``cover_romcam_cam_march_solid``, ``cover_romcam_cam_march_check``,
       ``cover_romcam_cam_search_zeros``, ``cover_romcam_cam_search_ones``,
       ``cover_romcam_cam_one_hot``, ``cover_romcam_cam_invalid`` (the last
       operation of each ROM pass and CAM phase),
       ``cover_romcam_stop_rom_ascending``,
       ``cover_romcam_stop_rom_descending``,
       ``cover_romcam_stop_march_solid``, ``cover_romcam_stop_march_check``,
       ``cover_romcam_stop_search_zeros``, ``cover_romcam_stop_search_ones``,
       ``cover_romcam_stop_one_hot``, ``cover_romcam_stop_invalid`` (a stop
       in each of them), ``cover_romcam_detect_rom_flip``,
       ``cover_romcam_detect_rom_output``, ``cover_romcam_detect_rom_alias``,
       ``cover_romcam_detect_rom_stale``, ``cover_romcam_detect_cam_cell``,
       ``cover_romcam_detect_cam_compare_match``,
       ``cover_romcam_detect_cam_compare_mismatch``,
       ``cover_romcam_detect_cam_line0``, ``cover_romcam_detect_cam_line1``,
       ``cover_romcam_detect_cam_short``, ``cover_romcam_detect_cam_valid``,
       ``cover_romcam_detect_cam_write`` (an instance failing with faults of
       that class of the C model alone), ``cover_romcam_reset_in_test``
       (core reset while an instance is under test)

The cases of the test plan that compare results with the C model (records,
store words, chain images, solver outcomes) are checked by the tests
themselves and have no cover point.

The figures below are from the coverage stage of the run of ``.ci/run`` at
commit 9f1a44b (`CI time`_), in which ``make test`` had run every listed test
with the counters on and every test passed.

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
     - Target
   * - Lines of ``rtl/``
     - 99.9% (4,447 of 4,452)
     - 90%
   * - Branches of ``rtl/``
     - 99.2% (1,755 of 1,770)
     - 90%
   * - Cover points hit
     - 112 of 112
     - all

The stage takes a few seconds. The lowest files are the collar's steering
module (77.8% of its 18 branches) and the group allocator (96.6%), and every
other file with branches is at 98% or above.
The March engine's helper functions ``last_op`` and ``elem_op`` now assign a
result in each case item, so Verilator counts their nine case items, which
read zero while the items returned from inside the case. Counted per copy as
before, the data of an earlier clean run gave 87.9% of 15,966 points, since
every bench and build variant added copies of the same points, and the
option builds, then run by one test each, left their copies mostly unhit.

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of
the repository and runs the test named in the row. These are deliberate test
bugs, drawn by ``scripts/mutants.py`` with ``shuf`` over the lines of the
units whose own tests pass, each with a fault from a fixed operator list. A
mutant counts as killed only when its test fails in simulation (a check, an
assertion or the cycle watchdog). A row whose test names a formal check in
``dv/mutants`` is killed only when the check proves on the clean RTL and fails
with a counterexample on the copy. A build error, a wall-clock time-out or an
unfinished proof is not a kill.

A row finds its line by the recorded number, or by its text when the file has
changed. Text that now stands on several lines of the file (a loop header, a
reset branch) must be at its recorded number, or the row fails until the
number is brought up to date, because the nearest equal line need not be the
one drawn.

A mutant that no input sequence can observe is proved equivalent instead,
by a proof ``dv/mutants/mutant_<id>.eqy`` or ``dv/mutants/mutant_<id>.sby``
that reads the clean RTL and a copy of the mutated file, which
``scripts/mutants.py prove`` writes under ``build/mutants/proof_<id>``.
``make mutant-proofs`` runs every such proof, with the proofs of the bench
survivors listed in ``dv/mutants/bench_mutants.tsv``, and fails when one does
not finish. ``make mutants`` runs the proof of a mutant that survives its
tests and counts the mutant as passed only when the proof finishes. Rows 47,
57, 60, 66 and 68 are proved by eqy miters with the ``sat`` strategy at depth 2.
Rows 12, 41 and 55 are proved by SymbiYosys: row 12 by a check of the search
and rows 41 and 55 by miters.

Mutant 10 moves the fold loop of the merge one entry past the bitmap. The
extra pass writes only past the packed entry array, which is dropped, but its
condition and the slot bits it adds to the column rejects are read past the
array. Verilator folds these reads to 0 when it compiles the model, whatever
its ``--x-assign`` setting, and four-state simulation reads X, which an ``if``
does not take. So no simulation can show the mutant, while a netlist may take
the X as any value and reject a spare column that never failed. Its test is
the formal check ``dv/mutants/abr_merge_slot_check.sby``: with every input of
the merge free, a spare column slot is rejected only after a record or the
slot-reject input has reported a failure at it since the last clear. The check
is proved on the clean merge by k-induction at depth 6. On the mutant, with
the X taken as any value, it fails four cycles after reset, where one record
without a failing bit rejects slot 0. ``make mutant-proofs`` runs it as well.

Rows 7 and 11 left the table when the analyzer redesign removed their lines
(the restart compare of common-column addresses and the evaluation register
of the search), and rows 40 and 41 were drawn for the analyzer in their place.
``restart_spare_row_kept``, written against row 7, stays in the analyzer bench.
Rows 2, 3 and 4 left the table when the March engine moved its run settings
and element decode to continuous assignments beside the shared store, and
rows 42 to 44 were drawn for the engine in their place.

Mutant 12 (the check's column accumulation ANDed instead of ORed) can only
show when the search accepts a candidate that its assignment then leaves
uncovered, which the check exists to catch and which never happens within
the allocator's contract (a grant of at most the free global rows). The
proof ``dv/mutants/mutant_12.sby`` starts the search at any candidate
it accepts, on a held bitmap with the properties the merge keeps, and runs
31 cycles with ``abc bmc3``, which covers the whole assignment and check.
Every column the accumulation marks is then on a spare column when the check
reaches it, so the accumulation never decides a verdict. A second task proves
by k-induction from reset that the accepted candidates it starts from are the
only ones the enumeration forms, and cover tasks reach a marked column in a
local and a group search. The four tasks take about 22 s.

Mutant 41 (the reset value of the group flag) has a SymbiYosys miter,
``dv/mutants/mutant_41.sby``. It instantiates the clean search and, through a
configuration and the library map ``dv/mutants/mutant.map``, the mutated copy
under ``mutant/rtl``. Both leave reset together, and every register of the
two copies is asserted equal except the group flag while the search is idle,
since every search start writes the flag. The walk outputs, which read past
the bitmap while the search runs, are compared while idle, the only time the
allocator reads them. The miter holds by k-induction at depth 1 in 14 s.
``make mutant-proofs`` builds the copy and runs it. Mutant 40 is killed by
``group_two_global_lines``: two word lines failing in every block, with two
more bad lines per block, need both global rows on one choice.

Rows 17 and 31 were drawn on one line, the reset branch of the register
block's single reset block, row 31 after that line had moved, when a draw
still compared recorded line numbers. Draws now find earlier rows by their
text. When the register block was split, row 17 followed the reset branch of
``abr_reg_settings`` and row 31 that of ``abr_reg_cmd``, and rows 18 and 19
followed their lines into ``abr_reg_cmd`` and ``abr_reg_decode``.

Rows 45 to 47 were drawn for the analyzer after the search moved into the
lane. Row 45 (the search's busy output inverted) is killed by a check in
every analysis of the analyzer bench that no search runs before it starts,
row 46 by ``back_to_back``, and row 47 (the merge's column loop one pass past
the table, whose extra pass only writes past the table) is proved equivalent
by ``dv/mutants/mutant_47.eqy`` with the ``sat`` strategy at depth 2, in
about 90 s.

Rows 57 and 60 are loops of the same kind. Row 57 moves the ECC log's loop
that looks for a confirmed entry at a repair command one entry past the
table, and row 60 moves the level write of ``abr_vmin`` one memory past the
log. The extra pass reads or writes only past the array, and eqy proves both
equivalent like row 47. Row 55 (the reset value of the lane control's test
flag) has a SymbiYosys miter, ``dv/mutants/mutant_55.sby``, built like that
of row 41. Every register of the two copies is asserted equal except the
test flag while the lane is idle, since every launch sets the flag, and the
miter holds by k-induction at depth 1.

Rows 63 to 68 were drawn for the ROM and CAM test unit, whose three files are
``abr_romcam`` and its ROM and CAM collars. The ROM collar has no line that an
operator of the list changes, the CAM collar has two, and all six rows fell in
``abr_romcam``. The group 12 lines of the scheduler and the ``RC_*`` reads of
the register decode stay in the pools of the lane and register units, and
``abr_run_ctrl`` is in no unit. The unit's rows run on the ROM and CAM unit
bench, each with one of its tests, and the unit's later draws name the whole
bench.

* Row 63 leaves only the ROM's last read in the check pipeline. ``rc_cam_faults``
  kills it, since no CAM fault is then reported.
* Rows 64, 65 and 67 change the end of a search step, the CAM write strobe
  and the read and write pairs of the CAM March. ``rc_pass`` kills them by
  its operation trace against the C model. Row 65 first trips the unit's own
  ``OneOperation_A`` assertion a few cycles after reset. Built without
  assertions on a scratch copy, ``rc_pass`` still kills it, with two unit
  operations at the arrays in one cycle.
* Row 66 gives the lowest-set-bit tree of the first failure's position one
  more level, which has no pair to merge. Row 68 runs the return select one
  pass past the four CAMs, where it selects past the instance and CAM inputs
  and adds nothing. They survive ``rc_cam_faults`` and ``rc_pass``, and eqy
  proves both equivalent like row 47.

``python3 scripts/mutants.py run --build build --jobs 2 --ids
63,64,65,66,67,68`` ended "6 passed, 0 failed". Rows 63, 64, 65 and 67 took
54, 53, 46 and 54 s and rows 66 and 68, with their proofs, 81 and 79 s, two
rows at a time, 189 s of wall time in all. Nearly all of a row's time is the
build of the unit bench, which replaces the build of the ``romcam`` family on
which a row took 270 to 530 s.

Row 62 was written by hand, not drawn, for the one-line change of the
quiesce acknowledge's synchronizer in ``abr_top``: it puts the reset value
back to 0, and ``spec_quiesce_reset_held`` kills it (``CMD.START`` is accepted
under an acknowledge held through the core reset). The script's unit table
has no entry for ``abr_top``, so the row names its line directly, and it fails
as "line moved" if that line moves.

The method was checked on observable changes while row 11 stood: with its
flag matched as a cut point eqy found that partition not equivalent, and with
the flag written as 1 instead of its next value it found the six partitions
that read the flag not equivalent.

ECC error log
-------------

``abr_ecc_log`` sits in ``abr_top`` inside ``abr_ecc_unit``, and it also has
a unit bench of its own, ``dv/tests/unit/ecclog/abr_ecclog_tb.sv``, and a
proof that reads the unit alone. Both were written from the specification
(the section on run-time repair in ``doc/interface.rst`` and the unit's ports
and timing in ``doc/architecture.rst``) without the unit's body.

The C model in ``dv/model/abr_ecclog.c`` holds the table, the counts, the
per-memory spare counts and the repair flags. It takes one clock edge at a
time with everything that acts at it, in the order of the specification: the
start of a repair, the command, the record and the outcome (a spare or the
end). For each record it gives the rule that handled it and the entry it
counted in, so it predicts which locations are counted, confirmed, replaced,
absorbed or dropped, and which entries become scrub pending or unrepairable.

The bench acts as the register block, the home node and the repair owner
(scheduler and lane). Inputs change 1 ns after a rising edge. At every
falling edge it sweeps ``entry_sel_i`` over the eight entries and
``mem_sel_i`` over the 48 memories, and compares every entry, every spare
count, ``status_o``, ``rep_req_o``, ``rep_group_o``, ``busy_o``, the feed to
the lane and ``rec_ready_o`` with the model. It then applies the coming edge
to the model and compares ``event_o``. The tests run with assertions on from
a random initial state on fixed seeds, and every expected value comes from
the model. The directed tests also check that the model handled their records
by the rule they are about, so a test that no longer reaches its case fails.

.. list-table::
   :header-rows: 1

   * - Test
     - Cases
   * - ``ecclog_confirm``
     - A cell hit up to the threshold of 2 and of 3 with another cell of the
       word between, a hit on a confirmed cell, the request with and without
       automatic repair
   * - ``ecclog_below_threshold``
     - A single record and seven distinct cells below the threshold, no
       confirmation and no request
   * - ``ecclog_uncorrectable``
     - An uncorrectable record confirmed at once at threshold 15 with its bit
       ignored, a corrected record of that word taking a cell entry, a word
       entry hit again
   * - ``ecclog_threshold``
     - Threshold 1 and 15, the count saturating at 15, a lowered threshold
       taking effect at the next hit only, a raised threshold keeping a
       confirmed entry, a threshold written in the cycle a record reaches the
       table
   * - ``ecclog_full_table``
     - Eight counting entries, the least recently hit replaced after hits
       reordered them, every entry confirmed and the next corrected and
       uncorrectable records dropped with ``ECC_FULL``, a hit still counted
       in the full table
   * - ``ecclog_dropped``
     - Records with ``ready_i`` low, ``ready_i`` changing between records
       taken back to back, logging off, memory 48 and 63, address bits above
       a data-buffer and a tracker address, bits 80, 144 and 96, the last
       legal bit, an uncorrectable record with bit 255
   * - ``ecclog_scrub_local_row``, ``ecclog_scrub_global_row``,
       ``ecclog_scrub_column``
     - A repair by a local row, a global row (freeing the counting cell and
       the scrub-pending local row of another block on that row) and a local
       and a common column; records of every column select, uncorrectable
       ones too, absorbed and counted; records just outside kept; a word not
       absorbed by a column; release of another entry and unblock of the
       scrub-pending one without effect, then release by command
   * - ``ecclog_unrepairable``
     - A memory with a scrub-pending row, confirmed cells, a word and a
       counting cell found unrepairable: one entry covers it, the others of
       the memory are freed, another memory's in-repair entry freed at the
       end, later records absorbed up to a count of 15, release without
       effect, unblock by command
   * - ``ecclog_clear``
     - Clear after a repair and an abandoned repair (counts zeroed,
       ``REPAIRS`` and the spare counts kept, ``HELD`` and ``PENDING``
       cleared), a clear during a repair keeping the group's entries
   * - ``ecclog_back_to_back``
     - 600 records in consecutive cycles over a few cells of three groups,
       each taken with ``rec_ready_o`` high
   * - ``ecclog_same_cycle``
     - A record with each command (clear, repair with and without another
       confirmed entry, release and unblock of the entry that holds it),
       with logging turned off as it reaches the table, in the cycle of a
       start (its group dropped, no entry of the group replaced in a full
       table), of a spare and of the end
   * - ``ecclog_reset``
     - Core resets between records, in quiesce, during the feed, after a
       spare and with a record taken at the last edge before the reset; a
       record in the first cycle after the release (not taken) and in the
       second with ``ready_i`` low and high
   * - ``ecclog_handoff``
     - The feed of four in-repair entries among others, a repair abandoned
       in quiesce, in the spare test and after the feed (entries confirmed
       again in their order, ``HELD`` stopping automatic repair, the repair
       command clearing it), a row and a column over one cell, two more
       columns, a global row of the next group
   * - ``ecclog_saturation``
     - 90 repairs of eight confirmed cells with a local row and three
       unrepairable memories each, then 65,600 records with ``ready_i`` low:
       ``TAKEN``, ``DROPPED``, ``CONFIRMED``, ``UNREP`` and the spare count of
       a memory saturated, then a clear
   * - ``ecclog_random``
     - 40,000 records over 40 hot locations and the whole address space,
       in bursts, with random control writes, ``ready_i``, commands, grants,
       steps, abandons, spares over in-repair entries and elsewhere in the
       group, unrepairable memories and four core resets; it fails unless
       every rule of the record list and every interrupt cause is reached

The bench also compiles the proof's property module, and it checks two of
the properties again as concurrent assertions on the swept table (no two live
entries name one location, and a record handled alone at an edge is counted
in exactly one entry or as dropped). Further assertions check that
``rec_ready_o`` is low in reset, that ``busy_o`` rises only after a grant and
that ``feed_done_o`` lasts one cycle.

The proof ``dv/formal/abr_ecc_log.sby`` checks the properties of
``dv/formal/abr_ecc_log_sva.sv``, a module bound into the unit that reads the
table directly. The prove task takes the unit with its eight entries and
every record and spare value. Helper invariants make the properties
inductive: each state holds only the location kinds it allows, a counting
entry is below 15, an in-repair entry belongs to the group under repair, the
touch order is a total order, and no counting, confirmed or in-repair entry
lies inside a scrub-pending or unrepairable one. The cover task builds the
unit with ``NumEntries`` at 3, and its records and spares take their fields
from a few values (memories 0, 1, 4, 33 and 48, word addresses 0, 1, 4 and
0x200, bits 0, 1 and 100), so that they meet on one cell, word, row and
column within its depth and fall out of range in each field. Run with
``sby`` alone, the two tasks took 19 s and 1 s.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Environment
     - Method
   * - ``abr_ecc_log``
     - No two live entries name one location. A record handled at an edge
       with no start, command or outcome raises ``DROPPED`` by one and
       changes no entry, or changes exactly one entry, which holds the
       record's location with a count of 1 or covers it with its count
       raised by one (or kept at 15). Every taken record raises ``TAKEN`` by
       one, after a clear that acts at the same edge.
     - Eight entries (three for the cover traces). ``ready_i``, control,
       commands, grants, steps, the feed start, spares, ends and core resets
       are free within the unit's contract: a threshold of 1 to 15 and an
       existing entry index, grants only while ``rep_req_o`` is high, feed
       start, spares and the end only while busy, spares only in the group
       under repair and in range, an abandoning end only in a repair that
       sent no spare.
     - k-induction at depth 3 (not bounded) with Bitwuzla, with cover traces
       at depth 11 of a drop and a replacement in a full table, an absorbed
       record and an unrepairable entry

Run-time repair at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``ecc`` family drives the ECC error log port from a home-node model,
``dv/tb/abr_home_node.svh``, written from the specification without the
RTL. The model keeps a shadow copy of every word it writes through the
functional ports and acts as the home node's ECC on its own reads: a word
that differs from the shadow in one logical bit is written back corrected and
then reported as a corrected record, and a word that differs in more bits is
reported as uncorrectable. It stops its accesses while the quiesce request
or its acknowledge is high, and its acknowledge can come after a set delay,
never, or fall while the request is still high. It scrubs the location of
every scrub-pending entry from the shadow and releases the entry with
``ECC_CMD.RELEASE``, and it compares every shadowed word with the shadow,
with a list of cells allowed to differ. Those are the faulty cells that a
migration copies into a spare as they read, until the scrub. Faults are
stuck-at cells of the C model, set to the opposite of the shadow bit so that
every read of the cell is wrong.

Every expected spare, entry, count and interrupt cause follows from the
specification. Where it leaves a choice open (a single cell goes to a row or
to a column, a tag bit line to the local or a common column), the test takes
either and checks that the entry matches the spare that was enabled. The
tests print the quiesce hold of a run-time repair per shape and kind as
``QUIESCE_HOLD`` lines.

The tests of requests that meet the grant place their APB access phases by
counting from the cycle whose closing edge takes a confirming record. With
automatic repair on and nothing else busy, the table shows the record from
the second edge, so the repair is granted two cycles after that cycle, the
cycle after the grant is the third, and ``quiesce_req_o`` rises in the
fourth, which ``ecc_start_records`` checks. A single cycle of
``STATUS.BUSY`` cannot be read over APB right after another access phase, so
those tests sample it at the register block's busy input.

.. list-table::
   :header-rows: 1

   * - Test
     - Cases
   * - ``ecc_cell_tag``, ``ecc_cell_dbuf``, ``ecc_cell_trk``
     - A cell that fails twice at the default threshold, confirmed, repaired
       by command with one quiesce request, data kept apart from the copied
       cell, scrubbed, released and read clean
   * - ``ecc_row_tag``, ``ecc_row_dbuf``, ``ecc_row_trk``
     - One uncorrectable record confirmed at once at threshold 15, local row 0
       enabled, the scrub-pending row and ``ECC_MEM.SPARES`` of the group
   * - ``ecc_column_tag``, ``ecc_column_dbuf``, ``ecc_column_trk``
     - A bit failing in more rows than the row spares (five in a tag block,
       three elsewhere), one column, the other cell entries freed, every word
       of the group migrated
   * - ``ecc_below_threshold``
     - One record below the threshold with ``AUTO`` set and a repair command:
       no request, no spare; the second record then starts a repair
   * - ``ecc_full_table``
     - Eight counting entries, two replaced in touch order, records out of
       range dropped without ``ECC_FULL``, all confirmed, new cell and word
       dropped with ``ECC_FULL``, a hit still counted, then a clear
   * - ``ecc_used_spare``
     - Two wrong bits on local row 0 in use, a wrong normal row behind it:
       local row 1 takes the row and the data comes from the old spare
   * - ``ecc_tag_wordline``
     - An uncorrectable word on one word line in all four blocks: global row
       0, one scrub-pending global row, a spare counted in every block
   * - ``ecc_common_column``
     - A tag bit line in a block whose local column is in use: common
       column 0 for that block
   * - ``ecc_scrub_uncorrectable``
     - Finding 24: the copied word reported again and a cell of the row,
       absorbed with no further request or spare; scrub, release, a clean
       read, then a new fault in the spare row taken by local row 1
   * - ``ecc_spare_test_defects``
     - Finding 25: free spare row 0 and free column slot 0 of tracker 44
       defective, a must-repair row and a bit line: local row 1 and local
       column 1, data of the group kept
   * - ``ecc_unrep_bitline``
     - Finding 26: tracker 40 with every spare in use and a bit line, one
       unrepairable entry absorbing nine further records, a data-buffer word
       repaired after it, then unblock
   * - ``ecc_records_after_reset``
     - Finding 27: a record offered in every cycle from a core reset through
       the power-up broadcast, dropped while ``ready_o`` is low, no request,
       fused spares unchanged, then a repair that avoids the fused row
   * - ``ecc_refused_commands``
     - ``CMD.START``, ``IST_CTRL.START``, ``DUMP_CTRL.START``, both
       ``CHAIN_CTRL`` commands, ``REP_WR``, ``REP_SEL``,
       ``FUSE_CTRL.PROGRAM`` and ``UC_DATA`` refused in step 3,
       ``FUSE_STATUS.REFUSED`` set, the repair completing
   * - ``ecc_quiesce_timeout``
     - No acknowledge: the request held exactly 4,096 cycles, abandoned,
       ``HELD`` keeping ``AUTO`` off, the repair command clearing it
   * - ``ecc_reset_steps``
     - A core reset in steps 1 to 5 of a tag column repair: request low in
       reset, the log, counts and soft spares cleared, the data kept, and a
       repair after the last reset
   * - ``ecc_stop_steps``
     - ``CMD.STOP`` in steps 1 to 5: ignored while due, abandoned in steps 2
       to 4 with the request falling at once in step 2, no effect in step 5
   * - ``ecc_ack_drop``
     - The acknowledge falling in step 3 (abandoned, data kept) and in step 5
       (completed)
   * - ``ecc_start_records``
     - Records in consecutive cycles after an uncorrectable word with
       ``AUTO`` set. A cell record handled in the grant cycle makes a counting
       entry, the same cell handled in the cycle after the grant is dropped as
       during the repair, and a record of another group is kept
   * - ``ecc_grant_command``
     - ``FUSE_CTRL.PROGRAM`` accepted in the grant cycle. The repair waits
       with ``STEP`` 1 while the fuse controller is busy, then starts with
       ``STATUS.BUSY`` first high in the cycle before the request
   * - ``ecc_pending_commands``
     - ``CMD.START``, ``IST_CTRL.START`` and ``FUSE_CTRL.PROGRAM`` in the
       cycle after the grant, each refused with ``pslverr_o``. The repair
       starts on time, ``FUSE_STATUS.REFUSED`` is set and ``IST_STATUS``
       keeps its value. Only the last two would be accepted outside a
       repair, because ``CMD.START`` also needs the handshake
   * - ``ecc_grant_control``
     - ``ECC_CTRL.AUTO`` cleared, then ``CTRL.SWQ`` set, by a write in the
       grant cycle. Neither repair starts and ``STATUS.BUSY`` is high in the
       cycle after the grant alone. Without ``AUTO`` the entry stays
       confirmed until a repair command, and under ``CTRL.SWQ`` the repair
       stays due with ``STEP`` 1 and completes once the handshake is free
   * - ``ecc_pending_stop``
     - ``CMD.STOP`` in the cycle after the grant. ``quiesce_req_o`` is high
       for one cycle, the repair is abandoned with ``HELD`` set, the entry
       returns to confirmed and no spare is enabled. A repair command then
       completes
   * - ``ecc_fuse_powerup``
     - A tracker row and a data-buffer column programmed with
       ``FUSE_CTRL.PROGRAM``, a power-up restoring them fused, the data read
       clean and a test-mode run with no failure
   * - ``ecc_no_option``
     - The build with ``HasEccLog`` at 0: records taken one per cycle and
       discarded, no request, ECC control writes refused, the other ECC
       registers and causes zero, ``ecc_ready_o`` high before the broadcast
       ends

All 30 tests passed in the run of ``.ci/run`` at commit 05ed152
(`CI time`_), 29 of them in the shared build and ``ecc_no_option`` in
``top_ecc_HasEccLog0``.

The quiesce hold of one run-time repair, from the rise of ``quiesce_req_o``
to its fall, with the acknowledge 4 cycles after the request and one spare
enabled:

.. list-table::
   :header-rows: 1

   * - Shape
     - Spare
     - Cycles
     - At 400 MHz
     - Test
   * - Tag bank
     - local row
     - 12,710
     - 31.8 us
     - ``ecc_row_tag``
   * - Tag bank
     - global row
     - 12,717
     - 31.8 us
     - ``ecc_tag_wordline``
   * - Tag bank
     - local column
     - 16,795
     - 42.0 us
     - ``ecc_column_tag``
   * - Tag bank
     - common column
     - 16,795
     - 42.0 us
     - ``ecc_common_column``
   * - Data buffer
     - local row
     - 3,349
     - 8.4 us
     - ``ecc_row_dbuf``
   * - Data buffer
     - local column
     - 4,365
     - 10.9 us
     - ``ecc_column_dbuf``
   * - Tracker
     - local row
     - 1,813
     - 4.5 us
     - ``ecc_row_trk``
   * - Tracker
     - local column
     - 2,317
     - 5.8 us
     - ``ecc_column_trk``

Random run-time repair against the C model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The C model of a run-time repair, ``dv/model/abr_ecc_repair.c``, works on
the log model. At the start of a repair it takes the in-repair entries of
the group as the analysis' locations: a cell gives its row and bit, and a
word gives its row, which only a row spare can take. It then tries every
assignment of new spares to the lines of those locations. A spare can take a
line when it is free, when the spare test passes it (the test knows the
defects it placed in spare rows and column slots) and when it outranks the
spare that already serves the line, by the re-repair table of the
specification. The fewest spares win. A tag group is allocated as a whole, so
when no assignment covers it every block with a failure is unrepairable. We
read a failure as a location or a failing unused spare, since the spare test
gives failure records of the block as a test pass does. A data buffer or
tracker stands alone.

``model_ecc_repair`` checks the model on its own, outside the simulator. It
runs hand-worked cases of every line of the re-repair table, defective local
rows, global rows and common slots, a tag group that one block makes
unrepairable and data buffers and trackers, and every verdict of the check
below. On 3,000 clustered maps with every spare free it gives the same
verdict and spare count as the group and local solvers of the repair-rate
bench. It also takes the log table through three repairs of one row (local
row 0, local row 1, then a global row) and an unrepairable tracker.

Which new spare serves which line is free within the rules, so the tests do
not compare the design's spares with one solution. After every repair they
read the group's spares back by ``REP_SEL`` query and check that each new
spare was free and sound, serves a memory found repairable, takes a location
and outranks the spare on its line, and that no free lower index of its kind
could have taken the same locations. Every location of a repairable memory
must be covered, and every memory's verdict is the solver's. The new spares
then act on the log model in the send order of a repair pass (each block's
local rows and columns, then the global rows, then the common columns),
followed by the end.

The ``eccrand`` family runs this on four test groups at a time. A monitor
steps the log model at every edge with the record, ``ECC_CMD`` and
``ECC_CTRL`` write of the edge before, as the specification times them. A
repair starts at the edge at which ``quiesce_req_o`` rises while ``CTRL.SWQ``
is low, and it ends at the edge at which the request falls. No port shows
the edge at which a spare is sent, so the outcome is applied after the
read-back, and the tests avoid the records whose handling it could change.
A record of the group under repair is sent only in the first 1,000 cycles of
the repair, and a record of another group only when it is absorbed, hits an
entry or takes a free entry below every live entry of the group. A release
or unblock during a repair names no entry of that group. The home node holds
its acknowledge after each repair, so no other repair starts while the
spares are read. After the second repair, the fourth and one repair in eight
at random it withholds the acknowledge of the next, which is then abandoned
by the time-out or by ``CMD.STOP``. After each repair, and at random moments under
``CTRL.SWQ``, the tests compare the eight entries, ``ECC_COUNT0``,
``ECC_COUNT1``, ``ECC_STATUS``, ``ECC_MEM`` of all 48 memories and the ECC
causes of ``IRQ_STATUS`` with the model, and read back every word written in
the group. A repair that the model has due and that does not start within 200
cycles while nothing else holds the handshake fails the test, and so does a
start that the model has not due. A time-out must hold the request exactly
4,096 cycles, and ``CMD.STOP`` in the quiesce step must drop it in the next
cycle.

An unrepairable memory is not left to chance. Once the random phase has
reached its repairs, each test steers repairs by command. Before each one
it turns ``AUTO`` off, repairs every confirmed entry by command and releases
every scrub-pending entry, so that the table holds only free, counting and
unrepairable entries. It unblocks the target memory's unrepairable entry and
as many others as its records need room for, and a ``REPAIR`` command then
takes the target's group alone. The last steered repair exhausts one
memory, a data buffer or tracker where the test has one, with uncorrectable
words on more distinct rows than the memory has row spares: three for a
data buffer or tracker and five for a tag block, which has two local and two
global rows. The test fails unless the model finds the memory unrepairable,
and the design must agree in the entries, ``ECC_COUNT1.UNREP`` and
``ECC_MEM`` and enable no spare for it.

A test that needs the shared spares and whose random phase reached no global
row or no common column steers them in the same way, before the exhaustion.
Three words on distinct rows of one tag block take a global row once the
local rows are used. Five cells at one bit on distinct rows, sent with a
threshold of 1, need a column, since a block has only four row spares. The local column takes the bit
first, and the same cells again need a spare that outranks it, a common
column. A target whose spares are in use or defective gives another
outcome, so the next attempt takes another memory (four attempts for the
global row, three targets for the common column).

Each test fails unless it reaches a spare, an unrepairable memory, a
location on a spare in use, a record dropped for its group's repair, an
absorbed record and both kinds of abandon, and ``eccrand_tag`` a global row
and a common column as well. The tests draw from a generator of their own,
a 32-bit xorshift seeded from the test name (or from ``+ECCRAND_SEED``), so
their stream does not depend on what else the build draws from
``$urandom``.

No register shows how long the analysis of a run-time repair takes, so the
tests measure it with a probe of lane 0: from the last valid log record at
the lane's ``log_rec_i`` to its ``ana_valid_o``. They print the worst case
beside the 2,000-cycle deadline as a ``FIGURE`` line, with the lane's own
``ana_cycles_o``, and fail above 2,000.

The three tests were run in the shared build of every family, the one that
``make test`` builds with its coverage counters, and in the family's own
build (``python3 scripts/run_tests.py --bench top_eccrand``). Both builds
gave the same figures, listed below. The unrepairable memories include
those of the steered exhaustion, given in parentheses. The analysis figure
is the probe's, and every repair's analysis ended far inside the deadline.

.. list-table::
   :header-rows: 1

   * - Test
     - Records
     - Repairs
     - New spares
     - Global rows, common columns
     - Unrepairable memories
     - Abandons
     - Worst analysis (cycles)
     - Result
   * - ``eccrand_mixed``
     - 4,035
     - 26
     - 31
     - 3, 0
     - 4 (1)
     - 5
     - 219
     - passes
   * - ``eccrand_command``
     - 3,615
     - 21
     - 24
     - 0, 0
     - 7 (1)
     - 4
     - 214
     - passes
   * - ``eccrand_tag``
     - 4,608
     - 19
     - 21
     - 3, 1
     - 9 (2)
     - 4
     - 216
     - passes

In ``eccrand_tag`` the random phase reached no common column, and one
steered repair took one.

``eccrand_mixed`` once failed on a spare-row defect before the lane's strict
spare rule. Tracker 45 held a stuck cell in its unused local row 0 (physical
row 64, bit 10) and local row 1 was in use, so a confirmed uncorrectable word
of the tracker left it unrepairable. The repair enabled local row 0 for the
word and local column 0 for bit 10 instead, by the rules of a test pass, and
the migrated word then read bit 10 wrong. In log mode every failure of a free
spare now rejects it. The test then passed in the family's own build but
failed in the shared build, where its random stream, drawn from the one
``$urandom`` of the bench, reached no unrepairable memory. Its own generator
and the steered exhaustion have closed that.

Vmin sweep models and random sweeps
-----------------------------------

The regulator model, ``dv/tb/abr_regulator.svh``, answers the regulator port
by the protocol of the specification. It samples ``supply_level_o`` at the
rising request only and moves the arrays to that level ``reg_leave`` cycles
later. It raises ``supply_ack_i`` ``reg_settle`` cycles after the rise, and
once the request falls it drops the acknowledge ``reg_return`` cycles later,
at which point the arrays are back at nominal. A request withdrawn after the
supply has left nominal is answered ``reg_withdraw_answer`` cycles after the
fall (8 by default, at most the response bound of 16) and dropped after the
return. A request withdrawn earlier gets no acknowledge. Tests can make the
acknowledge late (a long settle) or missing (``reg_no_ack``), drop it once
while the request is high (``reg_drop_after``), or hold it after the fall for
a number of cycles or until ``reg_release``. A core reset needs no handling of
its own, because it drops the request and the model takes that as a fall.
Every stamp counts from the edge at which the port changed. The model fails
the test on the design's side of the protocol:

* a level code that changes while the request is high
* a request that rises before the model is back at nominal, fewer than 19
  cycles after the last fall or after the core reset release, or within three
  edges of the falling acknowledge (the two synchronizer flops)
* a request that is high in core reset, except at the first edge of the
  simulation, where flops behind the reset synchronizer may still hold their
  random start value

The array model has a weak-cell fault (``abr_dpi_fault_weak``) at any physical
position, spare rows and column slots included. The cell reads its own value
while the supply level set by ``abr_dpi_supply_level`` is below its threshold
and is a good cell otherwise. Writes store at every level. The level is
nominal (64) from start-up, so a weak cell stays invisible to every test that
leaves the regulator alone.

The sweep model, ``dv/model/abr_vmin_model.c``, keeps the spares in use, told
record by record with the fields of a repair record, and predicts a whole
sweep: the level sequence with its borrow, the memories of each level's run,
each memory's pass or fail, the log after every commit, the early end, and
``MEM_STATUS``, ``DONE`` and ``FAIL`` of the last committed level. A memory
fails a level when the March model replays a logical-space test-only run
(``abr_dpi_march_predict`` with the test flag clear) with its spares in use
and gives a record. The replay works on a copy of the memory taken at that
level, where a weak cell below its threshold reads as a stuck cell would,
while the live array keeps the level the regulator set. Levels with the same
set of active weak cells share one replay. An abandon is predicted from the
number of levels committed before it and its outcome.

``model_vmin`` checks the model outside the simulator with hand-worked cases:
the levels 5, 3 and 1 for 5/0/2 and 6 to 0 for 6/0/2, a step larger than the
range and than the first level, first equal to last, 63 to 0 by one, the
refused settings, a sweep with no memory, memories failing at the first level,
at a later level and never, an early end, every memory passing, a time-out
before the first commit, a stop and a supply loss after commits, a stop after
the last commit and one after the end. It also checks the weak cell in the
array model, and weak cells in unused and used local, global and common
spares, in rows and bits that a spare replaces and under overriding spares
of higher priority.

The ``vminrand`` family runs random sweeps against the model. Each test
writes random soft repair records over ``REP_WR``, a few of them for a spare
that is in use or absent, which the bus must refuse exactly when the model
does. Each sweep then gets random settings, ``MEM_EN``, budget and regulator
delays, with a time-out that the slowest delay never reaches, and a new
weak-cell map over all 48 memories. A sweep over the test's cycle budget
loses whole groups of ``MEM_EN``, tag groups first. The last sweep of each
test gives every memory in it a weak normal cell that fails before the last
level, so that the sweep ends early. After each sweep the test checks
``VMIN_STATUS`` (outcome, count, level, step, busy and the supply-nominal
status), every ``VMIN_LOG`` entry, every ``MEM_STATUS``, ``DONE`` and
``FAIL``, and the levels that the regulator sampled, against the model.
After the last sweep it reads every spare back by ``REP_SEL`` query, since a
sweep must write no repair register. Each test fails unless it reaches a
memory that fails at a later level, one that fails at the first level and an
early end. The tests draw from a 32-bit xorshift of their own, seeded from the
test name (or from ``+VMINRAND_SEED``).

The same tests measure the sweep's own cost. The overhead of a level is the
time from its rising request to the next one, less the regulator's settle and
return and less the March run as the array ports see it (first to last
access). The specification's waits in it are the synchronizer twice, the run
start, the commit wait and the 19-cycle nominal wait, which a return of 19
cycles or more hides, and the rest is the start and end latency of the run.
We bound it at 200 cycles, plus the part of the nominal wait that the return
does not hide. This bound is still a measured one: it holds the analysis of
the last group to finish, so a sweep that ends on a tag group can come close
to it (listed in the README).

Each level's run is checked against the group launch figures of the
specification (interface specification, "Group launch"). The test reads
``ANALYSIS_CYCLES`` as the level's request falls and replays the scheduler's
rule over the level's groups with those figures. The run as the array ports
see it must take no longer than with the longest analysis on every group, and
no less than with no analysis at all. In ``vminrand_figures`` a level of
90,619 cycles fell between 89,681 and 90,701. The whole-sweep bound uses the
same figures. A second sweep in ``vminrand_figures`` runs 2 levels at
``BUDGET`` 2 on 9 memories, so that a pass, a launch that waits for budget
and a skipped empty group are also replayed. The random tests still draw their
level counts with an estimate of 128 cycles per launch, which sizes the run
only and is no check.

The figures below are from ``python3 scripts/run_tests.py --only vminrand``,
the family's own build. ``make test`` runs the same tests in the shared build,
which we did not run for these figures. ``vminrand_figures`` sweeps all 48
memories with March C-, ``BUDGET`` 8, the default regulator (settle 40, return
30) and 4 levels.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``vminrand_figures``
     - ``vminrand_mixed``
     - ``vminrand_spares``
     - Bound
   * - ``vmin_level_overhead_max`` (cycles)
     - 164
     - 107
     - 122
     - 200
   * - ``vmin_level_overhead_mean`` (cycles)
     - 128
     - 86
     - 80
     -
   * - ``vmin_run_beyond_march_max`` (cycles)
     - 1,019
     - 306
     - 203
     - launch figures
   * - ``vmin_sweep_cycles_4_levels`` (cycles)
     - 362,699
     -
     -
     - launch figures

In ``vminrand_figures`` every level took 14 cycles from the acknowledge to the
first array access and 3 from the return to nominal to the next request. The
time from the last array access to the falling request was 147, 105, 81 and
48 cycles at the four levels, falling as memories left the sweep. The
specification leaves that time open. Each test takes about a minute of CPU
time (61, 34 and 71 s).

ROM and CAM models and tests
----------------------------

The ROM and CAM arrays are testbench models, ``dv/tb/abr_rom_model.sv`` and
``dv/tb/abr_cam_model.sv``, behind the RAM wrappers. They hold only their
output registers and call the C model, ``dv/model/abr_romcam_model.c``, at
every clock edge, reads and searches before writes. The C model holds the
contents and the faults of the six instances. It builds each ROM image from
a named seed and computes its signature by the specification's MISR, so the
testbench passes the fault-free signatures as ``RomSignature``. It injects
ROM faults (a flipped cell, a stuck output bit, an address that reads another
word, a read that returns the previous word) and CAM faults (a stuck storage
cell, a compare cell stuck at match or at mismatch, a match line stuck at
either value, two adjacent match lines shorted, a stuck valid cell, a write
that lands on another entry). From the sequences of the specification it
predicts each instance's status, the first failing check, the count and the
last ROM signature, for whole runs and for runs stopped after a given
operation.

The C model has a check of its own, and the 29 top-level tests of
``dv/tests/top/romcam.list`` check every ``RC_*`` register against it.
``romcam_no_option`` is in ``dv/tests/top/options.list``, where it shares the
build without the three later options.

* ``model_romcam`` checks the model outside the simulator: 2,048 reads and
  one check for a ROM, 1,699 operations and 803 checks per CAM, a
  hand-folded signature of a short image, and each fault kind found in the
  phase that the specification's sequence predicts.
* ``romcam_rom_pass``, ``romcam_rom_faults`` and ``romcam_cam_faults``: every
  instance fault-free, then each fault kind in each instance, with ``POS``
  and ``INDEX`` at both ends of their range, and ``RC_COUNT`` saturating at
  255 on a CAM with many failing checks.
* ``romcam_first_over_instances``: failures in several instances, where
  ``RC_FIRST`` keeps the first in test order and the count sums them.
* ``romcam_functional``: accesses at the functional ports of every instance
  against the macro behaviour, while not under test, in core reset, and while
  under test (inputs ignored, outputs from the test), with the read data and
  match vector held after the test.
* ``romcam_group_alone`` and ``romcam_budget``: runs with ``MEM_EN`` zero,
  and runs beside the trackers at budgets 1, 4 and 5 and beside the data
  buffers and trackers at budget 8, where group 12 is launched after the SRAM
  groups, is charged one memory and ends the run. Beside the trackers alone
  its first operation is checked to the cycle, two cycles after its launch
  decision at budget 5 and in the cycle after the trackers' finish plus two
  at budgets 1 and 4. At budget 8 the order alone is checked, because
  ``ANALYSIS_CYCLES`` holds only the longer analysis of the two SRAM groups.
* ``romcam_budget_write``: ``BUDGET`` written while group 12 runs beside two
  trackers, lowered from 3 to 1 and later raised back. The group keeps its
  charge and the trackers their pass of two, the next run launches the
  trackers one at a time with group 12 after their finish, and the run after
  the raise has group 12 beside them again.
* ``romcam_selftest`` and ``romcam_ist``: the self-test with every instance
  and the in-system test with ``RC_EN``, each with a failing ROM and a
  failing CAM, their ``IST_STATUS`` outcome and ``ready_o``, which rises
  six cycles after the last operation of CAM 5.
* ``romcam_selftest_stop``: ``CMD.STOP`` in phase 2 of CAM 3 during the
  self-test, after every SRAM group has ended. The CAM is cleaned up, the
  instances before it pass, and the self-test ends with ``SELFTEST_DONE``,
  ``SELFTEST_FAIL``, ``STATUS.STOPPED`` and ``ready_o`` six cycles after the
  last cleanup write.
* ``romcam_no_sweep_dump_repair``: a sweep, a dump and a run-time repair
  never launch group 12 and leave every ``RC_*`` register unchanged.
* ``romcam_rc_en_sweep``: ``RC_EN`` written in a level run of a Vmin sweep
  is accepted, the sweep tests no ROM or CAM and leaves the other ``RC_*``
  registers, and the next ``CMD.START`` tests the instances written.
* ``romcam_sweep_mem_en_zero``: a sweep start with ``MEM_EN`` zero and every
  instance enabled ends at once with the done outcome.
* ``romcam_cam_invalid_after_full`` and ``romcam_stop_each_cam_phase``: every
  CAM entry read back invalid through the model after a full sequence and
  after a stop in each of the six phases.
* ``romcam_stop``: a stop before the launch, in each pass of a ROM, in the
  last operations of CAM 2, a second stop during a cleanup and stops swept
  across the launch, each with the status of every instance.
* ``romcam_signature_valid_flag``: ``SIG_VALID``, ``SIG_ROM`` and the
  signature after reset, after a core reset in mid-test, after a full test,
  after a stopped ROM and after a later run without ROMs.
* ``romcam_cleanup_busy``: ``RC_STATUS``, ``RC_FIRST`` and ``RC_COUNT``
  read during the cleanup of a stopped CAM show ``BUSY``, the CAM not yet
  done and its failures so far. Its failure and ``BUSY`` low follow three
  cycles after the last of the 64 cleanup writes, each read on both sides of
  its cycle.
* ``romcam_reset``: a core reset in a ROM, in a CAM and in a cleanup, each
  with a register read in flight, then the functional ports and a clean run.
* ``romcam_tap_reset``: a TAP reset in mid-run changes nothing, and
  ``RC_STATUS`` read over the TAP after it shows the run in progress.
* ``romcam_requests``: every other meeting of the specification's table.
* ``romcam_repair_waits``: a run-time repair of a tracker word that falls due
  while group 12 runs, by ``ECC_CTRL.AUTO`` in a ROM's descending pass and by
  ``ECC_CMD.REPAIR`` in a CAM's search phase. It reads due with ``STEP`` 1
  until the run ends, ``irq_o`` rises with ``DONE`` six cycles after the last
  operation of CAM 5, the quiesce request one cycle later, and the repair
  then takes the word with a local row as in the ``ecc`` family, leaving the
  group's results alone.
* ``romcam_ist_ack_drop``: the acknowledge of an in-system test of the ROMs
  and CAMs falls in each ROM pass, at the end of a ROM and in each of the six
  CAM phases. The stopped instance reads failed or not run as the model
  predicts, a stopped CAM is left invalid, and the test ends with
  ``STOPPED``, and ``FAIL`` when an instance failed.
* ``romcam_ist_stops``: in-system tests that end stopped while waiting or by
  time-out leave every ``RC_*`` register as the run before left it, and a
  ``CMD.STOP`` in group 12 ends one stopped.
* ``romcam_run_settings``: group 12 under other ``CTRL.MODE``,
  ``CTRL.PASSES``, ``ALGO``, ``RUNOPT`` and ``RETENTION`` values, the
  ``RC_*`` registers read while CAM 3 runs against the model's run of the
  instances before it, and a run with ``RC_EN`` zero after a failing run.
* ``romcam_no_option``: the build with ``HasRomCam`` at 0, where ``RC_EN``
  writes are refused, the ``RC_*`` registers read zero and the functional
  ports reach the macros.
* ``romcam_figures`` and ``romcam_figures_srams``: every group 12 figure of
  the group launch table to the cycle, for the two ROMs, for CAMs 3 and 4,
  for ROM 0 and CAM 5 with the instances between them passed over, and for
  ROM 1 and CAM 3 beside the trackers at budget 8, with a failing instance
  in each. Beside the trackers the first tracker operation is also checked,
  after ten groups passed over.
* ``romcam_random``: 24 runs on a fixed seed with random enables, up to three
  random faults in random instances, random CAM contents, random budgets and
  a stop at a random operation in a third of the runs.

How the tests check
~~~~~~~~~~~~~~~~~~~

The C model keeps a trace of every array access with what it returned, and a
testbench monitor stamps each access with its cycle. After a run the test
reads the stop point back from the trace (the instance and the number of
operations it issued before its clean-up), has the model replay the run from
the arrays as the run found them, and compares operation by operation. It
then checks that each instance issued without an idle cycle, that a stop took
effect within 8 cycles of its ``CMD.STOP`` write (the register block and the
scheduler carry the stop in a time the specification leaves open), that the
CAMs hold what the replay left, and every ``RC_*`` register. The monitor
also checks one access per cycle and, in the budget tests, that group 12 is
never under test beside more SRAMs than the budget leaves.

The launch figures are checked to the cycle. An operation counts in the
cycle in which it is presented to its array, one cycle before the monitor's
stamp, and the SRAM accesses are stamped the same way from the C model's
access counts. A test computes a run's cycles from its ``CMD.START`` access
by the specification's table and checks against them the first and last
operation of every instance, the rise of ``irq_o``, and register reads
placed in given cycles. A read through the bench's APB driver takes three
cycles, so the cycle before a change and the cycle of the change are read in
different runs of the same settings, and each setting runs three times.

The expected signatures come from ``make rom-signature``, which writes
``dv/tb/abr_rom_signature.svh`` from the model, and ``model_romcam`` fails
when that include is out of date. The monitors start with a test's first run,
because at the first clock edge of a simulation from a random initial state
the arrays see accesses before the reset has reached every flop.

Results
~~~~~~~

``python3 scripts/run_tests.py --bench top_romcam --coverage`` ran the 21
tests that the family then had, the first 20 of ``dv/tests/top/romcam.list``
and ``romcam_no_option``, before the fix of ``SIG_ROM`` reading 1 while
``SIG_VALID`` is clear. Every ROM and CAM cover point is hit, and
``abr_romcam`` has 264 of its 265 lines covered by the family alone.
``python3 scripts/run_tests.py --bench top_romcam`` then ran all 30 tests
without coverage, and all pass. ``romcam_no_option`` was still in the family's
list then, and that bench name no longer reaches it. The five tests added
last take 3 to 5 s each, apart from ``romcam_selftest_stop`` at about 30 s,
because the self-test launches group 12 only after every SRAM group. The
coverage run was not repeated for the nine tests added after it.

Every group 12 figure of the specification held to the cycle in
``romcam_figures`` and ``romcam_figures_srams``, which take 12 and 4 s:

* The first operation came 16 cycles after the ``CMD.START`` access, with
  ``RC_STATUS.BUSY`` reading 1 from that cycle and 0 in the cycle before.
  That is two cycles after the launch decision, which the run start and the
  twelve SRAM groups place 14 cycles after the access.
* Each instance issued its 2,048 or 1,699 operations without a gap and
  showed ``DONE`` and ``FAIL`` three cycles after its last operation, in the
  cycle in which the next instance started. The instances passed over
  between ROM 0 and CAM 5 cost no cycle.
* ``RC_STATUS.BUSY`` read 0 three cycles after the last operation, at the
  finish. ``STATUS.BUSY`` read 0 two cycles after the finish, and
  ``IRQ_STATUS.DONE`` and ``irq_o`` followed one cycle later, so ``irq_o``
  rose 4,119 cycles after the access for the two ROMs and 3,770 for a ROM
  and a CAM.
* Beside the trackers the first tracker operation came 28 cycles after the
  access, and their analysis took 137 cycles.

A stopped CAM's cleanup wrote its 64 entries in 64 cycles and ended the
group three cycles after the last write (``romcam_cleanup_busy``). Where
group 12 waited for budget, its first operation came three cycles after the
trackers' finish, which is their last operation plus 8 plus
``ANALYSIS_CYCLES`` (``romcam_budget``, and ``romcam_budget_write`` with 71
cycles of analysis). A stop in the cycle of the launch cannot be placed from
the ports, so ``romcam_stop`` sweeps the stop across the launch and sees both
outcomes. ``romcam_requests`` covers ``RC_EN`` written during a run, the
refused starts, ``BUDGET`` written while the group runs alone and a run with
both enables zero.

A ``RomSignature`` left at zero is tested in the unit bench
(``rc_sig_zero``, below).

Unit bench
~~~~~~~~~~

``dv/tests/unit/romcam/abr_romcam_tb.sv`` holds ``abr_romcam`` with
``RomSignature`` from ``dv/tb/abr_rom_signature.svh``, the two ROM collars and
four CAM collars on its command bus and ``test_o``, and the wrappers
``abr_rom_ram`` and ``abr_cam_ram`` over the array models and the C model. It
was written from the section on ROM signature and CAM tests and the group 12
figures of ``doc/interface.rst`` and from the unit's ports in
``doc/architecture.rst``, without the unit's body. The bench takes the part of
the scheduler and the register block. It gives ``clear_i`` at a run start and
``start_i`` with the enables one to six cycles later, drives random values on
``en_i`` in every other cycle, and gives ``stop_i`` as a one-cycle pulse or as
a level held to the end of the group. A port driver makes random accesses at
the functional ports of the instances outside the run, and directed ones in
reset and in the first cycle after it. Faults and CAM contents are set in the
C model before a run, which snapshots the arrays as the run finds them.

The bench checks the following against the model:

* Every array access, stamped with the cycle of its clock edge. An access of
  an instance of the run must be the unit's, and every other one must be a
  port access that the driver made, in its cycle and with its address and
  data. Each read word and match vector at the wrapper outputs must be what
  the model returned, and the outputs must hold between reads. There is at
  most one unit operation a cycle, and ``test_o`` is one-hot.
* After a run, the stop point read back from the trace and the model's replay
  of the run, operation by operation.
* The plan of the specification's figures: the first operation in the cycle
  after ``start_i``, one a cycle within an instance and 2 idle cycles between
  instances, with ``test_o`` naming the instance of every operation. A
  stopped CAM writes its 64 cleanup entries one a cycle.
* A stop in cycle t leaves issued the operations that reach the arrays up to
  t, or one more, the one loaded at the edge that samples the stop.
* Every output in every cycle from the clear to six cycles after the group.
  ``busy_o`` is high from the cycle after ``start_i`` to the third cycle after
  the last operation, and ``done_o`` is high once, as ``busy_o`` falls or in
  the cycle before. Each instance's ``DONE`` and ``FAIL`` show from the third
  cycle after its last operation (a CAM's cleanup included). ``count_o`` and
  ``first_o`` follow the model's prediction of the run up to each instance,
  and within a CAM its own failing checks so far, each written in the third
  cycle after its operation. The signature flag is low from a ROM's first
  operation to its end, then set with the ROM's index and the MISR of the
  prediction. ``sig_o`` is not compared while the flag is low.
* The CAM contents after a run against the replay, and every entry invalid
  unless a stuck valid cell or a misdirected write holds one. The CAM tests
  also search each CAM at its port for the backgrounds and patterns of the
  sequence.
* A core reset clears every output as it falls and while it is held. No unit
  operation reaches an array after it, and the operations before it are the
  head of the model's sequence and as many as the plan gives.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``rc_pass``
     - All six fault-free from all-valid CAMs, with the figures, then each
       instance alone and two pairs
   * - ``rc_rom_faults``
     - Each ROM fault class in each ROM at both ends of the address and bit
       ranges, two faults at once, another image and one changed word
   * - ``rc_cam_faults``
     - Each CAM fault class at both ends of the entry and bit ranges, from
       zero, all-valid and random contents, a chain of shorts, and a count
       that saturates, alone and after another failing CAM
   * - ``rc_first_order``
     - Failures in several instances, a clear without a launch, and a run
       without ROMs that keeps the signature
   * - ``rc_stop_rom``
     - Stops in each pass of each ROM, in each cycle from three before the
       last operation of ROM 0 to four after it, and a stop while idle
   * - ``rc_stop_cam``
     - A stop in each of the six CAM phases, a second stop in a cleanup, and
       stops in each cycle from three before the last operation of CAM 2 to
       four after it, each followed by the port searches
   * - ``rc_reset_rom``, ``rc_reset_cam``
     - Core resets in each pass of a ROM, in the March and the searches of a
       CAM and in a cleanup, with port traffic in reset, port accesses and a
       launch in the first cycle after the reset
   * - ``rc_functional``
     - Port traffic in every cycle on the instances outside the run, and on
       the instance under test for most of its test, a write and a search in
       one cycle, and the outputs held after the test
   * - ``rc_random``
     - 3,000 runs on a fixed seed: random enables (mostly one or two
       instances), up to three random faults, random CAM contents, port
       traffic, stops as pulses or levels, core resets (half of them with a
       launch in the first cycle after), clears alone and stops while idle
   * - ``rc_sig_zero``
     - In the build with ``RomSignature`` at zero: all six fault-free, ROM 1
       and CAM 5, ROM 0 with a flipped cell beside a failing CAM, then the
       CAMs alone

The list line of ``rc_sig_zero`` carries ``-GRomSignature=0``, so
``scripts/run_tests.py`` gives the test a build of its own,
``romcam_RomSignature0``, beside the default build ``romcam``. The test sets
the C model's expected signatures to zero. Each fault-free ROM must then read
failed, with ``POS`` at the lowest set bit of its MISR and one failing check
counted, and the signature outputs must hold the ROM's index and its
fault-free MISR. The CAMs of the same runs must pass. ``model_romcam`` checks
the same prediction against its own bit-serial MISR. As a check of the test,
it fails in the default build, and on a scratch copy that hands the model the
fault-free signatures instead of zero it fails at the first ROM's status.

``python3 scripts/run_tests.py --build build --jobs 2 --bench romcam`` ended
"10 passed, 0 failed" before ``rc_sig_zero`` was added. With it, the same
command builds both and ended "11 passed, 0 failed". ``rc_sig_zero`` takes
under a second, and its build about 50 s. ``rc_random`` took 37 s for 3,000
runs and 5.7 million cycles: 303 whole runs, 1,808 stopped, 889 cut by a
reset (445 of them relaunched in the first cycle after it), 57 clears alone,
104 stops while idle, and 605 runs with a failing instance. The other tests take about a
second each, and the build about 75 s. ``rc_pass`` measured 2,048 cycles
of operations per ROM and 1,699 per CAM, 2 idle cycles between instances,
each status in the third cycle after the instance's last operation and 10,905
cycles from ``start_i`` to ``busy_o`` low for all six. Every stop left issued
the operations up to its own cycle, never the next one, and ``done_o`` came
in the first cycle with ``busy_o`` low in every run.

As a check of the bench, 12 more one-line mutants of the unit's three files
were drawn on scratch copies with the operators and line filter of
``scripts/mutants.py`` (on a seed of their own, outside the table), and every
test of the bench was run on each. Ten were killed, each of them by
``rc_cam_faults`` and by ``rc_random``, and nine by ``rc_pass``. Two survive
every test of the bench and every test of the ``romcam`` family: a constant
changed at line 216 of ``abr_romcam.sv`` and another at line 306. eqy with
the ``sat`` strategy at depth 2 does not prove them equivalent (the
partitions of ``inst_last`` and ``cut_q`` differ), since it starts from any
state. Line 216 is the default arm of the case on the CAM phase (1 made 0),
whose register resets to the ROM phase and is loaded only with the seven
phase codes, so the eighth code never occurs. Line 306 is the reset value of
``cut_q`` (0 made 1), which is read only in the end state of an instance, and
every path to that state passes a launch that clears it.

We prove both equivalent from reset with one SymbiYosys miter,
``dv/mutants/romcam_bench.sby``. It instantiates the clean unit and, through
a configuration and ``dv/mutants/mutant_romcam.map``, the mutated copy, with
shared inputs. Both copies leave reset together, and the registers without a
reset start equal in both. Every output and every register of the two copies
is asserted equal, except ``cut_q`` while the sequencer is idle. A further
assertion states that the phase register never holds the eighth code. It is
proved with the rest and is needed, since without it induction at depth 1
fails on the line 216 mutant. The two mutants are listed in
``dv/mutants/bench_mutants.tsv``, beside the table and outside ``make
mutants``. ``make mutant-proofs`` writes each mutated copy under
``build/mutants/proof_<id>`` and runs the miter on it. Both pass by
k-induction at depth 1 (``bench_romcam_216`` in 7 s, ``bench_romcam_306`` in
6 s). ``make mutant-proofs BUILD=build`` prints ``10 passed, 0 failed`` for
the eight table rows and the two bench survivors, and the whole target takes
about three minutes.

The model now clears only the fixed part of its prediction record. The record
also holds room for a whole trace (4 MB), and clearing it at every prediction
took a third of the random test's CPU time in a profile.

Not done:

* Port accesses to an instance of the run before or after its own test are
  not driven, since the model's comparison takes every access of a run's
  instance as the unit's. The accesses to other instances and to the instance
  under test are.
* ``start_i`` with ``stop_i`` in the same cycle, and ``start_i`` with no
  instance enabled, are not driven, because the scheduler gives neither.
* ``cmd_o`` is compared only through the accesses it makes at the arrays, and
  the build without ``HasRomCam`` stays with the ``romcam`` family.
* No coverage run was made of the bench. A ``--coverage`` run of
  ``romcam_RomSignature0`` alone only showed that ``rc_sig_zero`` writes its
  own data file.
