# Arcturus-BISR

Memory built-in self-test and self-repair for the 48 SRAMs of a directory home
node: March tests at speed, failure collection at full rate, redundancy
analysis and soft repair with retest, run-time repair from the home node's
ECC error log, a Vmin sweep that logs each memory's lowest passing supply
level, and signature and CAM tests of the home node's two ROMs and four CAMs,
in SystemVerilog for ASAP7 at 400 MHz.

```
        APB4                         TAP
          |                             |
          |                          abr_tap
          |                             |
    abr_apb_regs <------------- abr_tap_bridge (TCK to core clock)
          |
          +---- abr_vmin <---> supply regulator (request, level, acknowledge)
          |
    abr_scheduler <-- abr_ecc_unit (abr_ecc_seq, abr_ecc_log) <-- ECC error log
     |          |  ---------------------------+
     |          |                              |
  lane 0 ... lane N-1                          |
  +------------------------+                   |
  | abr_lane               |                   |
  |  abr_lane_ctrl         |                   |
  |  abr_march_engine      |             abr_repair_bus <-- abr_fuse_ctrl
  |  abr_fail_collect      |                   |
  |  abr_local_analyzer x 4|                   |
  |  abr_analyzer_search   |                   |
  |  abr_group_allocator   |                   |
  |  abr_log_walk          |                   |
  +------------------------+                   |
     | commands     ^ failure summaries        |
  abr_group_cmd     |                          v
     |              |            repair registers, abr_group_repair x 8
  abr_collar x 48 --+----------------------------
     |
  abr_ram (testbench array model, or ASAP7 fakeram7 tiles)

  abr_scheduler (group 12) --> abr_romcam --> abr_rom_collar x 2, abr_cam_collar x 4
```

The specification is `doc/interface.rst`, the design `doc/architecture.rst`,
the registers `doc/registers.rst` (generated with `sw/abr_regs.h` and
`rtl/abr_reg_pkg.sv` from `sw/abr_regs.yml` by `sw/gen_regs.py`), the test plan
`doc/verification.rst`, the review findings `doc/design_review.rst`, the
bitmap sizing `doc/bitmap_sizing.rst` and the synthesis results
`doc/synthesis.rst`.

## Features

- 48 memory collars (32 tag banks of 2,048 x 80, 8 data buffers of 512 x 144,
  8 trackers of 256 x 96) with a test multiplexer, row and column steering
  that adds no cycle to the functional path, at-speed compare straight off
  the macro output, a registered failing-bit summary at a fixed latency, and
  a soft-repair register on the repair bus.
- Microcoded March engine per lane, reading one microcode store shared by
  every lane: March C-, March SS, checkerboard and retention built in, 16
  programmable elements, fast-row and fast-column
  order, address complement, four data backgrounds, retention pause, hold and
  stop at an element boundary, one operation per cycle with no bubble.
- Two lanes (1 to 4) shared by the 12 test groups under a power budget in
  memories at once, with passes for groups larger than the budget.
- Failure collection at one record per memory per cycle with no stall.
- Local-spare analyzer per memory slot: 1-D bitmap of 6 entries with three
  column identifiers each, column table with failing-row counts, must-repair
  rows and columns, spare-row and spare-slot defect rules and early
  unrepairable verdict.
- One search engine per lane, shared by its four slots through a slot
  multiplexer: sequential allocation search at one candidate per cycle and a
  check of the solution against every stored failure before it is sent.
- Group allocator per lane: runs the searches of the four slots in turn, and
  allocates global rows and common columns of a tag group, global rows only
  when all four blocks are in the run, re-repairs of used group spares only
  by a spare of higher priority. One deadline bounds the whole analysis.
- Test only, test and analyze, and test, repair and retest modes with 1 to 3
  repair passes, per-memory status, done and fail summaries and an interrupt.
- Repair bus with round-robin arbitration that refuses a record for an
  enabled or absent spare, group repair registers for global rows and common
  columns.
- Fuse controller: power-up walk of the 128-word store (header complements,
  CRC-16 trailer, broken headers and bad trailers skipped) with every record
  broadcast as a fused write, and append-only programming of the spares not
  yet fused with header read-back, verify and fused marks.
- Repair chain of 1,920 bits through every repair register, with
  recirculating readout and image load through `CHAIN_DATA`, a time-out that
  finishes an abandoned readout or clears an abandoned load and broadcasts
  the fuses again.
