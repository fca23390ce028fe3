Design of jv_ime
================

``jv_ime`` is the integer motion search. Its coarse search runs in SEARCH next to ``jv_ipre`` and compares the
CTU's decimated luma with the decimated reference at all 1,625 displacements, one a cycle, on an array of 256
absolute differences. Its refinement runs in REFINE and evaluates 578 full-pel positions around two centers
with an array of 1,024 absolute differences, 16 rows of the CTU a cycle, which yields the SADs of all 85
square partitions. Each partition keeps its best allowed position, and the results go to DECIDE in the
integer-motion ring. The arithmetic is that of the encoding specification, section "Motion search", and the
ports and words are those of the microarchitecture specification, sections "Reference window", "Motion search
results" and "Stage handshakes".

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1, 1
     - Clock and synchronous active-low reset
   * - ``abort``, ``idle``
     - in, out
     - 1, 1
     - Abort level from ``jv_ctl``, and no CTU in either stage or offered
   * - ``pic_inter``, ``pic_refresh``, ``pic_refresh_column``
     - in
     - 1, 1, 6
     - P picture, refresh on and its first column ``R0``
   * - ``srch_valid``, ``srch_ready``, ``srch_desc``, ``srch_src_slot``
     - in, out, in, in
     - 1, 1, 64, 3
     - CTU accept of SEARCH, shared with ``jv_ipre``
   * - ``srch_done_valid``, ``srch_done_ready``
     - out, in
     - 1, 1
     - The coarse result of the CTU is in the coarse ring
   * - ``srch_rd_*``
     - out, in
     - as ``jv_src``
     - Block read port 0, decimated plane only
   * - ``srch_win_*``
     - out, in
     - as ``jv_refc``
     - Window port 0
   * - ``refine_valid``, ``refine_ready``, ``refine_desc``, ``refine_src_slot``, ``refine_cand_slot``
     - in, out, in, in, in
     - 1, 1, 64, 3, 2
     - CTU from SEARCH to REFINE
   * - ``refine_rd_*``
     - out, in
     - as ``jv_src``
     - Block read port 1, luma only
   * - ``refine_win_*``, ``win_phase``, ``win_frame``
     - out, in
     - as ``jv_refc``
     - Window port 1, the bank phase and the frame
   * - ``out_valid``, ``out_ready``, ``out_desc``, ``out_src_slot``, ``out_cand_slot``, ``out_imv_slot``
     - out, in, out, out, out, out
     - 1, 1, 64, 3, 2, 1
     - CTU from REFINE to DECIDE with its integer-motion slot
   * - ``imv_rd_en``, ``imv_rd_slot``, ``imv_rd_pu``, ``imv_rd_data``, ``imv_release``
     - in, in, in, out, in
     - 1, 1, 7, 39, 1
     - Integer-motion read port, the word two cycles after the request, and the release of the oldest slot
   * - ``stat_search_valid``, ``stat_search_cycles``, ``stat_refine_valid``, ``stat_refine_cycles``
     - out
     - 1, 16, 1, 16
     - Busy cycles of the CTU just committed by each stage

The top level joins ``srch_valid`` and ``srch_ready`` with the handshake of ``jv_ipre``, and forms the SEARCH to
REFINE handshake from ``srch_done_valid`` and the output of ``jv_ipre``. ``srch_ready``, ``refine_ready``,
``srch_done_valid`` and ``out_valid`` are low while ``rst_n`` is low or ``abort`` is high, and a CTU offered in
the first cycle after reset is accepted.

Coarse search
-------------

At the accept the stage requests window port 0 for the CTU (in P pictures) and counts cycles. It reads the four
8x8 blocks of the decimated luma on block port 0 in cycles 65 to 68 after the accept, after the 64 block reads
of ``jv_ipre``. Port 0 returns one decimated row of five columns (80 samples), which covers the 65 horizontal
displacements of one row of the CTU, so the stage reads the 40 window rows once, one a cycle, and keeps:

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Contents
   * - ``source_reg``
     - 2,560
     - The 16x16 decimated source
   * - ``strip_reg``
     - 12,800
     - Window rows ``dy + 12`` to ``dy + 27`` of the current ``dy``, 80 samples each
   * - ``next_reg``
     - 800
     - The row that enters the strip at the next ``dy``
   * - ``work_reg``
     - 12,800
     - A copy of the strip that moves left by one sample with every position

