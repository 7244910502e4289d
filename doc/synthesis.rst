Synthesis
=========

The full-size design (two lanes, self-test, fuse programming and dump all
built) is synthesized for ASAP7 with the stock OpenROAD flow and timed at the
slow corner. With ``ABR_SYNTH`` defined, the RAM wrapper tiles each memory
with fakeram7 macros, which the flow keeps as black boxes. Each ROM sits on
one fakeram7_256x256 used read-only, and each CAM is the black box
``abr_cam_macro`` (`CAM black box`_). Everything else, collars included, is
standard cells. The chip is built with ``RomSignature`` set to the
signatures of the testbench's ROM images, which ``syn/config.mk`` reads from
``dv/tb/abr_rom_signature.svh``, as an integrator sets it from the mask
images. Left at zero, every ROM test of the netlist would fail. The run is::

   make synth BUILD=build

It needs ``$FLOW_HOME`` to point at OpenROAD-flow-scripts. It synthesizes
the default build and then, for their area only, the builds without the ECC
log (``HasEccLog=0``), without the Vmin sweep (``HasVmin=0``) and without
the ROM and CAM tests (``HasRomCam=0``), and reports each option against its
budget lines. The time of each run is given with its
results below. The flow works
in ``$(BUILD)/synth``, and the summary printed at the end is also written to
``synth_summary.txt`` there.

Flow
----

* The flow's synthesis step reads ``rtl/abr.f`` through the slang front end,
  keeps the hierarchy of every module above 1,000 gate equivalents, and maps
  with ABC at a 2,500 ps clock. The settings are in ``syn/config.mk``.
* ``syn/sta.tcl`` runs in OpenROAD on the synthesized netlist with the slow
  (WC) Liberty files and ``syn/constraint.sdc``. Synthesis leaves high-fanout
  nets unbuffered, which placement repairs, so the script first buffers them
  in memory with ``repair_design -pre_placement``. No wire load is modeled.
* Setup is checked to register and macro data pins and to outputs. Recovery
  and removal are left out, because the reset tree is only built at
  placement.
* ``syn/synth_report.py`` reads the flow's area report and the timing
  report, and fails if either is missing or does not parse.
* ``abr_memories``, ``abr_test_lanes``, ``abr_run_ctrl`` and
  ``abr_tap_unit`` mostly wire units together, so the area and timing tables
  by unit name the units inside them (``u_memories.g_tag.u_collar``), and the
  area of their own logic is a glue row.

The area target compares the standard-cell area with the area that the served
arrays would take at the bit density of the largest fakeram7 macro. The
physical arrays hold 6,296,320 bits with their spares, and fakeram7_2048x39
has 3353.857 um2 for 79,872 bits, which gives 264,385 um2. The ratio to the
SRAM macros actually tiled is given as well. It is lower because the tiling
leaves rows of the deep macros unused in the data buffers and trackers. The
ROM macros and the CAM black boxes serve no SRAM array, so they are left out
of the served area and of both ratios, and the report lists them apart. The
logic of the ROM and CAM tests is standard cells and counts like any other.

CAM black box
-------------

ASAP7 has no CAM macro. The CAM wrapper instantiates ``abr_cam_macro``,
whose synthesis stub ``syn/abr_cam_macro.v`` gives the pins.
``syn/gen_cam_macro.py`` writes a Liberty timing model and a LEF abstract of
it into the build folder (``$(BUILD)/synth/abr_cam_macro``) each time the
flow reads ``syn/config.mk``. Neither file is committed. The flow lists them
with the fakeram7 views, so synthesis keeps the black box, and timing sees
its pins as those of a registered macro:

.. list-table::
   :header-rows: 1

   * - Pins
     - Timing (ps)
   * - every output (read word and valid, match vector)
     - 250 from the rising clock edge
   * - search enable and key
     - setup 150, hold 50
   * - every other input
     - setup 50, hold 50

The key and the search enable get the longer setup because the match lines
are evaluated before the clock edge and only the match vector is registered.
The other figures are those of the fakeram7 macros. The area is costed at
twice the bit area of fakeram7_64x256 (581 um2 for 64 entries of 49 bits)
and rounded up to an outline of 16.53 x 35.4 um, 585.2 um2. The pins sit on
the left edge on M4 at a pitch of 0.144 um, as on the fakeram7 macros. The
layout units never hold the black box.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - Clock or ports
     - Period or delay (ps)
     - Reference
   * - ``clk_i``
     - 2,500
     - core_clk
   * - ``tck_i``
     - 20,000
     - tck
   * - APB, fuse, home-node and functional inputs
     - max 750, min 40
     - core_clk rising
   * - APB, fuse, home-node and functional outputs
     - max 750, min -40
     - core_clk rising
   * - ``trst_ni``, ``tms_i``, ``tdi_i``
     - max 4,000, min 200
     - tck falling, where the driving device launches them
   * - ``tdo_o``, ``tdo_en_o``
     - max 4,000, min -200
     - tck rising, launched on the falling edge

The exceptions are:

* Every path between the two clocks has a maximum delay without clock
  latency: one core period (2,500 ps) from TCK into the core and one TCK
  period (20,000 ps) from the core into TCK, and no hold check. The TAP
  bridge's request fields and answer data cross on such paths while their
  qualifying level passes a synchronizer (see the architecture, TAP crossing).
  ``syn/sta.tcl`` prints the number of endpoints and the worst slack in each
  direction, and fails when it finds no timed path between the clocks.
* ``selftest_strap_i`` is a false path. It is static and is read through a
  synchronizer.
* Resets carry input delays like every port, but their recovery and removal
  checks wait for placement.

Results
-------

Closing run of the reset and crossing fixes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth BUILD=build NUM_CORES=3`` ran on the RTL with the macro reset,
the self-test's held stop and the bounded clock crossing (commit a4710aa), in
48 minutes beside two unit layouts. The commit after it gives the group
repair registers the core reset for their assertions alone, which synthesis
leaves out, so the netlist stands for the present RTL. The default build
meets the core clock with the same worst path as the run below, and the area
target stays missed. The gate-level test runs the default netlist of this
run.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Default build
     - ``HasEccLog=0``
     - ``HasVmin=0``
     - ``HasRomCam=0``
   * - Standard-cell area, macros excluded
     - 25,605.7 um2
     - 24,321.7 um2
     - 25,414.0 um2
     - 25,535.0 um2
   * - Ratio to the served arrays (target under 4%)
     - 9.69%
     - 9.20%
     - 9.61%
     - 9.66%
   * - Worst setup slack at WC, 2,500 ps
     - +398.0 ps, 0 of 29,890 endpoints failing
     - not timed
     - not timed
     - not timed

