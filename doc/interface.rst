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

   * - ``GroupCap``
     - 2000
     - Cycle cap of the tag-group allocation, counted from the end of the
       group's last March element

The minimal build sets ``NumLanes`` to 1 and the three options to 0.

Ports
-----

All core-domain inputs are sampled and all core-domain outputs change on the
rising edge of ``clk_i``. TAP inputs are sampled on the rising edge of
``tck_i`` and ``tdo_o`` changes on its falling edge.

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
     - The home node has stopped, core clock domain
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
memory under test is dropped and its read data is zero. Every value of a
word address names a word, so no functional address is out of range.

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
A stop that arrives during the last element of the program lets the program
end normally.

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
  common column not to that block). A slot failure on a row that goes to a
  spare row, such as a word line failing at every bit, does not count.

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
overriding ``GroupCap``: every allocation of a tag group with at least one
failing block takes more than 64 cycles, so with ``GroupCap`` at 64 or less
every such group without an early verdict ends with its failing blocks
unrepairable and ``EARLY`` clear, nothing of the group is enabled, and a group
without failures still passes. The cap is counted from the start of the
analysis, after the record pipeline has drained.

``MEM_STATUS.NEW_ROWS`` counts the local rows and the global rows enabled by
the run that serve the memory. A global row serves all four blocks of its
group, so it counts in each of them. ``NEW_COLS`` counts the local column and
the common columns enabled for that block. Both saturate at 3.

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
* a command to a unit that the build leaves out or that is not built yet
  (``FUSE_CTRL``, ``CHAIN_CTRL``, ``DUMP_CTRL``, ``IST_CTRL``).

The access is open (``STATUS.OPEN``) when the power-up broadcast is done, no
run and no record is in flight, and the home node is either not yet released
(``ready_o`` low) or has acknowledged quiesce. ``CTRL.SWQ`` drives
``quiesce_req_o`` in every build, so software can take the memories from a
running home node before a start, a record write or a chain operation.

Settings in ``CTRL``, ``ALGO``, ``RUNOPT``, ``RETENTION`` and ``MEM_EN`` are
sampled at start, so writing them during a run changes only the next run.
``BUDGET`` is read at every group launch, so a change in mid-run takes effect
at the next launch. ``CMD.STOP`` while idle is ignored.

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
   * - Budget change in mid-run
     - Accepted, used from the next group launch
   * - Repair-record write for an enabled spare
     - The APB write completes, the bus refuses the record, ``REP_STATUS.REFUSED`` and ``IRQ_STATUS.REFUSED`` are set
   * - Two lanes and the fuse controller request the bus in one cycle
     - One grant per cycle, round robin, each record answered once, order between sources free
   * - Chain request while a run, a record, the fuse controller or another chain operation is busy
     - Refused with ``pslverr_o``
   * - Stop and a group launch in one cycle
     - The stop wins and the group is not launched

Resets
------

A core reset (``rst_ni``) returns every core-domain register to its reset
value: the register block, the scheduler and lanes, the soft-repair registers
and the fuse controller, which reads and broadcasts the fuses again after the
release. Array contents are kept. While the core is in reset ``pready_o`` is
low, functional accesses are dropped and read data is zero. The first access
after the synchronized release is served normally.

A TAP reset (``trst_ni`` or five cycles of ``tms_i`` high) returns the TAP
controller to test-logic-reset and abandons a register access in progress on
the TAP side. The core side finishes the access it has already taken or drops
one it has not, and stays idle and consistent. A TAP access that meets a core
reset completes with the error flag set in its captured data.

Start, repair-record writes and chain operations are refused until the
power-up broadcast is done, so no lane can read spare state that the fuses are
about to change.

Repair chain
------------

The repair chain links every repair register into one shift register: the
collars of memories 0 to 47, then the group repair registers of groups 0 to 7.
A readout (``CHAIN_CTRL.READ``) shifts exactly the chain length and feeds the
output back into the input, so the image is unchanged at the end. A load
(``CHAIN_CTRL.LOAD``) takes a complete image through ``CHAIN_DATA``. While a
chain operation runs it holds the repair bus and ``ready_o`` is low.

A load whose data stops coming, because its requester is reset or because no
word arrives for 4,096 cycles, is abandoned. The chain then shifts a full
image of zeros, the fuse records are broadcast again, ``CHAIN_STATUS.FAILED``
is set, and ``ready_o`` stays low until the broadcast is done. So a load never
holds the bus forever and never leaves a partial image live.

Fuse store
----------

The fuse store is 128 words of 32 bits, and it is append-only. An insertion is
a header (its length in words and the complement of the length), the records
packed by kind and shape, and a trailer with a CRC. At power-up every
insertion whose trailer checks is decoded and broadcast, a header that fails
its complement check is skipped as one word, and an insertion with a bad
trailer is skipped by its length.

Programming writes the header first and reads it back before writing anything
after it. If the header reads back wrong, nothing is written behind it and the
insertion starts again at the next word, which a power-up reaches because it
skips a bad header as one word. The payload and the trailer are written after
a good header and verified at the end. So a fuse that fails to blow in a
header can never leave payload words where a later power-up reads headers.
The append pointer lies past both the last word with any blown bit and the
extent of the last good header.

Not yet built
-------------

The TAP, the fuse controller's decode, broadcast and programming, the repair
chain, the bitmap dump and the self-test sequencer are
specified here but not built. Their ports are held at idle values, and the
power-up sequence reads every fuse word and then sets ``repair_loaded_o`` with
no records broadcast. The README lists these in its known issues.
