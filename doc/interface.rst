Interface specification
=======================

Arcturus-BISR sits beside the 48 SRAMs of the home node. The home node reaches
each memory through its collar, software reaches the subsystem through APB4 or
the TAP, and the fuse macro holds repairs across power cycles. This document
gives everything that can be seen at those ports. The record formats and
encodings are also defined in ``rtl/abr_pkg.sv``, and the register map is
generated from ``sw/abr_regs.yml`` into ``doc/registers.rst`` and
``sw/abr_regs.h``.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``NumLanes``
     - 2
     - Test lanes, 1 to 4
   * - ``HasSelftest``
     - 1
     - Power-on self-test and in-system test sequencer
   * - ``HasFuseProg``
     - 1
     - Fuse programming (the power-up read is always built)
   * - ``HasDump``
     - 1
     - Diagnostic bitmap dump
   * - ``HasEccLog``
     - 1
     - ECC error log and run-time repair
   * - ``HasVmin``
     - 1
     - Vmin sweep and its log
   * - ``GroupCap``
     - 2000
     - Cycle cap of the tag-group allocation, counted from the end of the
       group's last March element
   * - ``HasRomCam``
     - 1
     - ROM signature and CAM tests, with the test side of the six collars
   * - ``RomSignature``
     - 0
     - ``logic [1:0][63:0]``, element i the expected final signature of ROM i

The minimal build sets ``NumLanes`` to 1 and ``HasSelftest``, ``HasFuseProg`` and
``HasDump`` to 0. It keeps ``HasEccLog``, ``HasVmin`` and ``HasRomCam`` at 1,
and the builds without the ECC log, without the sweep and without the ROM and
CAM tests are linted and elaborated on their own.

Ports
-----

All core-domain inputs are sampled and all core-domain outputs change on the
rising edge of ``clk_i``. TAP inputs are sampled on the rising edge of
``tck_i`` and ``tdo_o`` changes on its falling edge.

An event (an accepted write acting, a grant, a start, a stop) happens in a
cycle and is registered at the rising edge that ends it. A level that the text
calls high in or from a cycle is high during that cycle, and an APB read whose
access phase is that cycle returns it.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Core clock, 400 MHz, shared with the home node
   * - ``rst_ni``
     - in
     - 1
     - Core reset, asserted asynchronously, released through a synchronizer
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - APB4 byte address
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``pstrb_i``
     - in
     - 4
     - APB4 write strobes, all four must be set on a write
   * - ``pprot_i``
     - in
     - 3
     - Ignored
   * - ``pready_o``
     - out
     - 1
     - High whenever the core is out of reset, so every access completes in its access phase
   * - ``prdata_o``
     - out
     - 32
     - Read data, valid in the access phase
   * - ``pslverr_o``
     - out
     - 1
     - Error, valid in the access phase
   * - ``tck_i``, ``trst_ni``, ``tms_i``, ``tdi_i``
     - in
     - 1
     - IEEE 1149.1 test access port, 50 MHz
   * - ``tdo_o``, ``tdo_en_o``
     - out
     - 1
     - Test data out and its output enable
   * - ``fuse_addr_o``
     - out
     - 7
     - Fuse word address
   * - ``fuse_rd_o``
     - out
     - 1
     - Read strobe, one cycle; ``fuse_rdata_i`` is valid the next cycle
   * - ``fuse_prog_o``
     - out
     - 1
     - Program strobe, held for ``FUSE_PULSE`` cycles
   * - ``fuse_wdata_o``
     - out
     - 32
     - Bits to blow, held with ``fuse_prog_o``
   * - ``fuse_rdata_i``
     - in
     - 32
     - Word read, a blown bit reads as one
   * - ``quiesce_req_o``
     - out
     - 1
     - Asks the home node to stop using the memories
   * - ``quiesce_ack_i``
     - in
     - 1
     - The home node has stopped, core clock domain, counted only while ``quiesce_req_o`` is high
   * - ``selftest_strap_i``
     - in
     - 1
     - Power-on self-test enable, static, synchronized inside
   * - ``ready_o``
     - out
     - 1
     - The home node may use the memories
   * - ``repair_loaded_o``
     - out
     - 1
     - Power-up read and broadcast of the fuses is done
   * - ``irq_o``
     - out
     - 1
     - Level interrupt, OR of the enabled causes in ``IRQ_STATUS``
   * - ``ecc_valid_i``, ``ecc_ready_o``, ``ecc_mem_i``, ``ecc_addr_i``,
       ``ecc_bit_i``, ``ecc_uncorr_i``
     - in, out, in, in, in, in
     - 1, 1, 6, 11, 8, 1
     - ECC error log port, see "Run-time repair from the ECC error log"
   * - ``rom_en_i``, ``rom_addr_i``, ``rom_rdata_o``
     - in, in, out
     - 2, 2 x 10, 2 x 64
     - ROM functional ports, see "ROM signature and CAM tests"
   * - ``cam_we_i``, ``cam_wentry_i``, ``cam_wdata_i``, ``cam_wvalid_i``,
       ``cam_search_i``, ``cam_key_i``, ``cam_match_o``
     - in, in, in, in, in, in, out
     - 4, 4 x 6, 4 x 48, 4, 4, 4 x 48, 4 x 64
     - CAM functional ports, see "ROM signature and CAM tests"
   * - ``supply_req_o``, ``supply_level_o``, ``supply_ack_i``
     - out, out, in
     - 1, 6, 1
     - Supply regulator port, see "Vmin sweep"
   * - ``tag_en_i``, ``tag_we_i``
     - in
     - 32
     - Tag-bank functional enable and write enable
   * - ``tag_addr_i``
     - in
     - 32 x 11
     - Tag-bank word address {row, column select}
   * - ``tag_wdata_i``, ``tag_rdata_o``
     - in, out
     - 32 x 80
     - Tag-bank write and read data
   * - ``dbuf_en_i``, ``dbuf_we_i``
     - in
     - 8
     - Data-buffer enable and write enable (memories 32 to 39)
   * - ``dbuf_addr_i``
     - in
     - 8 x 9
     - Data-buffer word address
   * - ``dbuf_wdata_i``, ``dbuf_rdata_o``
     - in, out
     - 8 x 144
     - Data-buffer write and read data
   * - ``trk_en_i``, ``trk_we_i``
     - in
     - 8
     - Tracker enable and write enable (memories 40 to 47)
   * - ``trk_addr_i``
     - in
     - 8 x 8
     - Tracker word address
   * - ``trk_wdata_i``, ``trk_rdata_o``
     - in, out
     - 8 x 96
     - Tracker write and read data

A functional access is presented for one cycle with its enable. A write
updates the steered cells at that edge. Read data appears on the read-data
port in the next cycle and holds until the next read of that memory. Steering
sits between the port and the array and adds no cycle. A functional access to a
memory under test is dropped. Its read data is zero in every cycle in which the
memory is under test, so a read in the cycle of the launch decision also
returns zero, and after the finish it is undefined until the next read of that
memory. A memory of the run is under test from the cycle after its group's
launch decision to the finish of its group. Every value of a word address
names a word, so no functional address is out of range.

Memories and addresses
----------------------

Memory identifiers are 0 to 31 for tag banks, 32 to 39 for data buffers and 40
to 47 for trackers. Test group g holds memories 4g to 4g+3. Groups 0 to 7 are
tag groups, and block b of tag group g is memory 4g+b. A word address is
{row, column select}, with the column select in the two low bits.

.. list-table::
   :header-rows: 1

   * - Shape
     - Rows
     - Bits
     - Spare rows (physical row)
     - Spare column slots (physical bit)
   * - Tag bank
     - 512
     - 80
     - local 0 and 1 (512, 513), global 0 and 1 (514, 515)
     - local 0 (80), common 0 and 1 (81, 82)
   * - Data buffer
     - 128
     - 144
     - local 0 and 1 (128, 129)
     - local 0 and 1 (144, 145)
   * - Tracker
     - 64
     - 96
     - local 0 and 1 (64, 65)
     - local 0 and 1 (96, 97)

Steering
~~~~~~~~

A spare row holds a logical row address and an enable. A logical row is served
by the highest-priority enabled spare row holding its address. Priority rises
from local 0 through local 1 and global 0 to global 1. A global row is enabled
in all four blocks of its tag group at once.

A spare column holds a logical bit position and an enable. A logical bit is
served by the highest-priority enabled spare column naming it, in the slot of
that spare. Priority rises from local 0 through local 1 (data buffers and
trackers) or through common 0 to common 1 (tag banks). A common column is
enabled for one block of its group. Spare columns run through every physical
row, spare rows included.

A write puts each logical bit into its normal cell and also into every
enabled slot that names it. A read returns each logical bit from the
highest-priority enabled slot naming it, or from its normal cell. An enabled
slot overridden by a higher one is still written but never read or compared.
An unused slot holds no data. Functional and retest writes leave an
unspecified value in it, and it is compared only in a test pass, where the
March writes it before reading it.

March test
----------

A run tests the enabled memories group by group. Within a group every selected
memory receives the same operation in the same cycle. Operations issue back to
back at one per cycle, with no bubble between addresses, elements or
backgrounds. Only a retention pause inserts idle cycles.

Microcode
~~~~~~~~~

A program is a list of elements ending with an element whose ``last`` bit is
set. The element word is 21 bits.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 20
     - ``last``
     - Final element of the program
   * - 19
     - ``pause``
     - Wait ``RETENTION`` cycles before the element starts
   * - 18
     - ``chk``
     - Use the checkerboard background for this element
   * - 17:16
     - ``dir``
     - 0 up, 1 down, 2 either (runs up), 3 is taken as up
   * - 15:13
     - ``num_ops``
     - Operations per address, 1 to 6 (0 is taken as 1, 7 as 6)
   * - 11:0
     - ``ops``
     - Operation i in bits 2i+1 (write) and 2i (data polarity), i from 0 to 5, operation 0 first

Bit 12 is unused. The built-in programs are fixed. A pause is exactly
``RETENTION`` idle cycles before its element, and a count of zero gives no
idle cycle.

.. list-table::
   :header-rows: 1

   * - ``ALGO.SEL``
     - Program
   * - 0
     - March C-: ⇕(w0) ⇑(r0,w1) ⇑(r1,w0) ⇓(r0,w1) ⇓(r1,w0) ⇕(r0)
   * - 1
     - March SS: ⇕(w0) ⇑(r0,r0,w0,r0,w1) ⇑(r1,r1,w1,r1,w0) ⇓(r0,r0,w0,r0,w1) ⇓(r1,r1,w1,r1,w0) ⇕(r0)
   * - 2
     - Checkerboard, every element with ``chk``: ⇕(w0) ⇕(r0) ⇕(w1) ⇕(r1)
   * - 3
     - Retention: ⇕(w0) pause ⇕(r0,w1) pause ⇕(r1)
   * - 4
     - The programmed area, from element 0, 16 elements at most

A programmed program without a ``last`` element ends after element 15.

Address order
~~~~~~~~~~~~~

Let N be the number of rows covered (the physical rows in a test pass, the
logical rows in a retest) and W = 4N the number of words. The up sequence
visits positions p(0) to p(W-1), and the down sequence visits them in reverse.
Without complement p(j) = j. With ``RUNOPT.COMPLEMENT``, p(2k) = k and
p(2k+1) = W-1-k, so every address is followed by its complement. In fast-row
order position p is row p mod N and column select p div N, so the row changes
fastest. In fast-column order it is row p div 4 and column select p mod 4.

Backgrounds and expected data
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The program runs once for every background set in ``RUNOPT.BG``, in the order
solid, checkerboard, row stripe, column stripe. The value expected in the cell
at row r, column select c and bit position k is the background value XOR the
operation's polarity.

.. list-table::
   :header-rows: 1

   * - Background
     - Value at (r, c, k)
   * - Solid
     - 0
   * - Checkerboard
     - r[0] xor c[0] xor k[0]
   * - Row stripe
     - r[0]
   * - Column stripe
     - c[0] xor k[0]

Here r is the row the operation names (a spare row accessed directly uses its
physical row number) and k is the logical bit position, or the physical slot
position for an unused spare column slot.

Test pass and retest
~~~~~~~~~~~~~~~~~~~~

A test pass covers the physical rows. A row below the logical row count is
steered as in functional use. A row at or above it is the spare row at that
physical position. If that spare is enabled, the operation is dropped and its
compare is masked, because its cells are tested through the row it serves. If
not, the spare row is accessed directly. Every unused spare column slot is
written and compared on every word with the expected value of its own
position. A used slot is compared as the logical bit it serves.

A retest covers the logical rows and logical bits only, through the steering,
so it sees exactly what the home node sees.

Stop
~~~~

A stop request ends the March at the next element boundary: after the last
operation of the element in progress, or at once during a pause, whose element
is then not started. The report commands that open a group always complete.
A stop that acts during the report commands lets them complete and starts no
element. A stop that arrives during the last element of the program lets the
program end normally, with every failure record out. The run still ends as a
stopped run: the group is left not run (no ``DONE`` or ``FAIL`` bit), and no
later group is launched.

Failure records
~~~~~~~~~~~~~~~

Every read of a selected memory is compared in full. A failing read gives one
failure record: the memory, the row and column select of the operation, the
test or retest flag, and the failing-bit summary.

.. list-table::
   :header-rows: 1

   * - Summary field
     - Meaning
   * - ``lo``
     - Lowest failing bit position (logical bits 0 to W-1, then slots)
   * - ``hi``
     - Highest failing bit position, equal to ``lo`` for a single bit
   * - ``multi``
     - More than two bits failed

Group launch
~~~~~~~~~~~~

The scheduler decides on one group per cycle, in ascending group order. A
group without enabled memories is passed over in its cycle. A group with
enabled memories is launched in the first cycle in which a lane is free and
min(enabled, ``BUDGET``) fits in ``BUDGET`` less the memories of the groups
in progress, and the groups after it wait. Such a group runs in its lane in
passes of at most ``BUDGET`` memories, and the next group is decided in the
cycle after its launch. Group 12, the ROM and CAM tests, is decided after
group 11 as `Group 12 in a run`_ gives.

