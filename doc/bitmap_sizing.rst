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
* A fault that reuses a word line keeps that fault's column select with
  probability 0.5.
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
* A new row that finds every entry taken, or must-repair counts beyond the
  spares, is an early unrepairable verdict.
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
     - 2,695
     - 5,637
     - 47.81%
   * - 3
     - 4,988
     - 5,637
     - 88.49%
   * - 4
     - 5,604
     - 5,637
     - 99.41%
   * - 5
     - 5,637
     - 5,637
     - 100.00%
   * - 6 to 8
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
     - 2,699
     - 8,284
     - 32.58%
   * - 3
     - 5,452
     - 8,284
     - 65.81%
   * - 4
     - 7,580
     - 8,284
     - 91.50%
   * - 5
     - 8,203
     - 8,284
     - 99.02%
   * - 6
     - 8,281
     - 8,284
     - 99.96%
   * - 7 and 8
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
     - 2,773
     - 8,304
     - 33.39%
   * - 3
     - 5,575
     - 8,304
     - 67.14%
   * - 4
     - 7,647
     - 8,304
     - 92.09%
   * - 5
     - 8,235
     - 8,304
     - 99.17%
   * - 6
     - 8,298
     - 8,304
     - 99.93%
   * - 7 and 8
     - 8,304
     - 8,304
     - 100.00%

The smallest depth that meets the target is 4 for the tag bank and 5 for the
data buffer and the tracker, so the sweep chooses D = 5. ``BitmapDepth`` in
``abr_pkg`` is 8, which repairs every map the exhaustive solver repairs in
this set.

Not covered
-----------

The sweep uses local spares only. Tag groups with global rows and common
columns are not swept, so the depth they need is not measured here.