.. list-table::
   :header-rows: 1

   * - Line
     - Budget (um2)
     - Area (um2)
   * - ROM and CAM sequencer, MISR, checker and six collars
     - 430
     - 377.9 on its own modules (``abr_romcam`` 327.7, the glue of
       ``abr_memories`` 50.2), 70.7 as the difference of the two builds
   * - Collar copy path, 48 collars
     - 450
     - 657.5
   * - ECC log and run-time repair sequence
     - 250
     - 626.5, of which ``abr_ecc_log`` 773.6
   * - Vmin sweep sequencer and per-memory log
     - 300
     - 191.7, of which ``abr_vmin`` 354.1

The copy path and ECC log lines stay over. The Vmin line is within its budget
in this run and was 585.9 um2 in the run below with the same sweep RTL, which
shows again how far the difference of two builds moves between runs. The
timing report now also covers the paths between the core clock and TCK:
757 endpoints from TCK into the core clock keep at least +1,079.4 ps of
their one-period bound (the bridge's address register to ``prdata_o[9]``),
and 35 endpoints from the core clock into TCK keep at least +19,744.5 ps.
With the earlier constraint, synthesis timing of the register unit alone
found no path between the clocks and now fails on that.

Closing run of the ROM and CAM tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth BUILD=build`` ran again on the final RTL of the feature (commit
ec489bd, the sequencer's counters under reset and ``SIG_ROM`` gated by its
valid flag), in 47 minutes beside two unit layouts. The default build meets
the core clock with the same worst slack as the run below, and the area
target stays missed. The gate-level test runs the default netlist of this
run. The commit after it renames signals of ``abr_romcam``, which eqy proves
equivalent, and adds a simulation-only assertion.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Default build
     - ``HasEccLog=0``
     - ``HasVmin=0``
     - ``HasRomCam=0``
   * - Standard-cell area, macros excluded
     - 26,093.1 um2
     - 24,232.0 um2
     - 25,507.2 um2
     - 25,675.9 um2
   * - Ratio to the served arrays (target under 4%)
     - 9.87%
     - 9.17%
     - 9.65%
     - 9.71%
   * - Worst setup slack at WC, 2,500 ps
     - +398.0 ps, 0 of 29,096 endpoints failing
     - not timed
     - not timed
     - not timed

.. list-table::
   :header-rows: 1

   * - Line
     - Budget (um2)
     - Area (um2)
   * - ROM and CAM sequencer, MISR, checker and six collars
     - 430
     - 417.2 as the difference of the two builds, 377.2 on its own modules
       (``abr_romcam`` 340.6, the glue of ``abr_memories`` 36.5)
   * - Collar copy path, 48 collars
     - 450
     - 1,135.1
   * - ECC log and run-time repair sequence
     - 250
     - 725.9, of which ``abr_ecc_log`` 753.6
   * - Vmin sweep sequencer and per-memory log
     - 300
     - 585.9, of which ``abr_vmin`` 348.1

The ROM and CAM line is within its budget on both figures. The other three
lines stay over. The ``HasRomCam=0`` build has the same area to the tenth of
a um2 as in the run below, as its RTL did not change. The default build grew
by 301.5 um2 while ``abr_romcam`` grew by 11.6 um2 with its counters' reset,
so most of the growth is the mapper's spread in modules the change did not
touch, which also moves the copy path line from 777.4 to 1,135.1 um2. The
worst path is the APB path from ``psel_i`` to ``prdata_o[26]`` (15 levels),
and inside ``abr_romcam`` the path from the scheduler's busy flop to the test
command keeps +1,538.1 ps.

ROM and CAM tests run
~~~~~~~~~~~~~~~~~~~~~

``make synth BUILD=build`` ran on the design with the ROM and CAM tests at
the top level, built with the testbench's ROM signatures (commit 6272ab3),
with ``NUM_CORES=3``. It took 81 minutes on a machine with a load average of
12 to 30 on eight cores, beside the gate-level test, and synthesized four
builds: the default, ``HasEccLog=0``, ``HasVmin=0`` and ``HasRomCam=0``. The
default build meets the core clock, and the area target stays missed. The
gate-level test runs the default netlist of this run.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Default build
     - ``HasEccLog=0``
     - ``HasVmin=0``
     - ``HasRomCam=0``
   * - Standard-cell area, macros excluded
     - 25,791.6 um2
     - 24,235.2 um2
     - 25,577.7 um2
     - 25,675.9 um2
   * - Ratio to the served arrays (target under 4%)
     - 9.76%
     - 9.17%
     - 9.67%
     - 9.71%
   * - Worst setup slack at WC, 2,500 ps
     - +398.0 ps, 0 of 29,096 endpoints failing
     - not timed
     - not timed
     - not timed

The ratio to the tiled SRAM macros is 4.99%. The two ROM macros
(fakeram7_256x256, 5,503.8 um2) and the four CAM black boxes (2,340.6 um2)
are in every build and outside both ratios.

.. list-table::
   :header-rows: 1

   * - Line
     - Budget (um2)
     - Area (um2)
   * - ROM and CAM sequencer, MISR, checker and six collars
     - 430
     - 365.5, of which ``abr_romcam`` 329.0 and the collars 36.5
   * - Collar copy path, 48 collars
     - 450
     - 777.4
   * - ECC log and run-time repair sequence
     - 250
     - 778.9, of which ``abr_ecc_log`` 760.6
   * - Vmin sweep sequencer and per-memory log
     - 300
     - 213.9, of which ``abr_vmin`` 351.6

The ROM and CAM line is within its budget. It is measured on its own modules
because the difference of the two builds, 115.7 um2, is smaller than
``abr_romcam`` alone. Synthesis folds the six collars, a few multiplexers
each, into the glue of ``abr_memories``, which grew by 36.5 um2 with the
option. The report judges the larger of the two figures. The Vmin line has
the same kind of noise, since ``abr_vmin`` alone is over its budget while the
difference of the builds is under it, so we read that line as over. The copy
path and the ECC log lines stay over.

The run before it, on commit 5a2b020, left ``RomSignature`` at zero. It gave
25,809.9 um2 (9.76%) for the default build, +406.2 ps with no failing
endpoint of 29,090, and 405.0 um2 on the ROM and CAM line (``abr_romcam``
332.2, collars 72.8). Its ``HasRomCam=0`` build had the same area to the
tenth of a um2 as this one, since the parameter does nothing there. A compare
with a constant costs the same whatever the constant is, so we read the
differences in the default build as mapping noise.

The worst path is again an APB port-to-port path, ``psel_i`` to
``prdata_o[26]`` (15 levels). Inside ``abr_romcam`` the worst path runs from
the scheduler's busy flop to the registered test command (26 levels,
+1,490.8 ps). The CAM black boxes' pins are timed as described above, and
their worst path, from the functional key port to a macro's key pin, keeps
+1,528.2 ps. The ROM wrapper's word select keeps +1,611.9 ps.