The table gives the cycles from the first event to the second. An operation
counts in the cycle in which it reaches the memory array. A is the analysis of
the group, the count that ``ANALYSIS_CYCLES`` reports (the register holds the
longest of the run). The figures of the SRAM groups hold for a run in
test-only mode and for the level runs of a Vmin sweep. In analyze and repair
mode the repair records and retests of a group come between its analysis and
its finish. The figures of group 12 hold in every run.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - Run start (the cycle after the accepted ``CMD.START`` access, or the
       cycle in which a sweep level's run starts)
     - First launch decision
     - 1, plus 1 for every group passed over before it
   * - Launch decision of an SRAM group
     - First operation of the group
     - 8, or 16 in a test pass, which opens with the eight report commands
   * - Last operation of a pass
     - First operation of the next pass of the group
     - 5, or 13 in a test pass
   * - Last operation of an SRAM group
     - Finish of the group
     - 8 + A
   * - Finish of an SRAM group
     - Its lane free for a launch decision, its ``DONE`` bits and
       ``MEM_STATUS`` showing the result
     - 1
   * - Launch decision of group 12
     - First operation of its first instance, and ``RC_STATUS.BUSY`` reads 1
     - 2
   * - Last operation of an instance of group 12, a CAM's cleanup included
     - The instance's ``DONE`` and ``FAIL`` bits showing its result, and the
       first operation of the next instance
     - 3, so 2 idle cycles lie between instances
   * - Last operation of group 12
     - Finish of group 12, the first cycle in which ``RC_STATUS.BUSY`` reads 0
     - 3
   * - Finish of the last group
     - ``STATUS.BUSY`` reads 0 (a run started by ``CMD.START``)
     - 2
   * - Finish of the last group
     - ``IRQ_STATUS.DONE`` set, and ``irq_o`` high if the cause is enabled
     - 3

Status and verdicts
-------------------

Each memory ends a run in one state, readable through ``MEM_SEL`` and
``MEM_STATUS``.

.. list-table::
   :header-rows: 1

   * - State
     - Name
     - Meaning
   * - 0
     - not run
     - Not enabled, or the run was stopped before its group finished
   * - 1
     - pass
     - No failure in the test pass
   * - 2
     - repaired
     - Failures found, repaired, and the last retest passed
   * - 3
     - unrepairable
     - No spare assignment covers the failures
   * - 4
     - retest fail
     - The retest still failed when the repair passes ran out
   * - 5
     - fail
     - Test-only mode saw failures
   * - 6
     - repairable
     - Analyze mode found a solution, nothing was enabled
   * - 7
     - running
     - The memory's group is in progress

In repair mode a memory whose test pass fails only in unused spares ends
repaired with no new spare.

``DONE`` is set for a memory whose group finished, and ``FAIL`` for a done
memory whose state is neither pass nor repaired. ``IRQ_STATUS.DONE`` is set
when the whole run ends, normally or by stop.

Tag-group allocation
--------------------

Data buffers and trackers are repaired with their own local spares. A tag
group is allocated as a whole: after its last March element the lane assigns
every block's local rows and local column together with the group's free
global rows and common columns, so that every failure of every block in the
analysis is covered. This applies in analyze and repair mode.

The blocks in the analysis are the enabled blocks of the group in the test
pass, and the blocks whose retest failed in a later repair pass. With a budget
below four the group runs in passes, and the passes combine: the analyzers
keep the bitmaps of every pass and the analysis runs once after the last one,
so all four enabled blocks are in it.

* Global rows are used only when all four blocks of the group are in the
  analysis. Otherwise the free global rows are treated as unavailable, and no
  global row is enabled in that pass. This holds whichever blocks fail, so a
  run with one to three blocks of a tag group enabled never enables a global
  row.
* Common columns can go to any block in the analysis, in every pass.
* A global row takes a word line that fails in two or more blocks, or a row of
  a single block that its local rows cannot take. Word lines failing in two or
  more blocks are offered to the free global rows first: the allocator tries
  every pair of such lines, then every single line, then none, and keeps the
  first choice with which every block fits. So a word line failing in all four
  blocks of a whole group goes to global row 0 when it is free, even if the
  local rows could take it.
* An unused global row with a failure at a logical bit in any block, and an
  unused common column whose slot fails in a block, are not given (the
  common column not to that block). A slot failure on a must-repair row, such
  as a word line failing at every bit, does not count.

Spares already in use, from the fuses or an earlier pass, stay. A failure on
a row or bit that a spare already serves can be taken only by a spare of
higher priority (rows: local 0, local 1, global 0, global 1; tag columns:
local 0, common 0, common 1), or by a spare of the other kind.

.. list-table::
   :header-rows: 1

   * - Line that fails again
     - Spares that can take it
   * - Word line on local row 0
     - local row 1, a global row, or columns
   * - Word line on local row 1
     - a global row, or columns
   * - Word line on global row 0
     - global row 1 if free, or columns in every failing block
   * - Word line on global row 1
     - columns only
   * - Bit on the local column of a block
     - a common column for that block, or rows
   * - Bit on common column 0 of a block
     - common column 1 for that block if free, or rows
   * - Bit on common column 1 of a block
     - rows only

Otherwise free spares are taken lowest index first. Which new global row or
common column serves which line is free apart from these rules, and is read
back with a ``REP_SEL`` query.

In repair mode the lane then sends the new records on the repair bus: for
each block in the analysis its local rows (kind 0) and local column (kind 1),
then the global rows (kind 2, target the tag group, ``addr`` the row), then
the common columns (kind 3, target the tag group, ``block`` the block served,
``addr`` the bit). After every answer is back it retests the blocks in the
analysis. No record for a spare that is already enabled is ever sent.

When the spares do not fit, nothing of the group is enabled in that pass:

* If no assignment covers every failure of every block in the analysis, if a
  block of the analysis has an early unrepairable verdict, or if the
  allocation reaches ``GroupCap`` cycles, every block of the analysis that
  has failures ends unrepairable (state 3). ``EARLY`` is set only for a block
  that had the early verdict itself. No record is sent for any block of the
  group, and no retest follows.
* A block of the analysis without failures ends pass as usual.
* In analyze mode the same rule sets repairable (state 6) or unrepairable.

The allocation takes one candidate per cycle. At the default sizes it needs at
most about 1,100 cycles whenever the first way that fits the scoring also
passes its final sweep, which holds for every map of ``rate_tag_group``, so no
known fault map reaches the cap of 2,000 with ``GroupCap`` at its default. A testbench checks the cap by
overriding ``GroupCap`` with 64. The whole-group map of ``group_cycle_cap``
takes longer than that, so its failing blocks end unrepairable with
``EARLY`` clear, nothing of the group is enabled, and a group without
failures still passes. A run of fewer blocks takes no global row and can end
sooner (one block with two bit lines took 50 cycles), and then repairs as
usual. ``group_cap_one_block`` checks such a run against whichever side of
the cap its allocation ends on. The cap is counted from the start of the
analysis, after the record pipeline has drained.

``MEM_STATUS.NEW_ROWS`` counts the local rows and the global rows enabled by
the run that serve the memory. A global row serves all four blocks of its
group, so it counts in each of them. ``NEW_COLS`` counts the local column and
the common columns enabled for that block. Both are three bits wide and hold the
full count, which is at most four rows and three columns for a tag bank.

Repair records
--------------

One 20-bit record format is used on the repair bus, in the fuse store and in
``REP_WR`` and ``REP_SEL``.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 19:18
     - ``kind``
     - 0 local row, 1 local column, 2 global row, 3 common column
   * - 17:12
     - ``target``
     - Memory for local spares, tag group (0 to 7) for global and common spares
   * - 11
     - ``spare``
     - Spare index within its kind
   * - 10:9
     - ``block``
     - Block served by a common column
   * - 8:0
     - ``addr``
     - Logical row for a row spare, logical bit for a column spare

A write record enables its spare with its address. It is refused when the
spare is already enabled, when the spare does not exist (a second local column
on a tag bank, global or common spares outside tag groups 0 to 7), or when the
address is outside the logical rows or bits of the shape. A refused record
changes nothing. No spare is ever enabled twice.

Repair bus
~~~~~~~~~~

The repair bus carries one record per cycle from its sources (each lane, the
fuse controller and the register block) to the 48 collar repair registers and
the 8 group repair registers. A source holds its request until it is granted.
Grants rotate round robin among the requesting sources, so records from one
source keep their order and the order between sources is free. A granted record
is broadcast in the next cycle, and its answer (done, refused, query result)
returns to its source one cycle later. Records can follow each other in
consecutive cycles, and a record sees the effect of every record granted
before it. While a chain operation runs the bus grants nothing.

Every spare has a fused flag beside its enable. It means that the spare's
record is in the fuse store. The bus carries three operations:

* A write enables its spare, as above, and sets the fused flag to the
  ``fused`` bit of the request. Only the fuse controller sends ``fused`` set.
* A query changes nothing. Its answer holds the enable, the fused flag, the
  block and the address of the spare. A ``REP_SEL`` query shows the answer in
  ``REP_STATUS``, where ``FUSED`` is the fused flag of an enabled spare and
  reads 0 for a free one.
* A mark sets the fused flag of an enabled spare. It is refused for a free
  spare, for a spare that is already fused and for a spare that does not
  exist. The fuse controller marks the spares it has programmed.

The fused flag and the address of a free spare carry no meaning. Queries and
chain readouts may show any value in them.

Register block
--------------

Every access completes without wait states. ``pslverr_o`` is raised, and a
write changes nothing, for:

* an address outside the map or not word aligned;
* a write to a read-only register, or a write with a strobe cleared;
* a write holding a refused value (listed with the field in ``doc/registers.rst``);
* a ``CMD.START`` while the access is not open (see below) or a run is busy,
  or a write setting both ``START`` and ``STOP``;
* a ``REP_WR`` or ``REP_SEL`` write while the access is not open or a record is in flight;
* a ``UC_DATA`` write while a run is busy;
* a write to the controls of a unit that the build leaves out (``FUSE_CTRL``,
  ``DUMP_CTRL``, ``IST_CTRL``, ``ECC_CTRL``, ``ECC_CMD``, ``VMIN_CTRL``,
  ``RC_EN``, see `Build options`_);
* a ``DUMP_CTRL`` write while a run is busy, with ``START`` set while the
  access is not open, or with ``INDEX`` above 47;
* an ``IST_CTRL.START`` under the conditions given in `In-system test`_;
* a ``FUSE_CTRL``, ``CHAIN_CTRL`` or ``CHAIN_DATA`` write refused as the Fuse
  store and Repair chain sections say.

The access is open (``STATUS.OPEN``) when the power-up broadcast is done, no
run, record, chain operation or fuse operation is busy, and the home node is
either not yet released (``ready_o`` low) or quiesced as `Quiesce handshake`_
defines. ``CTRL.SWQ`` drives ``quiesce_req_o`` in every build, so software can
take the memories from a running home node before a start, a record write or
a chain operation.

Settings in ``CTRL``, ``ALGO``, ``RUNOPT``, ``RETENTION`` and ``MEM_EN`` are
sampled at start, so writing them during a run changes only the next run.
``BUDGET`` is read at every group launch, so a change in mid-run takes effect
at the next launch. ``CMD.STOP`` while idle is ignored.

A run is busy (``STATUS.BUSY``) while a run started by ``CMD.START`` is in
progress, and also while the power-on self-test is pending or running, while
an in-system test is in progress and while a dump runs. The access is not open
while a run is busy, so every kind of start is refused then.

Quiesce handshake
~~~~~~~~~~~~~~~~~

The home node gives up the memories with a four-phase handshake.
``quiesce_req_o`` is the OR of ``CTRL.SWQ`` and the requests of an in-system
test and of a run-time repair. The home node raises ``quiesce_ack_i`` once it has stopped using the
memories and holds it until the request falls. After the request falls it may
use the memories again, and it drops the acknowledge.

The acknowledge counts only while the request is high, and only once it has
been seen low since the request last fell. An acknowledge that is still high
after the request has fallen belongs to a quiesce that is ending, because the
home node may already be using the memories. It grants nothing, and it does
not grant a request that rises again before the home node has dropped it.

The acknowledge passes through a two-flop synchronizer. An access whose access
phase ends at a rising edge of ``clk_i`` is judged with ``quiesce_req_o`` as
it is in that access phase and with ``quiesce_ack_i`` as sampled at the second
rising edge before. ``STATUS.QREQ`` and ``STATUS.QACK`` read these two values.
A TAP access is judged the same way in the cycle the register block serves it.

The register block keeps one bit of state for the rule, the armed flag. It is
set at the end of every cycle in which the synchronized acknowledge is low,
cleared at the end of every cycle in which the request is low and the
synchronized acknowledge is high, and held otherwise. A core reset clears it,
and the synchronizer's flops reset to 1, so the flag stays clear after the
release until the acknowledge has been seen low: an acknowledge that the home
node holds through a core reset grants nothing, whenever ``CTRL.SWQ`` is set
after the release, until it has fallen and risen again. An acknowledge that is
low at the release is seen low once it has passed the two flops, two rising
edges after the release, and arms the flag at the end of that cycle. The home node is quiesced in a cycle where
``quiesce_req_o``, the synchronized acknowledge and the armed flag are all
high. This gives the following cycle behaviour:

* An acknowledge that rises while the request is high counts from the first
  cycle in which it is seen high.
* If the request falls in cycle N with the synchronized acknowledge high, the
  acknowledge does not count from cycle N + 1 on. A request that rises again
  is quiesced only in the first cycle in which the acknowledge is seen high
  after at least one cycle seen low.
* An acknowledge that is seen low in the same cycle as the request rises has
  armed the flag, so it counts in the first cycle it is seen high again.
* An acknowledge that falls while the request is high stops counting in the
  cycle it is seen low, and counts again once it is seen high.

The in-system test and the run-time repair wait for their acknowledge under
the same rule. The register block uses the acknowledge as follows.

.. list-table::
   :header-rows: 1

   * - Use
     - Request high, acknowledge high and armed
     - Request high, acknowledge high, not seen low since the request fell
     - Request low, acknowledge high
     - Acknowledge low
   * - ``STATUS.OPEN`` with ``ready_o`` high
     - 1 if nothing is busy
     - 0
     - 0
     - 0
   * - ``CMD.START``, ``DUMP_CTRL.START``, ``VMIN_CTRL.START``, ``REP_WR``,
       ``REP_SEL``, ``CHAIN_CTRL.READ`` and ``CHAIN_CTRL.LOAD`` with
       ``ready_o`` high
     - Accepted under their other conditions
     - Refused with ``pslverr_o``, nothing starts and no record is sent
     - Refused with ``pslverr_o``, nothing starts and no record is sent
     - Refused with ``pslverr_o``, nothing starts and no record is sent
   * - ``IST_CTRL.START``, whatever ``ready_o``
     - Accepted under its other conditions
     - Accepted with ``CTRL.SWQ`` set under its other conditions. The test
       waits for the acknowledge to be seen low and then high
     - Refused with ``pslverr_o``
     - Accepted under its other conditions
   * - ``STATUS.QACK``
     - 1
     - 1
     - 1
     - 0

With ``ready_o`` low, ``STATUS.OPEN`` and the commands it governs do not
depend on the handshake. ``FUSE_CTRL.PROGRAM`` never depends on it. While
nothing is busy the request is high exactly when ``CTRL.SWQ`` is set, so
`In-system test`_ states its start condition with ``CTRL.SWQ``.

Software can clear ``CTRL.SWQ`` and set it again at any time. The new request
is granted by a new acknowledge only, so the home node must drop its
acknowledge after every fall of the request, also after one that it sees for
a single cycle. A home node that keeps the acknowledge high through a short
low request leaves the new request waiting with ``STATUS.OPEN`` low until
``CTRL.SWQ`` is cleared, and an in-system test started behind it ends with its
time-out.

Test access port
----------------

The TAP is an IEEE 1149.1 controller on ``tck_i`` with a 4-bit instruction
register and three data registers: BYPASS, IDCODE and REGACC, the register
access. REGACC reaches every register of the map with the same decode and the
same refusals as APB. The controller follows the standard state diagram, and
five rising edges of ``tck_i`` with ``tms_i`` high bring it to
Test-Logic-Reset from any state. Every register is shifted least significant
bit first: in Shift-IR and Shift-DR, bit 0 is the first bit out of ``tdo_o``,
and the first bit shifted in from ``tdi_i`` ends in bit 0 once the whole
register is shifted.

``tms_i`` and ``tdi_i`` are sampled on the rising edge of ``tck_i``. Captures,
shifts and updates take effect on the rising edge that leaves Capture, Shift
and Update. ``tdo_o`` and ``tdo_en_o`` change on the falling edge.
``tdo_en_o`` is high from the falling edge in Shift-IR or Shift-DR to the
falling edge in the state that follows, and ``tdo_o`` is low whenever
``tdo_en_o`` is low.

Instructions
~~~~~~~~~~~~

Capture-IR loads ``0001``. Test-Logic-Reset selects IDCODE.

.. list-table::
   :header-rows: 1

   * - Code
     - Instruction
     - Data register
   * - ``0001``
     - IDCODE
     - 32-bit device identification
   * - ``0010``
     - REGACC
     - 45-bit register access
   * - ``1111``
     - BYPASS
     - 1 bit, Capture-DR loads 0
   * - every other code
     - BYPASS
     - 1 bit, Capture-DR loads 0

There is no boundary-scan register, so the code ``0000`` that the standard
gives to EXTEST selects BYPASS as well.

The IDCODE register captures the parameter ``IdCode`` of ``abr_tap``, by
default ``32'h0AB1_5001``.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Default
   * - 31:28
     - Version
     - 0
   * - 27:12
     - Part number, the part code of the ``ID`` register
     - ``0xAB15``
   * - 11:1
     - Manufacturer identity
     - 0, a placeholder until an identity is assigned
   * - 0
     - Fixed by the standard
     - 1

Register access
~~~~~~~~~~~~~~~

Software shifts a request into REGACC, and Update-DR launches it. The access
crosses into the core clock, runs in the register block exactly as an APB
access would, and its answer comes back. The next Capture-DR of REGACC loads
the answer. So every REGACC scan reads the result of the access launched by
an earlier scan and launches the next one.

.. list-table::
   :header-rows: 1

   * - Bits
     - Shifted in
     - Loaded by Capture-DR
   * - 0
     - ``write``: 1 write, 0 read
     - ``done``: the last access launched has completed
   * - 1
     - Register byte address bit 0
     - ``error``: that access was refused or met a core reset
   * - 2
     - Register byte address bit 1
     - ``busy``: an access is launched and not yet completed
   * - 12:3
     - Register byte address bits 11:2
     - 0
   * - 44:13
     - Write data, ignored by a read
     - Read data

Bits 12:1 hold the 12-bit byte address as ``paddr_i`` would carry it, so an
address that is not word aligned is refused.

Capture-DR loads one of four answers.

.. list-table::
   :header-rows: 1

   * - Case
     - ``done``
     - ``error``
     - ``busy``
     - Read data
   * - No access since the last TAP reset
     - 0
     - 0
     - 0
     - 0
   * - An access is in progress
     - 0
     - 0
     - 1
     - 0
   * - The last access completed without error
     - 1
     - 0
     - 0
     - the register's value for a read, 0 for a write
   * - The last access completed with an error
     - 1
     - 1
     - 0
     - 0

An access completes with an error in the cases that raise ``pslverr_o`` for
APB (listed under the register block), and when it meets a core reset (see
Resets). A refused write changes nothing.

Update-DR of REGACC launches the request held in bits 44:0 when the ``busy``
flag captured in the same scan was 0. When it was 1, the Update-DR does
nothing and the request is dropped, so software shifts it again in a later
scan. The decision depends only on the captured flag, never on whether the
access finishes during the scan. Every Update-DR of an idle REGACC launches an
access, whatever was shifted, so software always shifts all 45 bits. A read of
``ID`` is a harmless access to launch from a scan that only collects a result.

With ``tck_i`` at 50 MHz and ``clk_i`` at 400 MHz an access completes by the
third rising edge of ``tck_i`` after the edge that leaves Update-DR. A
Capture-DR reached from Update-DR through at least two cycles in
Run-Test/Idle (Update-DR, Run-Test/Idle twice, Select-DR-Scan, Capture-DR)
always captures ``done``. The shortest path (Update-DR, Select-DR-Scan,
Capture-DR) captures ``busy``. At other clock ratios software polls: it
repeats the scan with the same request until ``busy`` is captured as 0, and
that scan both returns the answer and launches the request.

A TAP access and an APB access phase in the same core cycle both complete,
with the APB access first (see Requests that meet). At most one TAP access is
in flight at any time.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - APB and TAP access the same register in one cycle
     - Both complete. The APB access takes effect first and the TAP access in the next cycle.
   * - Start while a run is busy
     - Refused with ``pslverr_o``, the run goes on
   * - ``CHAIN_CTRL``, ``CMD.START``, ``DUMP_CTRL.START``, ``REP_WR`` or ``REP_SEL`` with ``ready_o`` high, after the quiesce request has fallen and while the synchronized acknowledge is still high
     - Refused with ``pslverr_o``, nothing starts, because the acknowledge counts only while the request is high
   * - ``CTRL.SWQ`` set again while the acknowledge of the last quiesce is still high
     - The old acknowledge grants nothing. ``STATUS.OPEN`` stays low and the commands above are refused until the acknowledge has been seen low and rises again (see `Quiesce handshake`_)
   * - A start-type command while the supply is not nominal, or any of them during a Vmin sweep
     - As the table of `Requests that meet the sweep`_ gives
   * - A start, a stop, a budget change, a register access or a functional access while group 12 runs, and a stop with its launch
     - As the table of `Requests that meet group 12`_ gives
   * - Budget change in mid-run
     - Accepted, used from the next group launch
   * - Repair-record write for an enabled spare
     - The APB write completes, the bus refuses the record, ``REP_STATUS.REFUSED`` and ``IRQ_STATUS.REFUSED`` are set
   * - Two lanes and the fuse controller request the bus in one cycle
     - One grant per cycle, round robin, each record answered once, order between sources free
   * - Chain request while a run, a record, the fuse controller or another chain operation is busy
     - Refused with ``pslverr_o``
   * - Fuse program command while a run, a record, a chain operation or the fuse controller is busy
     - Refused with ``pslverr_o``, ``FUSE_STATUS.REFUSED`` is set, nothing is written
   * - Stop and a group launch in one cycle
     - The stop wins and the group is not launched
   * - Update-DR of REGACC in a scan that captured ``busy``
     - The new request is dropped, the access in flight completes
   * - TAP access and a core reset
     - The access completes with ``error`` (see Resets)
   * - TAP reset during a TAP access
     - The core side finishes the access if it has taken it and drops it otherwise, the answer is lost
   * - ``CMD.START``, ``DUMP_CTRL.START`` or ``IST_CTRL.START`` during the self-test, an in-system test or a dump
     - Refused with ``pslverr_o``, the running sequence goes on
   * - Quiesce acknowledge and ``CMD.STOP`` in the same cycle while an in-system test waits
     - The stop wins, no memory is tested, ``IST_STATUS.STOPPED`` is set
   * - Quiesce acknowledge seen in the last cycle before the time-out
     - The acknowledge wins and the run starts
   * - A ``DUMP_DATA`` read and a new record in the same cycle
     - Both take effect. The read returns the oldest word, or zero if the FIFO was empty, and the new record is kept

Resets
------

A core reset (``rst_ni``) returns every core-domain register to its reset
value: the register block, the scheduler and lanes, the soft-repair registers
and the fuse controller, which reads and broadcasts the fuses again after the
release.

The logic that drives macro pins has a reset of its own. This applies to the
SRAM collars, the group repair registers, the scheduler's run state and the
ROM and CAM sequencer's test select and command issue. The reset is asserted
at the first rising edge of ``clk_i`` that samples ``rst_ni`` low and released
with the rest of the core, so no macro pin changes between clock edges when
``rst_ni`` falls. A functional access or test operation that a macro samples
at that edge is carried out in full, and a write stores exactly the data
presented. From the next edge until the synchronized release, functional
accesses to the SRAMs are dropped and no test operation is issued.
``pready_o`` is low and the functional read data of the SRAMs is zero from the
fall of ``rst_ni`` until the synchronized release. Array contents are kept,
and a core reset changes no word except the one written at that first edge.
At power-up the macro reset is known only from the first rising edge of
``clk_i`` with ``rst_ni`` low, so at that edge a macro can take one access of
unknown address and data. Array contents are undefined at power-up, so this
changes nothing that software relies on.

The first access after the synchronized release is served normally. Read data
is undefined from the release until the first read of that memory, because
the port then shows the macro's output register, which no read has loaded
yet. The ROM and CAM ports behave as the macros do, in reset too (see
`Macro behaviour`_).

A TAP reset is ``trst_ni`` low or the controller in Test-Logic-Reset, which
five rising edges of ``tck_i`` with ``tms_i`` high reach from any state.
``trst_ni`` is asserted asynchronously and released through a synchronizer, so
the controller stays in Test-Logic-Reset for the first two rising edges of
``tck_i`` after ``trst_ni`` rises, whatever ``tms_i`` is. A TAP reset selects
IDCODE, clears ``done``, ``error`` and ``busy``, and abandons a register access
in progress. The core side finishes an access that it has already taken, whose
effect then stands, and drops one that it has not taken, which then has no
effect. Either way the core side returns to idle, and the answer of the
abandoned access is never captured. A TAP reset does not touch the core
domain, so APB is served normally while the TAP is in reset.

A TAP access meets a core reset when the core side is in reset at any time
while the access is launched and not completed, which includes an access
launched while ``rst_ni`` is low. It completes with ``done`` and ``error`` set
and read data 0. A write that meets a core reset may or may not have taken
effect before the reset, and the reset returns the register to its reset value
in either case. An access whose answer reached the TAP before the core reset
keeps that answer. The TAP learns that the core has left reset through a
synchronizer, so an access launched at the first or second rising edge of
``tck_i`` after ``rst_ni`` rises completes with an error, one launched at the
third may complete either way, and one launched at the fourth or later is
served normally.

Start, repair-record writes and chain operations are refused until the
power-up broadcast is done, so no lane can read spare state that the fuses are
about to change.

A core reset during the self-test, an in-system test or a dump ends it with
the rest of the core state. ``quiesce_req_o`` falls as the reset is asserted,
because all three of its sources (``CTRL.SWQ``, the in-system test and the
run-time repair) are reset. After the release ``IST_STATUS`` and
``DUMP_STATUS`` read zero, the dump FIFO is empty, and the soft repairs of the
interrupted sequence are gone. The fuses are broadcast again, and with the
strap set the self-test runs again from the start. The memories keep whatever
the interrupted March last wrote. A TAP reset does not touch these units. A
``DUMP_DATA`` read that the core side has already taken still removes its
word, even if the TAP is reset before the word is captured.

Repair chain
------------

The repair chain links every repair register into one shift register of
1,920 bits. A readout or a load moves the chain by exactly its length, so
every bit ends where it started (readout) or where the image puts it (load).
We number the image bits in the order in which they leave the chain end in a
readout, from 0 to 1,919. A load takes them in the same order, so a readout
image loaded back restores the same state.

The image holds the collars of memories 0 to 47 and then the group repair
registers of groups 0 to 7. Within a register the spares come in priority
order: local row 0, local row 1, local column 0 and local column 1 in a
collar (a tag bank has one local column), and global row 0, global row 1,
common column 0 and common column 1 in a group register. Each spare gives, in
this order, its enable, its fused flag, its block (common columns only, most
significant bit first) and its address (most significant bit first).

.. list-table::
   :header-rows: 1

   * - Register
     - Row spare bits
     - Column spare bits
     - Register bits
     - First image bit
   * - Tag collar (memory m, 0 to 31)
     - 11 (row 9)
     - 9 (bit 7)
     - 31
     - 31m
   * - Data-buffer collar (m, 32 to 39)
     - 9 (row 7)
     - 10 (bit 8)
     - 38
     - 992 + 38(m - 32)
   * - Tracker collar (m, 40 to 47)
     - 8 (row 6)
     - 9 (bit 7)
     - 34
     - 1,296 + 34(m - 40)
   * - Group register (g, 0 to 7)
     - 11 (row 9)
     - 11 (block 2, bit 7)
     - 44
     - 1,568 + 44g

For example image bit 0 is the enable of local row 0 of memory 0, bit 1 its
fused flag, bits 2 to 10 its row from bit 8 down to bit 0, and bit 1,919 is
bit 0 of the address of common column 1 of group 7.

``CHAIN_DATA`` moves the image in 60 words of 32 bits, first word first.
Image bit k is bit (k mod 32) of word (k div 32). The chain length is a
multiple of 32 in every build, so no word is partial.

Readout
~~~~~~~

``CHAIN_CTRL.READ`` starts a readout. The controller shifts 32 bits off the
chain end into ``CHAIN_DATA``, feeding each bit back into the chain input,
and then sets ``CHAIN_STATUS.WORD``. A read of ``CHAIN_DATA`` while ``WORD``
is set returns the word, clears ``WORD`` and starts the next 32 shifts. The
readout ends when the 60th word has been read. A read of ``CHAIN_DATA`` at any
other time returns zero and moves nothing.

If a word waits 4,096 cycles without being read, the readout finishes its
recirculation alone. The rest of the chain shifts round without stopping,
no further word is offered, and ``CHAIN_STATUS.FAILED`` is set. The image is
unchanged.

Load
~~~~

``CHAIN_CTRL.LOAD`` starts a load, and ``CHAIN_STATUS.WORD`` is set while the
controller waits for the next word. A write of ``CHAIN_DATA`` while a load
waits takes the word, clears ``WORD`` and shifts its 32 bits in, bit 0 first.
The load ends when the 60th word has been shifted in, and the loaded image is
live from then on, enables, fused flags and addresses included. A write of
``CHAIN_DATA`` at any other time is refused with ``pslverr_o``.

A load whose data stops coming, because no word arrives for 4,096 cycles
while ``WORD`` is set (which is also what happens when its TAP requester is
reset), is abandoned. The chain then shifts a full image of zeros, which
frees every spare, ``CHAIN_STATUS.FAILED`` is set, ``CHAIN_STATUS.BUSY``
falls, and the fuse controller reads the store and broadcasts its records
again exactly as after a reset. So a load never holds the bus forever and
never leaves a partial image live.

Acceptance and status
~~~~~~~~~~~~~~~~~~~~~

A ``CHAIN_CTRL`` write is refused with ``pslverr_o`` while ``STATUS.OPEN`` is
low (which covers the power-up broadcast, a run, a record in flight, the fuse
controller and another chain operation, and a home node that is released and
not quiesced as `Quiesce handshake`_ defines), and when it sets both ``READ``
and ``LOAD``. An accepted command clears ``CHAIN_STATUS.FAILED``. From
acceptance to the end of the operation ``CHAIN_STATUS.BUSY`` is set, the
repair bus grants nothing, and ``repair_loaded_o``, ``STATUS.LOADED`` and
``ready_o`` are low. After an abandoned load they stay low until the broadcast
again is done. Their rise at the end of the operation sets
``IRQ_STATUS.LOADED`` as at power-up. ``POWERUP_CYCLES`` counts only the
broadcast after a reset.

Fuse store
----------

The fuse store is 128 words of 32 bits. A blank bit reads 0 and a blown bit
reads 1. It is append-only. An insertion is a header word, payload words and a
trailer word, L words in all.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Content
   * - Header (first)
     - 7:0
     - L, the words of the insertion, header and trailer included, 3 to 128
   * -
     - 15:8
     - ~L
   * -
     - 23:16
     - N, the number of records
   * -
     - 31:24
     - ~N
   * - Payload (1 to L-2)
     - 31:0
     - The records as one bit stream
   * - Trailer (L-1)
     - 15:0
     - CRC of the header and payload words
   * -
     - 23:16
     - Zero
   * -
     - 31:24
     - Signature 0xA5

A header is good when both complements check, L is at least 3 and the
insertion fits in the store (start + L at most 128). The CRC is
CRC-16/CCITT-FALSE: polynomial 0x1021, initial value 0xFFFF, no reflection
and no final XOR. It runs over the header and the payload words, each word
taken as four bytes, most significant byte first. The trailer checks when its
CRC matches and bits 31:24 hold 0xA5. Bits 23:16 are not checked.

Records
~~~~~~~

The payload is one bit stream. Stream bit i is bit (i mod 32) of payload word
(i div 32), starting at bit 0 of the first payload word. Records are packed
back to back with no gap, each field least significant bit first, in the
order of the table. The address width depends on the kind and, for local
spares, on the shape of the memory named by the record. Bits after the last
record are zero.

.. list-table::
   :header-rows: 1

   * - Kind
     - Fields in stream order (width)
     - Bits
   * - 0, local row
     - kind (2), memory (6), spare (1), row (9 tag, 7 data buffer, 6 tracker)
     - 18, 16, 15
   * - 1, local column
     - kind (2), memory (6), spare (1), bit (7 tag, 8 data buffer, 7 tracker)
     - 16, 17, 16
   * - 2, global row
     - kind (2), group (3), spare (1), row (9)
     - 15
   * - 3, common column
     - kind (2), group (3), spare (1), block (2), bit (7)
     - 15

A local record naming a memory above 47 is decoded with the tracker widths.

Power-up
~~~~~~~~

After reset the fuse controller walks the store from word 0:

* a blank word (all zero) is skipped as one word;
* a word that is not a good header is skipped as one word;
* an insertion with a good header and a trailer that does not check is
  skipped by its length;
* an insertion whose trailer checks is decoded, and each of its records is
  broadcast as a repair-bus write with ``fused`` set. The walk goes on after
  the insertion.

Records are decoded until N have been read or the payload ends. A record cut
by the end of the payload is dropped. Every decoded record is broadcast, and
the repair registers refuse the ones that name an enabled or absent spare, so
an earlier insertion keeps its spares. ``FUSE_STATUS.RECORDS`` counts the
records broadcast (saturating at 255). The append pointer
(``FUSE_STATUS.APPEND``, 0 to 128) lies past both the last word with any blown
bit and the extent of the last good header, whether its trailer checks or
not.

``repair_loaded_o`` rises within 8,000 cycles of the reset release for every
store content. ``POWERUP_CYCLES`` counts the core cycles from the synchronized
release, two cycles after ``rst_ni`` rises, so it reads two less than the
cycles from the rise of ``rst_ni`` to the rise of ``repair_loaded_o``.

Programming
~~~~~~~~~~~

``FUSE_CTRL.PROGRAM`` appends one insertion holding a record for every spare
that is enabled and not fused. The command is refused with ``pslverr_o``, and
nothing is written, when the build has no fuse programming, before the
power-up broadcast is done, and while a run, a record, a chain operation or
the fuse controller itself is busy. An accepted command clears the error bits
of ``FUSE_STATUS`` (``VERIFY_FAIL``, ``FULL``, ``HEADER_RETRY`` and
``REFUSED``) and sets ``BUSY`` until it ends.

``FUSE_STATUS.REFUSED`` tells software that its last program command was not
taken. It follows every ``FUSE_CTRL`` write with ``PROGRAM`` set, over APB or
the TAP: a refused one sets it, for any reason including a cleared strobe, and
an accepted one clears it. A write with ``PROGRAM`` clear, an access to any
other address (an unaligned one included), the end of a programming and reads
leave it unchanged, and a core reset clears it. The refusal still raises
``pslverr_o`` or the TAP ``error`` flag. A build without fuse programming
refuses every command, so there the flag is set by the first command and
stays set until a core reset.

The controller queries every spare in this order: local rows (memory 0 to 47,
spare 0 then 1), local columns (memory 0 to 47, spare 0 then 1), global rows
(group 0 to 7, spare 0 then 1) and common columns (group 0 to 7, spare 0 then
1). The records of the insertion follow the same order. With no such spare
the command ends and writes nothing. Otherwise it programs in these steps:

1. If the insertion does not fit before word 128 at the append pointer,
   ``FUSE_STATUS.FULL`` is set and nothing is written.
2. The header is programmed at the append pointer and read back. If the word
   read differs from the header, ``FUSE_STATUS.HEADER_RETRY`` is set, nothing
   is written behind it, the append pointer moves one word on and the
   insertion starts again at step 1.
3. The payload words and then the trailer are programmed in address order.
4. Every word of the insertion is read back in order and compared. A
   mismatch sets ``FUSE_STATUS.VERIFY_FAIL``.
5. After a verify without mismatch every programmed spare is marked fused
   with a mark operation on the repair bus.

Every word of the insertion, a payload word of zeros included, gets exactly
one program strobe of ``FUSE_PULSE`` cycles, with ``fuse_addr_o`` and
``fuse_wdata_o`` (the bits to blow) held stable and ``fuse_prog_o`` low for
at least one cycle between words. The append pointer ends past the insertion,
whether it verified or not. A later insertion only holds spares that are not
fused, so it never repeats an earlier repair and never drops one. A reset
during programming loses only the insertion being written. A power-up skips
its broken header as one word or the whole insertion by its length, and the
next command appends after it.

Power-on self-test and ready
----------------------------

``ready_o`` tells the home node that it may use the memories. With the strap
low, or in a build without the self-test sequencer, it follows
``repair_loaded_o``. With the strap set, the self-test runs as soon as the
power-up broadcast is done and the supply is nominal (``VMIN_STATUS.NOMINAL``,
always true in a build without the Vmin sweep), and ``ready_o`` rises when it
ends, whatever the result, and stays high until the next core reset. The
result is in the status registers and the interrupt, which the home node
reads before it trusts a memory.

``selftest_strap_i`` passes through a two-flop synchronizer and is read once,
in the cycle the broadcast ends. It must be held from reset release until
then, and later changes are ignored.

The self-test is one run with fixed settings: March C-, fast-row order without
complement, the solid background only, test, repair and retest mode with 3
repair passes, every memory enabled, and all six ROM and CAM instances as
group 12 whatever ``RC_EN`` holds (see `ROM signature and CAM tests`_). Only
the power budget is taken from ``BUDGET``, which is read at every group launch
as in any run. Repairs go into the soft repair registers and are never
programmed into the fuses. The analyzers start from the spares that the
broadcast enabled, so a fused repair is kept and a used spare is replaced only
by one of higher priority.

A failing ROM or CAM counts as a failing memory. It sets ``SELFTEST_FAIL``
and does not hold ``ready_o`` back, which rises at the end of the run as for
a failing SRAM. With the strap set the home node leaves the ROMs and CAMs
alone until ``ready_o`` rises, as it leaves the SRAMs, because the self-test
tests them.

.. list-table::
   :header-rows: 1

   * - Result
     - Where
   * - Per-memory state, repair passes, new spares
     - ``MEM_SEL``, ``MEM_STATUS``
   * - Done and fail summaries of the 48 memories
     - ``DONE0``, ``DONE1``, ``FAIL0``, ``FAIL1``
   * - Status of the ROM and CAM instances, first failing check, failing
       check count, last ROM signature
     - ``RC_STATUS``, ``RC_FIRST``, ``RC_COUNT``, ``RC_SIG0``, ``RC_SIG1``
   * - Self-test finished
     - ``IST_STATUS.SELFTEST_DONE``
   * - A memory ended neither pass nor repaired, a ROM or CAM instance
       failed, or the self-test was stopped
     - ``IST_STATUS.SELFTEST_FAIL``
   * - End of the run, a memory found unrepairable
     - ``IRQ_STATUS.DONE``, ``IRQ_STATUS.UNREP``

``SELFTEST_DONE`` and ``SELFTEST_FAIL`` are set in the cycle ``ready_o``
rises, which is also the first cycle ``IRQ_STATUS.DONE`` reads set, and they
are kept until the next core reset. The run is busy from the cycle the synchronized
strap is seen until the self-test ends, so ``CMD.START``, ``DUMP_CTRL.START``
and ``IST_CTRL.START`` are refused all that time. ``CMD.STOP`` is accepted. It
ends the run at the next element boundary as for any run, and a stop that
comes before the broadcast is done, or while the self-test waits for a nominal
supply, ends the self-test before it starts, with no memory tested.
``IRQ_STATUS.DONE`` is set in both cases. A stop before the broadcast is done
is kept until the broadcast is done, and the self-test ends then, so
``IST_STATUS`` reads 0 and ``IRQ_STATUS.DONE`` stays clear until ``ready_o``
rises.

In-system test
--------------

The in-system test tests the memories enabled in ``MEM_EN`` and the ROM and
CAM instances enabled in ``RC_EN`` while the home node is running, after
taking them from it with the quiesce handshake. With ``MEM_EN`` zero and
``RC_EN`` not zero it quiesces the home node and tests the ROMs and CAMs
alone.
``IST_CTRL.START`` is accepted when the power-up broadcast is done, no run,
record, chain operation or fuse operation is busy, and the synchronized
acknowledge is low or ``CTRL.SWQ`` is set. The last condition refuses a start
while the home node is still leaving an earlier quiesce, whose acknowledge the
test would otherwise take for its own. With ``CTRL.SWQ`` set the request is
already high, so the acknowledge counts and the run starts as soon as the test
sees it. The quiesce request is not needed for the start itself, since the
test asks for it. The sequence is:

1. The run is busy from the cycle after the accepted write. In the cycle after
   that, ``IST_STATUS.BUSY`` and ``quiesce_req_o`` rise and the outcome bits
   of the previous test are cleared.
2. The test waits for ``quiesce_ack_i``, which is synchronized in two flops.
3. In the cycle the synchronized acknowledge is seen, a run starts with the
   settings of ``ALGO``, ``RUNOPT``, ``RETENTION``, ``CTRL.PASSES``,
   ``BUDGET``, ``MEM_EN`` and ``RC_EN``, in test, repair and retest mode
   whatever ``CTRL.MODE`` holds. The run clears the per-memory status as any
   start does.
4. When the run ends, ``quiesce_req_o`` falls (unless ``CTRL.SWQ`` holds it),
   ``IST_STATUS.BUSY`` falls and the outcome bits are set, all in the same
   cycle.
5. The home node drops the acknowledge after the request falls.

The handshake is the one of `Quiesce handshake`_. An acknowledge that falls
while the run is in progress stops the run as ``CMD.STOP`` does.

Repair is incremental. The analyzers load the used spares of every memory
before its March, keep them, and re-repair a row that is already on a spare
only with a spare of higher priority. Memories outside ``MEM_EN`` are not put
in test mode, keep their data and their functional ports, and their repair
registers are not written, so their steering is unchanged. A global row is
allocated only when all four blocks of its tag group are in the run, so a
partial tag group never changes the steering of the blocks left out. The
memories and CAMs in the run lose their contents, and the home node restores
them after the test.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Cause
     - Memories tested
     - ``IST_STATUS``
   * - Done
     - The run finished every enabled group
     - all enabled
     - ``DONE``, and ``FAIL`` if a memory ended neither pass nor repaired or
       a ROM or CAM instance failed
   * - Time-out
     - No acknowledge 4,096 cycles after the request rose
     - none
     - ``TIMEOUT``
   * - Stopped while waiting
     - ``CMD.STOP`` before the acknowledge is seen
     - none
     - ``STOPPED``
   * - Stopped in the run
     - ``CMD.STOP``, or the acknowledge falling, during the run
     - the groups finished before the stop, and the ROM and CAM instances up
       to the one stopped
     - ``STOPPED``, and ``FAIL`` if a finished memory ended neither pass nor
       repaired or a ROM or CAM instance reads failed
   * - Core reset
     - ``rst_ni`` at any point
     - as far as the March got
     - all zero after the release

The time-out counts core cycles from the first cycle of the request. An
acknowledge that reaches ``quiesce_ack_i`` at most 4,093 cycles after
``quiesce_req_o`` rose is always taken. Otherwise the request falls exactly
4,096 cycles after it rose. A test that ends without a run (time-out, stopped
while waiting) sets ``IRQ_STATUS.DONE`` in the cycle it ends, and leaves the
summaries and per-memory status of the previous run as they were. A test with
a run sets ``IRQ_STATUS.DONE`` at the end of the run as any run does.

Bitmap dump
-----------

The dump writes every failure record of one memory into a FIFO that software
reads through ``DUMP_DATA``, over APB or through the TAP. Writing
``DUMP_CTRL`` with ``START`` set and the memory in ``INDEX`` empties the FIFO
and starts a test-only run of that memory alone, with the settings of
``ALGO``, ``RUNOPT`` and ``RETENTION``. It is accepted under the same
conditions as ``CMD.START``, since it destroys the contents of the memory. The
memory ends the run in the pass or fail state, with its done and fail
summary bits, as in any test-only run. The FIFO is emptied and
``DUMP_STATUS.BUSY`` rises in the second cycle after the accepted write, and
``DUMP_STATUS.BUSY`` falls when the run ends. ``CMD.STOP`` ends the run at the
next element boundary.

Each record is one word. Reading ``DUMP_DATA`` returns the oldest word and
removes it from the FIFO. Reading it while the FIFO is empty returns zero
(``VALID`` low), removes nothing and is not an error. ``DUMP_STATUS.LEVEL``
gives the words waiting. Words not read stay in the FIFO after the run until
they are read, the next dump starts or the core is reset.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31
     - ``VALID``
     - One for a record, zero for a read of an empty FIFO
   * - 30
     - (zero)
     -
   * - 29
     - ``TEST``
     - One in a test pass, zero in a retest
   * - 28
     - ``MULTI``
     - More than two bits failed
   * - 27:26
     - ``COL``
     - Column select of the read
   * - 25:16
     - ``ROW``
     - Physical word line of the read (a spare row is its physical row)
   * - 15:8
     - ``HI``
     - Highest failing bit position
   * - 7:0
     - ``LO``
     - Lowest failing bit position

Records are written in the order of the reads. The FIFO holds 2 words. The
March engine holds before it issues an operation while the free words of the
FIFO are fewer than the reads already issued whose records could still arrive,
plus one. So a record is never dropped however slowly the FIFO is read, and
the March goes on as software reads. A hold inserts idle cycles between
operations, including during a retention pause, whose count stops, so a dump
is a diagnosis mode and not an at-speed test. Even with the FIFO drained, the
engine issues at most two reads in any six consecutive cycles. Faults that
need back-to-back operations can therefore be seen differently in a dump than
in a run at speed.

Build options
-------------

``FEATURE`` reports what was built: ``LANES`` is ``NumLanes``, ``SELFTEST`` is
``HasSelftest``, ``FUSE_PROG`` is ``HasFuseProg``, ``DUMP`` is ``HasDump``,
``ECC`` is ``HasEccLog``, ``VMIN`` is ``HasVmin`` and ``ROMCAM`` is
``HasRomCam``. A build without a unit behaves as follows.

.. list-table::
   :header-rows: 1

   * - Parameter at 0
     - Seen at the ports and registers
   * - ``HasSelftest``
     - The strap is ignored and ``ready_o`` follows ``repair_loaded_o``.
       ``IST_CTRL`` writes are refused, ``IST_STATUS`` reads zero and
       ``quiesce_req_o`` is ``CTRL.SWQ``.
   * - ``HasFuseProg``
     - ``FUSE_CTRL`` writes are refused, and one with ``PROGRAM`` set sets
       ``FUSE_STATUS.REFUSED`` as in the full build. The power-up read and
       broadcast are unchanged.
   * - ``HasDump``
     - ``DUMP_CTRL`` writes are refused, ``DUMP_DATA`` and ``DUMP_STATUS``
       read zero, and the engines are never held.
   * - ``HasEccLog``
     - See the build option of the run-time repair below.
   * - ``HasVmin``
     - See the build option of the Vmin sweep below.
   * - ``HasRomCam``
     - The ROM and CAM collars are wires, so the functional ports drive the
       macros directly, and ``RomSignature`` is not used. ``RC_EN`` writes
       are refused, every ``RC_*`` register reads zero, and group 12 is never
       launched, so no run, the self-test included, tests a ROM or CAM.

Every other port, register and behaviour is the same in every build.

Run-time repair from the ECC error log
--------------------------------------

The registers of this section are in the register map, ``doc/registers.rst``, at
offsets 0x0C0 to 0x0E0, with their interrupt causes in ``IRQ_STATUS`` bits 4
to 8 and the build option in ``FEATURE.ECC``.

The home node corrects single-bit errors in its arrays with its own ECC and
reports every corrected or detected error on the ECC error log port. We keep
the reported locations in a table of 8 entries, confirm a location that fails
again, and repair the confirmed locations at run time under quiesce, keeping
the data of the memories. A run-time repair enables soft spares like a run in
repair mode, and the existing fuse program command can append them to the
fuse store.

ECC error log port
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``ecc_valid_i``
     - in
     - 1
     - A record is offered
   * - ``ecc_ready_o``
     - out
     - 1
     - The subsystem takes an offered record at this edge
   * - ``ecc_mem_i``
     - in
     - 6
     - Memory identifier, 0 to 47
   * - ``ecc_addr_i``
     - in
     - 11
     - Logical word address {row, column select}, with the bits above the
       memory's address width at zero
   * - ``ecc_bit_i``
     - in
     - 8
     - Logical I/O bit that the ECC corrected
   * - ``ecc_uncorr_i``
     - in
     - 1
     - The error was detected and not corrected, so its bit is unknown and
       ``ecc_bit_i`` is ignored

A record is taken at a rising edge of ``clk_i`` at which ``ecc_valid_i`` and
``ecc_ready_o`` are both high, so at most one record is taken per cycle.
``ecc_ready_o`` falls as ``rst_ni`` is asserted and stays low while the core
is in reset. It rises at the first rising edge of ``clk_i`` after the
synchronized release and then stays high until the next core reset, so the
port never stalls the home node. The fields are sampled only with a taken
record.

We expect the home node to write the corrected word back to the memory when
it corrects an error, before it reports the record. A second record for the
same cell then means that the cell failed again. A home node that does not
write back reports one soft error at every read of the word and confirms it
as a fault.

A record taken at an edge at which ``ready_o`` is low is counted as dropped
and kept nowhere. This covers the power-up broadcast, the power-on self-test
where it runs and a chain operation, so no location is kept and no repair
starts against spare state that is still changing.

Locations
~~~~~~~~~

Every entry of the table and every record names a location of one of these
kinds. The row of a word address is its bits 10:2.

.. list-table::
   :header-rows: 1

   * - Kind
     - Name
     - Location
     - Held by
   * - 0
     - cell
     - One bit of one word: memory, word address and bit
     - a corrected record, and an entry that it made
   * - 1
     - word
     - Every bit of one word: memory and word address, no bit
     - an uncorrectable record, and an entry that it made
   * - 2
     - local row
     - The four words of one word line of one memory
     - a scrub-pending entry of a local spare row
   * - 3
     - global row
     - The four words of one word line in each of the four blocks of a tag
       group
     - a scrub-pending entry of a global spare row
   * - 4
     - column
     - One bit of every word of one memory
     - a scrub-pending entry of a local or common spare column
   * - 5
     - memory
     - Every bit of every word of one memory
     - an unrepairable entry

A record names the same location as an entry when both are cells with equal
memory, word address and bit, or both are words with equal memory and word
address. A corrected record therefore never hits a word entry, and an
uncorrectable record never hits a cell entry of its word, so a word entry and
cell entries inside that word can be live together.

A location lies inside another when every bit of the first belongs to the
second. A cell or a word lies inside the local row and the global row of its
row, a cell lies inside the column of its bit (a word does not), and every
location of a memory except a global row lies inside that memory's memory
location. A local row lies inside the global row of its group and row.

The table
~~~~~~~~~

Each of the 8 entries holds a state, a kind, a location and a count.

.. list-table::
   :header-rows: 1

   * - State
     - Name
     - Meaning
   * - 0
     - free
     - Holds nothing
   * - 1
     - counting
     - A cell or word that has failed fewer times than the threshold
   * - 2
     - confirmed
     - A cell or word that a run-time repair must take
   * - 3
     - in repair
     - A confirmed entry that the run-time repair in progress feeds to the
       analysis
   * - 4
     - scrub pending
     - What a new spare replaced, kept until the home node has scrubbed it
   * - 5
     - unrepairable
     - A memory that a run-time repair could not repair

An entry is in a repair while a run-time repair of the test group of its
memory is in progress, whatever its state.

The count of an entry is 4 bits wide and saturates at 15. A record that makes
an entry sets its count to 1, and every record that hits it or that it absorbs
adds one, so a count of 15 stays at 15. A scrub-pending or unrepairable entry
starts at 0 and counts the records that it absorbs.

A counting entry is confirmed when a record makes it or hits it and its new
count is at least ``ECC_CTRL.THRESHOLD`` (1 to 15, reset value 2). With a
threshold of 1 a corrected record confirms its entry at once. A record that
makes a word entry confirms it at once whatever the threshold, because an
uncorrectable error stands for a must-repair word line. The threshold is
compared only then, so a counting entry whose count is already at or above a
lowered threshold is confirmed at its next hit, and a raised threshold never
returns a confirmed entry to counting.

Each live entry has a touch time: the cycle in which a record made it, or
last hit it while it was counting. A hit on a confirmed entry does not touch
it, so the touch times of the confirmed entries are the times at which they
were confirmed. Only one record reaches the table per cycle, so no two
entries ever have the same touch time. The least recently hit entry is the
one with the earliest touch time, and the oldest confirmed entry is the
confirmed entry with the earliest touch time.

Records
~~~~~~~

A record taken at a rising edge reaches the table in the cycle that follows,
and the table, the counts and the interrupt causes show its effect from the
next rising edge. The record is handled by the first rule of this list that
applies to it.

1. ``ready_o`` was low at the edge that took it. It is dropped.
2. ``ECC_CTRL.LOG_EN`` is 0. It is dropped.
3. It is out of range: a memory above 47, a word address bit set above the
   memory's address width (bits 10:9 of a data buffer, 10:8 of a tracker), or
   for a corrected record a bit at or above the memory's logical bits (80,
   144 or 96). It is dropped.
