Coverage
========

Coverage is measured in Verilator over the whole regression: every unit testbench under
``dv/unit/`` and every top-level test in ``dv/tb/tests.list``, each with its listed seed. The
testbenches are built with the options of ``make test`` and two more, ``--coverage-line`` and
``--coverage-user``. Each run writes its own data file. The files are merged with
``verilator_coverage`` and scored per RTL unit, which is one folder under ``rtl/`` (for example
``rtl/inflate/``). Code under ``dv/`` is measured but never scored.

The target is 90% of the lines and 90% of the branches of every unit, with every cover point
in the RTL hit at least once. A unit below the target is reported as missed, with its gaps
named below. Nothing is excluded to reach the figure.

Running coverage
----------------

Run from the repository root::

   make coverage

or, with a build folder of your choice::

   dv/coverage/run_coverage.sh build/coverage

The script builds the corpus if it is missing, builds the top-level testbench, starts the
top-level tests in the background and then builds and runs each unit testbench in turn. It
prints one line per test, the table per unit, the exclusions it applied and every cover point
that was never hit. It exits non-zero if a build or a test fails, if a test leaves no data
file, if an exclusion cannot be resolved, if a unit misses 90% of its lines or branches, or if
a cover point is not hit. A failing or timed-out test therefore fails the coverage run, even
though the data of a failing test that ends normally is still merged.

.. list-table:: Environment variables
   :header-rows: 1
   :widths: 20 15 65

   * - Variable
     - Default
     - Use
   * - ``JOBS``
     - 4
     - Compile threads of each Verilator build. The builds run one at a time
   * - ``RUNS``
     - 4
     - Top-level tests run at the same time
   * - ``TIMEOUT``
     - 1200
     - Wall-clock limit of one simulation in seconds. The instrumented ``corpus`` test took
       560 to 850 s on a loaded machine

.. list-table:: Files in ``<build>/report``
   :header-rows: 1
   :widths: 25 75

   * - File
     - Content
   * - ``summary.txt``
     - Lines and branches hit per unit, with the verdict
   * - ``gaps.txt``
     - Every line and branch arm not hit, as ``file:line``
   * - ``cover_points.txt``
     - Hit count of every cover point in the RTL
   * - ``excluded.txt``
     - Line range and reason of every exclusion, as resolved in this run
   * - ``results.txt``
     - Verdict of every test
   * - ``points.tsv``
     - Every RTL point of the merged data, one per line, as scored
   * - ``merged.dat``, ``coverage.info``
     - Merged data, and the same in lcov format for viewers such as ``genhtml``
   * - ``annotated/``
     - Source files with the hit count of every point

Line and branch figures
-----------------------

Verilator places a line point on every block of procedural code and a branch point on every
arm of an ``if``, a ``case`` and a ``?:`` operator, also in continuous assignments. Each point
records the source lines it spans. An ``if`` without an ``else`` still has two arms, and each
``case`` item, ``default`` included, is one arm.

The two figures are separated as follows.

* A line is counted when a line or branch point spans it, and it is hit when any of those
  points was hit. Declarations, instantiations and continuous assignments without a ``?:``
  carry no point and are not counted, so the line total of a unit is far below its file length.
  ``rtl/top/`` and ``rtl/pkg/`` contain no such code and do not appear in the table.
* A branch is one arm, identified by file, line, column and kind (``if``, ``else``, ``case``
  item, ``cond_then``, ``cond_else``). It is hit when its own point was hit.

Points of one source line in several instances or parameter sets are added together, so a
line or an arm counts as hit when any instance reached it. Note that the lcov file that
``verilator_coverage --write-info`` writes repeats each branch arm on every line it spans, once
per parameter set. Its branch totals are therefore not used.

Combinational blocks are evaluated once before reset, while the state registers still hold
their random initial values. A ``default`` arm of a complete ``case`` on a state register can
count as hit in this way. Such hits are left in the figures.

Exclusions
----------

Exclusions are listed in ``dv/coverage/exclusions.txt``, one per line, as the file, the exact
source text of the excluded line and the reason, separated by ``|``. A line that ends in
``begin`` excludes its whole block. The script finds the text when it starts and fails if the
text is missing or occurs more than once in the file, so an exclusion cannot slide onto
another line when the file is edited. Only code that no input can reach may be excluded, and
each entry must be checked again when its file changes.

.. list-table:: Current exclusions
   :header-rows: 1
   :widths: 30 25 45

   * - File
     - Excluded code
     - Reason
   * - ``rtl/enc/abz_enc_ctrl.sv``
     - ``default`` arm of the next-state ``case``
     - The state register is reset and only loaded from ``state_d``, which takes the fourteen
       listed states
   * - ``rtl/huff_tree/abz_huff_hdr.sv``
     - ``default`` arm of the next-state ``case``
     - The same, with six listed states
   * - ``rtl/dma/abz_dma_sg_walk.sv``
     - ``default`` arm of the next-state ``case``
     - The two-bit state register is reset and only loaded with the three listed states
   * - ``rtl/dma/abz_dma_wr_chan.sv``
     - ``default`` arm of the next-state ``case``
     - The four listed states use every encoding of the two-bit state register