Closing run of the Vmin sweep
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` ran again on the final RTL of the sweep (commit 9bd217c: the
quiesce acknowledge's synchronizer resetting to 1, the settle time-out's
lowest value 5, and the sweep's start-cycle status and rise time-out). It
took 38 minutes beside layout runs and test builds. The gate-level test of
the Vmin sweep ran the default netlist of this run.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Default build
     - ``HasEccLog=0``
     - ``HasVmin=0``
   * - Standard-cell area, macros excluded
     - 25,538.4 um2
     - 22,790.6 um2
     - 25,004.7 um2
   * - Ratio to the served arrays (target under 4%)
     - 9.66%
     - 8.62%
     - 9.46%
   * - Worst setup slack at WC, 2,500 ps
     - +356.7 ps, 0 of 27,930 endpoints failing
     - not timed
     - not timed

The budget lines come out at 1,944.6 um2 for the collar copy path (budget
450), 803.2 um2 for the ECC log and sequence (250, ``abr_ecc_log`` 757.2) and
533.6 um2 for the Vmin sweep (300, ``abr_vmin`` 352.9), all over. The lines
are differences between two builds, and they moved by up to 330 um2 from the
run below although the collars and the ECC unit did not change: with the same
small RTL changes in both, the default build grew by 95.3 um2 and the build
without the ECC log shrank by 195.4 um2. We did not break these differences
down by module, and we read a single line as good to a few hundred um2. ``abr_vmin`` itself went
from 355.3 to 352.9 um2. The worst path is again an APB port-to-port path,
``psel_i`` to ``prdata_o[17]`` (15 levels), and inside ``abr_vmin`` the
time-out counter (14 levels, +1,706.0 ps).

Vmin sweep run
~~~~~~~~~~~~~~

This ``make synth`` ran on the design with the Vmin sweep, the
restructured collar copy path, the ECC unit and the lane's logical run. It
took 32 minutes with ``NUM_CORES=4`` beside two layout runs, and synthesized
three builds: the default, ``HasEccLog=0`` and ``HasVmin=0``. The default
build meets the core clock, and the area target stays missed.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Default build
     - ``HasEccLog=0``
     - ``HasVmin=0``
   * - Standard-cell area, macros excluded
     - 25,443.1 um2
     - 22,986.0 um2
     - 25,004.7 um2
   * - Ratio to the served arrays (target under 4%)
     - 9.62%
     - 8.69%
     - 9.46%
   * - Worst setup slack at WC, 2,500 ps
     - +329.1 ps, 0 of 27,930 endpoints failing
     - not timed
     - not timed

The area fell by 1,772.5 um2 from the registered grant run although the sweep
was added, because the collar copy path shrank (`Collar copy path`_). Every
budget line of the two later options is still over:

.. list-table::
   :header-rows: 1

   * - Line
     - Budget (um2)
     - Area (um2)
   * - Collar copy path, 48 collars
     - 450
     - 1,615.2
   * - ECC log and run-time repair sequence
     - 250
     - 841.9, of which ``abr_ecc_log`` 750.1
   * - Vmin sweep sequencer and per-memory log
     - 300
     - 438.3, of which ``abr_vmin`` 355.3

The sweep's line is judged on everything the option adds: ``abr_vmin``, its
acknowledge synchronizer, the register block's sweep fields and the start
multiplexer's fourth source. About 161 um2 of ``abr_vmin`` are flops, because
the flow maps the 288 level flops without reset to DFFHQx4 cells of
0.36 um2 rather than the 0.29 um2 the budget assumed, and most of the rest is
the write select of the level flops and the 48-way read select.
``make synth-unit UNIT=abr_vmin`` gave 344.0 um2 and +526.5 ps for the unit
alone.

The worst path is the APB path from ``psel_i`` to ``pslverr_o`` (16 levels,
+329.1 ps), a port-to-port path through the register block's access decode
and refusal logic with 750 ps of input and of output delay. Inside ``abr_vmin`` the worst
path is the time-out counter (16 levels, +1,640.5 ps).

Registered grant run
~~~~~~~~~~~~~~~~~~~~

This ``make synth`` ran on the design with the run-time repair, the
lane's strict spare rule and the sequencer's registered grant. It took 85
minutes with ``NUM_CORES=2`` beside four layout runs. The default build meets
the core clock again, and the area target stays missed.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Default build
     - ``HasEccLog=0``
   * - Standard-cell area, macros excluded
     - 27,215.6 um2
     - 22,608.0 um2
   * - Ratio to the served arrays (target under 4%)
     - 10.29%
     - 8.55%
   * - Worst setup slack at WC, 2,500 ps
     - +387.7 ps, 0 of 27,455 endpoints failing
     - not timed

The option adds 4,607.6 um2. Both budget lines stay over:

.. list-table::
   :header-rows: 1

   * - Line
     - Budget (um2)
     - Area (um2)
   * - Collar copy path, 48 collars
     - 450
     - 3,826.4
   * - ECC log and run-time repair sequence
     - 250
     - 781.2, of which ``abr_ecc_log`` 764.4

The worst path is now the APB read path from ``penable_i`` to ``prdata_o``
(14 levels, +387.7 ps), as at release 1.0. The paths of the first run end
at the sequencer's pending flop instead (``paddr_i[0]`` to ``pend_o``, 16
levels, +1,093.1 ps). Inside the ECC log the worst path runs from its busy
flop to the confirmed count (52 levels, +597.1 ps), and in the register
block from the log's busy flop to ``irq_status_q[4]`` (54 levels,
+569.2 ps).

Collar copy path
~~~~~~~~~~~~~~~~

To find where the copy path's area goes, we synthesized one collar of each
shape alone, with ``HasCopy`` at 1 and at 0, before and after restructuring
it::

   make synth-unit UNIT=tag_collar BUILD=build
   make synth-unit UNIT=tag_collar_nocopy BUILD=build

and the same for ``dbuf_collar`` and ``trk_collar``. ``syn/config.mk`` has
the ``_nocopy`` units for these runs. Areas are the standard-cell area of
the collar with its compare tree and RAM wrapper, macros excluded, from the
flow's ``synth_stat.txt``. The copy path is the difference between the two
builds.

.. list-table::
   :header-rows: 1

   * - Collar
     - ``HasCopy=0`` (um2)
     - ``HasCopy=1`` (um2)
     - Copy path (um2)
     - Copy path, all instances (um2)
   * - Tag bank, before
     - 280.2
     - 359.4
     - 79.2
     - 2,534.4 (32)
   * - Data buffer, before
     - 318.4
     - 433.9
     - 115.5
     - 924.0 (8)
   * - Tracker, before
     - 234.3
     - 312.8
     - 78.5
     - 628.0 (8)
   * - Tag bank, after
     - 270.5
     - 308.5
     - 38.0
     - 1,216.0 (32)
   * - Data buffer, after
     - 327.5
     - 367.3
     - 39.8
     - 318.4 (8)
   * - Tracker, after
     - 232.6
     - 266.9
     - 34.3
     - 274.4 (8)

The 48 collars' copy path goes from 4,086.4 um2 to 1,808.8 um2, against a
budget line of 450 um2, so the line is still missed by a factor of four.
Every run met the core clock, with at least 445 ps of slack. The
``HasCopy=0`` collars have the same logic before and after, yet their area
moved by up to 9.7 um2 between the runs, because the mapper starts from a
different structure. Each copy-path figure carries that uncertainty.

Before the change, most of the cost came from the copy write data:

* With only the copy write data tied off, which we tried on a copy of the
  design, the collars came to 298.5 um2 (tag bank) and 331.1 um2 (data
  buffer), so the write data took 60.9 and 102.8 um2 of their copy path. The
  select itself is one gate a bit. The rest came from the steered read word
  feeding the write gather. The read steering and the gather in series made
  the deepest path of the collar, from the macro's read pins to its write
  pins, and the flow's delay-driven mapping rebuilt both for it.
* The growth was spread over the cell types of that logic, not one block.
  In the data-buffer collar the copy path added 369 AND2, 324 AO21, 173 OA21
  and 156 OA211 cells.
* Feeding the gather from the unsteered read word in that experiment, which
  is not the right data, cut the write data's share to 3.0 and 29.7 um2.
* The remainder, 13 to 18 um2, holds the 8 or 9 copy and skip flops (about
  3 um2), the skip decode, the slot-failure encoder and the summary select.
  Taking out the encoder alone made the data-buffer collar larger, so the
  mapping noise is as large as these parts and we did not split them further.

The restructure, described in the architecture under Collar copy
operations, gathers the unsteered read word and gives a slot whose bit is
served the serving slot's read bit, using the slot compares that already
choose the serving slot. Test writes give a slot its background bit
directly, and the copy data joins the test multiplexer's select. What is
left is mostly per logical bit, the write-data select and the gather's choice
between the functional and the read word, besides the flops and the parts
listed above.

By our estimate the line cannot be met while the copy write takes its data
from the macro output without a data register. The flops take about 3 um2,
the third input of the write-data select at least 0.06 um2 a bit, and
bringing the read word to the slots a further gate a bit. For a tag collar
that is about 15 um2, against the 9.4 um2 per collar that the line allows.
The per-shape figures above are from the unit runs. The first full
``make synth`` with the restructured collar is the `Vmin sweep run`_.

The restructured collar was proved equivalent to the one before, for every
shape and both ``HasCopy`` settings, with the macros cut out as ports and
the flops matched by name (Yosys ``equiv_make``, ``equiv_simple -seq 2``).
The proof was run by hand, outside ``make``.

First run-time repair run
~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` ran on the design with the run-time repair from the ECC error
log, before the lane's strict spare rule of a run-time repair was added (one
input into the bitmap slots, a few gates). It synthesizes the default build
and, for area only, the build with ``HasEccLog`` at 0. It took 49 minutes
with ``NUM_CORES=2`` beside test builds. The default build misses the core
clock, and the area target stays missed.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Default build
     - ``HasEccLog=0``
   * - Standard-cell area, macros excluded
     - 27,245.5 um2
     - 22,613.6 um2
   * - Ratio to the served arrays (target under 4%)
     - 10.31%
     - 8.55%
   * - Worst setup slack at WC, 2,500 ps
     - -165.6 ps, 68 of 27,454 endpoints failing (TNS -3,555.1 ps)
     - not timed

