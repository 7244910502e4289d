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
     - register block, TAP, bridge, ECC log, run-time repair sequencer, Vmin
       sweep with its acknowledge synchronizer and both reset synchronizers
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
   * - ``romcam``
     - ``syn/abr_pnr_romcam.sv``
     - ROM and CAM sequencer with its MISR and checker, the two ROM collars
       with their wrappers and the four CAM collars
     - 2 fakeram7_256x256
     - 126 x 106

The wrappers under ``syn/`` connect the modules of a unit as ``abr_top``
does and bring every other net out to a port. The register unit also forms
the glue that ``abr_top`` has around its modules: the register block's busy
input, the free term of the run-time repair and lane 0's end in log mode,
each from the same terms. The path from the APB inputs through the register
decode and the claim to the sequencer's grant register, and the log's start
from that register, are therefore inside the unit.

The CAM arrays are outside every unit, because ASAP7 has no CAM macro
(the synthesis notes describe the black box). The pins of the ROM and CAM
unit that face the CAM macros (command out, read word and match vector in)
are unit ports and are timed like every other port. The functional match
vector goes from the macro to the chip's port and does not enter the unit.

The collars and the ROM unit place their macros with
``syn/macro_place.tcl``: the fakeram7 pins all sit on the left edge, so the
tall macros stand in a row, each facing a 12 um routing channel, and the tag
bank's spare-row macros sit in a row above them. The two ROM macros stand in
a row at the bottom of their unit, each facing a 20 um channel, because each
brings 523 pins to its edge. The other units have no macro.

Constraints
-----------

The constraint file is written for the chip and for every unit. It creates
the core clock on ``clk_i`` and TCK on ``tck_i`` only where the port exists,
and bounds every path between the two clocks where both do (one core
period into the core, one TCK period into TCK, no hold check), which only the
register unit has. Every port that is
not a clock or a TAP pin is timed on the core clock with a maximum delay of
750 ps and a minimum delay of 40 ps (outputs -40 ps), so an inner port of a
unit has the budget of a chip port. The TAP pins keep their TCK delays. Apart
from the bounds between the clocks, the only exception is the false path from
the static self-test strap, which is read through a synchronizer. Recovery and removal of the resets are checked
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
worst paths of each check and corner. Where a unit has both clocks, the report
also gives the endpoints and worst slack of the paths between them, and a
unit with no such timed path fails. Where a unit has the macro reset port and
macros, it gives the same for the paths from that port to the macro pins,
timed through the registers' clear arcs, and a negative one misses.

Closing run of the reset and crossing fixes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Seven units ran again after three changes: the macro reset of the collars,
the scheduler's run state and the ROM and CAM sequencer, the reset
synchronizer that makes it, the self-test's stop held until the broadcast
ends, and the bound on the paths between the core clock and TCK. Each ran
with ``make pnr-unit UNIT=<unit> NUM_CORES=2``, up to four side by side: the
register unit in 45 minutes, the collars in 31 to 34, the scheduler in 29,
the ROM and CAM unit in 25 and the fuse unit in 17. The lane's modules did
not change. The register unit ran on a reset synchronizer that differs from
the present one only in a comment and a lint waiver, and every other unit on
the present RTL of its modules. All seven meet every criterion at both
corners, so every unit has a layout of the present RTL.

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
   * - ``regs``
     - WC
     - 14,407 of 14,407
     - 0
     - +29.6 / 0.0
     - +67.4 / 0.0
     - 13,979
     - 45.4%
     - met
   * - ``regs``
     - BC
     - 14,407 of 14,407
     - 0
     - +563.6 / 0.0
     - +30.5 / 0.0
     - 13,979
     - 45.4%
     - met
   * - ``tag_collar``
     - WC
     - 3,873 of 3,873
     - 0
     - +251.3 / 0.0
     - +60.5 / 0.0
     - 3,520 and 6 macros
     - 54.8%
     - met
   * - ``tag_collar``
     - BC
     - 3,873 of 3,873
     - 0
     - +660.4 / 0.0
     - +26.2 / 0.0
     - 3,520 and 6 macros
     - 54.8%
     - met
   * - ``dbuf_collar``
     - WC
     - 5,106 of 5,106
     - 0
     - +365.9 / 0.0
     - +103.5 / 0.0
     - 4,753 and 4 macros
     - 53.5%
     - met
   * - ``dbuf_collar``
     - BC
     - 5,106 of 5,106
     - 0
     - +720.5 / 0.0
     - +32.1 / 0.0
     - 4,753 and 4 macros
     - 53.5%
     - met
   * - ``trk_collar``
     - WC
     - 3,512 of 3,512
     - 0
     - +444.3 / 0.0
     - +61.1 / 0.0
     - 3,257 and 3 macros
     - 53.3%
     - met
   * - ``trk_collar``
     - BC
     - 3,512 of 3,512
     - 0
     - +749.7 / 0.0
     - +26.8 / 0.0
     - 3,257 and 3 macros
     - 53.3%
     - met
   * - ``sched``
     - WC
     - 11,480 of 11,480
     - 0
     - +57.3 / 0.0
     - +62.8 / 0.0
     - 11,233
     - 45.7%
     - met
   * - ``sched``
     - BC
     - 11,480 of 11,480
     - 0
     - +558.6 / 0.0
     - +37.8 / 0.0
     - 11,233
     - 45.7%
     - met
   * - ``fuse``
     - WC
     - 6,916 of 6,916
     - 0
     - +551.0 / 0.0
     - +28.3 / 0.0
     - 5,782
     - 26.8%
     - met
   * - ``fuse``
     - BC
     - 6,916 of 6,916
     - 0
     - +798.7 / 0.0
     - +24.0 / 0.0
     - 5,782
     - 26.8%
     - met
   * - ``romcam``
     - WC
     - 8,969 of 8,969
     - 0
     - +494.6 / 0.0
     - +70.8 / 0.0
     - 7,571 and 2 macros
     - 47.5%
     - met
   * - ``romcam``
     - BC
     - 8,969 of 8,969
     - 0
     - +887.7 / 0.0
     - +26.6 / 0.0
     - 7,571 and 2 macros
     - 47.5%
     - met

