Architecture
============

Arcturus-BISR tests and repairs the 48 SRAMs of the directory home node. A
small pool of test lanes runs March programs on groups of four memories,
collects every failing read at full speed, allocates spares and writes the
result into soft-repair registers that steer each memory. Repairs can be kept
in a 4,096-bit fuse store that is read back and broadcast after every reset.

Block diagram
-------------

.. code-block:: text

                 APB4            TAP
                   |              |
             abr_apb_regs <-- abr_tap_bridge <-- abr_tap
                   |     \
                   |      abr_ucode_store --> every lane's engine
                   |
             abr_scheduler ---------------------------+
              |        |                              |
         lane 0 ... lane N-1                          |
         +---------------------------+                |
         | abr_lane                  |                |
         |  abr_lane_ctrl            |                |
         |  abr_march_engine         |                |
         |  abr_fail_collect         |                |
         |  abr_lane_analysis        |                |
         |   abr_local_analyzer x4   |                |
         |   abr_analyzer_search     |                |
         |   abr_group_allocator     |                |
         +---------------------------+                |
              |  commands     ^ summaries             |
         abr_group_cmd (12)   |                 abr_repair_bus <-- abr_fuse_ctrl
              |               |                       |
         abr_collar x48 ------+-- repair registers <--+
              |                          abr_group_repair x8
         abr_ram (array model or fakeram7 tiles)

         abr_scheduler --> abr_romcam (group 12) --> abr_rom_collar x2
                                 ^                   abr_cam_collar x4
                                 |                          |
                                 +-- words, match vectors --+-- abr_rom_ram x2,
                                                                abr_cam_ram x4

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Instances
     - Job
   * - Register block
     - ``abr_apb_regs``
     - 1
     - Wrapper of the access decode, commands and settings, placed as one unit
   * - Register access decode
     - ``abr_reg_decode``
     - 1
     - APB4 slave and TAP access select, write checks and refusals, read data
   * - Register commands
     - ``abr_reg_cmd``
     - 1
     - Start gating and busy terms, run and unit commands, repair-record access, interrupt
   * - Register settings
     - ``abr_reg_settings``
     - 1
     - Run settings, selects and the controls of the fuse, dump, ECC log and Vmin sweep
   * - TAP
     - ``abr_tap``, ``abr_tap_bridge``
     - 1
     - IEEE 1149.1 controller and the register-access crossing into the core clock
   * - Test scheduler
     - ``abr_scheduler``
     - 1
     - Launches groups on lanes under the power budget and runs each group through test, analysis, repair and retest, and the group of a run-time repair in lane 0
   * - Lane
     - ``abr_lane``
     - 1 per lane
     - Wrapper of one lane's control, engine, failure collection, slots, search and allocator, placed as one unit
   * - Lane control
     - ``abr_lane_ctrl``
     - 1 per lane
     - Runs one group through report, March, analysis, repair records, commit and retest
   * - Microcode store
     - ``abr_ucode_store``
     - 1
     - Built-in programs and the 16 programmable elements, written from the register block and read by every lane's engine
   * - March engine
     - ``abr_march_engine``
     - 1 per lane
     - Element sequencer and address generator, one operation per cycle
   * - Group command register
     - ``abr_group_cmd``
     - 1
     - Per-group registers that fan a lane's command out to the group's collars
   * - Memory collar
     - ``abr_collar``
     - 48
     - Test multiplexer, compare, failure summary, soft-repair register, copy path
   * - Collar steering
     - ``abr_collar_steer``
     - 48
     - Spare rows onto the macro row, column slots onto the write and read data
   * - RAM wrapper
     - ``abr_ram``
     - 48
     - Physical array: testbench model in simulation, fakeram7 tiles in synthesis
   * - Memory side
     - ``abr_memories``
     - 1
     - The 48 collars with the group command and group repair registers, placed under the top level as one instance
   * - Failure collection
     - ``abr_fail_collect``
     - 1 per lane
     - Group-to-lane multiplexer and address alignment, one record per memory per cycle
   * - Lane analysis
     - ``abr_lane_analysis``
     - 1 per lane
     - Wiring of the four analyzer slots, the search and the group allocator, which the analyzer and repair-rate testbenches instantiate too
   * - Local analyzer, bitmap side
     - ``abr_local_analyzer``
     - 4 per lane
     - 1-D bitmap, must-repair, spare defects, early verdict, the slot's result
   * - Search and check
     - ``abr_analyzer_search``
     - 1 per lane
     - Local allocation search and solution check over one slot at a time, through a slot multiplexer
   * - Group allocator
     - ``abr_group_allocator``
     - 1 per lane
     - Runs the searches of the four slots in turn under the analysis deadline, global rows and common columns of a tag group
   * - Repair bus
     - ``abr_repair_bus``
     - 1
     - Round-robin broadcast of repair records to every repair register
   * - Group repair register
     - ``abr_group_repair``
     - 8
     - Global rows and common columns of a tag group
   * - Fuse controller
     - ``abr_fuse_ctrl``
     - 1
     - Power-up read and broadcast, programming
   * - Self-test sequencer
     - ``abr_selftest``
     - 0 or 1
     - Power-on self-test, in-system test under quiesce, ready hold
   * - Bitmap dump
     - ``abr_dump``
     - 0 or 1
     - Record FIFO of one memory and the engine hold
   * - ECC log
     - ``abr_ecc_log``, ``abr_ecc_table``
     - 0 or 1
     - Fault-location table fed by the home node's ECC error log, confirmation, and its side of the run-time repair
   * - Run-time repair sequencer
     - ``abr_ecc_seq``
     - 0 or 1
     - Grant, quiesce request and time-out, lane launch, stop and end of a run-time repair
   * - Scheduler and lanes
     - ``abr_test_lanes``
     - 1
     - The scheduler, the microcode store and the lanes, with lane 0's connection to the dump and the run-time repair, placed under the top level as one instance
   * - Run control
     - ``abr_run_ctrl``
     - 1
     - Start multiplexer in front of the scheduler with the self-test sequencer, the dump, the Vmin sweep and their synchronizers
   * - TAP side
     - ``abr_tap_unit``
     - 1
     - The TAP with its reset synchronizer on TCK and the bridge, placed under the top level as one instance
   * - ECC unit
     - ``abr_ecc_unit``
     - 1
     - The ECC log and the run-time repair sequencer with their glue: grant terms, busy term of the register block, record packing and lane 0's end in log mode
   * - Vmin sweep
     - ``abr_vmin``
     - 0 or 1
     - Sweep sequencer, regulator handshake, supply-nominal status and the per-memory log
   * - ROM and CAM tests
     - ``abr_romcam``
     - 0 or 1
     - Sequencer of group 12, MISR, checker, instance status, first failure and count
   * - ROM and CAM collars
     - ``abr_rom_collar``, ``abr_cam_collar``
     - 2, 4
     - Test multiplexer in front of each ROM and CAM, in ``abr_memories``
   * - ROM and CAM wrappers
     - ``abr_rom_ram``, ``abr_cam_ram``
     - 2, 4
     - Array model in simulation, read-only fakeram7 tile or CAM black box in synthesis
   * - Wrappers
     - ``abr_reset_sync``, ``abr_sync2``
     - several
     - Reset synchronizer and two-flop synchronizer

ECC log unit
~~~~~~~~~~~~

``abr_ecc_log`` holds the table of the ECC error log and the part of the
run-time repair that reads and writes it. It chooses the group to repair,
feeds the group's confirmed entries to the lane as failure records and
applies the outcome. The quiesce handshake, the spare test, the analysis and
the migration belong to the scheduler and the lane, which own the repair from
the grant to the end. ``abr_ecc_unit`` builds it with ``abr_ecc_seq`` when
``HasEccLog`` is 1.