4. Its memory belongs to the test group of a run-time repair in progress. It
   is dropped.
5. It lies inside the location of a scrub-pending or unrepairable entry. It
   is absorbed, and the count of the lowest-indexed such entry rises.
6. It names the same location as a counting, confirmed or in-repair entry. It
   hits that entry, whose count rises. A hit on a counting entry touches it
   and may confirm it.
7. An entry is free. The lowest-indexed free entry takes the record as a new
   counting entry (or confirmed entry, as above) with count 1, and is
   touched.
8. A counting entry that is not in a repair exists. The least recently hit of
   those is replaced: its old location is forgotten and it takes the record
   as in rule 7.
9. Otherwise it is dropped, and ``IRQ_STATUS.ECC_FULL`` is set.

The threshold and ``LOG_EN`` that apply are the ``ECC_CTRL`` values of the
cycle in which the record reaches the table, so a control write whose access
phase ends at the edge that takes a record already applies to it. Every taken
record counts in ``ECC_COUNT0.TAKEN`` and every dropped one in
``ECC_COUNT0.DROPPED``. ``ECC_COUNT1.CONFIRMED`` counts the entries that
records confirm, and ``IRQ_STATUS.ECC_CONFIRMED`` is set with each.

Scrub pending and unrepairable
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When a run-time repair enables a spare, the lowest-indexed in-repair entry
whose location lies inside what the spare replaces becomes scrub pending.
Its location becomes that of the spare and its count restarts at 0.

