# Arcturus-BISR

Memory built-in self-test and self-repair for the 48 SRAMs of a directory home
node: March tests at speed, failure collection at full rate, redundancy
analysis and soft repair with retest, in SystemVerilog for ASAP7 at 400 MHz.

```
        APB4                         TAP (not built)
          |                             |
    abr_apb_regs ----------------------+
          |
    abr_scheduler ----------------------------+
     |          |                              |
  lane 0 ... lane N-1                          |
  +------------------------+                   |
  | abr_lane_ctrl          |                   |
  | abr_march_engine       |             abr_repair_bus <-- abr_fuse_ctrl
  | abr_fail_collect       |                   |
  | abr_local_analyzer x 4 |                   |
  +------------------------+                   |
     | commands     ^ failure summaries        |
  abr_group_cmd     |                          v
     |              |            repair registers, abr_group_repair x 8
  abr_collar x 48 --+----------------------------
     |
  abr_ram (testbench array model, or ASAP7 fakeram7 tiles)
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
- Microcoded March engine per lane: March C-, March SS, checkerboard and
  retention built in, 16 programmable elements, fast-row and fast-column
  order, address complement, four data backgrounds, retention pause, hold and
  stop at an element boundary, one operation per cycle with no bubble.
- Two lanes (1 to 4) shared by the 12 test groups under a power budget in
  memories at once, with passes for groups larger than the budget.
- Failure collection at one record per memory per cycle with no stall.
- Local-spare analyzer per memory slot: 1-D bitmap of 6 entries with three
  column identifiers each, column table with failing-row counts, must-repair
  rows and columns, spare-row and spare-slot defect rules, early unrepairable
  verdict, sequential allocation search with a cycle cap, and a check of the
  solution against every stored failure before it is sent.
- Test only, test and analyze, and test, repair and retest modes with 1 to 3
  repair passes, per-memory status, done and fail summaries and an interrupt.
- Repair bus with round-robin arbitration that refuses a record for an
  enabled or absent spare, group repair registers for global rows and common
  columns (written over APB; no lane allocates them yet).
- APB4 register block with the whole register map, error responses,
  software quiesce, and start, record writes and chain commands gated by the
  power-up broadcast and by quiesce.
- Power-on self-test with soft repair behind a strap, and an in-system test
  under the quiesce handshake with a 4,096-cycle time-out, both driving the
  scheduler through a start multiplexer.
- Bitmap dump of one memory into a two-record FIFO read through `DUMP_DATA`,
  with the March engine held so that no record is lost.
- Build options without the self-test sequencer, fuse programming or the dump,
  each linted and elaborated alone and all together.

## Test command

```
make ci
```

It runs `make lint`, `make elab`, `make test` and `make mutants` and ends with
one `N passed, N failed` line. `.ci/run` installs what these use and calls it.
`make sweep` (bitmap sizing) and `make synth` (needs `$FLOW_HOME`) run outside
CI.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Repair rate, tag bank with local spares | 98% of exhaustive | 100.00% (5,637 of 5,637), no uncovered repair | `make test` (`rate_tag_local`) |
| Repair rate, data buffer | 98% of exhaustive | 100.00% (8,284 of 8,284), no uncovered repair | `make test` (`rate_dbuf`) |
| Repair rate, tracker | 98% of exhaustive | 100.00% (8,304 of 8,304), no uncovered repair | `make test` (`rate_trk`) |
| Analysis after the last element | 2,000 cycles | worst 43 cycles over the 30,000 maps | `make test` (`rate_*`) |
| Bitmap depth | smallest depth meeting 98% on every shape | 6 entries | `make sweep` |
| Retest after repair | zero failures on all 48 memories | zero, with functional data checked | `make test` (`repair_all_random`, `repair_all_random_order`) |
| Core clock at the slow corner | 2,500 ps | worst setup slack +372 ps, no failing endpoint, before placement | `make synth` |
| Standard-cell area | under 4% of served macro area | 9.07% (23,972 um2 of 264,385 um2) | `make synth` |
| Power-up | 8,000 cycles | not measured, decode and broadcast not built | |

## Known issues

Units not built yet, with the ports they hold idle:

- TAP and TAP bridge: `tdo_o` and `tdo_en_o` are held low, and the register
  block's TAP access port is tied off.
- Fuse controller decode, broadcast and programming: after reset the fuse
  words are read in order and repair-loaded is set with no record broadcast.
  `fuse_prog_o` stays low and `FUSE_CTRL` writes are refused.
- Repair chain controller: the repair registers have their shift ports, but
  chain enables are tied low and `CHAIN_CTRL` writes are refused.
- Group allocator: lanes never allocate global rows or common columns, so a
  tag bank is repaired with its two local rows and one local column only.
- `FEATURE` reports fuse programming as absent in every build until that unit
  exists.

Figures missed and weaknesses:

- Area: 9.07% of the served macro area against a target under 4%, after two
  attempts. The best figure was 8.44%, on the first run with the tiling of
  least macro area; the current tiling trades about 700 um2 of logic for
  116,000 um2 less macro area than the all-fakeram7_2048x39 tiling. Tag
  collars (about 288 um2 each) and the eight local analyzers (about 800 um2
  each) are most of the logic. See `doc/synthesis.rst`.
- The early unrepairable verdict counts must-repair lines against all free
  spares instead of the free spares less the must-repair lines of the other
  kind, so some maps that are already unrepairable are called so only at
  analysis (for example seed 8 of `rate_tag_local`). The final verdict is
  right, and the repair-rate tests do not check the early flag.
- CI takes longer than the ten minutes aimed at: a clean run of `.ci/run` took
  22 minutes on eight cores, mostly the C++ compile of the top-level testbench
  and the unit-bench builds of the mutants.
- The scheduler and lane control have no unit bench, and a top-level build
  per mutant does not fit the CI time, so their share of the 30 mutants is not
  drawn yet. 26 are drawn; `dv/mutants/mutants.tsv` lists them, and two
  equivalent survivors are waived there with their reasons.

Surviving mutants (deliberate test bugs in `dv/mutants/mutants.tsv` that no
test catches yet):

- `mutant_7`: common-column spares reported to an analyzer are never
  exercised by the analyzer bench, so a wrong address compare survives.
- `mutant_10`: a fold loop running one entry past the bitmap survives; it is
  probably equivalent (the extra index is out of range) but not proved.
- `mutant_11`: a different reset value of the search's candidate flag
  survives; the flag is read only together with a valid flag that resets to
  zero, so it is probably equivalent, but not proved.
- `mutant_26`: a report loop in the collar running one spare row past the
  end survives; the next loop writes the same report word, so it is probably
  equivalent, but an eqy proof did not finish in its ten-minute run.
- `mutant_12`: the final solution check is a safety net behind a search that
  only offers covering solutions, so weakening its column accumulation is not
  seen by any test.