The register unit's paths between the clocks are all timed by their bound.
From TCK into the core clock 379 endpoints keep at least +886.9 ps at WC
(+1,359.5 ps at BC), the worst from the bridge's address register to the
``chain_read_o`` port. From the core clock into TCK 35 endpoints keep at
least +19,759.2 ps. With the constraint of the run before, which made the
clocks asynchronous groups, synthesis timing of the same unit finds no path
between them and fails, with 414 fewer endpoints timed.

The macro reset reaches the macro pins through the clear arcs of the
collar registers and through the functional enable gate. Timed through those
arcs from the ``rst_macro_ni`` port, every macro input pin it reaches meets
setup and hold at both corners:

.. list-table::
   :header-rows: 1

   * - Unit
     - Macro pins
     - WC setup / hold (ps)
     - BC setup / hold (ps)
   * - ``tag_collar``
     - 211
     - +682.8 / +238.6
     - +1,243.7 / +82.1
   * - ``dbuf_collar``
     - 182
     - +540.2 / +243.4
     - +1,171.1 / +92.8
   * - ``trk_collar``
     - 122
     - +780.0 / +205.6
     - +1,299.1 / +71.6
   * - ``romcam``
     - 18
     - +868.2 / +654.8
     - +1,342.9 / +271.8

The same arcs give the tag collar one port-to-port path below zero at WC,
from ``rst_macro_ni`` through a spare enable to the bus answer ``rsp_o[13]``
(-56.6 ps with 750 ps of input and of output delay). It is not a macro pin,
inside the chip the macro reset comes from a register rather than a port,
and the bus that reads the answer is in reset then. The units' own figures
above leave the clear arcs out, as every earlier run did.

The worst setup path of the register unit at WC runs from ``run_busy_i`` to
``chain_read_o`` (19 levels, +29.6 ps) and of the scheduler unit from
``uc_addr_i`` to ``fetch_elem_o`` (15 levels, +57.3 ps), both port to port
with 750 ps of input and of output delay.