.. list-table::
   :header-rows: 1

   * - Spare
     - Location of the entry
     - ``MEM``
     - ``ADDR``
     - ``BIT``
   * - Local row at row r of memory m
     - local row
     - m
     - 4r
     - 0
   * - Global row at row r of tag group g
     - global row
     - 4g
     - 4r
     - 0
   * - Local column at bit b of memory m
     - column
     - m
     - 0
     - b
   * - Common column at bit b for block k of tag group g
     - column
     - 4g + k
     - 0
     - b

Every other entry whose location lies inside the spare's location is freed
at the same edge, in every state but free. These are the cell and word
entries of that row or bit, the scrub-pending entries of the same location,
and the scrub-pending local rows of the group's row for a global row. A spare
whose location holds no in-repair entry makes no scrub-pending entry and
still frees the entries inside it.

A scrub-pending entry absorbs every record that lies inside it. The migration
copies stored bits without correction, so an error that it copied into the
spare is reported again until the home node scrubs the location, and
absorbing it keeps it from being confirmed again and taking a second spare.
Software reads the location through ``ECC_ENTRY0`` and ``ECC_ENTRY1``, has the
home node write every word of it back corrected, and then frees the entry
with ``ECC_CMD.RELEASE``.

When a run-time repair finds memory m unrepairable, the lowest-indexed
in-repair entry of m becomes unrepairable, with the memory location of m
(``MEM`` m, ``ADDR`` 0, ``BIT`` 0) and count 0. Every other entry whose
location lies inside memory m is freed at the same edge, which leaves only a
scrub-pending global row of its group, since that also covers the other
blocks. The entry absorbs every later record of m, so a memory without spares
never fills the table. The memory is not repaired again until software frees
the entry with ``ECC_CMD.UNBLOCK``. An unrepairable memory with no in-repair
entry gets no entry, and its entries stay as they are.

