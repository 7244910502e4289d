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

Every spare has a fused flag beside its enable. It means that the spare's
record is in the fuse store. The bus carries three operations:

* A write enables its spare, as above, and sets the fused flag to the
  ``fused`` bit of the request. Only the fuse controller sends ``fused`` set.
* A query changes nothing. Its answer holds the enable, the fused flag, the
  block and the address of the spare.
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
* a command to a unit that the build leaves out or that is not built yet
  (``FUSE_CTRL``, ``DUMP_CTRL``, ``IST_CTRL``);
* a ``FUSE_CTRL``, ``CHAIN_CTRL`` or ``CHAIN_DATA`` write refused as the Fuse
  store and Repair chain sections say.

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
   * - Fuse program command while a run, a record, a chain operation or the fuse controller is busy
     - Refused with ``pslverr_o``, nothing is written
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
has not acknowledged quiesce), and when it sets both ``READ`` and ``LOAD``. An
accepted command clears ``CHAIN_STATUS.FAILED``. From acceptance to the end of
the operation ``CHAIN_STATUS.BUSY`` is set, the repair bus grants nothing,
and ``repair_loaded_o``, ``STATUS.LOADED`` and ``ready_o`` are low. After an
abandoned load they stay low until the broadcast again is done. Their rise at
the end of the operation sets ``IRQ_STATUS.LOADED`` as at power-up.
``POWERUP_CYCLES`` counts only the broadcast after a reset.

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
store content, and ``POWERUP_CYCLES`` reports the count.

Programming
~~~~~~~~~~~

``FUSE_CTRL.PROGRAM`` appends one insertion holding a record for every spare
that is enabled and not fused. The command is refused with ``pslverr_o``, and
nothing is written, when the build has no fuse programming, before the
power-up broadcast is done, and while a run, a record, a chain operation or
the fuse controller itself is busy. An accepted command clears the error bits
of ``FUSE_STATUS`` and sets ``BUSY`` until it ends.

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

Not yet built
-------------

The TAP, the group allocator, the bitmap dump and the self-test sequencer are
specified here but not built. Their ports are held at idle values. The README
lists these in its known issues.
