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
     - 23,087.5 um2
   * - Flip-flops
     - 11,200 (4,231.9 um2)
   * - Served arrays at fakeram7_2048x39 density
     - 264,385.0 um2
   * - Ratio (target under 4%)
     - 8.73%, missed
   * - Macros tiled (152 fakeram7_2048x39, 96 fakeram7_64x28)
     - 517,010.0 um2
   * - Ratio to the macros tiled
     - 4.47%
   * - Worst setup slack at WC, core clock 2,500 ps
     - +415.5 ps
   * - WNS and TNS at WC
     - 0 ps and 0 ps, no failing endpoint of 25,683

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
   * - Tag collar
     - 32
     - 9,036.4
     - 39.1%
   * - Local analyzer
     - 8
     - 6,403.1
     - 27.7%
   * - Data-buffer collar
     - 8
     - 2,622.3
     - 11.4%
   * - Tracker collar
     - 8
     - 1,916.5
     - 8.3%
   * - March engine
     - 2
     - 899.1
     - 3.9%
   * - Scheduler
     - 1
     - 774.6
     - 3.4%
   * - Failure collection
     - 2
     - 443.6
     - 1.9%
   * - Top level and flattened units
     - 1
     - 427.2
     - 1.9%
   * - Lane sequencer
     - 2
     - 265.2
     - 1.1%
   * - Register block
     - 1
     - 237.7
     - 1.0%
   * - Repair bus
     - 1
     - 61.8
     - 0.3%

The area target is missed by a factor of 2.2, and the collars and the
analyzers are 86% of the area:

* A tag collar is 282.4 um2. Of this, 210.7 um2 is the collar itself with 69
  flip-flops, so nearly all of it is steering and test multiplexing logic.
  The compare is 52.6 um2 and the spare-row read multiplexer of the RAM
  wrapper is 19.1 um2.
* A local analyzer is 800.4 um2, of which the merge stage is 459.6 um2 with
  382 flip-flops and the allocation search is 233.6 um2.
* A data-buffer collar is 327.8 um2 and a tracker collar 239.6 um2.

Every flip-flop with an asynchronous reset maps to DFFASRHQNx1, the only
such cell in the library, at 0.379 um2 against 0.292 um2 for DFFHQNx1.

Worst path by unit
~~~~~~~~~~~~~~~~~~

Slack is setup slack at the slow corner, after in-memory buffering and with
no wires. The unit is the one that holds the endpoint, and the cell count
includes the buffers added for fanout.

.. list-table::
   :header-rows: 1

   * - Unit
     - Slack (ps)
     - Cells
     - Start
     - End
   * - Top level (APB read data)
     - 415.5
     - 12
     - ``penable_i``
     - ``prdata_o[5]``
   * - March engine
     - 909.1
     - 20
     - ``penable_i``
     - ``u_engine/prog_elem_q[240]``
   * - Register block
     - 1,127.0
     - 15
     - ``penable_i``
     - ``u_regs/retention_q[12]``
   * - Tag collar
     - 1,171.1
     - 13
     - ``tag_addr_i[112]``
     - macro ``addr_in[10]``
   * - Tracker collar
     - 1,187.2
     - 29
     - ``u_collar/rep_q[12]``
     - ``u_collar/sum_o[16]``
   * - Data-buffer collar
     - 1,188.6
     - 28
     - ``u_collar/rep_q[12]``
     - ``u_collar/sum_o[16]``
   * - Local analyzer
     - 1,297.3
     - 29
     - ``u_merge/s2_q[4]``
     - ``u_merge/entries_o[115]``
   * - Scheduler
     - 1,552.7
     - 22
     - ``u_scheduler/next_q[1]``
     - ``u_scheduler/next_q[1]``
   * - Lane sequencer
     - 1,618.3
     - 21
     - ``u_lane_ctrl/pend_q[10]``
     - ``u_lane_ctrl/pend_q[9]``
   * - Repair bus
     - 1,681.3
     - 19
     - ``u_repair_bus/bus_o[21]``
     - ``u_repair_bus/rsp_o[12]``
   * - Failure collection
     - 1,704.3
     - 18
     - ``u_scheduler/group_active_o[6]``
     - ``u_fail_collect/rec_o[125]``
   * - Group repair register
     - 1,862.4
     - 15
     - ``u_repair_bus/bus_o[21]``
     - ``u_group_repair.rep_q[17]``
   * - Group command register
     - 2,026.5
     - 11
     - ``u_scheduler/group_active_o[0]``
     - ``u_group_cmd.cmd_o[10]``
   * - Fuse controller
     - 2,026.9
     - 8
     - ``u_fuse_ctrl.phase_q[0]``
     - ``u_fuse_ctrl.powerup_cycles_o[14]``

The tightest paths run from the APB inputs through the address decode to the
read data, within one cycle. They have 1,000 ps between the input and output
delays and should be watched after placement. The TAP is not built yet, so
the TCK domain has no paths.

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