Run-time repair
~~~~~~~~~~~~~~~

A run-time repair is due when ``ready_o`` is high, no run-time repair is in
progress, a confirmed entry exists, and either ``ECC_CTRL.AUTO`` is 1 with
``ECC_STATUS.HELD`` at 0 or a repair command is pending
(``ECC_STATUS.PENDING``). A due repair is granted in the first cycle in which
nothing else owns the lanes, the repair bus or the quiesce handshake:

* ``STATUS.BUSY`` is low, so no run, self-test, in-system test or dump is in
  progress;
* no repair-record write or query is in flight (``REP_STATUS.BUSY`` low);
* no chain operation runs and the fuse controller is idle;
* ``CTRL.SWQ`` is low and the synchronized quiesce acknowledge is low;
* no ``CMD.START``, ``IST_CTRL.START``, ``DUMP_CTRL.START``, ``CHAIN_CTRL``,
  ``REP_WR``, ``REP_SEL`` or ``FUSE_CTRL.PROGRAM`` write is accepted in that
  cycle.

Until then it waits, and ``ECC_STATUS.DUE`` is set. The repair starts in the
cycle after the grant if it is still due and the first four conditions still
hold. Otherwise it is not started and waits for the next grant. In the cycle
after the grant ``STATUS.BUSY`` is already high and ``STATUS.OPEN`` low, so
every start-type write in it is refused. The grant is registered because the
bus access decode would otherwise sit in front of the table's update. At the
start the repair takes the test group of the oldest confirmed entry, every confirmed entry of
the group's four memories goes into the repair, and a pending repair command
is cleared. From the start to the end ``ECC_STATUS.BUSY`` is high, and from
the cycle after the grant to the end ``STATUS.BUSY`` is high and
``STATUS.OPEN`` is low. The repair runs the group in one lane
through the scheduler in these steps, which ``ECC_STATUS.STEP`` shows.

1. Quiesce (``STEP`` 2). ``quiesce_req_o`` rises in the cycle after the start,
   and the repair waits for the synchronized acknowledge. If it is not seen
   within 4,096 cycles of the first cycle of the request, the request falls
   exactly 4,096 cycles after it rose and the repair is abandoned.