The search starts once the source is in and the strip holds its first 16 rows. Each cycle compares the first
16 columns of ``work_reg`` with the source, rows and columns beyond ``h / 4`` and ``w / 4`` masked. After
``dx = 32`` the strip moves up by one row, taking ``next_reg``, and ``work_reg`` reloads from it, so the row
step costs no cycle. The window row for ``next_reg`` has 65 cycles to arrive. The pipeline is five stages deep
(differences, row sums, SAD, a wait for the bit term, cost) and the last stage keeps the first lowest cost. The
bit term ``(lambda_satd * R_mv(16 dx, 16 dy) + 2^19) >> 20`` is formed in ``jv_ime_bits`` in four stages
alongside (the registered differences, the bin count, the product and the rounding).

The result (``dx``, ``dy``) goes into the coarse ring of two slots, which REFINE frees when it accepts the
CTU. An intra-only CTU is not searched: in a P picture its window grant is taken and freed at once, and a zero
result keeps the ring in step with REFINE.

Refinement
----------

Local reference store
~~~~~~~~~~~~~~~~~~~~~

A position needs 16 rows of 64 samples of the reference in each of its cycles, while window port 1 returns one
row-pair word of three columns in eight of every 16 cycles. The stage therefore loads the region of each center once. A center's 289
positions cover 80 rows of 80 samples (64 + 16 in each direction), and the 16 rows that quarter ``q`` of
position ``(i, j)`` needs are region rows ``j + 8 + 16 q`` to ``j + 23 + 16 q``, at columns ``i + 8`` to
``i + 71``.

Each center has a strip of 64 region rows (51,200 bits) built as a shift register that moves up by one row, and
two spare row registers. At the start of row ``j`` of the positions the strip holds region rows ``j + 8`` to
``j + 71``, so quarter ``q`` always reads strip rows ``16 q`` to ``16 q + 15`` and the lanes of the difference
array stay aligned with the source rows. After the last position of a row the strip takes the spare row, the
second spare moves up, and once both are used the next word is read into them. A random-access store of 80 rows would need a 16-way row rotation
of 12,800 bits, or a rotation of the source, and the shift register needs neither.

.. list-table:: Load schedule of window port 1
   :header-rows: 1

   * - Rows
     - When
   * - Center 1, region rows 0 to 63 and the spare rows
     - From the grant, both rows of a word a read, before the first position
   * - Center 2, region rows 0 to 63 and the spare rows
     - While center 1 is evaluated, in the cycles center 1 does not need
   * - Region rows up to 79 of each center
     - Two per word, after both spare rows are taken

A read names the middle column ``n + s`` with ``s = min(floor((cx - 8) / 64) + 1, 1)``, whose three columns hold
the 80 samples from ``x = 64 n + cx - 8``, and the 80 samples are selected in two stages (a multiple of 16,
then 0 to 15). Window row ``k`` of region row ``t`` is ``43 + cy + t``, and its word ``floor(k / 2)`` is requested only
in a cycle where ``(floor(k / 2) - win_phase) mod 8 = 0`` and ``win_frame`` is high. A word whose first row lies
before the region or whose second row would pass the strip's 64th row or the region's 80th row gives one row.
Center 1's rows take priority, and a run of consecutive words keeps the phase until the frame ends.

Evaluation
~~~~~~~~~~

Before the first position the stage reads the 64 luma blocks of the CTU on block port 1, one a cycle from the
cycle after the accept, into a store of 40,960 bits. The first position starts when the source and the first
65 rows of center 1 are in. Positions then follow the order of the specification, ``ceil(h / 16)`` cycles each,
one quarter of the CTU a cycle. A position waits only at its first quarter, for the spare row at the end of a
row of positions or for center 2's strip at the start of center 2, which never happens after the first
position when the window is granted.

.. list-table:: Pipeline of one quarter, cycle 0 the issue
   :header-rows: 1

   * - Cycle
     - Work
   * - 1
     - Source rows of the quarter, and 68 columns of the 16 strip rows at a multiple of four columns
   * - 2
     - 1,024 absolute differences after the last shift by 0 to 3 columns
   * - 3
     - 128 row sums of eight samples
   * - 4
     - Sixteen 8x8 SADs
   * - 5
     - Four 16x16 SADs
   * - 6
     - 32x32 SADs at odd quarters and the 64x64 SAD at the fourth quarter, from accumulators
   * - 7
     - Costs: the SADs plus ``rnd(lambda_satd, R_mv(4 v - pmv))``
   * - 8
     - Every partition completed by the quarter compares its cost with its best

Each of the 85 partitions has its own comparator, enabled in the quarter that completes it, so a partition is
compared once per position and in position order. It takes a position only when the partition is inside the
picture, the position is allowed, and the cost is lower than its best or it has none, which keeps the first
lowest cost. The centers are moved into the range, so every position is in the search range. In a clean CTU
the limits of the section on column intra refresh are evaluated once per position for the eight right edges
``x + S`` that partitions can have.

Commit
~~~~~~