A taken record is registered, and in the next cycle it is looked up against
all entries and merged in one cycle, so every record sees the table as the
record before it left it and the port never stalls. A command from the
register block is registered the same way and acts in the same cycle as the
record taken at the same edge, before it.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - 1
     - Core clock and synchronized core reset
   * - ``rec_valid_i``
     - in
     - 1
     - ECC error log record offered
   * - ``rec_ready_o``
     - out
     - 1
     - Low in reset, high from the first edge after it
   * - ``rec_i``
     - in
     - ``abr_ecc_rec_t``
     - Memory, word address, bit and uncorrectable flag
   * - ``ready_i``
     - in
     - 1
     - The top level's ``ready_o``, sampled with each taken record
   * - ``ctrl_i``
     - in
     - ``abr_ecc_ctrl_t``
     - ``ECC_CTRL``: log enable, automatic repair, threshold, read in the
       cycle a record reaches the table
   * - ``cmd_i``
     - in
     - ``abr_ecc_cmd_t``
     - An accepted ``ECC_CMD`` write (valid, command, entry index), sampled at
       the edge ending its access phase
   * - ``entry_sel_i``, ``entry_o``
     - in, out
     - index, ``abr_ecc_entry_t``
     - Entry readout, combinational, all zero for a free entry
   * - ``mem_sel_i``, ``mem_spares_o``
     - in, out
     - 6, 3
     - ``ECC_MEM.SPARES`` of one memory, combinational
   * - ``status_o``
     - out
     - ``abr_ecc_status_t``
     - ``ECC_STATUS``, ``ECC_COUNT0`` and ``ECC_COUNT1``
   * - ``event_o``
     - out
     - ``abr_ecc_event_t``
     - Interrupt causes, high in the cycle whose closing edge changes the
       table
   * - ``rep_req_o``, ``rep_group_o``
     - out
     - 1, 4
     - A run-time repair is due, and the group of the oldest confirmed entry.
       A level from the current table, which may fall before a grant
   * - ``rep_gnt_i``
     - in
     - 1
     - The owner starts the repair at this edge, only while ``rep_req_o`` is
       high
   * - ``busy_o``
     - out
     - 1
     - From the grant edge to the end edge
   * - ``step_i``
     - in
     - 3
     - ``ECC_STATUS.STEP`` while busy, 2 to 5
   * - ``feed_start_i``
     - in
     - 1
     - The lane takes the log records now (step 4), once per repair
   * - ``feed_o``
     - out
     - ``abr_fail_rec_t``
     - One failure record per in-repair entry
   * - ``feed_done_o``
     - out
     - 1
     - The cycle after the last record
   * - ``spare_valid_i``, ``spare_i``
     - in
     - 1, ``abr_rep_rec_t``
     - A new spare that the repair enabled, once each, in bus order
   * - ``end_i``
     - in
     - 1
     - The repair ends at this edge
   * - ``end_abandon_i``
     - in
     - 1
     - With ``end_i``: abandoned, no spare was enabled
   * - ``end_unrep_i``
     - in
     - 4
     - With ``end_i``: the memories of the group, by block, found
       unrepairable

The unit's timing, which a unit bench follows:

* A record taken at edge T (``rec_valid_i`` and ``rec_ready_o`` high) is
  handled in the cycle after T with ``ctrl_i`` of that cycle and ``ready_i``
  as sampled at T, and its effect is in ``entry_o``, ``status_o`` and
  ``mem_spares_o`` from edge T + 1. ``event_o`` is high in the cycle before
  edge T + 1.
* A command sampled at edge T acts at edge T + 1, before a record taken at T.
* A grant in the cycle ending at edge G starts the repair at G. The record
  handled in that cycle is judged as during the repair, and a command acting
  at G acts after the start.
* ``feed_start_i`` high in cycle c gives entry i on ``feed_o`` in cycle
  c + 1 + i (valid only for an in-repair entry), and ``feed_done_o`` in cycle
  c + 1 + 8. A fed record has ``test`` and ``report`` at 0, the row and column
  select of the entry's address, ``fail`` set, and either ``lo`` and ``hi``
  at the entry's bit (cell) or ``multi`` set with ``lo`` and ``hi`` at 0
  (word).
* ``spare_valid_i`` in a cycle marks the spare's scrub-pending entry at the
  edge that ends it, and ``end_i`` applies the outcome and ends the repair at
  the edge that ends its cycle, after every spare. ``busy_o`` is low from
  that edge, and the next repair can be granted in the cycle after it.

The table is 8 entries of 35 bits (state, kind, count, memory, address and
bit) and an order matrix of 28 bits, one bit per pair of entries, that a
touch updates in one cycle. The least recently hit counting entry and the
oldest confirmed entry are both read from it, because a hit on a confirmed
entry does not touch it. The 48 per-memory spare counts are 3 bits each. The
location fields and the registered record carry no reset, since a state or
valid bit qualifies them.

The table is a module of its own, ``abr_ecc_table``, inside ``abr_ecc_log``.
It holds the entries and the order matrix and makes every change to them.
It looks up each record, counts it, confirms at the threshold and replaces
the least recently hit entry, and it applies the commands on entries, the
start of a repair, the scrub-pending entries of its spares and the
unrepairable entries of its outcome. ``abr_ecc_log`` keeps the port stage, the request and the repair
state, the counters, the spares per memory, the feed to the lane, the
readout, the status and the events.

Run-time repair sequencer
~~~~~~~~~~~~~~~~~~~~~~~~~

``abr_ecc_seq`` owns a run-time repair from the grant to the end. It grants
the log's request, raises the quiesce request, launches the group in lane 0
through the scheduler once the home node acknowledges, passes a stop on to
the lane and ends the repair when the lane is done. Its state is four
flops (grant pending, request, lane running, stop held), a 12-bit wait timer
and the group.

The grant takes two cycles. In a cycle in which the log requests, the
sequencer is idle, ``free_i`` is high and ``claim_i`` is low, the pending flop
rises. In the next cycle ``rep_gnt_o`` is high if the log still requests and
``free_i`` still holds, and the log starts the repair at the edge that ends
it. ``pend_o`` goes into the register block's ``busy_i``, so every start-type
write of the pending cycle is refused and ``claim_i`` stays low in it. The
flop keeps the register block's access decode, which ``claim_i`` comes from,
out of the log's start and table update, where a combinational grant gave
the longest paths of the core clock. ``abr_ecc_unit``, which holds the log and
the sequencer for the top level and the register layout unit alike, computes
``free_i`` from the units that can own the lanes, the repair bus or the
handshake, and from the supply.

.. list-table::
   :header-rows: 1

   * - Term of ``free_i`` or ``claim_i``
     - Blocks a grant while
   * - scheduler, self-test and dump busy
     - a run, self-test, in-system test or dump is in progress
   * - chain and fuse busy
     - a chain operation or a fuse operation runs
   * - ``CTRL.SWQ``, synchronized acknowledge
     - software holds the handshake, or the home node still acknowledges
   * - Vmin sweep busy, supply nominal
     - a sweep is in progress, or the supply is not back at nominal
   * - register block ``claim_o`` (``claim_i``, pending cycle only)
     - a start, chain, record or program write is accepted, a start pulse
       leaves the register block, or a record is in flight

The free term takes the raw synchronized acknowledge. The sequencer's
``qack_i`` is the register block's ``qack_ok_o`` instead, which does not count
an acknowledge left over from an earlier request until it has been seen low.

A start pulse leaves the register block in the cycle after the accepted
write, one cycle before the scheduler, the self-test sequencer, the dump or
the sweep reports busy. The claim covers that cycle too, so a repair is never
granted in the gap.

The sequence, counted from the cycle G in which ``rep_gnt_o`` is high:

* The request flop rises at the edge that ends G, and ``step_o`` is 2 from
  cycle G + 1. In cycle G + 1 + k of the wait, the timer holds k.
* A stop ends the wait and abandons the repair. Otherwise an acknowledge
  launches the lane, with ``launch_o`` high in the cycle it is seen. Without
  either, the cycle with k = 4,095 ends the repair abandoned and the request
  falls at its closing edge, 4,096 cycles after it rose. A stop wins over the
  acknowledge, and an acknowledge in that last cycle wins over the time-out.
* The scheduler registers the launch, so lane 0 sees ``launch_i`` and
  ``log_i`` one cycle after the acknowledge. ``step_o`` shows 3 until the
  lane is busy and then the lane's ``log_step_o``.
* From the cycle after the acknowledge, a stop or a low acknowledge raises
  ``lane_stop_o`` in the same cycle and holds it until the end. The lane acts on it or ignores
  it by its own step, so the sequencer makes no decision there.
* A lane finish ends the repair with its outcome and ``end_unrep_o`` taken
  from ``log_unrep_o``, and a lane abort ends it abandoned. The request
  falls at the edge of the end, the same edge at which the log applies the
  outcome and drops its busy.