2. Report (``STEP`` 3). The lane clears its analyzer slots, and the four
   collars report their spare state over the record path, as before a March.
3. Spare test (``STEP`` 3). Unused spare rows are tested by direct access with
   March C- on the solid background in fast-row order, since they hold no
   data. Unused spare column slots are tested by read-and-write-back sweeps
   over every word: each word is read through the steering and written back
   as it was read, with the unused slots taking the test background, so the
   logical bits keep their values. Only unused spares are compared. Any
   failure of an unused spare makes it defective, so a spare that production
   test found defective (defects are not kept in the fuses), or that has
   failed since, is never allocated. This is stricter than a test pass, which
   may use a spare row with a failing bit when a spare column covers that
   bit, or excuse a slot failure on a must-repair row. The
   migration copies each spare's words one spare after the other, so such a
   pair would copy the failing bit.
4. Log records (``STEP`` 4). Every in-repair entry is fed into the lane's
   record path as one failure record of a logical row: the row and column
   select of its word address and, for a cell, ``lo`` and ``hi`` both its bit,
   or for a word the ``multi`` flag, which makes the row must-repair. The
   whole group is in the analysis, so the global rows of a tag group are
   available.
5. Analysis (``STEP`` 4). The lane allocates as after a March, under the same
   deadline (``GroupCap``, 2,000 cycles, counted from the last log record). A
   location on a spare in use gets a spare of higher priority by the re-repair
   rule. An analysis that reaches the deadline makes every memory with a
   record unrepairable.
6. Repair and migration (``STEP`` 5). For each new spare of a repairable
   memory the repair record is sent on the bus, which enables the spare with
   its fused flag clear, and then the words that the spare replaces are
   migrated in the memories that get the spare: the four words of a local
   row, the four words of a global row in each of the four blocks, and every
   word of the memory for a column. Each word is read with the new spare left
   out of the read steering and written back through the full steering, so
   the spare receives the stored value, two cycles a word. The next spare
   follows.
7. Release. ``quiesce_req_o`` falls, the rest of the outcome is applied to
   the table and the counts, the repair ends and the interrupt reports it.

The outcome is applied as follows. Each new spare makes its scrub-pending
entry, as above, and raises ``ECC_MEM.SPARES`` at the edge at which the
sequence sends it in step 6, so software that reads the table during the
migration already sees the spares sent so far. At the end, each memory found
unrepairable makes its unrepairable entry, and every entry still in the
in-repair state is then freed. ``ECC_COUNT1.REPAIRS`` counts run-time repairs that end
with an outcome, ``ECC_COUNT1.UNREP`` the memories that they find
unrepairable, and ``ECC_MEM.SPARES`` of each memory the spares that run-time
repairs enabled to serve it, a global row counting in each of the four
blocks. ``IRQ_STATUS.ECC_DONE`` is set at the end, and
``IRQ_STATUS.ECC_UNREP`` as well when a memory was found unrepairable. A
memory that is unrepairable gets no new spare.

A run-time repair changes no per-memory status, done or fail summary,
``STATUS.STOPPED`` or ``IRQ_STATUS.DONE``, which keep the results of the last
run. Its spares have their fused flags clear, so ``FUSE_CTRL.PROGRAM`` appends
them as a new insertion and the next power-up restores them. A later
insertion only adds records for free spares, so it never drops an earlier
repair.

A tag-group repair holds quiesce for about 12,000 cycles of spare test and up
to about 4,100 cycles for each column it migrates (30 to 45 us at 400 MHz).
The migration copies the stored bits as read, without correction, so after a
repair every logical word of the group reads as before the repair except at
faulty cells that read wrong while it was copied. The home node's ECC
corrects those, and its scrub rewrites them.

A repair that ends without an outcome is abandoned. That happens on a quiesce
time-out, and on ``CMD.STOP`` or a falling acknowledge before the first repair
record of step 6 is sent (see Requests that meet). No spare is enabled, every
in-repair entry returns to confirmed with its touch time, ``ECC_STATUS.HELD``
is set and ``IRQ_STATUS.ECC_ABANDONED`` is set. While ``HELD`` is set,
automatic repair does not start, so a home node that never acknowledges is
not asked again and again. ``ECC_CMD.REPAIR`` and ``ECC_CMD.CLEAR`` clear
it.

Software interface
~~~~~~~~~~~~~~~~~~

The offsets of these registers are listed in ``doc/registers.rst``. Every
field below is given with its access and reset value.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - ``ECC_CTRL``
     - 0
     - ``LOG_EN``
     - rw
     - 1
     - Records are logged. With 0 every record is dropped
   * -
     - 1
     - ``AUTO``
     - rw
     - 0
     - A confirmed entry starts a run-time repair without a command
   * -
     - 11:8
     - ``THRESHOLD``
     - rw
     - 2
     - Hits that confirm a cell, 1 to 15. A write of 0 is refused
   * - ``ECC_CMD``
     - 0
     - ``REPAIR``
     - w1
     - 0
     - Start one run-time repair of the oldest confirmed entry's group
   * -
     - 1
     - ``CLEAR``
     - w1
     - 0
     - Clear the log
   * -
     - 2
     - ``RELEASE``
     - w1
     - 0
     - Free entry ``INDEX`` if it is scrub pending
   * -
     - 3
     - ``UNBLOCK``
     - w1
     - 0
     - Free entry ``INDEX`` if it is unrepairable
   * -
     - 10:8
     - ``INDEX``
     - w
     - 0
     - Entry of ``RELEASE`` and ``UNBLOCK``
   * - ``ECC_STATUS``
     - 0
     - ``BUSY``
     - ro
     - 0
     - A run-time repair is in progress
   * -
     - 1
     - ``DUE``
     - ro
     - 0
     - A run-time repair is due and waits to start
   * -
     - 2
     - ``HELD``
     - ro
     - 0
     - The last run-time repair was abandoned, automatic repair waits
   * -
     - 3
     - ``PENDING``
     - ro
     - 0
     - A repair command waits for its repair to start
   * -
     - 6:4
     - ``STEP``
     - ro
     - 0
     - 0 idle, 1 due and waiting, 2 quiesce, 3 report and spare test, 4 log
       records and analysis, 5 repair and migration
   * -
     - 11:8
     - ``GROUP``
     - ro
     - 0
     - Test group of the repair in progress, else of the oldest confirmed
       entry, else 0
   * - ``ECC_COUNT0``
     - 15:0
     - ``TAKEN``
     - ro
     - 0
     - Records taken, saturating at 65,535
   * -
     - 31:16
     - ``DROPPED``
     - ro
     - 0
     - Records dropped, saturating at 65,535
   * - ``ECC_COUNT1``
     - 7:0
     - ``CONFIRMED``
     - ro
     - 0
     - Entries confirmed by records, saturating at 255
   * -
     - 15:8
     - ``REPAIRS``
     - ro
     - 0
     - Run-time repairs ended with an outcome, saturating at 255
   * -
     - 23:16
     - ``UNREP``
     - ro
     - 0
     - Memories found unrepairable by run-time repairs, saturating at 255
   * - ``ECC_SEL``
     - 2:0
     - ``INDEX``
     - rw
     - 0
     - Entry shown in ``ECC_ENTRY0`` and ``ECC_ENTRY1``
   * - ``ECC_ENTRY0``
     - 2:0
     - ``STATE``
     - ro
     - 0
     - State of the entry, 0 to 5
   * -
     - 6:4
     - ``KIND``
     - ro
     - 0
     - Kind of its location, 0 to 5
   * -
     - 11:8
     - ``COUNT``
     - ro
     - 0
     - Its count
   * -
     - 21:16
     - ``MEM``
     - ro
     - 0
     - Memory of its location (the group's first memory for a global row)
   * - ``ECC_ENTRY1``
     - 10:0
     - ``ADDR``
     - ro
     - 0
     - Word address of a cell or word, 4 x row of a row, 0 otherwise
   * -
     - 23:16
     - ``BIT``
     - ro
     - 0
     - Bit of a cell or column, 0 otherwise
   * - ``ECC_MEM``
     - 2:0
     - ``SPARES``
     - ro
     - 0
     - Spares that run-time repairs enabled for memory ``MEM_SEL.INDEX``,
       saturating at 7
   * - ``IRQ_STATUS``
     - 4
     - ``ECC_CONFIRMED``
     - rw1c
     - 0
     - A record confirmed an entry
   * -
     - 5
     - ``ECC_FULL``
     - rw1c
     - 0
     - A record was dropped because no entry could take it (rule 9)
   * -
     - 6
     - ``ECC_DONE``
     - rw1c
     - 0
     - A run-time repair ended with an outcome
   * -
     - 7
     - ``ECC_UNREP``
     - rw1c
     - 0
     - A run-time repair found a memory unrepairable
   * -
     - 8
     - ``ECC_ABANDONED``
     - rw1c
     - 0
     - A run-time repair was abandoned
   * - ``IRQ_ENABLE``
     - 8:0
     - ``EN``
     - rw
     - 0
     - Enable per cause, bits 4 to 8 for the causes above
   * - ``FEATURE``
     - 7
     - ``ECC``
     - ro
     - param
     - ``HasEccLog``, the ECC log and run-time repair are built

A free entry reads zero in every field of ``ECC_ENTRY0`` and ``ECC_ENTRY1``.
A word entry reads ``BIT`` 0. The location fields of a cell or word entry are
those of the record that made it.

An ``ECC_CMD`` write with more than one command bit set is refused with
``pslverr_o``. A write with none changes nothing. ``ECC_CMD`` reads zero. The
commands are never refused for a run-time repair in progress, and each acts
in the cycle after the access phase of its write, before a record that
reaches the table in that cycle.

* ``REPAIR`` clears ``HELD``. If a confirmed entry that is not in a repair
  exists, it also sets ``PENDING``, so a repair is due until it starts. It
  starts one repair, whatever ``AUTO`` holds, and otherwise has no effect.
* ``CLEAR`` frees every entry that is not in a repair, zeroes ``TAKEN``,
  ``DROPPED`` and ``CONFIRMED``, and clears ``PENDING`` and ``HELD``.
  ``REPAIRS``, ``UNREP`` and ``ECC_MEM`` keep their counts.
* ``RELEASE`` frees entry ``INDEX`` when it is scrub pending, and otherwise
  has no effect.
* ``UNBLOCK`` frees entry ``INDEX`` when it is unrepairable, and otherwise
  has no effect.

Requests that meet the ECC log
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Within one cycle the events act in this order: the start of a run-time repair,
the command, the record that reaches the table, and the repair's outcome (a
spare marked or the end). The start and the outcome only touch entries of the
group under repair, and the record never does, so the last two never meet on
one entry.

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - A record for a memory of the group under repair, in any step
     - Dropped and counted in ``DROPPED``
   * - A record that reaches the table in the cycle a repair starts
     - Judged as during the repair: dropped if its memory is in the group,
       and no entry of the group can be replaced for it
   * - A record in the cycle in which a repair marks or frees entries
     - The record acts on the table as it stood before. An entry freed in
       that cycle is free from the next edge on
   * - ``ECC_CMD.CLEAR`` and a record
     - The counts are zeroed and the entries freed first, then the record is
       taken into the empty table and counted in ``TAKEN`` (and in
       ``CONFIRMED`` if it confirms)
   * - ``ECC_CMD.REPAIR`` and a record that confirms an entry
     - The command does not see that confirmation. With no other confirmed
       entry it sets no ``PENDING``. The confirmation is counted
   * - ``ECC_CMD.RELEASE`` or ``UNBLOCK`` and a record inside that entry
     - The entry is freed first, so the record is not absorbed and is
       handled by rules 6 to 9, which may give it the freed entry
   * - An ``ECC_CTRL`` write and a record taken at the end of its access
       phase
     - The record uses the new ``LOG_EN`` and ``THRESHOLD``
   * - A repair start and ``ECC_CMD.CLEAR`` in one cycle
     - The start takes the group's confirmed entries first, and the clear
       keeps them, since they are in the repair
   * - A repair start and ``ECC_CMD.REPAIR`` in one cycle
     - The start clears ``PENDING`` first, and the command sets it again only
       if a confirmed entry outside the group remains
   * - ``CMD.START``, ``IST_CTRL.START``, ``DUMP_CTRL.START``, ``CHAIN_CTRL``,
       ``REP_WR``, ``REP_SEL``, ``FUSE_CTRL.PROGRAM`` or ``UC_DATA`` during a
       run-time repair
     - Refused with ``pslverr_o`` by the existing rules, since ``STATUS.BUSY``
       is high and ``STATUS.OPEN`` low. A refused program command sets
       ``FUSE_STATUS.REFUSED``. The repair goes on
   * - A run-time repair due while a run, self-test, in-system test, dump,
       record, chain operation or fuse operation is busy, ``CTRL.SWQ`` is set
       or the acknowledge is high
     - It waits with ``STEP`` 1 and starts in the first cycle in which all of
       them are clear
   * - One of the start commands above accepted in the cycle in which a due
       repair would be granted
     - The command wins and the repair waits
   * - One of the start commands above in the cycle after the grant
     - Refused with ``pslverr_o``, since ``STATUS.BUSY`` is high. The repair
       starts
   * - ``ECC_CTRL.AUTO`` cleared or ``CTRL.SWQ`` set by a write in the cycle
       of the grant
     - The repair does not start. ``STATUS.BUSY`` is high for the one cycle
       after the grant
   * - ``CMD.STOP`` while a repair is due and has not been granted
     - Ignored as a stop while idle, and the repair stays due
   * - ``CMD.STOP`` in the cycle after the grant
     - Taken as a stop, which the repair sees in its first cycle of step 1,
       so it is abandoned
   * - ``CMD.STOP`` in step 1 (quiesce)
     - Abandoned, ``quiesce_req_o`` falls in the next cycle
   * - ``CMD.STOP`` and the acknowledge seen in the same cycle of step 1
     - The stop wins and the repair is abandoned
   * - The acknowledge seen in the last cycle before the time-out
     - The acknowledge wins and the repair goes on
   * - ``CMD.STOP`` or a falling acknowledge in steps 2 and 3 (report and
       spare test)
     - The spare test ends at the next element boundary, whose read and
       write-back pairs are complete, and the repair is abandoned. Every word
       keeps its data
   * - ``CMD.STOP`` or a falling acknowledge in steps 4 and 5 (log records and
       analysis)
     - The analysis runs to its end, and the repair is then abandoned before
       any repair record is sent
   * - ``CMD.STOP`` in step 6 (repair and migration)
     - No effect. The repair completes with its outcome, because an enabled
       spare must receive its data
   * - A falling acknowledge in step 6
     - The repair completes with its outcome. The home node has broken the
       handshake, and a word that it writes to the group while the request
       is high may be overwritten by the migration
   * - Core reset in any step, or while a repair is due
     - The repair ends with the rest of the core state, and ``quiesce_req_o``
       falls as the reset is asserted (see below)
   * - TAP reset in any step
     - No effect on the repair. An ``ECC_CMD`` or ``ECC_CTRL`` write over the
       TAP follows the rules of Resets
   * - A record in the first cycle after a core reset ends
     - Not taken while ``ecc_ready_o`` is low, then taken and dropped while
       ``ready_o`` is low
   * - A record in the first cycle after a TAP reset ends
     - Handled as any record