The option adds 4,631.8 um2, against its two budget lines:

.. list-table::
   :header-rows: 1

   * - Line
     - Budget (um2)
     - Area (um2)
   * - Collar copy path, 48 collars (collar area against the build without
       the option)
     - 450
     - 3,864.6
   * - ECC log and run-time repair sequence (the rest of the difference)
     - 250
     - 767.3, of which ``abr_ecc_log`` 764.4

Both lines are over. The copy path costs about 73 um2 in each tag collar
(349.1 um2 against 276 in the release run). The unit runs under Collar copy
path above show that most of it was the copy write data. The walker (60.9
um2 per lane) and the lane's log mode are built in both builds, since the
lane does not take the option.

The failing endpoints all start at the APB inputs. The worst path runs from
``paddr_i[0]`` through the register block's write decode to ``claim_o``, the
sequencer's grant, the ECC log's repair start, which decides whether the
record of that cycle is dropped, and on to the interrupt cause register
``irq_status_q[4]`` (50 levels, -165.6 ps). The other 67 end in the ECC log's
state and counts (48 levels, -137.6 ps). The grant depends on the access in
the same cycle because a start command accepted in that cycle must win over
the repair. Every other unit kept more than 380 ps. The registered grant
of the run above cuts these paths and moves a repair's start by one cycle.

Release run
~~~~~~~~~~~

``make synth`` ran on release 1.0 with one search engine per lane and
the register stage of its candidate evaluation, the allocator's staged
global-row assignment, resets on the March engine's run registers, the fuse
controller's word, CRC, record and strobe counters and the self-test timer,
and the review changes (named widths, one signal per declaration, the shared
lane analysis module, the repair bus wrap by subtraction and the quiesce
acknowledge counted only while requested). It met the core clock at the slow
corner with 421.0 ps to spare, from ``psel_i`` to ``prdata_o[12]`` in 14
levels.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - Standard-cell area, macros excluded
     - 22,179.3 um2
   * - Ratio to the served arrays at fakeram7_2048x39 density (target under 4%)
     - 8.39%, missed
   * - Ratio to the macros tiled (517,010.0 um2)
     - 4.29%
   * - Worst setup slack at WC, core clock 2,500 ps
     - +421.0 ps, no failing endpoint of 26,148

The run before the review changes gave 22,293.0 um2 (8.43%) and +409.3 ps.
The path and unit tables below are from that run.

The five worst paths are the APB read data at the top level, from
``psel_i`` to ``prdata_o``:

.. list-table::
   :header-rows: 1

   * - Slack (ps)
     - Levels
     - Start
     - End
   * - 409.3
     - 14
     - ``psel_i``
     - ``prdata_o[15]``
   * - 420.5
     - 14
     - ``psel_i``
     - ``prdata_o[31]``
   * - 428.3
     - 14
     - ``psel_i``
     - ``prdata_o[23]``
   * - 428.3
     - 14
     - ``psel_i``
     - ``prdata_o[22]``
   * - 433.1
     - 13
     - ``psel_i``
     - ``prdata_o[10]``

The worst path of each unit, by the unit of its endpoint:

.. list-table::
   :header-rows: 1

   * - Unit
     - Slack (ps)
     - Levels
     - Start
     - End
   * - Top level (APB read data)
     - 409.3
     - 14
     - ``psel_i``
     - ``prdata_o[15]``
   * - Lane (bitmap slot merge)
     - 738.9
     - 43
     - ``g_lane[1].u_lane.g_slot[3].u_analyzer/u_merge/rec[38]``
     - ``u_merge/col_full_q[4]`` of the same slot
   * - Fuse controller
     - 853.2
     - 25
     - ``penable_i``
     - ``u_fuse_ctrl/nrec_q[7]``
   * - Repair chain
     - 913.3
     - 20
     - ``penable_i``
     - ``u_repair_chain.position_q[10]``
   * - Microcode store
     - 965.4
     - 22
     - ``psel_i``
     - ``u_ucode_store/elem_q[246]``
   * - TAP bridge
     - 1,049.4
     - 17
     - ``psel_i``
     - ``u_tap_bridge.answer_rdata_q[15]``
   * - Register block
     - 1,110.1
     - 16
     - ``penable_i``
     - ``u_regs/mem_en_q[38]``
   * - Tag collar
     - 1,177.9
     - 12
     - ``tag_addr_i[112]``
     - a fakeram7 ``addr_in`` pin
   * - Tracker collar
     - 1,230.4
     - 28
     - a soft-repair register bit
     - ``sum_o[16]``
   * - Scheduler
     - 1,533.8
     - 23
     - ``u_scheduler/next_q[1]``
     - ``u_scheduler/info_q[180]``