``end_o`` is combinational from the lane's finish or abort and from the end
of the wait, so the log sees the end in the cycle the lane reports it.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``rep_req_i``, ``rep_group_i``
     - in
     - 1, 4
     - The log's request and the group of its oldest confirmed entry
   * - ``rep_gnt_o``
     - out
     - 1
     - The repair starts at this edge
   * - ``free_i``
     - in
     - 1
     - Nothing else owns the lanes, the repair bus or the handshake
   * - ``stop_i``
     - in
     - 1
     - ``CMD.STOP`` accepted
   * - ``qreq_o``, ``qack_i``
     - out, in
     - 1, 1
     - Quiesce request from a flop, synchronized acknowledge as it counts for
       the current request
   * - ``step_o``
     - out
     - 3
     - ``ECC_STATUS.STEP`` while the repair runs, 2 to 5
   * - ``launch_o``, ``group_o``
     - out
     - 1, 4
     - Launch of the group in lane 0, to the scheduler
   * - ``lane_stop_o``
     - out
     - 1
     - Stop or falling acknowledge seen since the launch, a level
   * - ``lane_step_i``, ``lane_finish_i``, ``lane_abort_i``, ``lane_unrep_i``
     - in
     - 3, 1, 1, 4
     - Lane 0 in log mode: its step, its end and the memories it found
       unrepairable
   * - ``end_o``, ``end_abandon_o``, ``end_unrep_o``
     - out
     - 1, 1, 4
     - The repair ends at this edge, abandoned or with the unrepairable
       memories

The scheduler runs the launched group in lane 0 in log mode. It marks the
group active with lane 0 as its owner and puts all four memories in test
mode, whatever ``MEM_EN`` holds, and holds ``lane_log_o`` from the launch
until lane 0 finishes or aborts. What the lane reports in log mode leaves the
per-memory status, the done and fail summaries, ``run_done_o``, ``busy_o``,
the unrepairable flag and the analysis cycles of the last run unchanged. The
lanes' stop is the run's stop while a run is busy, ORed with ``lane_stop_o``.
A stop from a stopped run therefore never reaches a later run-time repair.

Without ``HasEccLog`` neither unit is built. ``ecc_ready_o`` comes from a
flop that is low in reset and high after it, records are discarded, and the
scheduler's run-time repair inputs are tied low.

Lane log mode
~~~~~~~~~~~~~

A run-time repair runs in one lane like a test group, in a log mode that
reuses the slots, the search, the allocator and the repair-bus source. The
scheduler launches it with ``log_i``, always on the whole group. The March
engine stays idle. A walker, ``abr_log_walk``, issues the report, the spare
test and each migration, and the lane passes its command to the group command
register for the whole repair. The lane's select follows the walker's select
and is kept through the drain after each walk, so the last command reaches
the collars with it and its records reach the slots. In log mode the lane
decides in repair mode whatever ``cfg_i`` holds, never retests, and leaves
``wr_o``, ``info_o`` and ``unrep_o`` low, so the status of the last run stands.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``log_i``
     - in
     - 1
     - With ``launch_i``: a run-time repair of the whole group, ``en_i`` all
       ones
   * - ``log_feed_o``
     - out
     - 1
     - One cycle, the ECC log's ``feed_start_i``
   * - ``log_rec_i``
     - in
     - ``abr_fail_rec_t``
     - The ECC log's ``feed_o``, taken into the slot of ``mem[1:0]``
   * - ``log_rec_done_i``
     - in
     - 1
     - The ECC log's ``feed_done_o``
   * - ``log_step_o``
     - out
     - ``abr_ecc_step_e``
     - Step of the repair while it runs (3, 4 or 5), 0 otherwise
   * - ``log_spare_o``, ``log_spare_rec_o``
     - out
     - 1, ``abr_rep_rec_t``
     - A new spare, high in the cycle whose closing edge grants its bus write
   * - ``log_unrep_o``
     - out
     - 4
     - With ``finish_o``: the blocks found unrepairable

In log mode the lane passes its log flag to the analysis as ``strict_i``.
Every bitmap slot then rejects a free spare row at its first failure instead
of keeping its failing columns, rejects every slot that fails, also on a row
that goes to a spare row, and rejects a free global row at any failure. The
normal test pass keeps its rules.

The lane control runs these states in log mode.

.. list-table::
   :header-rows: 1

   * - Step
     - States
     - Work
   * - 3
     - ``LcClear``, ``LcLogStart``, ``LcLogWalk``, ``LcDrain``
     - Clear the four slots, walk the report and then the spare test, and
       drain the records for ``RecLat`` + 1 cycles
   * - 4
     - ``LcLogFeed``, ``LcLogTake``
     - Pulse ``log_feed_o`` and route the fed records into the slots until
       ``log_rec_done_i``, in place of the failure collection
   * - 4
     - ``LcAnalyze``, ``LcWait``, ``LcDecide``
     - Analysis as after a March, under the same deadline, then the decision
   * - 5
     - ``LcSend``, ``LcLogStart``, ``LcLogWalk``, ``LcDrain``
     - For each new spare: its bus write and answer in the send step, which
       holds one record at a time in log mode, then the migration walk with
       that record, and the drain
   * - 3 to 5
     - ``LcFinish`` or ``LcAbort``
     - One cycle, as in a run

A memory that the analysis finds unrepairable gets no spare, and a tag group
gets group spares only when the allocator solved the whole group. The spares
go out one at a time in the order of the normal sequence (local spares of
blocks 0 to 3, then global rows, then common columns). The migration of a
spare starts only after the answer to its write, so the new steering is in
place, and the next write waits for the drain of that migration, so the last
copy write has reached the macro before the steering changes again.

Timing that the sequencer sees, with the repair launched at edge L:

* ``log_step_o`` comes from a flop. It is 3 from L, 4 from the edge that
  starts the ``log_feed_o`` cycle, and 5 from the edge that ends the
  decision, which is also the first cycle of the first bus request. In the
  ``finish_o`` or ``abort_o`` cycle it still shows the step in which the
  repair ended, and it is 0 from the edge that ends that cycle.
* The walker's ``start_i`` for the report is high in the second cycle after
  L, and each later walk starts in the cycle after the previous walk's
  ``done_o``.
* ``log_feed_o`` is high for one cycle, ``RecLat`` + 2 cycles after the
  walker's ``done_o`` of the spare test. With the ECC log's timing the
  records arrive in the 8 cycles after it, ``log_rec_done_i`` in the ninth,
  and the analysis starts in the cycle after ``log_rec_done_i``.
* A bus write is requested in the cycle after the decision or after the
  drain of the previous migration, its answer comes two cycles after the
  grant, and the migration starts in the cycle after the answer.
* A stop (``stop_i``) seen up to the decision is kept, so a pulse counts
  as well as a level. During the report
  it leaves out the spare test. During the spare test it is passed to the
  walker, which ends after the current address. Either way the lane drains
  and aborts. In step 4 the analysis runs to its end and the lane aborts in
  place of its first bus request. From the decision that sends a spare on,
  the stop is ignored.
* ``abort_o`` in log mode is only ever seen before any spare was granted, so
  an abort is always an abandon. ``finish_o`` ends every repair that reached
  the decision without a stop, whether it sent spares or not, and carries
  ``log_unrep_o``.

The lane bench (``dv/tests/unit/lane``) runs the lane with the walker, a
group command register, the repair bus and real collars of a tracker group
and a tag group, and feeds the log records with the ECC log's timing. It
measured these repairs, counted in cycles after the launch edge (the first
cycle after it is 1). The end is the ``finish_o`` cycle.

.. list-table::
   :header-rows: 1

   * - Group
     - Repair
     - Feed pulse
     - End
   * - Tracker
     - one local row and one local column
     - 1,636
     - 2,327
   * - Tracker
     - one local row, one memory unrepairable
     - 1,636
     - 1,771
   * - Tag
     - one global row
     - 12,468
     - 12,708

Collar copy operations
~~~~~~~~~~~~~~~~~~~~~~

A run-time repair must keep the data of the memories, so the collar has two
test operations that move a word without the lane ever holding it. Both are
marked by ``copy`` in ``abr_cmd_t`` and name a logical row.

* A copy read reads the word through the steering. With ``skip`` set, the
  spare named by ``skip_spare`` is left out of the read steering: a spare row
  is left out of the row steering in the access cycle, and a column slot is
  left out of slot serving in the read-data stage, where a flop per slot
  carries it. A skip of a spare that is not enabled changes nothing. The
  logical bits are never compared. With ``test`` set the unused slots are
  compared with the background of ``bg`` and ``pol`` as in a test pass, and
  with ``test`` clear the summary is zero.
* A copy write is the next command at the collar, for the same word. In its
  access cycle the macro output still holds the copy read's word, and the
  steered read data becomes the write data of the logical bits. The write
  goes through the full steering and write gather, so every enabled slot
  naming a bit gets it, and the unused slots take the background of the
  write.

A migration is therefore a copy read that skips the new spare and reads the
word where it was stored before (the normal cells, or the older spare of a
re-repair), and a copy write that puts it into the new spare. The copy
repeats what was read, so a faulty cell that read wrong stays wrong in the
spare.