Results
-------

The figures below were measured with ``dv/coverage/run_coverage.sh build/c1`` over 30
top-level runs and six unit testbenches (36 data files). The whole run took 915 s on a shared
machine, of which the build of the top-level testbench took about 5 minutes. Three top-level
runs (``sizes`` seed 202, ``dst_exact`` seed 202 and ``corpus`` seed 11) and the ``inflate`` unit
testbench (2 of its 278 cases) failed their own checks, so the coverage run as a whole failed.
Their data is included.

.. list-table:: Line and branch coverage per unit
   :header-rows: 1
   :widths: 12 16 16 10 46

   * - Unit
     - Lines
     - Branches
     - Verdict
     - Main gaps
   * - cksum
     - 64 / 65 (98.5%)
     - 22 / 24 (91.7%)
     - met
     - Second Adler-32 reduction step, and ``nbytes_i`` above 8, which the ports never carry
   * - cmd
     - 602 / 624 (96.5%)
     - 173 / 180 (96.1%)
     - met
     - Read-back of the engine control and interrupt registers and of 12 per-queue registers
       (ring bases and sizes, weight, coalescing, CQ head, interrupt mask, queue control);
       accesses to unmapped addresses; an error-injection write with an out-of-range memory
       number; the completion-queue doorbell error; a discarded completion; queue weight 0;
       coalescing count 0
   * - deflate
     - 17 / 17 (100%)
     - 4 / 4 (100%)
     - met
     -
   * - dma
     - 649 / 663 (97.9%)
     - 209 / 216 (96.8%)
     - met
     - A scatter-gather walk stopped by its consumer in the middle of a list
       (``abz_dma_sg_walk``), extents skipped after a read abort (``abz_dma_rd_chan``), and a
       list error on a destination extent (``abz_dma_wr_chan``)
   * - enc
     - 628 / 630 (99.7%)
     - 180 / 182 (98.9%)
     - met
     - An empty stored sub-block, and the end-of-block state waiting for the fetch
   * - huff_tree
     - 744 / 744 (100%)
     - 247 / 250 (98.8%)
     - met
     - The slot overflow arms of the code-length run coder (``abz_huff_pass``) and one
       ``else`` arm in ``abz_huff_build``
   * - inflate
     - 1239 / 1241 (99.8%)
     - 379 / 392 (96.7%)
     - met
     - Input starvation inside a gzip header field, a zlib dictionary identifier, a
       stored-block length, the dynamic header counts or a code; an empty final stored block;
       a truncated stream whose source also reports an error; a table entry not yet valid in
       the decode state
   * - integrity
     - 17 / 17 (100%)
     - 8 / 8 (100%)
     - met
     -
   * - lz_match
     - 542 / 542 (100%)
     - 190 / 190 (100%)
     - met
     -
   * - prim
     - 81 / 81 (100%)
     - 41 / 42 (97.6%)
     - met
     - Scan bypass of the reset synchronizer (``test_mode_i`` high)
   * - tok_buf
     - 248 / 248 (100%)
     - 60 / 60 (100%)
     - met
     -
   * - total
     - 4831 / 4872 (99.2%)
     - 1513 / 1548 (97.7%)
     -
     -

Cover points
------------

The RTL contains 19 cover points. Sixteen were hit and three were not, so the cover-point
requirement is missed.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 30 30 40

   * - Module
     - Cover point
     - Hits
   * - ``abz_dma_rd_chan``
     - ``ReadFailed_C``, ``ConsumerAbort_C``, ``GeneratorAbort_C``
     - 5, 3, 1
   * - ``abz_dma_rd_chan``
     - ``ExtentsSkipped_C``
     - 0 (missed)
   * - ``abz_dma_sg_walk``
     - ``EmptyEntrySkipped_C``, ``ListAbandoned_C``
     - 274, 52
   * - ``abz_dma_sg_walk``
     - ``WalkStopped_C``, ``ListShort_C``
     - 0 and 0 (missed)
   * - ``abz_dma_wr_chan``
     - ``OverflowSeen_C``, ``BurstDropped_C``, ``EmptyLastClosesBurst_C``,
       ``TwoBeatsJoined_C``, ``WriteFailed_C``
     - 470, 27, 7, 251326, 195
   * - ``abz_huff_build``
     - ``LimitSplit_C``, ``LimitMove_C``
     - 45, 69
   * - ``abz_huff_tree``
     - ``BankWait_C``, ``HeaderBeatsEntry_C``, ``LoneLitLen_C``, ``NoDistance_C``
     - 35929, 4074, 7, 28224

The three missed points belong to the same gap as the largest uncovered lines of ``dma``: no
test ends a scatter-gather walk early while the list still has entries, and no test gives a
list shorter than the job length.

Not measured
------------

Toggle and expression coverage are not collected. Coverage of the formal testbenches under
``dv/formal/`` is not merged, and the gate-level run is not measured.
