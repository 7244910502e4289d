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
  (``FUSE_CTRL``, ``CHAIN_CTRL``, ``DUMP_CTRL``, ``IST_CTRL``);
* a ``DUMP_CTRL`` write while a run is busy, with ``START`` set while the
  access is not open, or with ``INDEX`` above 47;
* an ``IST_CTRL.START`` under the conditions given in `In-system test`_.

The access is open (``STATUS.OPEN``) when the power-up broadcast is done, no
run and no record is in flight, and the home node is either not yet released
(``ready_o`` low) or has acknowledged quiesce. ``CTRL.SWQ`` drives
``quiesce_req_o`` in every build, so software can take the memories from a
running home node before a start, a record write or a chain operation.

Settings in ``CTRL``, ``ALGO``, ``RUNOPT``, ``RETENTION`` and ``MEM_EN`` are
sampled at start, so writing them during a run changes only the next run.
``BUDGET`` is read at every group launch, so a change in mid-run takes effect
at the next launch. ``CMD.STOP`` while idle is ignored.

A run is busy (``STATUS.BUSY``) while a run started by ``CMD.START`` is in
progress, and also while the power-on self-test is pending or running, while
an in-system test is in progress and while a dump runs. The access is not open
while a run is busy, so every kind of start is refused then.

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

A core reset during the self-test, an in-system test or a dump ends it with
the rest of the core state. ``quiesce_req_o`` falls as the reset is asserted,
because both of its sources are reset. After the release ``IST_STATUS`` and
``DUMP_STATUS`` read zero, the dump FIFO is empty, and the soft repairs of the
interrupted sequence are gone. The fuses are broadcast again, and with the
strap set the self-test runs again from the start. The memories keep whatever
the interrupted March last wrote. A TAP reset does not touch these units. A
``DUMP_DATA`` read that the core side has already taken still removes its
word, even if the TAP is reset before the word is captured.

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

Power-on self-test and ready
----------------------------

``ready_o`` tells the home node that it may use the memories. With the strap
low, or in a build without the self-test sequencer, it follows
``repair_loaded_o``. With the strap set, the self-test runs as soon as the
power-up broadcast is done and ``ready_o`` rises when it ends, whatever the
result, and stays high until the next core reset. The
result is in the status registers and the interrupt, which the home node
reads before it trusts a memory.

``selftest_strap_i`` passes through a two-flop synchronizer and is read once,
in the cycle the broadcast ends. It must be held from reset release until
then, and later changes are ignored.

The self-test is one run with fixed settings: March C-, fast-row order without
complement, the solid background only, test, repair and retest mode with 3
repair passes, and every memory enabled. Only the power budget is taken from
``BUDGET``, which is read at every group launch as in any run. Repairs go into
the soft repair registers and are never programmed into the fuses. The
analyzers start from the spares that the broadcast enabled, so a fused repair
is kept and a used spare is replaced only by one of higher priority.

.. list-table::
   :header-rows: 1

   * - Result
     - Where
   * - Per-memory state, repair passes, new spares
     - ``MEM_SEL``, ``MEM_STATUS``
   * - Done and fail summaries of the 48 memories
     - ``DONE0``, ``DONE1``, ``FAIL0``, ``FAIL1``
   * - Self-test finished
     - ``IST_STATUS.SELFTEST_DONE``
   * - A memory ended neither pass nor repaired, or the self-test was stopped
     - ``IST_STATUS.SELFTEST_FAIL``
   * - End of the run, a memory found unrepairable
     - ``IRQ_STATUS.DONE``, ``IRQ_STATUS.UNREP``

``SELFTEST_DONE`` and ``SELFTEST_FAIL`` are set in the cycle ``ready_o``
rises, which is also the first cycle ``IRQ_STATUS.DONE`` reads set, and they
are kept until the next core reset. The run is busy from the cycle the synchronized
strap is seen until the self-test ends, so ``CMD.START``, ``DUMP_CTRL.START``
and ``IST_CTRL.START`` are refused all that time. ``CMD.STOP`` is accepted. It
ends the run at the next element boundary as for any run, and a stop that
comes before the broadcast is done ends the self-test before it starts, with
no memory tested. ``IRQ_STATUS.DONE`` is set in both cases.