The lane's path of 59 levels in the shared-engine run below is gone: the
allocator's state now reaches the evaluation stage's registers, and the
search's solution registers are a cycle further on. The worst lane path is
now inside a bitmap slot's merge. A run on the design before the resets
gave the same worst slack, 22,373.4 um2 and the lane at +774.6 ps (41 levels,
allocator state to the evaluation stage); the areas of the two runs differ
by ABC's mapping more than by the resets (the two engines are 2.5 um2
larger). Against the budget lines, every instance summed:

.. list-table::
   :header-rows: 1

   * - Unit
     - Budget (um2)
     - Area (um2)
     - Per instance (um2)
   * - Tag collars, 32
     - 4,160
     - 8,819.4
     - 275.6
   * - Data-buffer collars, 8
     - 1,640
     - 2,568.3
     - 321.0
   * - Tracker collars, 8
     - 1,120
     - 1,859.5
     - 232.4
   * - Local analyzers, bitmap side, 8
     - 1,120
     - 4,191.1
     - 523.9
   * - Search and check with its slot multiplexer, 2
     - 700
     - 923.7
     - 461.9
   * - Group allocators, 2
     - 240
     - 505.7
     - 252.9
   * - March engines, 2, and the microcode store
     - 350
     - 530.3
     -
   * - Scheduler, lane control and failure collection
     - 550
     - 1,618.4
     -
   * - Register block (the TAP and bridge are in the top-level glue)
     - 300
     - 201.8
     -
   * - Repair bus (group registers and chain control are in the glue)
     - 180
     - 71.5
     -
   * - Fuse controller
     - 110
     - 272.5
     -
   * - Top-level glue (group repair and command registers, chain control,
       TAP, bridge, self-test sequencer, dump, synchronizers)
     - 100 for the self-test sequencer and dump
     - 730.7
     -

A search with its evaluation stage is 461.9 um2, against 472.0 um2 in the
shared-engine run below, where it had no such stage. The collars are 59% of
the area, and the ratio misses the target after three attempts.

Shared search engine
~~~~~~~~~~~~~~~~~~~~

This ``make synth`` ran on the design with one search engine per lane
(the lane module, four bitmap slots and one search and check behind a slot
multiplexer, the allocator with its register stage in the global-row
assignment) on four cores of a shared machine, in about 45 minutes. Two later
changes are not in it. The fuse controller's and the engine's helper
functions assign a result instead of returning from each case item, which
maps to the same logic. The lane has a further register stage between the
allocator's command and the search, which is described in the README and
was timed with ``make synth-unit UNIT=abr_lane`` only.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Before
     - After
   * - Standard-cell area, macros excluded
     - 23,862.4 um2
     - 22,555.3 um2
   * - Ratio to the served arrays at fakeram7_2048x39 density (target under 4%)
     - 9.03%
     - 8.53%, missed
   * - Ratio to the macros tiled (517,010.0 um2)
     - 4.62%
     - 4.36%
   * - Worst setup slack at WC, core clock 2,500 ps
     - +20.7 ps, no failing endpoint of 26,584
     - +1.2 ps, no failing endpoint of 26,100

The before column is the run described under Before the shared search
engine below. Against the budget lines, every instance summed:

.. list-table::
   :header-rows: 1

   * - Unit
     - Budget (um2)
     - Before (um2)
     - After (um2)
     - After, per instance (um2)
   * - Tag collars, 32
     - 4,160
     - 8,891.5
     - 8,976.2
     - 280.5
   * - Data-buffer collars, 8
     - 1,640
     - 2,556.1
     - 2,596.8
     - 324.6
   * - Tracker collars, 8
     - 1,120
     - 1,846.5
     - 1,871.2
     - 233.9
   * - Local analyzers, bitmap side, 8
     - 1,120
     - 6,509.2 with their searches
     - 4,235.1
     - 529.4
   * - Search and check with its slot multiplexer, 2
     - 700
     - in the analyzers
     - 944.0
     - 472.0
   * - Group allocators, 2
     - 240
     - 744.0
     - 499.1
     - 249.6
   * - March engines, 2, and the microcode store
     - 350
     - 533.6
     - 524.2
     -
   * - Scheduler, lane control and failure collection
     - 550
     - 1,499.9
     - 1,646.8
     -
   * - Register block (the TAP and bridge are in the top-level glue)
     - 300
     - 229.9
     - 201.8
     -
   * - Repair bus (group registers and chain control are in the glue)
     - 180
     - 66.5
     - 77.7
     -
   * - Fuse controller
     - 110
     - 267.2
     - 265.7
     -
   * - Top-level glue (group repair and command registers, chain control,
       TAP, bridge, self-test sequencer, dump, synchronizers)
     - 100 for the self-test sequencer and dump
     - 718.0
     - 716.5
     -

The shared engine takes 1,330 um2 off the eight analyzers with their
searches, and the two allocators, register stage included, are 245 um2
smaller. The scheduler, which keeps the per-memory status, grows by 114 um2
and now holds spare counts two bits wider for each memory. The merge side of a
bitmap slot is 394 um2 of its 529 um2, so a slot stays near four times its
line, and the collars are 59% of the area. The ratio misses the target after
three attempts.

The worst paths of this run start at the allocator's state and end in the
search's solution registers through the slot multiplexer (59 and 60 levels):

.. list-table::
   :header-rows: 1

   * - Slack (ps)
     - Start
     - End
   * - 1.2
     - ``g_lane[1].u_lane.u_allocator/state_q[4]``
     - ``g_lane[1].u_lane.u_search/sol_use_q[0]``
   * - 11.2
     - ``g_lane[1].u_lane.u_allocator/state_q[4]``
     - ``g_lane[1].u_lane.u_search/sol_rows_q[1]``
   * - 12.2
     - ``g_lane[1].u_lane.u_allocator/state_q[4]``
     - ``g_lane[1].u_lane.u_search/sol_cols_o[6]``
   * - 12.2
     - ``g_lane[1].u_lane.u_allocator/state_q[4]``
     - ``g_lane[1].u_lane.u_search/sol_cols_o[7]``
   * - 12.4
     - ``g_lane[1].u_lane.u_allocator/state_q[4]``
     - ``g_lane[1].u_lane.u_search/sol_cols_o[4]``