- APB4 register block with the whole register map, error responses,
  software quiesce, and start, record writes, chain and fuse commands gated by
  the power-up broadcast and by quiesce.
- A core reset that is asserted asynchronously and released on the second
  edge, and a macro reset beside it that is asserted at the first edge that
  samples `rst_ni` low and released with the core. Every register that drives
  a macro pin (collars, group repair registers, the scheduler's run state,
  the ROM and CAM sequencer's select and command issue) takes the macro
  reset, so a core reset changes no macro pin between clock edges and no
  word but the one written at that edge.
- IEEE 1149.1 TAP with BYPASS, IDCODE and a 45-bit register-access data
  register that reaches every register through a request/acknowledge bridge
  into the core clock, with defined outcomes for either reset in mid-access.
- Power-on self-test with soft repair behind a strap, and an in-system test
  under the quiesce handshake with a 4,096-cycle time-out, both driving the
  scheduler through a start multiplexer.
- Bitmap dump of one memory into a two-record FIFO read through `DUMP_DATA`,
  with the March engine held so that no record is lost.
- Run-time repair from the home node's ECC error log: a table of 8 fault
  locations with counts, a threshold, confirmation, least-recently-hit
  replacement, scrub-pending and unrepairable entries; a repair of the oldest
  confirmed entry's test group under quiesce (with the in-system test's
  time-out) that tests the unused spares while keeping the data, feeds the
  confirmed locations to the lane's analysis and migrates the data of every
  new spare by copy reads and copy writes in the collars. The spares it
  enables can be programmed into the fuses with the existing command.
- Vmin sweep logging per memory: a four-phase regulator port (request,
  6-bit level code, acknowledge through a synchronizer that resets to one),
  a sweep from a first level down to a last level by a step with a borrow,
  one test-only run of the logical space per level through the scheduler,
  a level committed only when the acknowledge held through the run and the
  synchronizer's depth after it, an early end when every memory has failed,
  and a log of 48 entries (not run, passed, failed, failed at the first
  level, with the lowest passing level) read through `MEM_SEL`. A
  supply-nominal status refuses `CMD.START`, the in-system test, the dump
  and a new sweep, and holds the power-on self-test and the run-time repair,
  until the regulator is back at nominal.
- A quiesce acknowledge counts for a new request only after it has been seen
  low since the last request fell or since a core reset (its synchronizer
  resets to 1), for every quiesce request.
- ROM signature and CAM tests as group 12 of a run, launched after the SRAM
  groups and charged as one memory of the power budget: `abr_romcam` reads
  each enabled ROM (1,024 x 64) up and down into a 64-bit MISR and compares
  the signature with the `RomSignature` parameter, and runs a fixed sequence
  of 1,699 operations and 803 checks on each enabled CAM (64 x 48 with a
  valid bit): March C- with the valid bit as a 49th data bit on a solid and
  a checkerboard background, all-match and single-bit mismatch searches,
  one-hot searches of patterns two bits apart, and a last phase that leaves
  every entry invalid, also after a stop. Per-instance status, the run's
  first failing check, a saturating fail count and the last signature with
  its valid flag are in `RC_STATUS` to `RC_SIG1`. The collars on the
  functional ports hold only a test multiplexer.
- Build options without the self-test sequencer, fuse programming, the dump,
  the ECC log, the Vmin sweep or the ROM and CAM tests, each linted and
  elaborated alone. The first three are simulated each alone and together
  (the minimal build), the last three together.

## Test command

```
make ci
```

It runs `make lint`, `make elab`, `make formal` (the SymbiYosys proofs of
failure collection, the repair chain, the ECC log table and the Vmin sweep's
handshake and commit), `make test` (every bench built
with line, branch and cover-point counters), `make coverage` and
`make mutants`, and ends with one `N passed, N failed` line. `.ci/run`
installs what these use and calls it. `make mutant-proofs` (the proofs of
the mutant table alone, of the two ROM and CAM bench survivors, and the
slot-reject check that kills mutant 10),
`make sweep` (bitmap sizing), `make synth`, `make synth-unit UNIT=<module>`,
`make pnr` (layout unit by unit, `doc/layout.rst`) and `make gate` (the
synthesized netlist in Icarus, which takes about 40 minutes) run outside CI.
The last four need `$FLOW_HOME`.