Closing run of the Vmin sweep
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The collars (copy path restructured), the lane (control clean-up and the
logical run) and the register unit (the sweep's start-cycle status, its
rise time-out and the settle time-out's new lowest value) ran on the final
RTL of the sweep. The scheduler and fuse units' modules did not change after
the run above, so with these five every unit has a layout of the present
RTL. All five meet every criterion at both corners.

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
     - 4,094 of 4,094
     - 0
     - +75.6 / 0.0
     - +69.4 / 0.0
     - 3,742
     - 54.9%
     - met
   * - ``tag_collar``
     - BC
     - 4,094 of 4,094
     - 0
     - +577.7 / 0.0
     - +17.8 / 0.0
     - 3,742
     - 54.9%
     - met
   * - ``dbuf_collar``
     - WC
     - 5,323 of 5,323
     - 0
     - +436.7 / 0.0
     - +103.2 / 0.0
     - 4,971
     - 53.6%
     - met
   * - ``dbuf_collar``
     - BC
     - 5,323 of 5,323
     - 0
     - +742.9 / 0.0
     - +45.5 / 0.0
     - 4,971
     - 53.6%
     - met
   * - ``trk_collar``
     - WC
     - 3,778 of 3,778
     - 0
     - +459.3 / 0.0
     - +99.2 / 0.0
     - 3,524
     - 53.4%
     - met
   * - ``trk_collar``
     - BC
     - 3,778 of 3,778
     - 0
     - +760.7 / 0.0
     - +22.6 / 0.0
     - 3,524
     - 53.4%
     - met
   * - ``regs``
     - WC
     - 14,059 of 14,059
     - 0
     - +20.0 / 0.0
     - +63.2 / 0.0
     - 13,741
     - 45.2%
     - met
   * - ``regs``
     - BC
     - 14,059 of 14,059
     - 0
     - +543.1 / 0.0
     - +29.5 / 0.0
     - 13,741
     - 45.2%
     - met
   * - ``lane``
     - WC
     - 32,793 of 32,793
     - 0
     - +325.6 / 0.0
     - +61.9 / 0.0
     - 31,961
     - 44.0%
     - met
   * - ``lane``
     - BC
     - 32,793 of 32,793
     - 0
     - +742.8 / 0.0
     - +27.0 / 0.0
     - 31,961
     - 44.0%
     - met

The tag collar's worst setup path at WC runs from ``com_col_i[15]`` to
``fn_rdata_o[79]`` through the read steering (9 levels, port to port), and
the lane's from the group allocator's state to the search engine's solution
(30 levels). The register unit keeps its port-to-port path from
``penable_i`` to ``prdata_o[10]`` (14 levels), now met by 20.0 ps at WC with
750 ps of input and of output delay. The lane's detailed route peaked at
10.0 GB.

Run times, each with ``make pnr-unit`` beside the other layout runs,
``make synth`` and test builds: the lane with ``NUM_CORES=4`` in about
52 minutes (31 of them in the detailed route), the tag collar in 26 minutes,
the data-buffer collar in 30, the tracker collar in 22 and the register unit
in 37, each with ``NUM_CORES=2``.

Vmin sweep run
~~~~~~~~~~~~~~

The register unit now holds ``abr_vmin`` and its acknowledge synchronizer
beside the register block, the TAP, the bridge and the ECC unit, with about
60 more pins for the sweep's start, stop and memory enables, the
supply-nominal status, the counted quiesce acknowledge and the regulator
port. The fuse unit's self-test sequencer gained the supply-nominal input,
and the scheduler unit keeps the run settings' new bit. The three ran on the
RTL with the Vmin sweep (``make pnr-unit UNIT=regs`` with ``NUM_CORES=3`` in
32 minutes, ``UNIT=sched`` with ``NUM_CORES=3`` in 20 minutes and
``UNIT=fuse`` with ``NUM_CORES=2`` in 12 minutes, beside synthesis and test
builds), and all three meet every criterion at both corners.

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
   * - ``regs``
     - WC
     - 14,069 of 14,069
     - 0
     - +88.5 / 0.0
     - +63.2 / 0.0
     - 13,751
     - 45.2%
     - met
   * - ``regs``
     - BC
     - 14,069 of 14,069
     - 0
     - +587.4 / 0.0
     - +28.0 / 0.0
     - 13,751
     - 45.2%
     - met
   * - ``sched``
     - WC
     - 11,641 of 11,641
     - 0
     - +111.3 / 0.0
     - +61.5 / 0.0
     - 11,399
     - 46.2%
     - met
   * - ``sched``
     - BC
     - 11,641 of 11,641
     - 0
     - +585.8 / 0.0
     - +35.9 / 0.0
     - 11,399
     - 46.2%
     - met
   * - ``fuse``
     - WC
     - 7,151 of 7,151
     - 0
     - +510.7 / 0.0
     - +46.3 / 0.0
     - 6,026
     - 27.2%
     - met
   * - ``fuse``
     - BC
     - 7,151 of 7,151
     - 0
     - +781.2 / 0.0
     - +30.9 / 0.0
     - 6,026
     - 27.2%
     - met

The register unit's worst setup path at WC runs from ``penable_i`` to
``prdata_o[13]`` (10 levels), a port-to-port path with 750 ps of input and
output delay, and its worst hold paths are the TAP bridge's synchronizers.
The scheduler unit's worst setup path runs from ``uc_addr_i[2]`` to
``fetch_elem_o[1]`` through the microcode store (15 levels), also port to
port, and the fuse unit's is the repair bus arbitration from a lane request
to a grant (10 levels).

The collars (copy path restructured) and the lane (control clean-up and the
logical run) changed as well. They ran in the closing run above.

Run-time repair run
~~~~~~~~~~~~~~~~~~~

The units that the run-time repair changed ran again on its RTL with the
registered grant: the three collars (copy path), the scheduler unit (log-mode
launch), the register unit (now with the ECC log and the sequencer) and the
lane (log mode and walker). The fuse unit's modules did not change, but its
dump port carries the wider lane command, so it ran again too. Every unit
meets every criterion at both corners.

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
     - 4,522 of 4,522
     - 0
     - +145.4 / 0
     - +79.6 / 0
     - 4,170 and 6 macros
     - 55.1%
     - met
   * - ``tag_collar``
     - BC
     - 4,522 of 4,522
     - 0
     - +604.0 / 0
     - +27.4 / 0
     - 4,170 and 6 macros
     - 55.1%
     - met
   * - ``dbuf_collar``
     - WC
     - 6,440 of 6,440
     - 0
     - +229.7 / 0
     - +101.5 / 0
     - 6,088 and 4 macros
     - 54.0%
     - met
   * - ``dbuf_collar``
     - BC
     - 6,440 of 6,440
     - 0
     - +610.9 / 0
     - +36.4 / 0
     - 6,088 and 4 macros
     - 54.0%
     - met
   * - ``trk_collar``
     - WC
     - 4,221 of 4,221
     - 0
     - +371.9 / 0
     - +83.4 / 0
     - 3,967 and 3 macros
     - 53.6%
     - met
   * - ``trk_collar``
     - BC
     - 4,221 of 4,221
     - 0
     - +690.6 / 0
     - +18.9 / 0
     - 3,967 and 3 macros
     - 53.6%
     - met
   * - ``sched``
     - WC
     - 13,045 of 13,045
     - 0
     - +118.2 / 0
     - +71.9 / 0
     - 12,808
     - 46.0%
     - met
   * - ``sched``
     - BC
     - 13,045 of 13,045
     - 0
     - +586.8 / 0
     - +37.5 / 0
     - 12,808
     - 46.0%
     - met
   * - ``regs``
     - WC
     - 10,217 of 10,217
     - 0
     - +35.9 / 0
     - +60.1 / 0
     - 9,878
     - 43.7%
     - met
   * - ``regs``
     - BC
     - 10,217 of 10,217
     - 0
     - +572.9 / 0
     - +30.8 / 0
     - 9,878
     - 43.7%
     - met
   * - ``fuse``
     - WC
     - 7,156 of 7,156
     - 0
     - +551.8 / 0
     - +40.6 / 0
     - 6,030
     - 27.4%
     - met
   * - ``fuse``
     - BC
     - 7,156 of 7,156
     - 0
     - +789.6 / 0
     - +29.6 / 0
     - 6,030
     - 27.4%
     - met
   * - ``lane``
     - WC
     - 32,398 of 32,398
     - 0
     - +318.4 / 0
     - +61.2 / 0
     - 31,569
     - 44.0%
     - met
   * - ``lane``
     - BC
     - 32,398 of 32,398
     - 0
     - +751.6 / 0
     - +24.7 / 0
     - 31,569
     - 44.0%
     - met

The copy path adds 648 cells to the tag collar. Its worst setup path at WC
still runs from ``com_col_i`` through the read steering to ``fn_rdata_o``
(10 levels, +145.4 ps, +245.4 ps at release 1.0), and its worst hold path at
WC ends at the copy path's ``skip_spare_q`` register (+79.6 ps). The tracker
collar grows by 538 cells. Its worst setup path at WC runs from
``test_mode_i`` to ``fn_rdata_o`` (8 levels, +371.9 ps), and its worst hold
path at BC ends at a macro's address pin (+18.9 ps).

The data-buffer collar grows by 1,509 cells, the most of the three. Its worst setup
path at WC runs from ``rst_ni`` to ``fn_rdata_o`` (16 levels, +229.7 ps, port
to port), and its worst hold path at BC ends at a macro's data pin
(+36.4 ps). The router needed seven passes (2,099 violations after the first,
then 456, 446, 12, 4, 4 and none).

The scheduler unit's worst setup path is still the port-to-port path from
``uc_addr_i`` through the store's read multiplexer to ``fetch_elem_o`` (17
levels, +118.2 ps at WC).