The copy write's data path runs from the macro output into the macro's
write-data pins within one cycle, so this path must be timed as a whole. No
data register is added. The logical bits take the steered read data through
the test multiplexer, whose select gains the copy flag. The write gather does
not see the steered word. With the read steering and the gather in series,
this path was the deepest in the collar, and mapping it for delay took most
of the copy path's area. The gather takes the unsteered read word instead, and
a slot whose bit a serving slot names takes that slot's read bit, found with
the slot compares that already decide which slot serves. This gives each slot
the steered bit it names. A test write gives an enabled slot the background of
its bit directly, so the gather chooses only between the functional word and
the read word.

The copy read's summary comes from a small encoder of the slot failures,
selected into the summary register, so the compare tree needs no mask on the
logical bits. The logic per logical bit is the write-data select and the
gather's choice of word. The command register gains the copy flag, the skip
flag and the 3-bit spare code (data flops), and the read-data stage gains the
copy flag and one skip flop per slot (reset).

Assertions in the collar check that a copy command names a logical row, that
a copy write follows a copy read at the same collar, that its write data is
the steered read data, that a served slot's copy data has exactly one serving
slot as its source, that a copy read reports slot positions only (nothing
with ``test`` clear), and that a skip of a free spare leaves the row steering
and slot serving as they were. In both builds an assertion checks that every
enabled slot writes the bit of the write word that it names.

The collar parameter ``HasCopy`` (default 1) builds the copy path, and
``abr_memories`` sets it from the ``HasEccLog`` of ``abr_top``. Without the option no unit issues copy
commands, so the collar ignores ``copy``, ``skip`` and ``skip_spare`` and
generates none of the copy logic:

* no copy, skip and spare-code flops in the command register, and no copy or
  skip flops in the read-data stage;
* no skip decode, so the row steering and slot serving are those of a plain
  read;
* no copy write-data select on the logical bits, and the write gather picks
  every slot's bit from the write word;
* no slot-failure encoder, so every read summary comes from the compare tree.

Such a collar would carry out a copy read as a plain read and a copy write as
a plain write of the background, which loses the word. No copy command may
therefore arrive, and the assertion ``NoCopyCommand_A`` checks that none does.
Synthesis keeps each collar as its own module, so the collar area with and
without the option gives the cost of the copy path.

Log walker
~~~~~~~~~~

``abr_log_walk`` forms the commands of a lane's run-time repair, one walk
program at a time, and the lane puts its ``cmd_o`` on the command path in
place of the March engine's. It issues one command per cycle with no bubble
from the first command of a walk to its last.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - 1
     - Core clock and synchronized core reset
   * - ``shape_i``, ``mem_base_i``
     - in
     - ``abr_shape_e``, 6
     - Shape and first memory of the group, taken at the start
   * - ``start_i``, ``prog_i``
     - in
     - 1, ``abr_walk_prog_e``
     - Start pulse while idle, and the program
   * - ``spare_i``
     - in
     - ``abr_rep_rec_t``
     - The new spare of a migration, taken with ``start_i``
   * - ``stop_i``
     - in
     - 1
     - Spare test only: end after the address in progress
   * - ``busy_o``, ``done_o``
     - out
     - 1, 1
     - Walk in progress, and one cycle at its end
   * - ``cmd_o``
     - out
     - ``abr_cmd_t``
     - Registered command
   * - ``sel_o``
     - out
     - 4
     - Memories of the group that the walk selects

The programs and their commands:

* ``WalkReport``: the eight report commands, codes 0 to 7, ``test`` set.
* ``WalkSpareTest``: March C- on the solid background over the spare rows
  only (rows ``Rows`` to ``PhysRows`` - 1, every column select) in fast-row
  order, ``test`` set, then three sweeps of a copy read and a copy write over
  every logical word in word-address order (column select fastest). The copy
  reads have ``test`` clear, set and set, expecting polarity 0 and 1 in the
  last two, and the copy writes write polarity 0, 1 and 0.
* ``WalkMigrate``: per word a copy read that skips the new spare and a copy
  write, ``test`` clear. A local or global row moves its four words, a local
  or common column every word of the memory. The report code of the skipped
  spare is the record's kind and spare index.

Copy writes carry ``test`` clear and no skip. ``sel_o`` is every memory for
the report and the spare test. For a migration it is the memory of a local
spare (``target`` - ``mem_base_i``), every memory for a global row and the
block of a common column, and zero for a record of another group.

.. list-table::
   :header-rows: 1

   * - Walk
     - Tag bank
     - Data buffer
     - Tracker
   * - ``WalkReport``
     - 8
     - 8
     - 8
   * - ``WalkSpareTest``, March on the spare rows
     - 160
     - 80
     - 80
   * - ``WalkSpareTest``, sweeps
     - 12,288
     - 3,072
     - 1,536
   * - ``WalkMigrate``, local or global row
     - 8
     - 8
     - 8
   * - ``WalkMigrate``, local or common column
     - 4,096
     - 1,024
     - 512

The figures are commands, one per cycle. The walker's timing, which the lane
follows:

* ``start_i`` in cycle S gives the first command on ``cmd_o`` and ``busy_o``
  high in cycle S + 1. The first command is formed in the start cycle from
  the inputs, so there is no load cycle.
* With the last command on ``cmd_o`` in cycle L, ``done_o`` is high and
  ``busy_o`` low in cycle L + 1. A walk takes its command count plus one
  cycle from the start edge to ``done_o``. ``busy_o`` is high exactly while
  ``cmd_o`` holds a command.
* A new start is taken in the ``done_o`` cycle, so back-to-back walks leave
  one cycle without a command.
* ``sel_o`` is loaded at the start edge and held until the next start, so it
  still holds the walk's select while the last command crosses the group
  command register. It is zero after reset.
* ``stop_i`` is a level or a pulse and is kept until the walk ends. High in a
  cycle, it ends the spare test with the last command of the address whose
  command is registered at the end of that cycle. A March address ends with
  its element's last operation, a sweep address with its copy write, so a
  copy read and its copy write are never split. The report and the migration
  ignore it.

Vmin sweep sequencer
~~~~~~~~~~~~~~~~~~~~

``abr_vmin`` holds the sweep, the regulator handshake, the supply-nominal
status and the log. Its control state is the step, the outcome, the request,
a flag for the level's run in the scheduler, the done pulse, the level, the
7-bit count, a 26-bit timer and the 5-bit nominal wait. While the sweep is
busy the outcome flop holds the cause of an early end (stop, loss or
time-out) as soon as it is seen, and ``VMIN_STATUS.OUTCOME`` masks it to zero
until the sweep ends.

The log is 48 entries of a 2-bit state, which is reset, and a 6-bit level,
which is not. A level is written whenever its state takes 1 or 3 and is read
only behind a state other than not run, so an accepted start clears the
states alone. Bit 1 of the state marks a memory that failed, so
``run_mem_en_o`` is ``MEM_EN`` with those memories masked. The read select is
an AND-OR of the decoded ``MEM_SEL``, which synthesis made about 40 um2
smaller than an indexed select.

The timer is loaded with one at the entry of steps 1, 3 and 4 and counts
every cycle. Bit ``TIMEOUT`` of it rises in the 2^``TIMEOUT``-th cycle of the
step, so the time-out is a bit select and needs no compare. In step 3 its two
low bits count the commit wait. The nominal wait is held at 19 while the
request is high and after a reset, and counts down to zero once the request
is low.

Timing, from the cycle S of ``start_i``:

* The step is 1 from S + 1. The request rises at the closing edge of S if the
  supply is nominal in S. Otherwise it rises at the edge after the first
  nominal cycle of step 1, which happens only if the regulator raised its
  acknowledge after the register block checked the supply. The step-1 timer
  counts from the step's entry in both cases.
* In the cycle the synchronized acknowledge reads high, step 2 follows. Its
  first cycle carries ``run_start_o``. A stop or a low acknowledge in that
  cycle starts no run and goes to step 4. Later ones raise ``run_stop_o`` in
  the same cycle and hold it until ``run_done_i``.
* A normal run end (``run_done_i`` without ``run_stopped_i``, with no stop or
  loss seen) gives step 3 for two cycles and the commit at the edge that ends
  the second. The commit moves the states, loads the levels and counts.
* Step 4 drops the request. In its first nominal cycle the next level's
  request rises at once, with the new level code at the same edge, or the
  sweep ends. ``done_o`` is high in the first idle cycle.
