Bitmap sizing
=============

The local analyzer stores failing rows in a 1-D bitmap of D row entries. We
choose D the way "A Low-Cost Built-In Redundancy-Analysis Scheme for
Word-Oriented RAMs With 2-D Redundancy" proposes in its introduction
(contribution 2, the simulation flow that selects the size of the local
bitmap): simulate the repair rate of the bitmap scheme against D over a set of
fault maps, compare it with an exhaustive solver, and take the smallest D that
meets the target. Our target is 98% of the maps that the exhaustive solver
repairs, on every shape, because any lane serves any shape.

The sweep is a standalone C program built on the testbench's fault-map and
allocator model. It is run with::

   make sweep

Fault maps
----------

Each shape gets 10,000 maps at fixed seeds, the same maps that the repair-rate
testbench drives into the analyzer. Map i of shape s has 1 + (i mod 12) faulty
cells and seed 100000 s + i + 1. Faults are clustered with Polya-Eggenberger
urns over word lines and bit lines, the fault model of "A New Built-in
Redundancy Analysis Algorithm Based On Multiple Memory Blocks", section III.

* Every line starts with weight one, and every placed fault adds 0.35 times
  the line count to its own word line and to its own bit line. After n faults
  the next one reuses an earlier fault's word line with probability
  0.35 n / (1 + 0.35 n), and likewise for bit lines.
* A fault that reuses a word line keeps that fault's block and column select
  with probability 0.5, and otherwise takes a random block and column select.
  A fault that reuses a bit line stays in that fault's block.
* Every faulty cell is stuck at 0 or 1 with equal probability.

A map becomes failure records as a lane would see them from March C- with the
solid background over the physical rows. There is one record per failing word
per read element, with the lowest and highest failing bit and the multi flag,
in the element's address order. Maps alternate every 12 between fast-row and
fast-column order, and every 24 between plain and complement order.

Bitmap model
------------

The model applies the rules of the Analysis section of the architecture to
every record in arrival order, with all spares free:

* An entry holds a row and up to three column identifiers, or a must-repair
  mark. A column table holds each failing column with its count of bitmap
  rows that fail in it.
* A row becomes must-repair on a multi record, or when its columns exceed the
  smaller of three and the spare columns left after the must-repair columns.
* A column becomes must-repair when its row count exceeds the spare rows left
  after the must-repair rows. It is then removed from every entry, and an
  entry left with no column is freed.
* A must-repair row keeps its entry and gives up its column counts.
* The rules are applied until nothing changes after each record.
* A record of a new row first counts toward its columns, so a column that it
  pushes past the spare rows is folded before the row asks for an entry.
* A new row that still finds every entry taken, or must-repair counts beyond
  the spares, is an early unrepairable verdict.
* The final search tries every set of at most the free spare rows among the
  remaining entries and accepts it when the other entries' columns fit in the
  free spare columns.

We read the count of failing rows as a count of rows still in the bitmap, so
a row that turns must-repair no longer counts toward its columns. The column
table has 8 entries (``ColTableDepth``). With two spare columns or fewer a
column table overflow only happens on maps that are unrepairable anyway, and
the sweep treats it as unrepairable. With no limit on D the model repairs
exactly the maps that the exhaustive solver repairs, so every loss below
comes from the bitmap depth.

Results
-------

Repair counts out of the maps that the exhaustive solver repairs. Depths 9 to
16 give the same counts as depth 8.

.. list-table:: Tag bank, 2 spare rows, 1 spare column (5,637 repairable maps)
   :header-rows: 1

   * - D
     - Bitmap scheme
     - Exhaustive
     - Rate
   * - 1
     - 1,178
     - 5,637
     - 20.90%
   * - 2
     - 3,592
     - 5,637
     - 63.72%
   * - 3
     - 5,388
     - 5,637
     - 95.58%
   * - 4 to 8
     - 5,637
     - 5,637
     - 100.00%