The register unit has 9,878 cells, 3.4 times its release size, most of them
the ECC log. Its worst setup path at WC runs from ``penable_i`` to
``uc_we_o`` (10 levels, +35.9 ps), a port-to-port path with 750 ps of input
and output delay, so inside the chip it has 1,500 ps more. The worst hold
path at WC ends in the log's spare register (+60.1 ps), and at BC in the TAP
bridge's synchronizer (+30.8 ps).

The lane has 31,569 cells after placement and repair, under the
specification's limit. It ran with ``NUM_CORES=6`` beside the other layout
runs and ``make synth`` and took 2 h 1 min, 90 minutes of it in the detailed
route with a peak of 10.6 GB. The router's violations went from 8,976 after
its first pass to 1,434, 1,229, 75, 5, 4, 4 and none. The worst setup path at
WC runs from the group allocator's state into the search's candidate
registers (26 levels, +318.4 ps), and the worst hold paths at both corners
are one-level paths in the failure collection's alignment delay line
(+24.7 ps at BC).

Run times with ``NUM_CORES=2`` on the shared machine (load average 9 to 15 on
eight cores): tag collar 1 h 34 min, scheduler unit 1 h 51 min, register
unit 1 h 41 min, data-buffer collar 2 h 0 min, tracker collar 58 min, fuse
unit 37 min.