The next units' worst paths are the APB read data at the top level
(+409.3 ps, 14 levels), the fuse controller (+824.8 ps), the microcode store
(+963.1 ps) and the repair chain (+969.3 ps). The former allocator path of
58 levels, from a choice register through the global-row assignment, is gone.

Before the shared search engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

This ``make synth`` ran on the design before the shared search engine, on
four cores of a shared machine, and took 1 h 12 min for synthesis and 3 min
for timing. The netlist has 203,316 cells, 248 of them fakeram7 macros.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - Standard-cell area, macros excluded
     - 23,862.4 um2
   * - Ratio to the served arrays at fakeram7_2048x39 density (target under 4%)
     - 9.03%, missed
   * - Ratio to the macros tiled (517,010.0 um2)
     - 4.62%
   * - Worst setup slack at WC, core clock 2,500 ps
     - +20.7 ps, no failing endpoint of 26,584

The five worst paths all end in the group allocator of lane 0 and start at
the same choice register, through the assignment of the global rows
(58 levels):

.. list-table::
   :header-rows: 1

   * - Slack (ps)
     - Start
     - End
   * - 20.7
     - ``g_lane[0].u_allocator/choice_b_q[1]``
     - ``g_lane[0].u_allocator/assign_ok_q``
   * - 24.8
     - ``g_lane[0].u_allocator/choice_b_q[1]``
     - ``g_lane[0].u_allocator/glb_row_q[15]``
   * - 33.1
     - ``g_lane[0].u_allocator/choice_b_q[1]``
     - ``g_lane[0].u_allocator/glb_row_q[8]``
   * - 33.1
     - ``g_lane[0].u_allocator/choice_b_q[1]``
     - ``g_lane[0].u_allocator/glb_row_q[4]``
   * - 33.2
     - ``g_lane[0].u_allocator/choice_b_q[1]``
     - ``g_lane[0].u_allocator/glb_row_q[1]``

The same allocator RTL gave -8.5 ps and +139.6 ps in earlier runs, so the
margin of this path depends on how ABC maps the rest of the netlist, and it
needs a register stage in the assignment. The worst path of each of the next
units:

.. list-table::
   :header-rows: 1

   * - Unit
     - Slack (ps)
     - Levels
     - Start
     - End
   * - Top level (APB read data)
     - 364.1
     - 15
     - ``psel_i``
     - ``prdata_o[13]``
   * - Local analyzer
     - 627.1
     - 42
     - ``u_search/cand_q[1]``
     - ``u_search/extra_q[1]``
   * - Fuse controller
     - 791.9
     - 25
     - ``penable_i``
     - ``u_fuse_ctrl/nrec_q[5]``
   * - Microcode store
     - 932.6
     - 21
     - ``psel_i``
     - ``u_ucode_store/elem_q[245]``
   * - Repair chain
     - 942.6
     - 21
     - ``penable_i``
     - ``u_repair_chain.state_q[0]``

The script prints the five worst paths and the worst path of every unit.
Against the budget lines, with every instance summed:

.. list-table::
   :header-rows: 1

   * - Unit
     - Budget (um2)
     - Area (um2)
   * - Tag collars, 32
     - 4,160
     - 8,891.5
   * - Data-buffer collars, 8
     - 1,720
     - 2,556.1
   * - Tracker collars, 8
     - 1,200
     - 1,846.5
   * - Local analyzers, 8
     - 1,520
     - 6,509.2
   * - Group allocators, 2
     - 260
     - 744.0
   * - March engines, 2, and their shared microcode store
     - 350
     - 533.6
   * - Scheduler, lane control and failure collection
     - 550
     - 1,499.9
   * - Register block, TAP and bridge
     - 300
     - 229.9 for the register block; the TAP and bridge are in the top-level glue
   * - Repair bus (group registers and chain control are in the glue)
     - 180
     - 66.5
   * - Fuse controller
     - 120
     - 267.2
   * - Top-level glue (group repair and command registers, chain control,
       TAP, bridge, self-test sequencer, dump, synchronizers)
     -
     - 718.0

Every unit but the register block is over its line. The collars are 56% of
the area and the local analyzers 27%. The figures of the earlier attempts
follow, each from its own run.

Analyzer redesign
~~~~~~~~~~~~~~~~~

The local analyzer, merge and search included, was redesigned for area with
the same function: one record per cycle with every record seeing every
earlier one, the same verdicts and repairs on the analyzer bench, the same
rates and the same 37 tag-group misses on the repair-rate bench, and the
2,000-cycle analysis bound. The figures are from ``make synth`` on the whole
design, before and after the redesign:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Before
     - After
   * - Local analyzer per instance, merge and search included (budget 190)
     - 1,089.4 um2
     - 812.7 um2
   * - Eight local analyzers (budget 1,520)
     - 8,715.0 um2
     - 6,501.7 um2
   * - Standard-cell area, macros excluded
     - 26,405.3 um2
     - 24,197.9 um2
   * - Ratio to the served arrays at fakeram7_2048x39 density (target under 4%)
     - 9.99%
     - 9.15%, missed
   * - Worst setup slack at WC, core clock 2,500 ps
     - +139.6 ps
     - +139.6 ps, no failing endpoint of 26,978

Per instance the merge is now 389.2 um2 and the search 302.0 um2, and the
analyzer holds 622 flip-flops (230.2 um2). The worst path stays in the group
allocator. The analyzer's own worst path, from a bitmap entry through the
candidate evaluation into the candidate register, has +639.5 ps. The other
units are within 8 um2 of the figures above.

The changes were:

* The merge registers the decoded record and looks it up and merges it in
  the next cycle, against the tables as the record ahead of it left them. The
  registered lookup results, the identifiers of the record ahead and the
  forwarding multiplexers are gone.
* Entry and column fields, spare addresses and the registered record have no
  reset or clear, since a valid or in-use bit qualifies each of them.
* At a restart a column counts as served when it was stored with a priority
  or is among the columns of the committed solution, which removes the
  comparison of every column against the four spare columns.
* The search takes its solution from the candidate register, without an
  evaluation stage, and scores a candidate in the cycle it is evaluated.
* Spares are assigned by walking the solution's entries and then its
  columns, one a cycle, through the entry and column multiplexers that the
  check already had, instead of selecting eight addresses across the whole
  table at once. The allocator's entry walk uses the same multiplexers while
  the slot is idle. Two spares on one address are found by the check walk as
  two matches on the stored row or column.
* A record's logical-bit and slot checks come from one subtraction per
  failing bit instead of a comparator for each slot.

The assignment walk adds 14 cycles to a search that finds a solution, and
the evaluation stage that went saves one. The worst analysis is now 62
cycles for the local shapes and 190 cycles for a tag group (``make test``,
``rate_*``), against 2,000.

Two formulations gave no gain when we synthesized the analyzer alone with
Yosys, the flow's Liberty files and the same 2,500 ps mapping target, and
were dropped: merging a record in the cycle it arrives, without the record
register, which removes 43 flip-flops but lengthens the merge path so that
mapping at 2,500 ps grows the logic by more; and counting must-repair lines
as they are marked instead of counting the marks.