A core reset clears the table, every count, ``ECC_MEM``, ``PENDING`` and
``HELD``, and returns ``ECC_CTRL`` to its reset values. The log table is
volatile. The soft repairs of a run-time repair that were not programmed are
gone as after any core reset, the fuses are broadcast again, and the array
contents are kept. A TAP reset does not touch the log.

Build option
~~~~~~~~~~~~

The top-level parameter ``HasEccLog`` (default 1) builds the ECC log and the
run-time repair, and ``FEATURE.ECC`` reports it. With ``HasEccLog`` at 0,
``ecc_ready_o`` is low in core reset and high outside it, every record is
taken and discarded without being counted, no run-time repair ever starts,
``ECC_CTRL`` and ``ECC_CMD`` writes are refused with ``pslverr_o``, every other
ECC register and the five ECC causes of ``IRQ_STATUS`` read zero, and the
home node never stalls on the port.

Vmin sweep
----------

The registers of this section are ``VMIN_CTRL``, ``VMIN_STATUS`` and
``VMIN_LOG`` at offsets 0x100 to 0x108 of the register map,
``doc/registers.rst``, with the interrupt cause ``IRQ_STATUS.VMIN_DONE`` and
the build option in ``FEATURE.VMIN``.

A Vmin sweep finds, for every enabled memory, the lowest supply level at which
it still passes a March. The supply belongs to a regulator outside the block.
The sweep asks the regulator for one level after another, from a first level
down towards a last level, runs one test-only March on the memories at each
level and keeps a log of each memory's lowest passing level. It is meant for
characterization on the tester or on a quiesced home node, and it never
changes a repair register.

Regulator port
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``supply_req_o``
     - out
     - 1
     - Level request, low in core reset
   * - ``supply_level_o``
     - out
     - 6
     - Requested level code, a higher code meaning a higher voltage. Valid
       while ``supply_req_o`` is high
   * - ``supply_ack_i``
     - in
     - 1
     - The supply has settled at the requested level. Asynchronous to
       ``clk_i``

The handshake is four-phase, and a low request with a low acknowledge always
means a nominal supply:

- The regulator samples ``supply_level_o`` when ``supply_req_o`` rises and
  ignores it at every other time. We hold the code stable while the request
  is high. A core reset can change the code, but it drops the request first.
- The regulator raises ``supply_ack_i`` once the supply has settled at the
  requested level and holds it while the request is high.
- After the request falls, the regulator returns the supply to nominal and
  drops the acknowledge once it is there.
- A request can fall before its acknowledge has risen (a withdrawn request).
  A regulator that has already left nominal then raises the acknowledge
  within its response bound of 16 core cycles after the fall and drops it at
  nominal. A regulator that never left nominal leaves the acknowledge low.

``supply_level_o`` takes a new code in the same cycle as ``supply_req_o``
rises, so the regulator must sample the code after its own synchronizer has
seen the rise, never on the request's edge itself.

The acknowledge passes through a two-flop synchronizer whose flops reset to
one, so after a core reset it reads high until two edges have sampled the
port.

The supply is nominal when ``supply_req_o`` is low, the synchronized
acknowledge is low, and at least 19 core cycles (the response bound, the
synchronizer and one cycle of margin) have passed since the request last
fell or since the core reset was released. ``VMIN_STATUS.NOMINAL`` shows this
status. A request rises only while the supply is nominal.

Settings and start
~~~~~~~~~~~~~~~~~~

``VMIN_CTRL`` holds the first level ``FIRST``, the last level ``LAST``, the
step ``STEP`` and the settle time-out exponent ``TIMEOUT``, and its bit
``START`` starts a sweep with the settings of the same write. A write is
checked and takes effect as a whole. It is refused with ``pslverr_o`` and
changes nothing when:

- ``STEP`` is 0, or ``TIMEOUT`` is outside 5 to 25 (the shortest time-out must
  leave room for the 19-cycle wait of step 4);
- ``LAST`` is above ``FIRST``;
- a sweep is in progress (``VMIN_STATUS.BUSY``);
- ``START`` is set and ``STATUS.OPEN`` is low, or the supply is not nominal;
- the build has no sweep.

So ``START`` is accepted under the conditions of ``CMD.START`` and only while
the supply is nominal. ``VMIN_STATUS.BUSY`` reads 1 from the access after the
accepted write until the sweep ends, whatever its outcome, and
``STATUS.BUSY`` is high over the same time. From that same access on,
``VMIN_STATUS.OUTCOME`` and ``VMIN_STATUS.COUNT`` read 0 and every
``VMIN_LOG`` entry reads not run, also in the first cycle after the write,
where an access from the other bus can meet the start.

The run of each level uses ``ALGO``, ``RUNOPT`` and ``RETENTION`` as they
stand when that run starts, and ``BUDGET`` at every group launch as any run
does. ``CTRL.MODE`` and ``CTRL.PASSES`` are not used. ``MEM_EN0`` and
``MEM_EN1`` writes are refused while a sweep is in progress, so the memories
of the sweep are those of ``MEM_EN`` at its start.

Sweep
~~~~~

The sweep visits the levels ``FIRST``, ``FIRST - STEP``, ``FIRST - 2 STEP``
and so on, while the level is not below ``LAST``. The next level is computed
with a borrow, and a borrow ends the sweep, so a 6-bit code never wraps to a
high level. With ``FIRST`` = 5, ``LAST`` = 0 and ``STEP`` = 2 the levels are
5, 3 and 1. With ``STEP`` larger than ``FIRST - LAST`` only ``FIRST`` is run,
as it is when ``FIRST`` equals ``LAST``.

A memory is in the sweep while it is enabled in ``MEM_EN`` and has not failed
at a committed level. A sweep that starts with no memory enabled requests no
level, leaves ``VMIN_STATUS.LEVEL`` as it was and ends at once with the done
outcome. Otherwise each level runs these
steps, which ``VMIN_STATUS.STEP`` shows:

1. Request and settle (``STEP`` 1). ``supply_level_o`` takes the level and
   ``supply_req_o`` rises. The step ends when the synchronized acknowledge
   reads high. If 2^``TIMEOUT`` core cycles pass from the rise of the request
   without that, the request is withdrawn and the sweep ends with the
   time-out outcome after step 4.
2. Level run (``STEP`` 2). In the next cycle a run starts through the
   scheduler's start multiplexer on the memories in the sweep, in test-only
   mode over the logical space, as a retest covers it: the normal rows and the
   logical bits through the steering in place, with no spare report and no
   compare of unused spare rows or spare column slots. A weak cell in a spare
   that serves nothing therefore never sets a memory's level, a weak cell in a
   spare in use is tested as the row or bit it serves, and a weak cell in a
   normal row or bit that a spare replaces is not seen. No repair record is
   sent and no repair register is written. The run clears ``MEM_STATUS``,
   ``DONE`` and ``FAIL`` at its start like any run, leaves each memory of the
   run in pass or fail, sets ``IRQ_STATUS.DONE`` at its end and shows in
   ``STATUS.STOPPED``. The step ends with the run.
3. Commit wait (``STEP`` 3). A level run ends two cycles after the finish of
   its last group. After a run that ended normally the sweep waits two
   cycles, the synchronizer's depth, and commits the level in the second
   cycle if the synchronized acknowledge has been high in every cycle of
   steps 2 and 3. The commit writes the log from ``DONE`` and ``FAIL``, which
   hold until the next run starts, and counts the level in
   ``VMIN_STATUS.COUNT``.
4. Return to nominal (``STEP`` 4). ``supply_req_o`` falls. The step ends when
   the supply is nominal again. If 2^``TIMEOUT`` core cycles pass from the
   fall without that, the sweep ends at once with the time-out outcome.

After step 4 the sweep goes on with the next level, or it ends. It ends with
the done outcome after the last level, and after a level at which every memory
still in the sweep failed. A sweep that ends sets ``VMIN_STATUS.OUTCOME``,
drops ``VMIN_STATUS.BUSY`` and sets ``IRQ_STATUS.VMIN_DONE``. Afterwards
``MEM_STATUS``, ``DONE`` and ``FAIL`` show the last level's run, and
``VMIN_STATUS.LEVEL`` the last level requested.

Log
~~~

The log keeps one entry per memory, read in ``VMIN_LOG`` for the memory at
``MEM_SEL`` as ``MEM_STATUS`` is. An accepted start and a core reset clear
every entry to not run.

.. list-table::
   :header-rows: 1

   * - ``STATE``
     - Meaning
     - ``LEVEL``
   * - 0, not run
     - Not in ``MEM_EN``, or the sweep ended before its first level was
       committed
     - 0
   * - 1, passed
     - Passed every committed level
     - The lowest committed level
   * - 2, failed
     - Passed at least one level and failed at the next committed level, and
       was left out of the later levels
     - The lowest passing level
   * - 3, failed at the first level
     - Failed at the first level
     - The first level

At a commit, every memory in the sweep that passed (done and not failing)
takes state 1 and the level. A memory in the sweep that failed moves from
state 1 to 2 and keeps its level, or from state 0 to 3 and takes the level.
Entries of memories outside the sweep do not change. A level that is not
committed is never logged, and a committed level is never taken back.

Stop, supply loss and time-out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Event
     - Step
     - Outcome
   * - ``CMD.STOP`` (APB or TAP)
     - 1
     - The request falls at once, step 4 follows and the sweep ends stopped
   * - ``CMD.STOP``
     - 2
     - The run stops at the next element boundary as ``CMD.STOP`` stops any
       run, the level is discarded, step 4 follows and the sweep ends stopped
   * - ``CMD.STOP``
     - 3, up to and including the commit cycle
     - The level is discarded, step 4 follows and the sweep ends stopped
   * - ``CMD.STOP``
     - 4, after a commit
     - The committed level stays, step 4 completes and the sweep ends stopped
       instead of going on
   * - Synchronized acknowledge low
     - 2 or 3
     - The supply is no longer known. The run stops as on ``CMD.STOP``, the
       level is discarded, step 4 follows and the sweep ends with supply lost
   * - No acknowledge within 2^``TIMEOUT`` cycles of the rise
     - 1
     - The request is withdrawn, step 4 follows and the sweep ends with the
       time-out outcome
   * - Supply not nominal within 2^``TIMEOUT`` cycles of the fall
     - 4
     - The sweep ends at once, with the time-out outcome unless an earlier
       stop, supply loss or time-out of the level set it. The supply stays not
       nominal until the acknowledge falls and the wait has passed

The first of these events decides the outcome, and a later one changes it no
more. When several arrive in one cycle, a stop wins over a supply loss and a
time-out. A stop or a supply loss in the first cycle of step 2 starts no run. ``CMD.STOP`` is ignored while no sweep is in progress. A stop counts from the
cycle after its access, so a stop written in the last cycle of a sweep's step 4
finds the sweep ended with the outcome it already had. A stop or a
supply loss in step 2 keeps the sweep busy until the stopped run has ended.

Requests that meet the sweep
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A request that runs a March or copies data could repair or log cells that
fail only below nominal, so it is refused or held while the supply is not
nominal. A request that only moves repair records is not, because software
chooses those records. Every request of the first group is also refused while
a sweep is in progress, because ``STATUS.BUSY`` is high.

.. list-table::
   :header-rows: 1

   * - Request
     - During a sweep
     - No sweep, supply not nominal
   * - ``VMIN_CTRL`` write
     - Refused
     - Settings accepted, a write with ``START`` refused
   * - ``CMD.START``, ``DUMP_CTRL.START``, ``IST_CTRL.START``
     - Refused
     - Refused
   * - Power-on self-test after a core reset
     - Not possible, a core reset ends the sweep
     - Waits until the supply is nominal, and ``ready_o`` waits with it
   * - Run-time repair of the ECC log, due or commanded
     - Waits for the sweep's end
     - Waits until the supply is nominal
   * - ECC log records
     - Taken
     - Taken
   * - ``REP_WR``, ``REP_SEL``, ``CHAIN_CTRL.READ``, ``CHAIN_CTRL.LOAD``
     - Refused, ``STATUS.OPEN`` is low
     - Accepted under their usual conditions
   * - ``FUSE_CTRL.PROGRAM``
     - Refused
     - Accepted under its usual conditions
   * - ``UC_DATA`` write
     - Refused
     - Accepted
   * - ``MEM_EN0``, ``MEM_EN1`` write
     - Refused
     - Accepted
   * - ``BUDGET`` write
     - Accepted, used from the next group launch
     - Accepted
   * - ``CTRL.SWQ`` write
     - Accepted. Software sets it before the start on a running home node
     - Accepted

``ready_o`` does not depend on the sweep, because the block does not own the
home node's supply.

Resets
~~~~~~

A core reset drops ``supply_req_o`` as it is asserted, clears the log, the
sweep state, ``VMIN_STATUS.COUNT`` and the outcome, and loads the
synchronizer with one. The regulator ignores the level code as the reset
changes it, because the code counts only at a rising request. The supply is
not nominal until the synchronized acknowledge reads low and 19 cycles have
passed since the release, so no start, power-on self-test or run-time repair
runs on a supply that is still returning from a low level. A TAP reset does
not touch the sweep, and a TAP access during a sweep is served as an APB
access is.

Build option
~~~~~~~~~~~~

The top-level parameter ``HasVmin`` (default 1) builds the sweep, and
``FEATURE.VMIN`` reports it. With ``HasVmin`` at 0, ``supply_req_o`` is low,
``supply_level_o`` is zero, ``supply_ack_i`` is ignored, the supply is taken as
nominal, ``VMIN_CTRL`` writes are refused, ``VMIN_STATUS``, ``VMIN_LOG`` and
``IRQ_STATUS.VMIN_DONE`` read zero and ``MEM_EN`` writes are never refused for
a sweep.

ROM signature and CAM tests
---------------------------

The registers of this section are ``RC_EN``, ``RC_STATUS``, ``RC_FIRST``,
``RC_COUNT``, ``RC_SIG0`` and ``RC_SIG1`` at offsets 0x110 to 0x124 of the
register map, ``doc/registers.rst``, with the build option in
``FEATURE.ROMCAM``.

The home node also has two read-only tables and four content-addressable
memories. They have no spares and get no repair, so each test ends in pass or
fail, with a signature or a first failing check for diagnosis. Each array sits
behind a collar that holds only a test multiplexer. One unit tests the enabled
arrays one after another as group 12 of a run.

Instances
~~~~~~~~~