In-system test
--------------

The in-system test tests the memories enabled in ``MEM_EN`` while the home
node is running, after taking them from it with the quiesce handshake.
``IST_CTRL.START`` is accepted when the power-up broadcast is done, no run,
record, chain operation or fuse operation is busy, and the acknowledge is low
or ``CTRL.SWQ`` is set. The last condition refuses a start while the home node
is still leaving the quiesce of an earlier test. The quiesce request is not
needed for the start itself, since the test asks for it. The sequence is:

1. The run is busy from the cycle after the accepted write. In the cycle after
   that, ``IST_STATUS.BUSY`` and ``quiesce_req_o`` rise and the outcome bits
   of the previous test are cleared.
2. The test waits for ``quiesce_ack_i``, which is synchronized in two flops.
3. In the cycle the synchronized acknowledge is seen, a run starts with the
   settings of ``ALGO``, ``RUNOPT``, ``RETENTION``, ``CTRL.PASSES``,
   ``BUDGET`` and ``MEM_EN``, in test, repair and retest mode whatever
   ``CTRL.MODE`` holds. The run clears the per-memory status as any start
   does.
4. When the run ends, ``quiesce_req_o`` falls (unless ``CTRL.SWQ`` holds it),
   ``IST_STATUS.BUSY`` falls and the outcome bits are set, all in the same
   cycle.
5. The home node drops the acknowledge after the request falls.

``quiesce_req_o`` is the OR of ``CTRL.SWQ`` and the request of the test. The
home node must hold the acknowledge until the request falls. An acknowledge
that falls while the run is in progress stops the run as ``CMD.STOP`` does.

Repair is incremental. The analyzers load the used spares of every memory
before its March, keep them, and re-repair a row that is already on a spare
only with a spare of higher priority. Memories outside ``MEM_EN`` are not put
in test mode, keep their data and their functional ports, and their repair
registers are not written, so their steering is unchanged. A global row is
allocated only when all four blocks of its tag group are in the run, so a
partial tag group never changes the steering of the blocks left out. The
memories in the run lose their contents, and the home node restores them
after the test.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Cause
     - Memories tested
     - ``IST_STATUS``
   * - Done
     - The run finished every enabled group
     - all enabled
     - ``DONE``, and ``FAIL`` if a memory ended neither pass nor repaired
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
     - the groups finished before the stop
     - ``STOPPED``, and ``FAIL`` if a finished memory ended neither pass nor repaired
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
``HasSelftest``, ``FUSE_PROG`` is ``HasFuseProg`` and ``DUMP`` is ``HasDump``.
A build without a unit behaves as follows.

.. list-table::
   :header-rows: 1

   * - Parameter at 0
     - Seen at the ports and registers
   * - ``HasSelftest``
     - The strap is ignored and ``ready_o`` follows ``repair_loaded_o``.
       ``IST_CTRL`` writes are refused, ``IST_STATUS`` reads zero and
       ``quiesce_req_o`` is ``CTRL.SWQ``.
   * - ``HasFuseProg``
     - ``FUSE_CTRL`` writes are refused. The power-up read and broadcast are
       unchanged.
   * - ``HasDump``
     - ``DUMP_CTRL`` writes are refused, ``DUMP_DATA`` and ``DUMP_STATUS``
       read zero, and the engines are never held.

Every other port, register and behaviour is the same in every build.

Not yet built
-------------

The TAP, the fuse controller's decode, broadcast and programming, the repair
chain and the group allocator are specified here but not built. Their ports are held at idle values, and the
power-up sequence reads every fuse word and then sets ``repair_loaded_o`` with
no records broadcast. The README lists these in its known issues.