Release 1.0 run
~~~~~~~~~~~~~~~

Release 1.0 (commit 8b79a87) ran every unit before the run-time repair.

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
   * - ``dbuf_collar``
     - WC
     - 4,929 of 4,929
     - 0
     - +267.1 / 0
     - +102.3 / 0
     - 4,579 and 4 macros
     - 53.5%
     - met
   * - ``dbuf_collar``
     - BC
     - 4,929 of 4,929
     - 0
     - +635.6 / 0
     - +25.3 / 0
     - 4,579 and 4 macros
     - 53.5%
     - met
   * - ``trk_collar``
     - WC
     - 3,681 of 3,681
     - 0
     - +327.7 / 0
     - +101.0 / 0
     - 3,429 and 3 macros
     - 53.4%
     - met
   * - ``trk_collar``
     - BC
     - 3,681 of 3,681
     - 0
     - +710.6 / 0
     - +22.0 / 0
     - 3,429 and 3 macros
     - 53.4%
     - met
   * - ``sched``
     - WC
     - 11,292 of 11,292
     - 0
     - +25.4 / 0
     - +66.7 / 0
     - 11,060
     - 46.9%
     - met
   * - ``sched``
     - BC
     - 11,292 of 11,292
     - 0
     - +548.6 / 0
     - +38.6 / 0
     - 11,060
     - 46.9%
     - met
   * - ``regs``
     - WC
     - 3,213 of 3,213
     - 0
     - +199.0 / 0
     - +19.4 / 0
     - 2,895
     - 47.9%
     - met
   * - ``regs``
     - BC
     - 3,213 of 3,213
     - 0
     - +634.3 / 0
     - +23.7 / 0
     - 2,895
     - 47.9%
     - met
   * - ``fuse``
     - WC
     - 7,230 of 7,230
     - 0
     - +451.9 / 0
     - +44.4 / 0
     - 6,102
     - 27.6%
     - met
   * - ``fuse``
     - BC
     - 7,230 of 7,230
     - 0
     - +751.7 / 0
     - +30.0 / 0
     - 6,102
     - 27.6%
     - met
   * - ``lane``
     - WC
     - 31,154 of 31,154
     - 0
     - +263.5 / 0
     - +57.8 / 0
     - 30,353
     - 43.9%
     - met
   * - ``lane``
     - BC
     - 31,154 of 31,154
     - 0
     - +750.2 / 0
     - +25.6 / 0
     - 30,353
     - 43.9%
     - met

The collars share one pattern. The worst setup path at WC runs from the
inputs to ``fn_rdata_o`` through the read steering (``test_mode_i`` in the
data-buffer and tracker collars, 11 and 10 levels), with both port delays at
750 ps, and the worst hold paths at BC end at a macro's address or data pin
with its 50 ps hold time (from ``com_col_i`` in the tag collar, from the row
register in the other two). Hold repair after the clock tree added 811, 1,387
and 1,135 buffers to the tag, data-buffer and tracker collars. The router
ended its first pass with 1,541, 1,279 and 1,138 violations and its last
with none.