* With no memory enabled the start leaves the step at idle, sets the done
  outcome and gives ``done_o`` in S + 1. The count and the log are cleared and
  ``VMIN_STATUS.LEVEL`` keeps its value, since no level is requested.

We settled three cases that the specification leaves open. The first cause
seen in a sweep is its outcome, so a stop or a loss followed by a step-4
time-out ends stopped or lost, and only a stop in the same cycle beats a
time-out. A run that reports ``run_stopped_i`` without a stop of the sweep is
treated as stopped. A memory in the sweep that a normal run leaves neither
done nor failing keeps its entry and stays in the sweep.

Note that ``TIMEOUT`` 4 gives a step-4 limit of 16 cycles, below the 19-cycle
nominal wait, so such a sweep always ends with the time-out outcome after its
first committed level.

``make synth-unit UNIT=abr_vmin`` gives 344 um2 with a worst slack of 527 ps
at 2,500 ps, over the unit's 300 um2 line. The 384 log flops are 161 um2 of
it, since the flow maps an unreset flop to DFFHQx4 (0.36 um2), and the write
and read selects of the levels make up most of the rest.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``ctrl_i``, ``start_i``, ``stop_i``
     - in
     - 23, 1, 1
     - ``VMIN_CTRL`` fields, the accepted start and ``CMD.STOP``
   * - ``mem_en_i``, ``mem_sel_i``, ``entry_o``
     - in, in, out
     - 48, 6, 8
     - Memories of the sweep, the memory select and its log entry
   * - ``status_o``, ``done_o``, ``busy_o``, ``nominal_o``
     - out
     - 21, 1, 1, 1
     - ``VMIN_STATUS`` fields and the interrupt cause
   * - ``run_start_o``, ``run_stop_o``, ``run_mem_en_o``
     - out
     - 1, 1, 48
     - Start of a level's run through the start multiplexer, its stop and
       its memories
   * - ``run_done_i``, ``run_stopped_i``, ``mem_done_i``, ``mem_fail_i``
     - in
     - 1, 1, 48, 48
     - The scheduler's run end and its done and fail summaries
   * - ``req_o``, ``level_o``, ``ack_i``
     - out, out, in
     - 1, 6, 1
     - Regulator request and level code from flops, and the acknowledge
       after the synchronizer

ROM and CAM test unit
~~~~~~~~~~~~~~~~~~~~~

``abr_romcam`` tests the two ROMs and the four CAMs as group 12 of a run, one
instance after another. It holds the sequencer, one registered test command,
one select of the six returns with its register, a single 64-bit MISR, a
single checker, the status of the six instances, one first failing check and
a saturating count of failing checks. ``abr_top`` builds it when
``HasRomCam`` is 1. The sequence is fixed in the unit and is not microcoded.
The expected read words and match vectors follow from the sequencer's
position, and the expected signatures are the constants of ``RomSignature``,
so no expected data is stored. The shapes, the MISR, the phase codes, the
command and the first-failure record are in ``abr_romcam_pkg``.

The collars, ``abr_rom_collar`` and ``abr_cam_collar``, sit in
``abr_memories`` beside the SRAM collars. Only one instance is under test at a
time, so a collar holds only its test multiplexer, which takes the unit's
command while its bit of the one-hot ``test_o`` is high and the functional
port otherwise. The read word and the match vector go from the wrapper
straight to the top-level output and to the unit, with no register and no
compare in the collar. The command (``abr_rc_cmd_t``) carries the write data
and the search key on one shared field and the CAM entry in the low bits of
the address, so all six collars take one command bus.

The wrappers hide the arrays. ``abr_rom_ram`` is ``abr_rom_model`` in
simulation, and with ``ABR_SYNTH`` a fakeram7_256x256 used read-only, with
row ``addr[9:2]`` and the word select ``addr[1:0]`` registered at the read to
pick one of the row's four 64-bit words. ``abr_cam_ram`` is
``abr_cam_model`` in simulation, and with ``ABR_SYNTH`` the black box
``abr_cam_macro`` of ``syn/abr_cam_macro.v``, because ASAP7 has no CAM macro.
The CAM side of the layout units is made of unit ports with input and output
delays. The served macro area of the area target counts the SRAMs alone, so
the ROMs and CAMs never dilute the ratio.

Each operation travels through three stages. Its position (instance, phase,
element, entry or bit and expected polarity) follows it in a two-stage delay
line, so the checker knows what to expect when the return arrives.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
   * - T0
     - ``abr_romcam`` command register, collar multiplexer, macro inputs
   * - T1
     - macro output, the six-way select into the unit
   * - T2
     - return register, MISR fold or compare. Status, first failure and count
       are written at the edge that ends T2

Operations issue every cycle within an instance. Between two instances the
sequencer spends a wait cycle, in which the last operation's answer leaves
the macro, and an end cycle, in which the last check is judged, the status is
written and the next instance is loaded, so its first command reaches the
macro in the cycle after. A search in the cycle after
the last write of a phase sees that write, since the write-to-search spacing
of the model is one cycle, so the sequence needs no bubble. The command and
return paths have no register at the collar. In the layout of the
``romcam`` unit they kept at least 1,263 ps of setup slack at WC, so none is
needed.

The sequencer counts the instance, the phase, the March element, the entry or
bit and the operation within the element, and takes the next enabled
instance at the end of each one. The MISR is loaded with its seed as a ROM
starts, the valid flag of the signature falls then, and the flag rises with
the ROM's index at its final check. A stop lets the command register empty
and issues nothing more. A stopped CAM then goes to a cleanup state that
writes entries 0 to 63 with data 0 and the valid bit clear, and ``done_o``
follows once the last check has drained. The sequencer state, ``test_o``,
the pending instances, the stop flags, the issue bit of the command, the valid
bits of the return pipeline, the status, the first-failure valid bit, the
count, the signature valid flag and its ROM index are reset. The position
counters (phase, element, slot and cursor) are not, because every instance
start loads them and only a running instance reads them. The MISR, the
command's fields, the return register and the first-failure fields are not
reset either, since a valid bit or the issue bit qualifies each of them.

The scheduler takes group 12 after group 11. It gives ``start_i`` with the
run's ``rc_en`` on ``en_i`` in the cycle after its launch decision, charges
one memory of the budget from that decision to ``done_o`` and ends the group
on ``done_o``. The run's stop goes to ``stop_i`` as it goes to the lanes. The
start multiplexer sets ``rc_en`` from ``RC_EN`` for ``CMD.START`` and the
in-system test, to all ones for the self-test and to zero for a sweep level
and a dump, and gives ``clear_i`` at the start of the first three only. A
run-time repair launches its group in lane 0 without a run start, so it never
reaches group 12. The register block
reads ``RC_STATUS``, ``RC_FIRST`` and ``RC_COUNT`` from the unit and gates
the signature and its ROM index with the valid flag. Without ``HasRomCam``
the unit is absent, the collars are wires with their test side tied low, and
the scheduler sees ``rc_en`` as zero.

The area budget line of the unit, with the six collars' multiplexers, is
430 um2.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``start_i``, ``en_i``
     - in
     - 1, 6
     - Launch of group 12 and the run's instances, valid with the launch
   * - ``stop_i``
     - in
     - 1
     - The run's stop, a pulse or a level
   * - ``clear_i``
     - in
     - 1
     - Start of a run of ``CMD.START``, the self-test or the in-system test
   * - ``busy_o``, ``done_o``
     - out
     - 1, 1
     - Group 12 in progress, and its end after any cleanup
   * - ``inst_done_o``, ``inst_fail_o``
     - out
     - 6, 6
     - Status of each instance
   * - ``first_o``, ``count_o``
     - out
     - ``abr_rc_first_t``, 8
     - First failing check of the run and the saturating count
   * - ``sig_o``, ``sig_valid_o``, ``sig_rom_o``
     - out
     - 64, 1, 1
     - The MISR as it is, the signature valid flag and its ROM
   * - ``test_o``, ``cmd_o``
     - out
     - 6, ``abr_rc_cmd_t``
     - One-hot instance under test and the registered command
   * - ``rom_rdata_i``, ``cam_rdata_i``, ``cam_match_i``
     - in
     - 2 x 64, 4 x 49, 4 x 64
     - ROM words, CAM {valid, data} and match vectors from the wrappers

Lanes and the fabric
--------------------

