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
``TEST PASSED`` or ``TEST FAILED`` line. A cycle watchdog in every bench fails
a run that hangs. ``make test`` builds every bench, runs every listed test and
ends with the tally.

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
       copy), record monitor at the lane record interface
   * - Repair rate
     - ``dv/tests/rate/abr_rate_tb.sv``
     - One local analyzer fed 10,000 clustered fault maps per shape, checked
       against the exhaustive solver
   * - Analyzer
     - ``dv/tests/unit/analyzer/abr_analyzer_tb.sv``
     - Directed and random cases of the merge pipeline, spare defects and the
       search, and the failure-collection unit
   * - March engine
     - ``dv/tests/unit/engine/abr_engine_tb.sv``
     - Command stream against a generator written from the specification
   * - Collar
     - ``dv/tests/unit/collar/abr_collar_tb.sv``
     - Steering, compare, repair register with fused flags and marks, chain
       shifting and the repair bus
   * - Register block
     - ``dv/tests/unit/regs/abr_regs_tb.sv``
     - Every register, every error case, TAP port ordering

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
     - ``make test`` (``rate_tag_local``, ``rate_dbuf``, ``rate_trk``)
   * - Analysis time
     - solution within 2,000 cycles of the last element
     - ``make test`` (worst case printed by the rate tests)
   * - Bitmap depth
     - smallest depth reaching the repair-rate target on every shape
     - ``make sweep``
   * - Power-up
     - fuse read, decode and broadcast within 8,000 cycles of reset release
     - not measured yet (decode and broadcast not built)
   * - Area
     - under 4% of the served macro area at bit density
     - ``make synth``
   * - Core clock
     - 400 MHz at the ASAP7 slow corner
     - ``make synth``

Test plan
---------

Cover points are the cases each test must reach. A case for a unit that is
not built yet stays in the plan with no test.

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
       boundary, hold, all four memories of a group failing in one cycle
     - ``march_program``, ``march_retention_pause``, ``march_stop``,
       ``march_same_cycle``, ``engine_*``
   * - Steering
     - rows on spare rows and bits on spare columns seen at their logical
       address, functional data kept through repairs
     - ``march_steering``, ``repair_fn_traffic``, ``repair_rep_wr_traffic``,
       ``collar_*``
   * - Repair flow
     - zero failures on retest after repair on all 48 memories, defective
       spare row and spare column slot, early verdict, budgets 1, 3, 4 and a
       change in mid-run
     - ``repair_*``
   * - Analysis
     - back-to-back records on different rows, bit-line faults in both
       orders, three failing words on one tag word line, bitmap overflow,
       spare defects, retest analysis, cycle cap
     - analyzer bench, ``rate_*``
   * - Registers
     - every reset value and access, every error case, first access after
       reset, reset under traffic, start gating by broadcast and quiesce
     - ``regs_*``
   * - Fuse store
     - round trip across three insertions, reset during header, record and
       trailer programming, a header that fails to blow, power-up target
     - not built
   * - Repair chain
     - exact chain length, readout leaves the image unchanged, chain request
       refused while busy, requester reset during a load
     - not built
   * - Group allocation
     - global rows only with the whole tag group in the run, word line across
       four blocks, common columns
     - not built

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of
the repository and runs the test named in the row. These are deliberate test
bugs, drawn by ``scripts/mutants.py`` with ``shuf`` over the lines of the
units whose own tests pass, each with a fault from a fixed operator list. A
mutant counts as killed only when its test fails in simulation (a check, an
assertion or the cycle watchdog). A build error or a wall-clock time-out is
not a kill.