The scheduler unit's worst setup path runs from the microcode address input
``uc_addr_i`` through the store's read multiplexer to ``fetch_elem_o`` (15
levels, +25.4 ps at WC). This is the narrowest margin of any unit: both ends
are ports of the unit with 750 ps of the period each, so inside the chip the
same path is a register-to-register path with 1,500 ps more. Hold repair
added 1,369 buffers.

The register unit ran again before the ECC log and the run-time repair
sequencer joined it, with the quiesce acknowledge counted only while the
request is high. Its worst setup path runs from ``psel_i`` to ``prdata_o``
(10 levels, +199.0 ps at WC), its worst hold path is +19.4 ps at WC, and it
ran in 24 minutes.

The fuse unit ran again on the RTL with the review changes (the repair bus
wrap by subtraction among them). Its worst setup path is the repair bus
arbitration from a lane request to a grant (10 levels, +451.9 ps at WC), at
20% utilization for its pins, and it took 24 minutes.

Run times, with ``NUM_CORES=2`` on a machine shared with other layout runs,
synthesis and test builds (load average 12 to 20 on eight cores): tracker
collar 1 h 35 min, data-buffer collar 1 h 13 min, scheduler unit 1 h 47 min,
fuse unit 43 min, register unit 24 min. The tag collar ran in 1 h 37 min with ``NUM_CORES=4``.

Lane at release 1.0
-------------------

The lane (``abr_lane``, 26,558 cells after synthesis and 30,353 after
placement and repair, under the specification's limit, so at full size) ran
alone on the machine with ``NUM_CORES=6`` and took 91 minutes, 60 of them in
the detailed route with a peak of 10.2 GB. The router's violations went from
9,032 after its first pass to 1,362, 1,034, 40, 2, 2 and none. The worst
setup path at WC runs from the group record input ``group_i`` through the
failure collection's record multiplexer to its record register (30 levels,
+263.5 ps), and the worst hold paths at either corner are one-level paths
inside the failure collection's alignment delay line (+25.6 ps at BC).

Two earlier runs did not reach a verdict. One was cut off in its detailed
route when its machine was stopped, and the next ran out of memory in its
detailed route beside a test build. The run above is the third, on the RTL
with the March engine's run-register resets, and it needed no change of the
floorplan.

The review changes that came after it restructure the lane without changing
its logic: named port widths, one signal per declaration, the control states
in the analyzer package, the four bitmap slots with the search and the
allocator wired in one module (``abr_lane_analysis``) and the lane control's
spare index split by field selects. ``make synth-unit UNIT=abr_lane`` before
and after them:

.. list-table::
   :header-rows: 1

   * - Module
     - Cells before
     - Cells after
     - Area before (um2)
     - Area after (um2)
   * - ``abr_lane``, whole
     - 26,558
     - 26,628
     - 3,370.1
     - 3,365.2
   * - bitmap merges, four
     - 11,647
     - 11,693
     - 1,574.1
     - 1,574.7
   * - bitmap slots, four
     - 3,875
     - 3,848
     - 539.5
     - 535.3
   * - search
     - 4,429
     - 4,349
     - 472.3
     - 466.3
   * - group allocator
     - 2,014
     - 2,039
     - 252.4
     - 254.7
   * - failure collection
     - 2,123
     - 2,247
     - 230.1
     - 234.9
   * - lane control
     - 1,475
     - 1,477
     - 172.2
     - 172.0
   * - March engine
     - 981
     - 961
     - 128.4
     - 126.0

The worst setup slack of the lane alone went from +761.4 ps to +733.5 ps
(the search's candidate path, 49 levels). The lane was laid out again after
these changes in the closing run of the Vmin sweep.

Lane control clean-up and the logical run
-----------------------------------------

The lane control now has one send step for the repair records of a test pass
and the spares of a run-time repair, whose window is one record in log mode.
Its decision no longer computes a status that log mode discards, and the
walker ends the spare test on a stop in one place. The same change adds the
logical test-only run of a Vmin sweep level. ``make synth-unit UNIT=abr_lane``
before and after:

.. list-table::
   :header-rows: 1

   * - Module
     - Cells before
     - Cells after
     - Area before (um2)
     - Area after (um2)
   * - ``abr_lane``, whole
     - 27,467
     - 27,699
     - 3,482.4
     - 3,515.9
   * - lane control
     - 1,836
     - 1,791
     - 211.4
     - 210.8
   * - walker
     - 482
     - 454
     - 64.0
     - 61.0
   * - March engine
     - 976
     - 996
     - 127.1
     - 132.5

The worst setup slack of the lane alone went from +784.3 ps to +707.9 ps,
both on the allocator-to-search path of the analysis, whose RTL did not
change. The lane control's own worst path went from +1,198.3 ps to
+1,195.1 ps. The modules whose RTL did not change account for +37.0 um2 of
the lane's +33.5 um2, each moving by up to 19.5 um2 between the two runs (the
first bitmap merge). The March engine's only change is one more field in its
list of unused settings.