When the last position has left the pipeline and window port 1 is freed, the stage waits for a free slot of
the integer-motion ring and an empty output register, then writes the whole slot in one cycle: the 85 words
and word 85 with ``c2``. These waits are not busy. The left vector for the next CTU's ``c2`` is taken in the
same cycle from partition 0, 1, 5 or 21, the first that has a vector. It is cleared by an intra-only CTU and by
abort, and not used for the first CTU of a row. An intra-only CTU takes and frees its window grant in a P
picture and commits zero words.

The ring has two slots of 86 words held in registers (3,354 bits each). A read registers the slot and PU and
selects the word in the next cycle.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Structure
     - Words x bits
     - Bits
     - Built from
     - Access a cycle
   * - Coarse source (``jv_ime_coarse``, ``source_reg``)
     - 32 x 80
     - 2,560
     - Flops, below 4,096 bits
     - All of it read
   * - Coarse strip, next row and work copy (``jv_ime_coarse``, ``strip_reg``, ``next_reg``, ``work_reg``)
     - 16 x 800, 800 and 16 x 800
     - 26,400
     - Flops, because the strip shifts by a row and the work copy by a sample, and all 16 rows are read every
       cycle
     - Every row written, 16 rows of 16 samples read
   * - Refinement source (``jv_ime_sad``, ``source_reg``)
     - 64 x 640 (four quarters of 10,240)
     - 40,960
     - Flops, with no reason in its access
     - One 8x8 block written (8 rows of 80 bits), one quarter read (16 rows of 64 samples)
   * - Refinement strips, two centers (``jv_ime_strip``, ``rows_reg``)
     - 2 x 64 x 800
     - 102,400
     - Flops, because a strip shifts by one or two rows and 16 of its rows are read every cycle
     - Every row written, 16 rows of 80 samples of one center read
   * - Spare rows and landed words (``jv_ime_rows``)
     - 2 x 800, 2 x 800, 1,920 and 1,600
     - 6,720
     - Flops, four registers each below 4,096 bits
     - Whole rows written and read as they move into a strip
   * - Best results of the 85 partitions (``jv_ime_best``)
     - 85 x 61
     - 5,185
     - Flops, because all 85 entries are compared and written in one cycle
     - 85 reads and up to 85 writes
   * - Integer-motion ring (``jv_ime_imv``, ``slot0_reg`` and ``slot1_reg``)
     - 2 slots of 86 x 39
     - 6,708
     - Flops, because a slot is written whole in one cycle
     - 86 words written at once, one word read

The unit has no RAM. The strips and the coarse work copy move as shift registers, and the difference arrays take
16 of their rows in every cycle. The best results and the ring are written across all partitions in one cycle.
Their access gives these stores the reason for flops. Each row of the two refinement strips, the coarse strip and
the coarse work copy is written by a process of its own, so that no multiplexer of these stores is wider than one
row of 800 bits. Yosys checks a multiplexer in a time that grows with the square of its width, and whole-strip
multiplexers of 51,200 bits took most of the time of the ``check`` pass. The refinement source has none. It is written one 8x8 block
a cycle and read one quarter a cycle, which one ``jv_ram_1r1w`` of 4 x 10,240 bits with 128 write lanes of 80 bits
would give. The wrapper would build it from 223 ``fakeregfile_32x46`` macros, each using 4 of its 32 rows, and its
read register would take the place of ``source_lane_reg``. The store stays in flops for its shape, and it is listed
among the known issues.

Busy cycles
-----------

Each stage counts with ``jv_busy`` from the accept to the commit. A cycle before the window grant of the CTU is
a wait and is not counted, even while the source is read in it, and neither is a cycle spent waiting for a
ring slot or the output register. Intra-only CTUs count zero cycles. The figures below were measured by
``make test T=ime`` and are the largest of the runs.

.. list-table::
   :header-rows: 1

   * - CTU
     - SEARCH
     - REFINE
     - REFINE schedule
   * - 64x64
     - 1,699
     - 2,406
     - 2,376
   * - 64x56
     - 1,694
     - 2,399
     - 2,376
   * - 64x8
     - 1,697
     - 672
     - 642

SEARCH stays within the 1,728 cycles of its stage. REFINE adds up to 30 cycles to its schedule: the center 1
rows after the grant (about 70 cycles, most of them under the source read, and up to 15 more while the first
word waits for its phase and frame) and the eight-cycle drain.

Abort and reset
---------------

While ``abort`` is high both stages return to idle, the coarse and integer-motion rings are flushed, the
output registers and the window requests are dropped, and the left vector is cleared. Data of reads still in
flight is ignored. ``idle`` rises one cycle after ``abort``. A reset does the same.