.. list-table:: Data buffer, 2 spare rows, 2 spare columns (8,284 repairable maps)
   :header-rows: 1

   * - D
     - Bitmap scheme
     - Exhaustive
     - Rate
   * - 1
     - 1,196
     - 8,284
     - 14.44%
   * - 2
     - 3,515
     - 8,284
     - 42.43%
   * - 3
     - 6,422
     - 8,284
     - 77.52%
   * - 4
     - 7,967
     - 8,284
     - 96.17%
   * - 5
     - 8,257
     - 8,284
     - 99.67%
   * - 6 to 8
     - 8,284
     - 8,284
     - 100.00%

.. list-table:: Tracker, 2 spare rows, 2 spare columns (8,304 repairable maps)
   :header-rows: 1

   * - D
     - Bitmap scheme
     - Exhaustive
     - Rate
   * - 1
     - 1,154
     - 8,304
     - 13.90%
   * - 2
     - 3,619
     - 8,304
     - 43.58%
   * - 3
     - 6,509
     - 8,304
     - 78.38%
   * - 4
     - 8,043
     - 8,304
     - 96.86%
   * - 5
     - 8,283
     - 8,304
     - 99.75%
   * - 6 to 8
     - 8,304
     - 8,304
     - 100.00%

Tag groups
----------

A tag group has its own set of 10,000 maps over its four blocks, with 1 to 12
faulty cells per group and seed 300000 + i + 1. The same urns apply over the
group. A fault on a fresh word line goes to a random block, and one that
reuses a word line lands in a random block half of the time, so a defect on
one word line can reach several blocks. The exhaustive solver
tries every choice of at most two global rows over the failing word lines and
splits the two common columns over the blocks in every way.

The bitmap model gives each block its own analyzer and follows the group
allocation of the architecture:

* A block's must-repair rules count every spare that could serve it, which is
  four rows (two local, two global) and three columns (one local, two common).
* Global rows are tried over the word lines stored in two or more blocks, and
  with none, one or two of them chosen.
* For each choice every block reports the fewest common columns it needs for
  each number of extra rows up to the global rows left over, and a left-over
  global row serves one extra row of one block.
* The group is repaired when some split of the extra rows and the common
  columns fits.

Every map of this set can be repaired by the exhaustive solver, because the
group has far more spares than a single tag bank.

.. list-table:: Tag group with global rows and common columns (10,000 repairable maps)
   :header-rows: 1

   * - D
     - Bitmap scheme
     - Exhaustive
     - Rate
   * - 1
     - 1,860
     - 10,000
     - 18.60%
   * - 2
     - 4,234
     - 10,000
     - 42.34%
   * - 3
     - 6,730
     - 10,000
     - 67.30%
   * - 4
     - 9,027
     - 10,000
     - 90.27%
   * - 5
     - 9,776
     - 10,000
     - 97.76%
   * - 6
     - 9,963
     - 10,000
     - 99.63%
   * - 7
     - 9,997
     - 10,000
     - 99.97%
   * - 8
     - 10,000
     - 10,000
     - 100.00%

Chosen depth
------------

The smallest depth that meets the target is 4 for the tag bank with local
spares, 5 for the data buffer and the tracker, and 6 for the tag group, so the
sweep chooses D = 6. The local-only shapes alone would need 5. ``BitmapDepth``
in ``abr_pkg`` is 6.

The repair-rate tests of ``make test`` drive the same maps into the analyzers
built at this depth, the tag groups through the group allocator. The hardware
repairs the counts of the model at D = 6 in all four sets:

.. list-table::
   :header-rows: 1

   * - Set
     - Test
     - Repaired
   * - Tag bank, local spares
     - ``rate_tag_local``
     - 5,637 of 5,637 (100.00%)
   * - Data buffer
     - ``rate_dbuf``
     - 8,284 of 8,284 (100.00%)
   * - Tracker
     - ``rate_trk``
     - 8,304 of 8,304 (100.00%)
   * - Tag group
     - ``rate_tag_group``
     - 9,963 of 10,000 (99.63%)

The 37 tag-group misses are early unrepairable verdicts, and no reported
repair leaves a faulty cell uncovered.
