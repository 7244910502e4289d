Layout
======

The whole design is far past the specification's 40,000 cells for one
layout run and holds 248 fakeram7 macros, so layout takes it unit by unit. Every unit runs the flow of ``$FLOW_HOME`` for ASAP7 from
``syn/config.mk`` and ``syn/constraint.sdc``, the same two files as
``make synth``, at the core clock of 2,500 ps and TCK of 20,000 ps, and is
timed at the slow (WC) and fast (BC) corners. The runs are::

   make pnr BUILD=build
   make pnr-unit UNIT=tag_collar BUILD=build
   make pnr-report BUILD=build

``make pnr`` runs every unit in turn and then the report. ``make pnr-unit``
runs one unit from synthesis to the final report, then ``syn/pnr_sta.tcl``
on the routed unit. ``make pnr-report`` prints the table below from the
reports of the units that have run, and fails when a unit's report is
missing or does not parse, or when a unit misses a criterion. The flow works
in ``$(BUILD)/pnr``, with one folder per unit under ``reports``, ``results``
and ``logs``. ``NUM_CORES`` sets the flow's threads (4 by default).

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Top
     - Contents
     - Macros
     - Core (um)
   * - ``tag_collar``
     - ``abr_collar``, tag shape
     - one tag collar with its RAM wrapper
     - 3 fakeram7_2048x39, 3 fakeram7_64x28
     - 106 x 186
   * - ``dbuf_collar``
     - ``abr_collar``, data-buffer shape
     - one data-buffer collar with its RAM wrapper
     - 4 fakeram7_2048x39
     - 141 x 186
   * - ``trk_collar``
     - ``abr_collar``, tracker shape
     - one tracker collar with its RAM wrapper
     - 3 fakeram7_2048x39
     - 106 x 186
   * - ``sched``
     - ``syn/abr_pnr_sched.sv``
     - scheduler and the shared microcode store
     - none
     - 40% utilization
   * - ``regs``
     - ``syn/abr_pnr_regs.sv``
     - register block, TAP, bridge and both reset synchronizers
     - none
     - 40% utilization
   * - ``fuse``
     - ``syn/abr_pnr_fuse.sv``
     - fuse controller, repair bus, repair chain control, self-test
       sequencer with its strap synchronizer, and bitmap dump
     - none
     - 20% utilization, for its 1,444 pins
   * - ``lane``
     - ``abr_lane``
     - one lane
     - none
     - 40% utilization

The wrappers under ``syn/`` only connect the modules of a unit as
``abr_top`` does and bring every other net out to a port. The collars place
their macros with ``syn/macro_place.tcl``: the fakeram7 pins all sit on the
left edge, so the tall macros stand in a row, each facing a 12 um routing
channel, and the tag bank's spare-row macros sit in a row above them. The
other units have no macro.

Constraints
-----------

The constraint file is written for the chip and for every unit. It creates
the core clock on ``clk_i`` and TCK on ``tck_i`` only where the port exists,
and the two clocks are asynchronous groups where both do. Every port that is
not a clock or a TAP pin is timed on the core clock with a maximum delay of
750 ps and a minimum delay of 40 ps (outputs -40 ps), so an inner port of a
unit has the budget of a chip port. The TAP pins keep their TCK delays. The
only exception is the false path from the static self-test strap, which is
read through a synchronizer. Recovery and removal of the resets are checked
in layout, where the reset tree is built.

Hold is repaired with a margin of 20 ps (``HOLD_SLACK_MARGIN``), so that a
path just met after the clock tree does not turn negative with the
parasitics of the detailed route. The clock is not relaxed for any unit.

Results
-------
``make pnr-report`` prints, per unit and corner, the routed nets against the
nets that need wires, the router's DRC count, the worst and total negative
slack of setup and hold, the logic cells (fill and tap cells left out), the
macros and the core utilization, macros included. A unit meets the
criteria when every net is routed, the router reports no violation, and no
setup or hold slack is negative at either corner. The parasitics are those
that the flow extracts after the detailed route. ``--paths`` adds the five
worst paths of each check and corner.

.. list-table::
   :header-rows: 1

   * - Unit
     - Corner
     - Routed nets
     - DRC
     - Setup WNS / TNS (ps)
     - Hold WNS / TNS (ps)
     - Cells
     - Utilization
     - Verdict
   * - ``tag_collar``
     - WC
     - 3,869 of 3,869
     - 0
     - +245.4 / 0
     - +80.6 / 0
     - 3,522 and 6 macros
     - 54.8%
     - met
   * - ``tag_collar``
     - BC
     - 3,869 of 3,869
     - 0
     - +654.4 / 0
     - +36.7 / 0
     - 3,522 and 6 macros
     - 54.8%
     - met
   * - ``regs``
     - WC
     - 3,475 of 3,475
     - 0
     - +109.4 / 0
     - +22.9 / 0
     - 3,162
     - 47.6%
     - met
   * - ``regs``
     - BC
     - 3,475 of 3,475
     - 0
     - +589.8 / 0
     - +24.6 / 0
     - 3,162
     - 47.6%
     - met

The tag collar's worst setup path at WC runs from the inputs to
``fn_rdata_o`` through the read steering (9 levels, +245.4 ps), with both
port delays at 750 ps. Its worst hold path at BC runs from ``com_col_i`` to
a spare-row macro's ``wd_in`` (+36.7 ps). Hold repair after the clock tree
added 811 buffers, most on paths from inputs with their 40 ps minimum delay
to registers and to macro pins with a 50 ps hold time.

The register unit's worst setup path is the APB read, from ``psel_i``
through the address decode to ``prdata_o`` (11 levels, +109.4 ps at WC). It
ran in 24 min.

The tag collar ran in 1 h 37 min with ``NUM_CORES=4`` on a machine shared
with other builds (load average above 30 on eight cores), 1 h 23 min of it in
the detailed route, which used about one core. The router ended its first
pass with 1,541 violations and its last with none.

What was not run
----------------

* The lane (about 25,000 cells, under the specification's limit, so at full
  size) and the scheduler unit were in detailed routing when this release
  was made, on the design before the search's evaluation stage. They have no
  figures yet.
* The data-buffer and tracker collars have not run to the end. The fuse
  unit's first run stopped at pin placement, because its core at 40%
  utilization was too small for its 1,444 pins, and the run at 20% has not
  been made.
* The register unit ran on the register block before its second copy of a
  deferred TAP request was removed. The block is smaller since, and its
  layout was not repeated.
* The whole design in one layout, which is far past the specification's
  40,000 cells.
* Gate-level simulation of the routed units.