## Layout

The whole design is far past the specification's 40,000 cells for one layout
run and holds 248 fakeram7 macros, so `make pnr` takes it unit by unit at
full size, each unit from `syn/config.mk` and `syn/constraint.sdc`, the same
files as `make synth`: one collar of each shape with its macros, the
scheduler with the microcode store, the register block with the TAP,
bridge, ECC log, run-time repair sequencer and Vmin sweep, the fuse controller with the
repair bus, chain, self-test and dump, one lane, and the ROM and CAM
sequencer with its six collars and the two ROM macros. No unit needs a
reduced size. The CAM arrays are outside every unit, since ASAP7 has no CAM
macro. The results are in `doc/layout.rst`: every unit met every criterion
at both corners on the RTL of release 1.0 (commit 8b79a87), again on the RTL
with the run-time repair, with the Vmin sweep and with the ROM and CAM
tests, and on the present RTL (seven units in the closing run of the reset
and crossing fixes, and the lane in the closing run of the Vmin sweep, whose
modules have not changed since but for an unused field of the lane's run
settings). The paths between the core clock and TCK are timed by a bound,
and the paths from the macro reset to the macro pins through the registers'
clear arcs are timed and reported apart.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Repair rate, tag bank with local spares | 98% of exhaustive | 100.00% (5,637 of 5,637), no uncovered repair | `make test` (`rate_tag_local`) |
| Repair rate, whole tag group with global rows and common columns | 98% of exhaustive | 99.63% (9,963 of 10,000); the 37 misses are early verdicts, no uncovered repair | `make test` (`rate_tag_group`) |
| Repair rate, data buffer | 98% of exhaustive | 100.00% (8,284 of 8,284), no uncovered repair | `make test` (`rate_dbuf`) |
| Repair rate, tracker | 98% of exhaustive | 100.00% (8,304 of 8,304), no uncovered repair | `make test` (`rate_trk`) |
| Analysis after the last element, one search engine per lane | 2,000 cycles | worst 326 cycles (tag group), 168 (tag banks), 184 (data buffers) and 181 (trackers) for a group of four local-only memories analyzed together; 66 for one local-only memory alone | `make test` (`rate_*`, `rate_*_group4`) |
| Bitmap depth | smallest depth meeting 98% on every shape | 6 entries | `make sweep` |
| Retest after repair | zero failures on all 48 memories | zero, with functional data checked | `make test` (`repair_all_random`, `repair_all_random_order`) |
| Power-up with a full store | 8,000 cycles | 5,480 cycles from reset release, 245 records in two insertions filling the store | `make test` (`fuse_powerup_full`) |
| Failure collection loses or duplicates no record | proof | proved by k-induction at depth 8 | `make formal` |
| Repair chain shifts exactly its length | proof | proved by k-induction at depth 4 on a 64-bit chain | `make formal` |
| ECC log table: a handled record counted exactly once, no two live entries on one location | proof | proved by k-induction at depth 3 on the full table of eight entries, with five helper invariants | `make formal` |
| Vmin sweep: no rising request unless the supply is nominal, the level held while the request is high, a commit only after the acknowledge held through the run and the commit wait | proof | proved by k-induction at depth 4 | `make formal` |
| Vmin sweep: cycles per level beyond the regulator's settle and return | no target | worst 164 cycles, mean 77 to 128, over the random sweeps | `make test` (`vminrand_*`) |
| Vmin sweep: a full sweep of all 48 memories with March C- at the reset budget (8) | no target | 362,699 cycles for 4 levels (about 0.91 ms at 400 MHz) | `make test` (`vminrand_figures`) |
| Run-time repair: analysis from the last log record to the solution | 2,000 cycles | worst 219 cycles over 66 repairs (random and steered), measured by a testbench probe of lane 0 since no register shows it | `make test` (`eccrand_*`) |
| Run-time repair: quiesce hold of one repair with one new spare | no target; the architecture estimates 30 to 45 us for a tag group | tag bank 12,710 cycles for a local row, 12,717 for a global row, 16,795 for a local or common column; data buffer 3,349 (row) and 4,365 (column); tracker 1,813 and 2,317 | `make test` (`ecc_row_*`, `ecc_column_*`, `ecc_tag_wordline`, `ecc_common_column`) |
| Core clock at the slow corner | 2,500 ps | met on the RTL of the reset and crossing fixes: worst setup slack +398.0 ps, 0 of 29,890 endpoints failing (APB path `psel_i` to `prdata_o[26]`), with the 792 endpoints between the core clock and TCK timed by their bound | `make synth` |
| Layout at WC and BC, 2,500 ps and 20,000 ps | every net routed, no DRC violation, no negative setup or hold slack | met by all eight units on the present RTL: the register, scheduler, fuse and ROM and CAM units and the three collars in the closing run of the reset and crossing fixes (worst setup +29.6 ps, the register unit at WC; worst hold +24.0 ps, the fuse unit at BC) and the lane in the closing run of the Vmin sweep (+325.6 ps and +27.0 ps). Paths between the clocks in the register unit: 379 endpoints into the core clock at +886.9 ps or more, 35 into TCK at +19,759.2 ps or more (WC). Macro reset to macro pins through the clear arcs: worst +540.2 ps setup and +71.6 ps hold over the collars and the ROM and CAM unit. Met by every unit on the RTL with the ROM and CAM tests, with the Vmin sweep, with the run-time repair and at release 1.0 too | `make pnr-unit UNIT=<unit>` |
| Gate-level netlist from unknown state | every control output known after reset, one top-level test | 335 passed, 0 failed on the netlist of the closing synthesis of the reset and crossing fixes (36,066 cycles, 42 minutes in Icarus beside two unit layouts and the CI run): every control output known in reset and after it, power-up from a C-model fuse image, IDCODE and a REGACC read through the TAP, March C- on the trackers, a stuck bit repaired and retested, the chain image, fuse programming of the repair, a second power-up that restores it, one run-time repair of a tracker cell through the ECC log port, a sweep of three levels against a regulator model, a run of both ROMs with an inverted ROM bit (4,118 cycles) and a run of two CAMs with a stuck CAM cell (3,420 cycles), each against the C model | `make gate` |
| RTL coverage | 90% of lines and branches, every cover point of the test plan | lines 99.9% (4,447 of 4,452), branches 99.2% (1,755 of 1,770), each point counted once per source location over every build, 112 of 112 cover points hit (every CAM phase, both ROM passes and each detected ROM and CAM fault class among them), in the CI run below | `make coverage` |
| CI time | half an hour | 36.7 minutes (2,200 s) on eight cores on a clean clone of 9d34f03 with an empty HOME, "658 passed, 0 failed", exit 0, with nothing else running; 37.3 minutes with the reset and crossing fixes, the gate-level run beside it; 31.0 minutes at the close of the ROM and CAM tests; 57.8 minutes (3,470 s, with failures) in the first run with the ROM and CAM tests; 28.0 minutes before them; stage times in `doc/verification.rst` | `bash .ci/run` |
| Standard-cell area | under 4% of served macro area | 9.69% (25,605.7 um2 of 264,385 um2) with every later option, 9.66% without the ROM and CAM tests (`HasRomCam=0`), 9.61% without the Vmin sweep (`HasVmin=0`), 9.20% without the run-time repair (`HasEccLog=0`); 9.87% at the close of the ROM and CAM tests, 9.66% at the close of the Vmin sweep, 10.29% with the run-time repair before the collar copy path was restructured; release 1.0 8.39% | `make synth` |
| ROM and CAM tests: cycles of one ROM test, one CAM test and group 12 | the specification's group launch figures, to the cycle | 2,048 operation cycles per ROM and 1,699 per CAM (803 checks), 2 idle cycles between instances, 10,905 cycles from the sequencer's start to its end for all six; at the top level the first read 16 cycles after the `CMD.START` access with no SRAM group enabled, two ROMs ending with the interrupt at 4,119 cycles and two CAMs at 3,421, every group launch figure held | `make test` (`rc_pass`, `romcam_figures`, `romcam_figures_srams`) |
| ROM and CAM tests: the option's area | 430 um2 | 377.9 um2 on its own modules (`abr_romcam` 327.7), 70.7 um2 as the difference of the builds with and without it | `make synth` |