There are two lanes by default. A lane serves one group at a time. The engine
registers its command, the group command register of the lane's group
registers it again, and each collar registers it once more before it drives
the macro. Read data is compared in the macro's read cycle and only the
summary is registered. Every collar delivers its summary exactly
``CollarLat`` cycles after the command reaches it, whatever the macro's read
latency, so the failure collection unit can attach the address from a delay
line of the engine's command. A record reaches the analyzers ``RecLat``
cycles after the engine issued its operation.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
   * - T0
     - ``abr_march_engine`` command register
   * - T1
     - ``abr_group_cmd`` register of the lane's group
   * - T2
     - collar command register, steered address at the macro
   * - T3
     - macro read data, compare and summary
   * - T4
     - collar summary register, output of the collar
   * - T5
     - failure record at the analyzers, after the group-to-lane multiplexer

Test flow
---------

Software programs the settings and writes ``CMD.START``. The scheduler takes
groups in ascending order. A group with enabled memories is launched when a
lane is free and min(enabled, budget) fits in the budget left over, the
left-over being floored at zero. A group with more enabled memories than the
budget runs in passes of at most the budget, in the same lane, and its
analyzers keep their bitmaps across the passes.

After the twelve SRAM groups the scheduler launches group 12, the ROM and CAM
tests, when the run enables any of them. It runs on ``abr_romcam`` instead of
a lane and counts as one memory of the budget (see `ROM and CAM test unit`_).

For each group the lane:

1. clears its analyzers and has the engine issue eight report commands, so
   every collar reports its spare state over the record path;
2. runs the March over the physical array, streaming records into the
   analyzers;
3. after the last element, starts the local allocation in the four analyzers,
   and for a tag group the group allocator, which drives the four searches;
4. in repair mode, sends the new repair records on the repair bus and retests
   the logical space with the same program;
5. if the retest fails and passes remain, analyzes the retest records on top
   of the spares in use, repairs and retests again, otherwise sets the final
   state.

An early unrepairable verdict shows in the memory's state at once. When every
selected memory of the group is unrepairable the engine stops at the next
element boundary.

Self-test, in-system test and dump
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The self-test sequencer, the dump and the Vmin sweep do not drive the lanes.
They sit in ``abr_run_ctrl`` with a multiplexer in front of the scheduler, which
takes the start from the register
block, the sequencer, the dump or a sweep level, and overrides the run
settings only in the cycle of a start, because the scheduler samples them
then. The budget is never overridden, since the scheduler reads it at every
launch. The self-test forces March C-, fast-row order, the solid background,
repair mode, three passes and every memory. The in-system test forces repair
mode, and the dump forces test-only mode and the one memory. A sweep level
forces test-only mode, the logical flag and the memories still in the sweep,
and its stop is ORed into the scheduler's stop. Every other start leaves the
logical flag at 0. The ROM and CAM instances of group 12 come from ``RC_EN``
for ``CMD.START`` and the in-system test, are all six for the self-test and
none for the dump and a sweep level, and none at all without ``HasRomCam``. Every start is refused while any of them is busy, so the
four never meet at the scheduler.

Only a sweep level runs a March on a supply that is not nominal. The register
block refuses the other starts while it is not, the run-time repair waits for
it in its free term, and the power-on self-test waits for it after the
broadcast. In that wait the sequencer is already in its self-test state with
a flop that marks the start as due, so ``ready_o`` stays low, the strap is
not read again and a stop ends the self-test before it starts. Assertions in
``abr_run_ctrl`` and ``abr_top`` check that no start other than a sweep level,
and no launch of a run-time repair, comes while the supply is not nominal.

A stop that comes before the broadcast is done is kept in a flop of its own,
and the sequencer ends the self-test in the cycle the broadcast ends, so the
``SELFTEST_DONE`` and ``SELFTEST_FAIL`` bits, the event that sets
``IRQ_STATUS.DONE`` and ``ready_o`` rise together. Assertions in
``abr_selftest`` and ``abr_top`` check that the self-test never ends while the
broadcast is not done and that its bits rise in the cycle ``ready_o`` rises.

A dump starts with every lane idle, and the scheduler launches on the lowest
free lane, so the dumped group always runs in lane 0 and the dump taps only
that lane's command and records. The row, column select and test flag of a
record come from the aligned command and are the same in all four slots, so
only the 18-bit summary is selected by the memory's slot.

The FIFO holds 2 records of 30 bits. Its depth sets only the speed of a dump,
not its correctness, because the engine is held whenever the free words are
fewer than the reads of the last ``RecLat`` + 1 cycles plus one. A read can
only be issued when its record, and every record still in flight, has a word
waiting for it. With two words the engine issues at most two reads in any six
cycles, which is still far faster than software drains records (an APB read
takes two cycles plus the software loop, a TAP read far more). Each record of
depth costs about 12 um2, and four records put the sequencer and the dump
over their 100 um2 line in ``make synth``.

Analysis
--------

The local analyzer keeps a 1-D bitmap of ``BitmapDepth`` row entries and a
table of distinct failing columns with their counts of failing rows. An entry
holds its row, up to three column identifiers into the table, and a
must-repair mark. Records merge in a pipeline that takes one record per cycle.
A decoded record is registered, then looked up and merged in one cycle against
the tables as the record ahead of it left them, so a record always sees every
earlier record and nothing needs forwarding.

* A row is must-repair when its distinct failing columns exceed the smaller of
  its three slots and the spare columns that could still serve it, and
  whenever a record has more than two failing bits.
* A column is must-repair when its failing rows exceed the spare rows that
  could still serve it. It is then removed from every entry.
* A failure read directly from an unused spare row is kept as that row's set
  of failing columns. The spare row is rejected only if one of those columns
  is not replaced by a spare column in the final solution.
* A failure at an unused spare column slot rejects that spare column, except
  on a row that is must-repair or on a spare row that is rejected or in use,
  since those cells are never used.
* A new row that finds the bitmap full after folding, a new column that finds
  the column table full, or must-repair counts beyond the spares, give the
  early unrepairable verdict.

The spares that could still serve a row or a column are the free spares of the
other kind less the must-repair lines of the other kind, so must-repair lines
take their spares first. On a tag group the free spares include the group's
free global rows (only when all four blocks are in the analysis) and its free
common columns. A column's count of failing rows leaves out rows that are
already must-repair, because those cells go to a spare row anyway, and a row
that turns must-repair leaves the counts of its columns. The limits are
computed from the next state and registered, so a mark that a line of the
other kind makes necessary comes one record late, which only delays it. The
early verdict compares the must-repair counts with the same free spares, and
also fires on a must-repair line that only a spare already in use could serve.

The final allocation searches the stored entries one candidate per cycle. A
candidate is a set of at most the free spare rows. The remaining entries'
one-hot column identifiers are ORed and counted, saturating past the free
spare columns, so one candidate takes one cycle. The candidate's base columns
and spare rows are registered and evaluated in the next cycle, which adds one
cycle to each search. The solution is checked against every stored failure
before it is sent.

A lane has one search engine for its four slots. It reads the whole bitmap,
column table and spare state of one slot through a slot multiplexer, so it
keeps one candidate per cycle. The allocator starts the search of a slot only
after the slot has drained its merge pipeline, and a slot takes no record
during the analysis, so the bitmap does not change while it is read. This holds
in the first pass and in the repair passes alike. A local-only group runs the
searches of its slots in turn, and each slot keeps the result of its own search
until the commit. One deadline bounds the whole analysis of a group, counted
from the last March element, with no cap per search. An analysis that reaches
it reports unrepairable for every failing memory of the group.

Group allocation
~~~~~~~~~~~~~~~~

A tag group is allocated as a whole by ``abr_group_allocator``, which runs the
lane search on the four analyzer slots in turn. It keeps each block's scores,
and the search leaves each block's extra rows and common columns with the
allocator as its final sweep ends.

1. It waits until every slot of the analysis has drained its merge pipeline.
   If a slot has the early verdict, the group fails at once.
2. If global rows are available, it walks the 24 entries of the four slots,
   one a cycle, and probes the later slots, one a cycle, with each valid
   entry's row. A line met first in its lowest block is counted in every
   block. A word line that fails in two or more blocks, or that global row 0
   already serves, goes into a list of four lines.
3. For each global choice (each pair of listed lines, each line, then none,
   within the free global rows) each block in turn has the entries on the
   chosen lines marked as covered and runs a scoring sweep. The sweep visits
   every set of the block's eligible entries, one a cycle, splits the set
   into local rows and extra rows, and records, for 0, 1 and 2 extra rows, the
   fewest common columns the rest of the block needs and whether one of them
   must be common column 1.
4. The allocator tries the 15 ways of handing at most the left-over global
   rows to the blocks as extra rows, one a cycle, and matches the blocks'
   common-column needs to the free common columns that are sound in each
   block.