Outside make, the lane control before and after, with the logical flag tied
to 0, was compared by a SymbiYosys miter, proved by k-induction at depth 4
under two assumptions on the inputs (a bus answer only to an outstanding
write, and the mode held through the run). The walker before and after was
compared by eqy (all 100 partitions equivalent). The lane was laid out on
this RTL in the closing run of the Vmin sweep.

Collars after the steering split
--------------------------------

The three collar units ran again after the collar's steering moved into
``abr_collar_steer``, with ``make pnr-unit UNIT=tag_collar``,
``UNIT=dbuf_collar`` and ``UNIT=trk_collar`` at ``NUM_CORES=2``. All three
meet every criterion at both corners. Each has fewer cells than in the closing
run of the Vmin sweep, and the tag collar's worst setup slack at WC rose from
+75.6 ps to +217.3 ps.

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
     - 3,943 of 3,943
     - 0
     - +217.3 / 0.0
     - +67.3 / 0.0
     - 3,591
     - 54.8%
     - met
   * - ``tag_collar``
     - BC
     - 3,943 of 3,943
     - 0
     - +647.9 / 0.0
     - +20.1 / 0.0
     - 3,591
     - 54.8%
     - met
   * - ``dbuf_collar``
     - WC
     - 5,032 of 5,032
     - 0
     - +363.7 / 0.0
     - +97.4 / 0.0
     - 4,680
     - 53.5%
     - met
   * - ``dbuf_collar``
     - BC
     - 5,032 of 5,032
     - 0
     - +679.4 / 0.0
     - +35.9 / 0.0
     - 4,680
     - 53.5%
     - met
   * - ``trk_collar``
     - WC
     - 3,493 of 3,493
     - 0
     - +509.0 / 0.0
     - +67.8 / 0.0
     - 3,239
     - 53.3%
     - met
   * - ``trk_collar``
     - BC
     - 3,493 of 3,493
     - 0
     - +779.2 / 0.0
     - +21.0 / 0.0
     - 3,239
     - 53.3%
     - met

ROM and CAM unit
----------------

The ROM and CAM unit ran on the RTL of the ROM and CAM tests (commit
1a5540f) with ``make pnr-unit UNIT=romcam BUILD=build NUM_CORES=2``, in
1 h 5 min beside the collar runs, 54 minutes of it in the detailed route with
a peak of 5.3 GB. It meets every criterion at both corners.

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
   * - ``romcam``
     - WC
     - 9,167 of 9,167
     - 0
     - +753.4 / 0.0
     - +58.2 / 0.0
     - 7,770 and 2 macros
     - 47.6%
     - met
   * - ``romcam``
     - BC
     - 9,167 of 9,167
     - 0
     - +891.9 / 0.0
     - +22.1 / 0.0
     - 7,770 and 2 macros
     - 47.6%
     - met

Synthesis gave 4,292 cells and 514.9 um2 of standard cells, of which
``abr_romcam`` takes 342.9 um2. Placement added 514 tie cells, one for each
constant pin of the two ROM macros (the write data and the write enable), and
hold repair after the clock tree added 1,651 buffers. The router's
violations went from 2,042 after its first pass to 358, 302, 41, 1, 1 and
none.

The worst setup path at WC runs from the ROM wrapper's word select register
through the read multiplexer to ``rom_rdata_o`` (7 levels, +753.4 ps), a
path to a port with 750 ps of output delay. The worst hold paths are the
sequencer's one-level pipeline paths at WC (+58.2 ps) and the functional
address ports to a ROM macro's address pins at BC (+22.1 ps).

The architecture left open whether the test command and the returned word
need a register at the collar. They do not. With the parasitics of the
routed unit, at WC:

.. list-table::
   :header-rows: 1

   * - Path
     - Worst setup slack (ps)
   * - command register through a ROM collar to the macro's address pins
     - +2,078.2
   * - ROM macro output through the return select to the sequencer's
       register
     - +1,811.4
   * - command register through a CAM collar to a CAM port of the unit
       (750 ps of output delay)
     - +1,266.0
   * - CAM port of the unit (750 ps of input delay) through the return select
       to the sequencer's register
     - +1,263.5