## Known issues

Figures missed and weaknesses:

- CI time: 36.7 minutes on eight cores in the latest run, with nothing
  else running, 37.3 minutes in the run with the reset and crossing fixes,
  and 31.0 minutes with the ROM and CAM tests, against the aim of half an hour,
  missed after two measured attempts (57.8 minutes in the first, which had
  failures). The register unit bench's
  build is on the critical path of both long stages: it took 618 s of the
  test stage's 1,120 s, since its whole test process lands in one generated
  file of 65 MB, and its mutant row 31 took 528 s of the mutant stage's 731
  s, since that mutant changes the same file and misses the compiler cache.
  Splitting the bench's tests over ten processes, as the top-level bench
  does by family, left a 20 MB file and made the build slower (830 s), so it
  was not kept.

- Area: 9.69% of the served macro area with every later option (25,605.7
  um2), 9.66% without the ROM and CAM tests, 9.61% without the Vmin sweep,
  9.20% without the run-time repair, and 8.39% (22,179.3 um2 of standard
  cells) at release 1.0, against a target under 4% (`make synth`), missed
  after three attempts. Two of the later options' budget lines are over in
  the latest run: the collar copy path is 657.5 um2 against 450 (3,826.4
  before its restructure, which was the one attempt the finding asked for,
  and between 657.5 and 1,944.6 in the runs since with the same collar RTL)
  and the ECC log with its sequencer 626.5 against 250. The Vmin sweep line
  is 191.7 against 300 in the latest run and was 585.9 in the run before
  with the same sweep RTL (`abr_vmin` alone 354.1). The ROM and CAM line is
  within its 430. The lines are differences between two synthesized builds
  and move by a few hundred um2 between runs.
  The first redesigned the collar data paths, the second the local analyzer
  and the microcode store, the third shared one search engine among the
  four bitmap slots of a lane (9.03% before it). Every unit but the register
  block is over its budget line. Per instance, in the run before the review changes: tag collars 276 um2 against
  130, data-buffer collars 321 against 205, trackers 232 against 140, bitmap
  slots 524 against 140 (390 of it the merge), search engines 462 against
  350, group allocators 253 against 120. See `doc/synthesis.rst`.