The ROMs and CAMs are numbered 0 to 5 in a space of their own, apart from the
48 memory identifiers.

.. list-table::
   :header-rows: 1

   * - Instance
     - Array
     - Size
     - Functional port
   * - 0
     - ROM, protocol table
     - 1,024 words x 64 bits
     - ROM port 0
   * - 1
     - ROM, address map
     - 1,024 words x 64 bits
     - ROM port 1
   * - 2 to 5
     - CAM, request-conflict CAM of the trackers
     - 64 entries x 48 bits, and a valid bit per entry
     - CAM port k for instance 2 + k

Functional ports
~~~~~~~~~~~~~~~~

Each port is a packed array indexed by the ROM port or the CAM port.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``rom_en_i``
     - in
     - 2
     - ROM read enable
   * - ``rom_addr_i``
     - in
     - 2 x 10
     - ROM word address
   * - ``rom_rdata_o``
     - out
     - 2 x 64
     - ROM read data
   * - ``cam_we_i``
     - in
     - 4
     - CAM write enable
   * - ``cam_wentry_i``
     - in
     - 4 x 6
     - Entry written
   * - ``cam_wdata_i``
     - in
     - 4 x 48
     - Data written
   * - ``cam_wvalid_i``
     - in
     - 4
     - Valid bit written
   * - ``cam_search_i``
     - in
     - 4
     - CAM search enable
   * - ``cam_key_i``
     - in
     - 4 x 48
     - Search key
   * - ``cam_match_o``
     - out
     - 4 x 64
     - Match vector, bit e for entry e

Macro behaviour
~~~~~~~~~~~~~~~

The collars add no cycle, so the ports show the timing of the macros, which
the testbench's array models and the C model follow.

* A ROM read with ``rom_en_i`` in cycle t returns the word in cycle t + 1 and
  holds it until the next read (``RomReadLat``).
* A CAM write (enable, entry, data and valid bit) takes effect at the edge
  that ends its cycle.
* A CAM search in cycle t returns the match vector in cycle t + 1 and holds it
  until the next search (``CamSearchLat``). Bit e is set when entry e is
  valid and its 48 data bits equal the key, so an invalid entry never
  matches.
* A search sees every write issued at least one cycle before it
  (``CamWriteSearchGap``). A write in the same cycle as the search is not
  seen.
* The CAM macro also has a read port that only the test uses and that is not
  a top-level port. A read of an entry in cycle t returns {valid, data} in
  cycle t + 1 (``CamReadLat``), and a read in the same cycle as a write of the
  same entry returns the old word.

While an instance is not under test, its functional ports behave exactly as
the macro. This holds while the core is in reset too, since the collar's test
side is selected only by the unit. While an instance is under test, its
functional inputs are ignored, so a write or search of the home node is lost,
and its outputs show what the macro returns to the test. They keep the test's
last read or match vector until the next functional read or search. This
differs from an SRAM, whose read data under test is given in `Ports`_.

Expected signatures
~~~~~~~~~~~~~~~~~~~

The ROM contents are fixed with the mask, so the integrator computes each
signature from the ROM image by the sequence below and sets ``RomSignature``
(see `Parameters`_) with it. The testbench passes the signatures of the
fault-free images, computed by the C model. Left at zero, a ROM fails its test
unless its signature happens to be zero.

Registers
~~~~~~~~~

Bit i of ``RC_EN.EN`` enables instance i. It resets to zero and is sampled
when a run starts, as ``MEM_EN`` is, so a write during a run takes effect at
the next start.

``RC_STATUS`` holds a ``DONE`` and a ``FAIL`` bit for each instance, bit i of
each field for instance i. ``RC_STATUS.BUSY`` is high while group 12 runs, a
cleanup included, and `Group launch`_ gives the cycles in which it rises and
falls.

.. list-table::
   :header-rows: 1

   * - ``DONE``
     - ``FAIL``
     - Status
   * - 0
     - 0
     - Not run: not enabled, not reached, or stopped before a check failed
   * - 1
     - 0
     - Passed
   * - 1
     - 1
     - Failed

``DONE`` clear with ``FAIL`` set is never read.

``RC_FIRST`` holds the first failing check of the run over all instances, and
``VALID`` is set once one has been recorded. ``INST`` is its instance and
``PHASE`` the phase code of the sequences below. The other fields depend on
the phase.

.. list-table::
   :header-rows: 1

   * - ``PHASE``
     - Check
     - ``ELEM``
     - ``INDEX``
     - ``POS``
   * - 0
     - ROM signature
     - 0
     - 0
     - Lowest bit of the signature that differs from ``RomSignature``
   * - 1, 2
     - March read
     - March element of the read, 1 to 5
     - Entry read
     - Lowest differing bit of the 49-bit word, 48 being the valid bit
   * - 3, 4
     - Search of D
     - 0
     - 0
     - Lowest entry whose match bit differs
   * - 3, 4
     - Search of D with bit b inverted
     - 1
     - b
     - Lowest entry whose match bit differs
   * - 5
     - Search of P(e)
     - 0
     - e
     - Lowest entry whose match bit differs
   * - 6
     - Search of zero
     - 0
     - 0
     - Lowest entry whose match bit differs

``RC_COUNT.COUNT`` counts the failing checks of the run, the ROM signature
checks included, and stays at 255 once it gets there. An instance fails when
any of its checks fails, and its status is set when its sequence ends. A CAM
runs its whole sequence whatever it finds.

``RC_SIG1`` and ``RC_SIG0`` hold the high and low halves of the last ROM
signature while ``RC_STATUS.SIG_VALID`` is set, and ``SIG_ROM`` names that
ROM. ``SIG_VALID`` is cleared by a core reset and when a ROM test starts, and
it is set with ``SIG_ROM`` at that ROM's final check, whether the ROM passed
or not. The signature of the last ROM tested therefore stays readable until
the next ROM test starts, through later runs that test no ROM, so software can
check a ROM against an image other than ``RomSignature``. While ``SIG_VALID``
is clear, ``RC_SIG0``, ``RC_SIG1`` and ``SIG_ROM`` read zero.

A run started by ``CMD.START``, by the power-on self-test or by the in-system
test clears ``DONE``, ``FAIL``, ``RC_FIRST`` and ``RC_COUNT`` as it starts,
whatever ``RC_EN`` holds, and leaves the signature and ``SIG_VALID``. The
in-system test clears them when its run starts after the acknowledge, so a
test that ends by time-out or while waiting leaves them as they were. The
runs of a Vmin sweep, of a run-time repair and of a dump never touch them.

Sequences
~~~~~~~~~

The unit tests the enabled instances one at a time in ascending order. An
instance's operations issue one per cycle with no idle cycle between them, and
every read and every search is one check, which compares the whole read word
or match vector with the expected value.

ROM test. The MISR is loaded with all ones when the ROM's test starts. The
unit reads addresses 0, 1 and so on up to 1,023, and then 1,023 down to 0,
which is 2,048 reads, and folds every word d into the MISR in the order read:

.. code-block:: text

   s' = {s[62:0], ^(s & MisrTaps)} ^ d
   MisrTaps = 64'hD800_0000_0000_0000      bits 63, 62, 60 and 59

This is the Fibonacci form of x^64 + x^63 + x^61 + x^60 + 1. After the last
fold the unit compares the MISR with ``RomSignature[i]``, which is the ROM's
only check. The MISR has no reset.

CAM test. Each CAM runs six phases through its write, read and search ports.
The word of an entry is the 49 bits w = {valid, data[47:0]}. Up is entries 0
to 63 and down is 63 to 0.

.. list-table::
   :header-rows: 1

   * - ``PHASE``
     - Phase
     - Operations
     - Checks
   * - 1
     - March C-, solid
     - 640
     - 320
   * - 2
     - March C-, checkerboard
     - 640
     - 320
   * - 3
     - Search, D = 0
     - 113
     - 49
   * - 4
     - Search, D = all ones
     - 113
     - 49
   * - 5
     - One-hot patterns
     - 128
     - 64
   * - 6
     - Invalid
     - 65
     - 1
   * -
     - Total
     - 1,699
     - 803

* Phases 1 and 2 run March C- on the 49-bit words: element 0 up (w B),
  element 1 up (r B, w ~B), element 2 up (r ~B, w B), element 3 down (r B,
  w ~B), element 4 down (r ~B, w B) and element 5 up (r B). The background
  B(e) is zero in phase 1, and in phase 2 bit i of B(e) is (i + e) mod 2 for
  i = 0 to 48, so the valid bit of entry e is e mod 2. A read expects B(e) or
  its complement in all 49 bits.
* Phases 3 and 4 write every entry up with data D and the valid bit set,
  search D and expect all 64 match bits set, and then search D with bit b
  inverted for b = 0 to 47 and expect no match bit set.
* Phase 5 writes entry e with data P(e) and the valid bit set for e = 0 to 63,
  with bit i of P(e) equal to e[i mod 6] xor ((i div 6) mod 2) for i = 0 to
  47. Any two patterns differ in at least 8 bits. It then searches P(e) for
  e = 0 to 63 and expects match bit e alone.
* Phase 6 writes every entry up with data 0 and the valid bit clear, searches
  0 and expects no match bit set. It leaves every entry invalid, so a CAM goes
  back to the home node with no live entry.

An instance issues for as many cycles as it has operations, 2,048 for a ROM
and 1,699 for a CAM. A read or search is checked two cycles after it reaches
the macro, so the last check of an instance comes two cycles after its last
operation.

Group 12 in a run
~~~~~~~~~~~~~~~~~

The scheduler treats the enabled instances as one more test group, group 12,
after the twelve SRAM groups in its ascending order. Once it has launched or
passed over every SRAM group of the run, it launches group 12 if the run's
``RC_EN`` is not zero and one memory fits in the budget left over (floored at
zero), as for any group. Group 12 can therefore run beside the last SRAM
groups. The group counts as one memory of the budget from its launch to its
end and takes no lane. ``CTRL.MODE``, ``CTRL.PASSES``, ``ALGO``, ``RUNOPT``
and ``RETENTION`` do not change it. A run with ``MEM_EN`` zero and ``RC_EN``
not zero is valid and consists of group 12 alone. The run ends,
``STATUS.BUSY`` falls and ``IRQ_STATUS.DONE`` is set when every group has
ended, group 12 included.

.. list-table::
   :header-rows: 1

   * - Run
     - Instances of group 12
   * - ``CMD.START``
     - ``RC_EN``
   * - Power-on self-test
     - all six
   * - In-system test
     - ``RC_EN``
   * - Vmin sweep level, run-time repair, dump
     - none

A failing instance counts as a failing memory in the outcomes of the
self-test and the in-system test, as `Power-on self-test and ready`_ and
`In-system test`_ give. Instances outside the run are never under test and
keep their contents.

A Vmin sweep looks at ``MEM_EN`` alone. A sweep started with ``MEM_EN`` zero
ends at once with the done outcome, whatever ``RC_EN`` holds.

Stop
~~~~

A stop of the run (``CMD.STOP``, or the falling acknowledge of an in-system
test) reaches group 12 as it reaches every group. A stop before the launch of
group 12 means it is never launched, and every instance reads not run. A stop
while the group runs takes effect at the next check boundary. The operation
already in the unit's command register goes out, every read and search already
issued is checked and counted, and no further operation issues. A stopped CAM
then writes all 64 entries, up, with data 0 and the valid bit clear, and the
group ends after these 64 writes. A stopped ROM needs no cleanup and leaves
``SIG_VALID`` clear.

The stopped instance reads failed if one of its checks failed, and not run
otherwise. Instances before it keep their status, and later ones read not
run. An instance whose last operation had already issued is not stopped. It
ends with its status, and a ROM sets ``SIG_VALID``. The run ends as a stopped
run in either case (``STATUS.STOPPED``).

Requests that meet group 12
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - A functional access to an instance under test
     - Ignored. A CAM write is lost, and the outputs show the test's reads
       and match vectors
   * - A functional access to another instance while group 12 runs
     - Served as by the macro
   * - ``RC_EN`` written during a run or a sweep
     - Accepted, used from the next start that passes ``RC_EN``
   * - ``CMD.START``, ``IST_CTRL.START``, ``DUMP_CTRL.START`` or
       ``VMIN_CTRL.START`` while group 12 runs
     - Refused with ``pslverr_o`` by the existing rules, since
       ``STATUS.BUSY`` is high. The group goes on
   * - A run-time repair due while group 12 runs
     - It waits for the end of the run, as for any run
   * - ``BUDGET`` written while group 12 runs
     - Accepted. Group 12 keeps its charge of one memory, and the new budget
       is used from the next group launch
   * - ``CMD.STOP`` and the launch of group 12 in one cycle
     - The stop wins, the group is not launched and every instance reads not
       run
   * - ``CMD.STOP`` when the last operation of an instance is in the command
       register
     - The operation goes out and the instance ends with its status, as if
       not stopped. No later instance starts
   * - ``CMD.STOP`` during a CAM's cleanup, or a second stop
     - No effect. The cleanup completes
   * - A falling acknowledge of an in-system test while group 12 runs
     - Taken as ``CMD.STOP``. The in-system test ends stopped
   * - ``RC_*`` read while group 12 runs
     - The status of the instances that have ended, the first failure and the
       count so far, ``BUSY`` set, and ``SIG_VALID`` clear from the start of
       a ROM test to its final check
   * - Core reset during an instance's test or a CAM's cleanup
     - The group ends with the rest of the core state (see Resets). The CAM
       may hold valid entries, which the home node clears
   * - Vmin sweep start with ``MEM_EN`` zero and ``RC_EN`` not zero
     - The sweep ends at once with the done outcome. Group 12 does not run
       and every ``RC_*`` register keeps its value
   * - ``CMD.START`` with ``MEM_EN`` zero and ``RC_EN`` not zero
     - Accepted, a run of group 12 alone
   * - ``CMD.START`` with ``MEM_EN`` and ``RC_EN`` both zero
     - Accepted. The run tests nothing and ends with ``IRQ_STATUS.DONE``, and
       its clear leaves every instance not run
   * - TAP reset while group 12 runs
     - No effect on the group

Resets
~~~~~~

A core reset ends the sequence at once. It clears ``RC_EN``, ``RC_STATUS``,
``RC_FIRST``, ``RC_COUNT`` and ``SIG_VALID``, and every collar returns to the
functional side. The array contents are kept, so a CAM reset in mid-test or
in its cleanup can hold test patterns with the valid bit set. We expect the
home node to write every CAM entry invalid after each core reset before it
uses the CAM, as it initializes its arrays after any destructive test. A TAP
reset touches nothing of this section.

Build option
~~~~~~~~~~~~

The top-level parameter ``HasRomCam`` (default 1) builds the test unit and
the test side of the collars, and ``FEATURE.ROMCAM`` reports it.
`Build options`_ gives the build without it.