These four figures come from ``report_checks`` on the routed unit, run by
hand outside ``make`` with the same parasitics as ``syn/pnr_sta.tcl``. The
CAM macros themselves are not in any layout, so the wires between a CAM
collar and its macro are modeled only by the port delays.

Closing run of the ROM and CAM tests
------------------------------------

The four units whose modules changed with the ROM and CAM tests ran again on
the final RTL of the feature: the register unit (the ``RC_*`` registers, and
``RC_STATUS.SIG_ROM`` gated by its valid flag) on commit b7b6d5f, and the
scheduler unit (group 12), the fuse unit (the self-test's failing ROM or CAM
and its held timer) and the ROM and CAM unit (the sequencer's counters under
reset) on commit ec489bd, each with ``make pnr-unit UNIT=<unit>
NUM_CORES=2``. All four meet every criterion at both corners. The scheduler
and ROM and CAM units ran side by side in 31 and 27 minutes, and the fuse unit
after them in 16 minutes. The commit after ec489bd renames signals of
``abr_romcam`` and adds an assertion to the scheduler. eqy proves the
renamed sequencer equivalent to the one laid out (every partition), and the
assertion is left out of synthesis, so the layouts stand for the final RTL.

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
   * - ``regs``
     - WC
     - 14,387 of 14,387
     - 0
     - +32.2 / 0.0
     - +67.3 / 0.0
     - 13,959
     - 45.4%
     - met
   * - ``regs``
     - BC
     - 14,387 of 14,387
     - 0
     - +555.0 / 0.0
     - +30.4 / 0.0
     - 13,959
     - 45.4%
     - met
   * - ``sched``
     - WC
     - 11,646 of 11,646
     - 0
     - +42.2 / 0.0
     - +66.4 / 0.0
     - 11,401
     - 46.9%
     - met
   * - ``sched``
     - BC
     - 11,646 of 11,646
     - 0
     - +551.7 / 0.0
     - +31.7 / 0.0
     - 11,401
     - 46.9%
     - met
   * - ``fuse``
     - WC
     - 7,160 of 7,160
     - 0
     - +543.3 / 0.0
     - +41.2 / 0.0
     - 6,027
     - 27.1%
     - met
   * - ``fuse``
     - BC
     - 7,160 of 7,160
     - 0
     - +803.4 / 0.0
     - +29.0 / 0.0
     - 6,027
     - 27.1%
     - met
   * - ``romcam``
     - WC
     - 8,903 of 8,903
     - 0
     - +651.5 / 0.0
     - +61.8 / 0.0
     - 7,505 and 2 macros
     - 47.4%
     - met
   * - ``romcam``
     - BC
     - 8,903 of 8,903
     - 0
     - +902.0 / 0.0
     - +24.2 / 0.0
     - 7,505 and 2 macros
     - 47.4%
     - met

The collars and the lane did not run again. The collars' modules have not
changed since their run after the steering split, and the lane's only in an
unused field of the run settings that carries the ROM and CAM enables. With
these four, every unit has a layout of the present RTL.

The scheduler unit's worst setup path at WC runs from ``uc_addr_i`` to
``uc_rdata_o`` through the microcode store's read multiplexer (15 levels,
+42.2 ps), a port-to-port path with 750 ps of input and of output delay,
which inside the chip has 1,500 ps more. The ROM and CAM unit's runs from
the enable port ``en_i`` to the sequencer's command register (29 levels,
+651.5 ps), and the fuse unit's from the lanes' repair requests to the
repair bus grant (+543.3 ps), both port paths. Every hold path of the four
has at least 24.2 ps.

What was not run
----------------

* At release 1.0 the collars, the scheduler unit and the lane ran on the RTL
  before the review changes of named widths, one signal per declaration,
  states in the packages and the engine's helper functions with one return.
  These are meant to change no logic. Outside make, the lane before and
  after was compared by eqy (all 12,865 partitions equivalent), and the
  register block and the repair bus by bounded SAT miters of 8 and 20 cycles
  from reset. The run-time repair run laid out every unit again on RTL with
  those changes.
* The whole design in one layout, which is far past the specification's
  40,000 cells.
* Gate-level simulation of the routed units.
* A layout holding the CAM black box. ASAP7 has no CAM macro, so its
  abstract serves synthesis only.