- The register unit meets setup at WC by only 29.6 ps, and the scheduler
  unit by 57.3 ps, each on a port-to-port path (`run_busy_i` to
  `chain_read_o`, `uc_addr_i` to `fetch_elem_o`, 750 ps of input and of
  output delay); inside the chip such a path has 1,500 ps more.
- Resets at the macro pins: the macro reset samples the first stage of the
  core reset synchronizer in a single register, so an assertion of `rst_ni`
  close to an edge can leave it metastable; it then has most of a cycle to
  settle before the macros sample, which we judged enough rather than add a
  second stage that would release it a cycle after the core. At power-up
  the macro reset is known only from the first edge with `rst_ni` low. Timed
  through the registers' clear arcs, the tag collar unit has one
  port-to-port path below zero at WC (`rst_macro_ni` to the bus answer
  `rsp_o[13]`, -56.6 ps), which is no macro pin and is read only by logic in
  reset; the unit figures leave the clear arcs out. The fuse port
  (`fuse_prog_o`, `fuse_addr_o`, `fuse_wdata_o`) still falls with the
  asynchronous core reset, as the other chip outputs do: a program strobe
  cut by a reset may end in the same instant as its address changes. The
  fuse macro model cuts the strobe without regard to the address; a fuse
  macro that needs its address held until the strobe has fallen would need
  these outputs on the macro reset too.
- The testbench's pin monitor of the array models counts a pin change in
  the same time step as the closing edge as the edge's own, so it cannot see
  one there. The top-level bench leaves open whether an access sampled while
  the synchronized release is in progress is carried out.