5. On a fit, the global rows first go to the chosen lines (a line on global
   row 0 to global row 1, the others lowest free spare first). Then each
   block in turn runs a final sweep with its granted extra rows and common
   columns, takes the first set that fits, assigns its spares and checks them
   against every stored entry and column (the local check, with the chosen
   global rows, extra rows and common columns added). Its extra rows then
   take global rows the same way, two blocks asking for the same word line
   sharing one, and common column c goes to the block the match named. If a
   block finds nothing or its spares do not fit, the allocator goes on with
   the next way, then the next choice.

An entry that local row 1 or global row 0 serves is never a candidate for a
local row, and an entry on global row 1 is never a candidate for any row, so
re-repairs always rise in priority. The same holds for columns on the local
column and on common column 0.

A sweep visits only the sets of the block's eligible entries, in the order of
a sweep over every set, so a block with k eligible entries sweeps in 2^k
cycles, and a block without failures in one. The walk takes at most 84
cycles. The deadline (``GroupCap``, 2,000 by default, for every analysis) is
taken 13 cycles early so that the verdict, counted from the last element,
lands inside it. On the 10,000 maps of the tag-group repair-rate test the
worst analysis takes 326 cycles, because the empty global choice fits on most
maps and the allocation usually ends after one round of scoring sweeps and
one of final sweeps.

A global row or common column whose spare cells fail is not given. An unused
global row read directly in the test pass that fails at a logical bit is bad
for the group. A failing slot of a common column, on a row that is not
must-repair or on a direct read of a spare row, makes that common column
unusable in that block.

Implementation notes
--------------------

* The engine puts its first command out three cycles after the start pulse,
  and a pause element adds exactly ``RETENTION`` idle cycles.
* A run uses one algorithm, so the built-in programs and the 16 programmable
  elements sit in one store for all lanes, which answers from the program the
  run selects. A 16-way read multiplexer costs more than the elements' flops,
  so the store has one. The lanes take it in turn, one lane per cycle, and
  each engine keeps the element after its current one from its turns. An
  element lasts at least 256 cycles (a tracker retest with one operation per
  address), far longer than a round of four lanes, so that element is always
  current by the end of the one before. The first element is wired to every
  engine directly, so a start never waits for a turn. The register block
  reads a copy of the element at ``UC_ADDR`` that follows every write, and
  takes the multiplexer in the cycle ``UC_ADDR`` changes, which delays the
  lane whose turn it was by one cycle. While any engine runs, the store drops
  writes, which the register block refuses anyway.
* The scheduler samples the run settings at start and holds them until every
  lane is idle, so the engines read them live instead of keeping a copy each.
  Only the lane's own settings (shape, pass, reports) are sampled by the
  engine at its start.
* The collar registers the command, drives the macro from it, and registers
  only the summary, so its latency is three cycles for every shape. Each spare
  column's bit position is predecoded into a byte select and a lane within the
  byte. The write gather and the read steering combine the two per bit, and
  the compare takes the steered word.
* The bus query and the report command read a collar's spare state through
  one multiplexer. The analyzers still need the report command, because they
  take spare state only from the record path.
* Spare enables, command valid bits and the summary are reset. Spare
  addresses, fused flags and the command fields are not, since their enable or
  valid bit qualifies them.
* The allocator holds 4 line addresses, the global choice, the way and its
  common-column match. The slot outputs it reads (line probe, entry walk,
  needs per extra-row count, extra rows and common-column requests) come
  straight from the slots' registers. A slot registers its extra rows and
  common-column requests when it assigns its spares, and the allocator
  registers the global rows and common columns it builds from them before it
  judges them, so no path runs from a bitmap entry to the lane or the bus in
  one cycle.
* A slot assigns its spares by walking the solution's entries and then its
  columns, one a cycle, through the same entry and column multiplexers that
  the check and the allocator's entry walk use, so no spare address is
  selected across the whole table at once.
* The analyzer registers a decoded record and looks it up and merges it in the
  next cycle, so no lookup result is forwarded. The search tries the
  must-repair rows alone, then one extra row, then pairs, one candidate a
  cycle (at most 37), and the check walks the 6 entries and 8 columns before
  the result is given. The check finds two spares on one address as two
  matches on the stored row or column it lands on.
* At a restart, a column counts as served when it was stored with a priority
  (a spare column in use already matched it) or is among the columns of the
  committed solution, so no address comparison runs across the column table.
* Entry and column fields, spare addresses and the registered record have no
  reset or clear, since a valid or in-use bit qualifies each of them.
* Report records reach an analyzer only from the memories of the current
  pass, so a later pass of the same group never overwrites the spare state
  that an earlier pass reported.
* An idle lane points its failure collection at a group that no lane runs.

Macro tiling
~~~~~~~~~~~~

Every shape uses fakeram7_2048x39 side by side. A data buffer or a tracker
holds all its physical words, spare rows included, within one macro depth, so
its read data needs no multiplexer. A tag bank fills the main macros with its
logical words and keeps the spare-row words in fakeram7_64x28 tiles, so the
region of a word is one address bit and the read multiplexer has two inputs
on a select registered at the read. The tiling wastes macro depth in the data
buffers and trackers, which the area target does not count.

.. list-table::
   :header-rows: 1

   * - Shape
     - Main macros
     - Spare-row macros
   * - Tag bank
     - 3 x fakeram7_2048x39 side by side
     - 3 x fakeram7_64x28
   * - Data buffer
     - 4 x fakeram7_2048x39, spare rows included
     - none
   * - Tracker
     - 3 x fakeram7_2048x39, spare rows included
     - none

Repair chain order
~~~~~~~~~~~~~~~~~~

Each repair register shifts towards its most significant bit, so a register
gives its MSB first and takes its input at the LSB. A collar holds, from the
MSB, local row 0 (enable, fused flag and row), local row 1, local column 0
(enable, fused flag and bit) and local column 1, which is 31 bits for a tag
bank, 38 for a data buffer and 34 for a tracker. A group register holds global
row 0, global row 1, common column 0 (enable, fused flag, block and bit) and
common column 1, 44 bits. The chain controller feeds group register 7 and
takes the chain end from collar 0, with each register shifting into the one
before it, so the image leaves collar 0 first and group register 7 last,
1,920 bits in all.

Repair state
------------

Each collar holds its local spare rows and columns. Each tag group has a group
repair register with its two global rows (enabled in all four blocks) and two
common columns (each enabled for one block). Every repair register listens to
the repair bus and decodes its own targets. A record for a spare that is
already enabled is refused, so no spare is ever assigned twice.

TAP crossing
------------

The TAP bridge is the only path between ``tck_i`` and ``clk_i``. Update-DR
copies the 45-bit request into a holding register on the TCK side and raises
a request level, which a two-flop synchronizer brings into the core clock. The
core side raises its request to the register block on the rising edge it
sees and holds it, with the fields, until the register block answers. It
keeps the read data and the error flag of the answer in a holding
register, and raises an acknowledge level that goes back through a
synchronizer. The TCK side then drops the request, and the core drops the
acknowledge once it sees the request low. The request fields and the answer
cross only while the level that qualifies them is up, so no multi-bit value
is sampled while it changes.

Resets are made safe by three choices.

* The TCK side's acknowledge synchronizer resets high, so after a TAP reset no
  new request is raised until an acknowledge still up from an abandoned access
  has been seen to fall.
* The core's synchronized reset crosses to the TCK side as a level. A launch
  while that level is low is answered with an error at once, and a pending
  access is answered with an error as soon as it falls.
* The core side leaves reset as if it had already seen the request. A request
  that is still high when the core side has synchronized its first sample is
  a request from before the reset, so it is acknowledged with a fault flag
  that the core reset sets and the next served request clears, and it is
  never served.

The two holding registers and the TAP shift register carry no reset, because
every use of them is qualified by a reset control bit.

Unit interfaces
---------------

These are the internal contracts between units. Types come from ``abr_pkg``.