The analyzer stays 4.3 times over its budget line. The bitmap and the
column table hold 278 bits and the spare state 78 bits, about 130 um2 of
flip-flops before any lookup, merge or search logic, so 190 um2 cannot be
reached with 6 entries and 8 columns at one record per cycle. The next
levers would be a smaller bitmap from the sizing sweep, or fewer analyzers
per lane.

Collar redesign
~~~~~~~~~~~~~~~

The figures below are from ``make synth`` run outside CI with two cores, on
the collar redesign before one later change: the spare view of a collar now
clears the address and block of a free spare, which adds eleven AND gates per
collar (about 1 um2) that these figures do not hold.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - Standard-cell area, macros excluded
     - 22,455.2 um2
   * - Served arrays at fakeram7_2048x39 density
     - 264,385.0 um2
   * - Ratio (target under 4%)
     - 8.49%, missed
   * - Macros tiled (152 fakeram7_2048x39, 96 fakeram7_64x28)
     - 517,010.0 um2
   * - Ratio to the macros tiled
     - 4.34%
   * - Worst setup slack at WC, core clock 2,500 ps
     - +375.2 ps
   * - WNS and TNS at WC
     - 0 ps and 0 ps, no failing endpoint of 25,846

The area target has been tried three times. The first run, with the tiling
of least macro area (many small macros behind wide read multiplexers), gave
8.44%. The second retiled the arrays so that each collar needs at most a
three-input read multiplexer and rewrote the collar data path around one-hot
spare vectors, which gave 8.73% with every array in fakeram7_2048x39 and then
9.07% with the data buffers and trackers in fakeram7_256x256 banks. The third
redesigned the collar data paths against the per-instance budgets and put the
data buffers and trackers back into fakeram7_2048x39, now with their spare
rows inside the main macros, which gives the 8.49% above. The miss is in the
README's known issues.

Collar budgets
~~~~~~~~~~~~~~

Per instance, RAM wrapper included, from ``make synth`` before and after the
third attempt:

.. list-table::
   :header-rows: 1

   * - Collar
     - Budget (um2)
     - Before (um2)
     - After (um2)
     - Compare tree after (um2)
   * - Tag bank
     - 130
     - 288.5
     - 268.1
     - 50.2
   * - Data buffer
     - 215
     - 390.4
     - 327.4
     - 96.3
   * - Tracker
     - 150
     - 261.2
     - 233.2
     - 62.1

No collar meets its budget. The changes of the third attempt were:

* The data buffers and trackers hold every physical word in one macro depth,
  so their RAM wrappers lost the read multiplexer (59 um2 and 21 um2 per
  instance). The tag bank fills its main macros, so it keeps the two-input
  multiplexer to its spare-row tiles (19 um2).
* Read steering sets or clears a bit from per-lane copies of each serving
  slot's data, selected per byte. The slot selects come from byte and lane
  predecoders instead of shifted byte masks.
* The bus query and the report command read spare state through one
  multiplexer. The report path stays, because the analyzers take spare state
  only from report records.
* Spare addresses and fused flags have no reset. This saves little, because
  the flow maps a plain flop to DFFHQx4 (0.365 um2), not DFFHQNx1 (0.292 um2),
  against 0.379 um2 for DFFASRHQNx1.

We also synthesized one collar of each shape alone with the same flow
settings to find where the area goes. In the tag collar the column steering
and write gather take about 95 um2, the compare tree 53 um2, the flops
27 um2, and the compare XORs, test multiplexing, row steering, repair
register and bus decode most of the rest. Formulations that gave no clear
gain there and were dropped: keep attributes on the steering nets, a priority
multiplexer chain in place of the slot priority decode, a binary multiplexer
tree for the write gather, a gather from the functional data alone, leaf
groups of four bits in the compare tree, and a summary register without the
idle clear. Excluding DFFHQx4 from the flow saved about 3 um2 of flops per
collar but was not adopted. We see no way to reach 130 um2 for a tag collar
while it steers three column slots and compares 83 bits at speed, since the
compare tree and the steering alone exceed it.

Area by unit
~~~~~~~~~~~~

Units that synthesis keeps as modules are listed with every instance summed.
The group repair registers, group command registers, fuse controller and
synchronizers are small enough to be flattened into the top level.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Area (um2)
     - Share
   * - Tag collar (compare 1,605.4, RAM wrapper 610.3)
     - 32
     - 8,578.6
     - 38.2%
   * - Local analyzer (merge 3,659.2, search 1,775.0)
     - 8
     - 6,295.1
     - 28.0%
   * - Data-buffer collar (compare 770.2, RAM wrapper 0.3)
     - 8
     - 2,618.9
     - 11.7%
   * - Tracker collar (compare 496.4, RAM wrapper 0.3)
     - 8
     - 1,865.3
     - 8.3%
   * - March engine
     - 2
     - 890.2
     - 4.0%
   * - Scheduler
     - 1
     - 759.5
     - 3.4%
   * - Failure collection
     - 2
     - 443.6
     - 2.0%
   * - Top level and flattened units
     - 1
     - 425.9
     - 1.9%
   * - Lane sequencer
     - 2
     - 262.1
     - 1.2%
   * - Register block
     - 1
     - 244.5
     - 1.1%
   * - Repair bus
     - 1
     - 71.5
     - 0.3%

The collars and the analyzers are 86% of the area. A tag collar is about
268 um2, most of it column steering, the compare and test multiplexing. A
local analyzer is about 790 um2, and its merge stage holds most of its
flip-flops.

Worst path by unit
~~~~~~~~~~~~~~~~~~

Slack is setup slack at the slow corner, after in-memory buffering and with
no wires. The unit is the one that holds the endpoint.

.. list-table::
   :header-rows: 1

   * - Unit
     - Slack (ps)
     - Start
     - End
   * - Top level (APB read data)
     - 375.2
     - ``psel_i``
     - ``prdata_o[11]``
   * - March engine
     - 855.9
     - ``penable_i``
     - ``u_engine/prog_elem_q[256]``
   * - Register block
     - 1,043.3
     - ``penable_i``
     - ``u_regs/retention_q[14]``
   * - Data-buffer collar
     - 1,168.4
     - ``u_collar/g_rep[16].bit_q``
     - ``u_collar/sum_o[16]``
   * - Tag collar
     - 1,179.4
     - ``u_group_repair.rep_q[2]``
     - ``u_collar/sum_o[16]``
   * - Tracker collar
     - 1,238.0
     - ``trk_addr_i[60]``
     - macro ``addr_in[3]``
   * - Local analyzer
     - 1,413.2
     - ``u_merge/entries_o[114]``
     - ``u_search/eval_cols_q[6]``
   * - Scheduler
     - 1,472.7
     - ``u_scheduler/next_q[1]``
     - ``u_scheduler/info_q[170]``
   * - Repair bus
     - 1,562.1
     - ``u_repair_bus/bus_o[18]``
     - ``u_repair_bus/rsp_o[13]``
   * - Lane sequencer
     - 1,632.9
     - ``u_lane_ctrl/state_q[3]``
     - ``u_lane_ctrl/pend_q[13]``
   * - Failure collection
     - 1,663.1
     - ``u_scheduler/group_active_o[6]``
     - ``u_fail_collect/rec_o[125]``

