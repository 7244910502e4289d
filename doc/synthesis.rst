Synthesis
=========

The full-size design (two lanes, self-test, fuse programming and dump all
built) is synthesized for ASAP7 with the stock OpenROAD flow and timed at the
slow corner. With ``ABR_SYNTH`` defined, the RAM wrapper tiles each memory
with fakeram7 macros, which the flow keeps as black boxes. Everything else,
collars included, is standard cells. The run is::

   make synth BUILD=build/synth

It needs ``$FLOW_HOME`` to point at OpenROAD-flow-scripts and took 21
minutes on four cores in our last run, most of it in Yosys. The flow works in
``$(BUILD)/synth``, and the summary printed at the end is also written to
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

The area target compares the standard-cell area with the area that the served
arrays would take at the bit density of the largest fakeram7 macro. The
physical arrays hold 6,296,320 bits with their spares, and fakeram7_2048x39
has 3353.857 um2 for 79,872 bits, which gives 264,385 um2. The ratio to the
macros actually tiled is given as well. It is lower because the tiling leaves
rows of the deep macros unused in the data buffers and trackers.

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

* The two clocks are asynchronous groups. They meet only in the two-flop
  synchronizer wrappers.
* ``selftest_strap_i`` is a false path. It is static and is read through a
  synchronizer.
* Resets carry input delays like every port, but their recovery and removal
  checks wait for placement.

Results
-------

The figures below are from ``make synth`` on the committed design, run
outside CI with four cores.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - Standard-cell area, macros excluded
     - 23,971.5 um2
   * - Served arrays at fakeram7_2048x39 density
     - 264,385.0 um2
   * - Ratio (target under 4%)
     - 9.07%, missed
   * - Macros tiled (96 fakeram7_2048x39, 24 fakeram7_256x256, 176 fakeram7_64x28)
     - 401,258.9 um2
   * - Ratio to the macros tiled
     - 5.97%
   * - Worst setup slack at WC, core clock 2,500 ps
     - +371.6 ps
   * - WNS and TNS at WC
     - 0 ps and 0 ps, no failing endpoint of 28,979

The area target was tried twice. The first run, with the tiling of least
macro area (many small macros behind wide read multiplexers), gave 8.44%. The
second retiled the arrays so that each collar needs at most a three-input
read multiplexer and rewrote the collar data path around one-hot spare
vectors. That gave 8.73% with every array in fakeram7_2048x39. Moving the
data buffers and trackers to fakeram7_256x256 banks then cut the tiled macro
area from 517,010 um2 to 401,259 um2 for about 700 um2 more logic, which gives
the 9.07% above. The miss is in the README's known issues.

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
   * - Tag collar (compare 1,684.1, RAM wrapper 610.3)
     - 32
     - 9,232.0
     - 38.5%
   * - Local analyzer (merge 3,677.0, search 1,860.3)
     - 8
     - 6,394.5
     - 26.7%
   * - Data-buffer collar (compare 745.7, RAM wrapper 471.9)
     - 8
     - 3,123.4
     - 13.0%
   * - Tracker collar (compare 503.9, RAM wrapper 164.6)
     - 8
     - 2,089.4
     - 8.7%
   * - March engine
     - 2
     - 899.1
     - 3.8%
   * - Scheduler
     - 1
     - 789.0
     - 3.3%
   * - Failure collection
     - 2
     - 443.6
     - 1.9%
   * - Top level and flattened units
     - 1
     - 428.7
     - 1.8%
   * - Lane sequencer
     - 2
     - 268.3
     - 1.1%
   * - Register block
     - 1
     - 241.6
     - 1.0%
   * - Repair bus
     - 1
     - 61.9
     - 0.3%

The collars and the analyzers are 87% of the area. A tag collar is about
288 um2, most of it steering, test multiplexing and the compare. A local
analyzer is about 800 um2, and its merge stage holds most of its flip-flops.
Every flip-flop with an asynchronous reset maps to DFFASRHQNx1, the only such
cell in the library, at 0.379 um2 against 0.292 um2 for DFFHQNx1.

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
     - 371.6
     - ``psel_i``
     - ``prdata_o[3]``
   * - March engine
     - 886.2
     - ``psel_i``
     - ``u_engine/prog_elem_q[254]``
   * - Register block
     - 1,131.5
     - ``psel_i``
     - ``u_regs/mem_en_q[23]``
   * - Data-buffer collar
     - 1,132.5
     - ``u_ram/spare_q``
     - ``u_collar/sum_o[16]``
   * - Tag collar
     - 1,208.8
     - ``tag_addr_i[9]``
     - macro ``addr_in[10]``
   * - Tracker collar
     - 1,243.1
     - ``u_collar/rep_q[11]``
     - ``u_collar/sum_o[16]``
   * - Local analyzer
     - 1,297.3
     - ``u_merge/s2_q[4]``
     - ``u_merge/entries_o[115]``
   * - Scheduler
     - 1,554.4
     - ``u_scheduler/next_q[1]``
     - ``u_scheduler/info_q[48]``
   * - Lane sequencer
     - 1,585.9
     - ``u_lane_ctrl/state_q[1]``
     - ``u_lane_ctrl/pend_q[9]``
   * - Failure collection
     - 1,675.0
     - ``u_scheduler/group_active_o[4]``
     - ``u_fail_collect/rec_o[125]``
   * - Repair bus
     - 1,719.6
     - ``u_repair_bus/bus_o[21]``
     - ``u_repair_bus/rsp_o[12]``

The APB read path, from the access phase through the address decode to
``prdata_o`` in one cycle, has the least slack and is the one to watch after
placement.

What was not run
----------------

* Placement and routing (``make pnr``). The figures above have no wires and
  an idealized buffer tree, and the buffers that ``repair_design`` adds are
  not in the area.
* The fast (BC) corner, hold checks, and recovery and removal of the resets.
* The reduced builds (one lane, options left out).
* Gate-level simulation of the synthesized netlist.

ABC's area script was tried once, on a tag collar synthesized alone with an
earlier RTL. It gave 590.7 um2 against 420.9 um2 with the default script, so
the flow keeps the default.