``abr_march_engine``: ``start_i`` pulse with ``shape_i``, ``test_i`` (test
pass or retest), ``report_i`` (issue eight report commands first) and the run
settings ``cfg_i``, which must stay unchanged while the engine is busy;
``stop_i`` ends at the next element boundary; ``hold_i`` holds between
operations. Outputs ``cmd_o`` (registered, T0), ``busy_o`` and a ``done_o``
pulse in the cycle after the last command. Programmed elements come from the
store: ``fetch_addr_o`` (the element after the current one), ``fetch_grant_i``
(this cycle's ``fetch_elem_i`` answers it) and ``prog_first_i`` (element 0).

``abr_ucode_store`` (parameter ``NumPorts``, the number of lanes): the run's
``algo_i``, held while any engine runs; register port ``we_i``, ``addr_i``,
``wdata_i`` and ``rdata_o`` (the element at ``addr_i`` in the same cycle, the
new one in the cycle after a write); ``lock_i`` (any engine busy) drops
writes; ``first_o`` is element 0 of the selected program; ``fetch_elem_o``
answers ``fetch_addr_i`` of the lane whose ``fetch_grant_o`` bit is set, with
at most one bit set per cycle.

``abr_group_cmd``: takes every lane's command and a lane select and active
flag per group, and registers one command per group (T1).

``abr_collar`` (parameters ``Shape`` and ``HasCopy``): functional port,
``mem_i`` (memory identifier, a constant), ``test_mode_i`` (blocks the
functional port), ``sel_i`` (the memory executes commands in this pass),
``cmd_i`` (T1), ``sum_o`` (T4), repair-bus broadcast ``bus_i`` and answer
``rsp_o``, group repair state ``glb_row_i`` and ``com_col_i`` from its group
repair register (tag banks only), chain ``chain_en_i``, ``chain_si_i``,
``chain_so_o``. A report command (``OpReport``, spare selected by ``row[2:0]``
as in ``abr_report_e``) returns the spare's state in the summary: ``fail`` is
the enable, {``hi[0]``, ``lo``} the address, ``hi[2:1]`` the block of a common
column.

``abr_memories`` (parameters ``NumLanes``, ``HasEccLog`` and ``HasRomCam``):
the functional ports of ``abr_top``, the scheduler's ``test_mode_i``,
``sel_i``, ``group_active_i`` and ``group_lane_i``, every lane's command
``lane_cmd_i``, the collar summaries ``sum_o``, the repair-bus broadcast
``bus_i`` and the answers ``rsp_o`` of the 48 collars and then the 8 group
registers, and the chain ``chain_en_i``, ``chain_si_i`` (into group register
7) and ``chain_so_o`` (out of collar 0). It holds no logic of its own.

It also holds the ROM and CAM collars and wrappers, with the ROM and CAM
functional ports of ``abr_top``, ``abr_romcam``'s ``test_o`` and ``cmd_o``,
and the CAM words (``rc_cam_rdata_o``) back to it. The ROM words and match
vectors reach the unit from the functional outputs. With ``HasRomCam`` at 0 it
ties the collars' test side low.

``abr_rom_collar``: ``test_i``, ``cmd_i``, the functional enable and address,
and the macro's enable and address. ``abr_cam_collar``: ``test_i``,
``cmd_i``, the functional write (enable, entry, data, valid) and search
(enable, key), and the macro's write, read (enable, entry) and search. Both
are combinational.

``abr_test_lanes`` (parameters ``NumLanes`` and ``GroupCap``): the start,
stop and settings from the start multiplexer, the scheduler's status to the
register block, the microcode store's register port, the scheduler's outputs
to the collars and group registers, every lane's command ``cmd_o`` and busy
flag ``lane_busy_o``, the summaries ``sum_i``, the lanes' repair-bus sources,
lane 0's hold and records for the dump and its log-mode ports for the
run-time repair, and the scheduler's handshake with ``abr_romcam`` for group
12 (``rc_start_o`` with ``rc_en_o``, ``rc_stop_o``, ``rc_busy_i`` and
``rc_done_i``). Its only logic ties the log-mode inputs of the other lanes
to zero.

``abr_run_ctrl`` (parameters ``NumLanes``, ``HasSelftest``, ``HasDump``,
``HasVmin`` and ``HasRomCam``): the register block's start, stop, settings
and the ports of the in-system test, the dump and the sweep, the strap, the
quiesce acknowledge and request of the sequencer, the regulator port, and the
start, stop and settings into the scheduler with the run status they watch,
the ROM and CAM failures among them. It holds the start multiplexer and
``rc_clear_o``, the clear of ``abr_romcam`` at a start of ``CMD.START`` or of
the sequencer, and ties off the outputs of each option left out.

``abr_tap_unit``: the TAP pins, the core clock and reset, and the register
block's access port (``reg_req_o`` to ``reg_err_i``). It holds no logic of its
own.

``abr_fail_collect``: ``group_i``, the engine command ``cmd_i`` at T0, every
collar summary ``sum_i``, and four records ``rec_o`` at T5.

``abr_local_analyzer``: ``clear_i`` (forget bitmap and spare state, with
``shape_i``), ``restart_i`` (forget the bitmap, keep spare state), ``rec_i``
one per cycle, ``analyze_i`` pulse, ``done_o`` pulse, ``unrep_o``,
``early_o``, ``fault_o`` (failures seen since the last restart), the new
spares ``new_row_o`` and ``new_col_o``, and ``commit_i`` to mark them used.
``group_i`` counts the group spares of a tag group, ``whole_i`` says that all
four blocks are in the analysis, ``view_o`` is what the lane search reads,
``alloc_cmd_i`` takes the search result (``sol_row_i``, ``sol_col_i``,
``sol_cols_i``) and the verdict, ``alloc_rsp_o`` reports the drained slot,
the early verdict and the group spares seen from the block, and
``grp_row_i`` and ``grp_col_i`` are the group spares that ``commit_i`` marks
used.

``abr_analyzer_search``: ``slot_i`` selects one of the four ``view_i``,
``start_i`` runs a local search, ``cmd_i`` the probes, the entry walk and the
scoring and final sweeps of a tag group, ``abort_i`` stops it. ``rsp_o``
carries the end of a search, its verdict and what the allocator reads, and
``new_row_o``, ``new_col_o`` and ``sol_cols_o`` the solution.

``abr_group_allocator`` (parameter ``CapCycles``, the deadline): ``start_i``
with the blocks of the analysis ``run_i`` and ``group_i`` for a tag group,
``clear_i`` to abandon it, the slot interfaces ``cmd_o`` and ``rsp_i``, the
search interface (``slot_o``, ``search_start_o``, ``search_abort_o``,
``search_cmd_o``, ``search_i``), and ``done_o`` with ``ok_o`` and
``capped_o``. While ``ok_o`` holds, ``glb_row_o`` and ``com_col_o`` are the
new global rows and common columns.

``abr_lane_analysis`` (parameter ``CapCycles``, the allocator's deadline)
holds the four slots, the search and the allocator of a lane. It takes
``shape_i``, ``group_i`` and ``whole_i`` for every slot, and one bit per slot
of ``clear_i``, ``restart_i``, ``analyze_i`` and ``commit_i`` with a record
``rec_i`` per slot. The slot outputs come out as vectors (``busy_o``,
``done_o``, ``unrep_o``, ``early_o``, ``fault_o``, ``new_row_o``,
``new_col_o``). The allocator takes ``start_i`` and ``run_i`` and reports
``alloc_busy_o``, ``alloc_done_o``, ``alloc_ok_o``, ``alloc_capped_o``,
``glb_row_o`` and ``com_col_o``, and ``search_busy_o`` shows a running
search. The four clears must be given together, because slot 0's clear also
clears the allocator.

``abr_lane_ctrl``: started by the scheduler with the group, its pass
selections and the run settings; drives the engine, the analyzers' clear,
restart, analyze and commit, and the lane's repair-bus source, and reports
the final state of each memory.

The register block's TAP port takes a request that the bridge holds until it
is answered, and keeps no copy of it. The answer comes in the same cycle, or
in the next one when an APB access phase takes that cycle.

``abr_selftest``: ``loaded_i`` and the synchronized ``strap_i``, the register
block's ``ist_start_i`` and ``stop_i``, the synchronized ``qack_i``; drives
``qreq_o`` (straight from a state bit), ``hold_ready_o``, ``busy_o``,
``status_o`` and an ``event_o`` pulse for a sequence that ends without a run;
towards the scheduler a ``start_o`` pulse, ``selftest_o`` (the start is the
self-test's) and ``stop_o``, and it watches ``run_done_i``, ``run_stopped_i``,
the fail summary and the ROM and CAM failures ``rc_fail_i``, which count as
failing memories.

``abr_dump``: ``start_i`` with the memory's slot ``slot_i``, ``pop_i`` from a
``DUMP_DATA`` read, the FIFO head ``head_o`` and ``level_o``, ``busy_o``
until ``run_done_i``, lane 0's engine command ``cmd_i`` and records ``rec_i``,
and ``hold_o`` to the engines.

``abr_repair_bus`` (parameter ``NumSources``): per source ``req_i`` and
``gnt_o``, ``rsp_valid_o`` with the ORed ``rsp_o``; broadcast ``bus_o`` and
the answers ``rsp_i`` of every repair register; ``lock_i`` for the chain.