The APB read path, from the access phase through the address decode to
``prdata_o`` in one cycle, has the least slack and is the one to watch after
placement.

Engine store
~~~~~~~~~~~~

The built-in programs and the programmable elements moved from every lane's
engine into one store, ``abr_ucode_store``. We synthesized the engine and the
store each on its own with::

   make synth-unit UNIT=abr_march_engine BUILD=build
   make synth-unit UNIT=abr_ucode_store BUILD=build

``syn/config.mk`` takes the unit as the top when ``UNIT`` is set, and
``syn/constraint.sdc`` gives every port of the unit 30% of the period on
each side, as the chip's core ports have. The engine before the change, with
its own copy of the elements, was run the same way.

.. list-table::
   :header-rows: 1

   * - Unit
     - Before (um2)
     - After (um2)
   * - March engine, each of two (the elements inside before)
     - 448.7
     - 124.1
   * - Microcode store, one
     - 
     - 281.2
   * - Engines and store for two lanes (budget 350)
     - 897.4
     - 529.4

The worst path of the engine alone has +1,272.4 ps, from ``cfg_i`` into the
pause counter (12 levels). The store's has +398.1 ps, from ``addr_i`` to
``fetch_elem_o`` (14 levels). In the chip that path starts at the register
block's ``UC_ADDR`` flop and ends at an engine's next-element register, so
both port delays stand in for flops. Before, the worst path was +653.3 ps,
from ``uc_addr_i`` to ``uc_rdata_o``.

A full ``make synth BUILD=build`` with ``NUM_CORES=2`` on the same RTL gives
249.2 um2 for the two engines and 280.4 um2 for the store, 529.6 um2 in all,
and 25,883.3 um2 of standard cells for the chip (9.79% of the served arrays).
In the chip the store's worst path has +823.4 ps, from ``psel_i`` into an
element, and the engines' +1,731.6 ps, from the register block's ``UC_ADDR``
through the store into an engine's next element. The chip's worst path is
inside the group allocator, at -25.1 ps with three failing endpoints; the
engines and the store do not touch it.

The pair is still 179 um2 over its line. Of the store's 281.2 um2, its 346
flops take 131.2 um2 (every element resets, since ``UC_DATA`` reads zero
after reset), and most of the rest is the write multiplexer of each bit, the
one read multiplexer and their buffers. An engine keeps 131 flops, 48.1 um2.

The flow maps a flop without reset to DFFHQx4 (0.3645 um2), not to DFFHQNx1
(0.2916 um2), so leaving out a reset saves only 0.015 um2 a flop. This is why
the store keeps the reset on its elements rather than a valid bit per
element, which would cost more in read gating than it saves.

Search evaluation stage
~~~~~~~~~~~~~~~~~~~~~~~

In a full run the lane's worst path had +1.2 ps at 59 levels, from the
allocator's state through the slot multiplexer, the group scoring of a
candidate and the command's grant into the search's solution registers. The
search now registers the candidate with its base columns, spare rows, extra
rows and shape check, and evaluates them in the next cycle. Candidates and
solutions are the same, and each search takes one cycle more. The lane
synthesized alone (``make synth-unit UNIT=abr_lane``):

.. list-table::
   :header-rows: 1

   * - Search path
     - Slack (ps)
     - Levels
     - Lane area (um2)
   * - Before
     - 244.2
     - 55
     - 3,324.0
   * - With the stage
     - 827.7
     - 40
     - 3,370.1

The lane's worst path is now in the merge, at +812.7 ps and 41 levels. The
worst analysis grows from 65 to 66 cycles for the local shapes and from 318 to
326 for a tag group (``rate_*``).

Module splits
~~~~~~~~~~~~~

Four modules past the house style's split at about 600 lines of logic were
split along their internal boundaries, with no change of behaviour. Each
split was measured before and after, and none costs area beyond the mapper's
run-to-run spread.

.. list-table::
   :header-rows: 1

   * - Module
     - Moved into
     - Before
     - After
     - Run
   * - ``abr_collar``
     - ``abr_collar_steer`` (steering)
     - tag 10,595.8, data buffer 13,782.7, tracker 10,328.5 um2
     - 10,593.9, 13,780.4, 10,328.8 um2
     - ``make synth-unit``, macros included
   * - ``abr_ecc_log``
     - ``abr_ecc_table`` (fault-location table)
     - 773.7 um2, -128.9 ps
     - 771.2 um2, -151.6 ps
     - ``make synth-unit``, slack on a port-to-port path of the unit alone
   * - ``abr_apb_regs``
     - ``abr_reg_decode``, ``abr_reg_cmd``, ``abr_reg_settings``
     - 260.3 um2, +159.0 ps
     - 257.8 um2, +159.0 ps
     - ``make synth-unit UNIT=abr_apb_regs``
   * - ``abr_top``
     - ``abr_memories``
     - 25,538.4 um2, +356.7 ps
     - 25,753.2 um2, +357.8 ps
     - ``make synth``
   * - ``abr_top``
     - ``abr_tap_unit``, ``abr_run_ctrl``, ``abr_test_lanes``
     - 25,474.0 um2, +345.8 ps
     - 25,794.2 um2, +345.8 ps
     - ``make synth``

The two ``make synth`` differences of the top-level splits are the mapper's.
Flattened before mapping, the first split has the same generic cell counts,
and the second has 26 fewer AND and OR gates of 267,011 generic cells with
every flop, multiplexer and XOR the same, while the mapped growth sits in the
collars, which neither split touches. The register block's decode stays a
level of hierarchy in the flow, so its next port-to-port path (``psel_i`` to
``ecc_cmd_o``) has 191.2 ps of slack against 278.1 before. The collars
without the copy path grow by about 9 to 27 um2 each from buffers on the
steering module's outputs.

What was not run
----------------

* Placement and routing of the whole design. The figures above have no wires
  and an idealized buffer tree, and the buffers that ``repair_design`` adds
  are not in the area. Layout runs unit by unit (``doc/layout.rst``).
* The fast (BC) corner, hold checks, and recovery and removal of the resets
  on the whole design. Layout checks them per unit.
* The reduced builds (one lane, options left out). The builds without an
  option are synthesized for their area only.
* The gate-level test on the netlist of the ROM and CAM tests run.
* A timing model of a real CAM. The black box's figures are assumed, so the
  CAM pins' slack shows only that the paths fit those figures.

ABC's area script was tried once, on a tag collar synthesized alone with an
earlier RTL. It gave 590.7 um2 against 420.9 um2 with the default script, so
the flow keeps the default.