- Gate-level (`make gate`): the sweep runs once, to its done outcome; a
  stop, a supply loss, the time-outs and a withdrawn request are not run at
  gate level. The weak-cell hook reads the macro address at the clock's
  rising edge, the same race exposure as the bench's existing write probe.
  The dump, self-test and in-system test are not run on the netlist, and no
  routed unit is simulated. At release 1.0 the
  first gate-level run of the final netlist found
  that registers which the RTL loads before every use still let unknowns
  through the netlist from an unknown start (an idle lane's fetch address,
  the engine's pause counter, the fuse strobe counter); they now reset.
- Some repair and March tests place a fault or a stop by the testbench's
  probe of the March engine's busy signal, which the specification does not
  define as an outcome. The flow-edge tests find the end of a pass by its
  specified number of array accesses instead.
- Run-time repair from the ECC error log: the feature is built, linted and
  elaborated with and without the option, tested at the top level (`ecc`,
  30 tests, and `eccrand`, 3 random tests against the C model), synthesized
  at the core clock, laid out unit by unit and run at gate level with one
  repair. What remains:
  - The analysis figure of a run-time repair is measured by a testbench probe
    of lane 0, since no register shows it.
  - A spare row with a single failing cell at a logical bit is usable in a
    test pass when a spare column covers that bit. The migration of a
    run-time repair would then copy the wrong bit, so in the lane's log mode
    every failure of a free spare rejects it outright, as the specification
    says; the two rules differ on purpose.
  - The minimal build keeps `HasEccLog` at 1; the build without the option is
    linted and elaborated on its own and simulated with the sweep and the ROM
    and CAM tests left out as well.
- Vmin sweep: built, linted and elaborated with and without the option,
  proved (`make formal`), tested by a unit bench (11 tests against a cycle
  model), 28 directed and 5 random top-level tests against the C model (two
  of them abandoning sweeps at random), synthesized at the core clock, laid
  out in the register unit and run once at gate level. What remains:
  - The budget line is over (above).
  - The random abandons (`vminrand_abandon`, `vminrand_abandon_mixed`) do
    not cover a stop over the TAP, a stop and a supply loss in one cycle, an
    event in the first cycle of step 2 or a stop in the last cycle of step
    4; the directed tests and the unit bench do. When an event lands within
    six cycles of the falling request, the test reads `VMIN_STATUS.COUNT` to
    choose between the model's two predictions (level kept or discarded).
  - The random sweeps still size their draws by an estimate of 128 cycles per
    group launch, and they bound a level's cycles beyond the regulator and
    its run by a measured 200, which includes the analysis of the last group
    to finish. The run itself is checked against the specification's group
    launch figures, with the analysis read from `ANALYSIS_CYCLES` after each
    level.
  - The supply level code changes in the same cycle as the request rises;
    the specification asks the regulator to sample it after synchronizing
    the request.
  - The sequencer's unit bench model was written by the unit's designer
    after the RTL; the top-level C model is the independent check.
  - `vmin_timeout_long` simulates time-outs of 2^25 and 2^22 cycles in the
    unit bench and takes about 100 s of the test stage.
- ROM signature and CAM tests: built, linted and elaborated on every build
  (the build without the option included), tested by the `romcam` family
  (29 top-level tests against the C model, and `romcam_no_option` in the
  build without the three later options) and by a unit bench of 11 tests in
  two builds, one with `RomSignature` at zero. Synthesized at the core clock,
  laid out in its own unit and run at gate level with a ROM and a CAM run.
  Mutant rows 63 to 68 are killed on the unit bench or proved by eqy, and
  the two mutants that survived the unit bench's own check are proved
  equivalent from reset (`make mutant-proofs`). What remains:
  - ASAP7 has no CAM macro, so the CAM array is a black box in synthesis and
    outside every layout unit, and the wires between a CAM collar and its
    macro are timed only by the unit's port delays. The ROMs are fakeram7
    SRAM macros that are never written. At gate level the CAM is a
    plain-Verilog model written from the specification, since Icarus has no
    DPI for the testbench's array model.
  - The builds without the ECC log, without the sweep and without the ROM and
    CAM tests are linted and elaborated each alone, but simulated only
    together, in one build with all three off.
  - With `HasRomCam` at 0 a write of `RC_EN` is refused with an error
    response, as for the registers of the other absent options, rather than
    ignored.
  - `romcam_selftest_stop` takes about 30 s, since the self-test reaches
    group 12 only after every SRAM group has been launched.
- Every bench counts its checks, and a test passes only with no error and at
  least one check of its own body. In the top-level bench and the chain, TAP,
  engine, ECC log, register, lane, fuse, Vmin and ROM and CAM benches the
  every-cycle monitors and the access tasks are counted apart and never
  satisfy that rule. The comparisons inside the fuse macro, regulator and TAP driver
  models still raise errors but are not counted.

Every mutant of the table is killed by its test or proved equivalent, apart
from the two waived with their reasons (rows 14 and 16). Row 10 is killed by
the formal check `abr_merge_slot_check`, rows 12, 41 and 55 are proved by
their SymbiYosys proofs and rows 47, 57, 60, 66 and 68 by their eqy proofs
(`make mutants` runs them for a row that survives its tests, `make
mutant-proofs` runs them alone).
