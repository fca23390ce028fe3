Design of jv_ipre
=================

``jv_ipre`` is the intra preselection of the SEARCH stage. It takes a loaded CTU from LOAD, copies its luma
and luma neighbor lines out of the source slot, scores all 35 luma modes of every 32x32, 16x16 and 8x8 PU
inside the picture by SATD8, ranks the 64x64 CU from the summed 32x32 costs, chooses the four 4x4 modes of
every 8x8 PU by SATD4, and writes one candidate word per PU into a slot of the intra-candidate ring. The
arithmetic is that of the encoding specification, section "Intra preselection", and the words are those of the
microarchitecture specification, section "Intra candidates".

A datapath predicts one mode on one 16x16 group a cycle (256 samples), forms the residual, transforms it
with four 8x8 Hadamard transforms and reduces them to four SATD8 values. The same datapath predicts sixteen
4x4 PUs a cycle in the NxN phase and then gives sixteen SATD4 values. Every cycle of the sweep is one such job,
so a CTU takes the SEARCH figure of the schedule table plus the fill and drain of the pipeline.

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
     - Abort level from ``jv_ctl``, and no CTU running or offered
   * - ``pic_width``, ``pic_ten_bit``
     - in
     - 12, 1
     - Picture width (for above-right neighbors past the CTU) and bit depth
   * - ``in_valid``, ``in_ready``, ``in_desc``, ``in_src_slot``
     - in, out, in, in
     - 1, 1, 64, 3
     - Loaded CTU from LOAD and its source slot
   * - ``out_valid``, ``out_ready``, ``out_desc``, ``out_src_slot``, ``out_cand_slot``
     - out, in, out, out, out
     - 1, 1, 64, 3, 2
     - Searched CTU, its source slot and its intra-candidate slot
   * - ``rd_en``, ``rd_slot``, ``rd_plane``, ``rd_block_x``, ``rd_block_y``, ``rd_data``
     - out, out, out, out, out, in
     - 1, 3, 2, 3, 3, 640
     - Block read port 0 of ``jv_src``, data two cycles after the request
   * - ``nb_en``, ``nb_slot``, ``nb_line``, ``nb_group``, ``nb_data``
     - out, out, out, out, in
     - 1, 3, 3, 5, 80
     - Neighbor port 0 of ``jv_src``, data two cycles after the request
   * - ``cand_rd_en``, ``cand_rd_slot``, ``cand_rd_pu``, ``cand_rd_data``
     - in, in, in, out
     - 1, 2, 7, 155
     - Candidate read port for DECIDE, the word two cycles after the request
   * - ``cand_release``
     - in
     - 1
     - Pulse from DECIDE: free the oldest candidate slot
   * - ``stat_valid``, ``stat_cycles``
     - out
     - 1, 16
     - Busy cycles of the CTU just committed

The stage accepts a CTU when it is idle and the candidate ring has a free slot. ``in_ready`` and
``out_valid`` are low while ``rst_n`` is low, and a CTU offered in the first cycle after reset is accepted.
When a CTU is finished, its slot is committed to the ring and the descriptor moves to the output register. If
the output register still holds the previous CTU, the stage waits, and these cycles are not counted as busy.

Copy
----

In the cycle that a CTU is accepted, the stage starts two read streams that run side by side. The block
stream reads the 64 luma blocks in z-order, one a cycle. The neighbor stream reads the 25 groups of the luma
above line (groups 0 to 16) and left column (groups 0 to 7), alternating above and left groups first, so that
the seven groups that the first 16x16 group needs land after seven reads. Block port 0 is therefore busy in
the 64 cycles and neighbor port 0 in the 25 cycles that follow the accept, and free for the rest of the CTU.

Each landed block is registered and written in the next cycle, so that the read data port of the source slot
drives no macro pin directly. It is written in three places:

* the source store, four ``jv_ram_1r1w`` banks of 16 x 640 bits, one bank per 8x8 position in a 16x16 group,
  so that the four blocks of a group are read in one cycle;
* the edge store, four banks of 16 x 320 bits with the same addressing, which hold columns 3 and 7 and rows
  3 and 7 of every block (the reference lines inside a group for the 8x8 and 4x4 PUs);
* the outer lines, registers that hold the columns x = 15, 31, 47 and the rows y = 15, 31, 47 of the CTU,
  together with the left column (x = -1) and the above line (x = -1 to 127) from the neighbor stream.

Every reference sample of a PU lies on one of these lines, so the references of any job are gathered in one
cycle from one edge store read and the outer lines. A sample that a job may use is always landed before the
job issues, because a sample that is earlier in z-order comes from a group that is earlier in the copy order,
and a later sample is unavailable and never used.

Sweep order and schedule
------------------------

The sweep runs in four phases, each over the PUs inside the picture in z-order:

.. list-table::
   :header-rows: 1

   * - Phase
     - Job of one cycle
     - Order
     - Cycles
   * - 8x8
     - One mode on one 16x16 group, four 8x8 PUs
     - Group by group, modes 0 to 34 on each group
     - ``35 * g``
   * - 16x16
     - One mode on one 16x16 PU
     - PU by PU, modes 0 to 34 on each PU
     - ``35 * n16``
   * - 32x32
     - One mode on one group of a 32x32 PU
     - PU by PU, then mode, then the four groups of the PU
     - ``140 * n32``
   * - NxN
     - One rank on the sixteen 4x4 PUs of one group
     - Group by group, ranks 1 to 3 on each group
     - ``3 * g``

The order differs from the mode-major sweep of the encoding specification, which allows any order because it
does not change any result. Taking each PU through all its modes before the next one lets the sweep start
on the first group as soon as its four blocks and seven neighbor groups have landed, about ten cycles after
the accept, instead of after the whole copy. Only the best-three lists of the PUs in progress (four 8x8 lists,
or one list) are live, and the 64x64 CU costs arrive mode by mode during the last 32x32 PU, so its list is
built without a second pass. The 8x8 phase comes first because it needs the fewest neighbor lines, and the NxN
phase comes last so that the ranks of every 8x8 PU are final before it needs them.

A job issues only when the blocks of its group have landed, when the neighbor lines it needs have landed
(seven groups for group 0 of the 8x8 and NxN phases, all 25 otherwise), and, for the NxN phase, when the
ranks of the group's 8x8 PUs are final. The last condition holds the NxN phase for up to 20 cycles when the
CTU has no 16x16 or 32x32 PU, which is the only stall of the sweep.

Pipeline
--------

Cycle 0 is the cycle in which the sequencer presents the job. The job tag travels along the pipeline in a
shift register.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Unit
     - Work
   * - 0
     - ``jv_ipre_seq``
     - Job: phase, group, mode or rank, the four rank modes of the NxN phase. Edge store read
   * - 1
     - ``jv_ipre_refs``
     - Gather the raw left, top and corner samples of every PU of the job, and their availability
   * - 2
     - ``jv_ipre_refs``, ``jv_ipre_subst``
     - Substitution (H.265 clause 8.4.4.2.2)
   * - 3
     - ``jv_ipre_form``
     - [1 2 1] filtered copies, sums of four for DC
   * - 4
     - ``jv_ipre_form``
     - Filtered or plain lines by block size and mode (clause 8.4.4.2.3), main and side lines by direction,
       row angles ``(y + 1) * intraPredAngle``, DC of 8x8 and 4x4 PUs
   * - 5
     - ``jv_ipre_form``
     - Side line projected onto ``ref[-N..-1]`` for negative angles, DC of 16x16 and 32x32 PUs
   * - 6 to 9
     - ``jv_ipre_tile`` (16)
     - Reference window of each 4x4 tile, operands, products and sum, shift and clip
   * - 9
     - ``jv_ipre_store``
     - Source store read of the group
   * - 10 to 17
     - ``jv_ipre_satd`` (4)
     - Residual, 4x4 Hadamard by rows and columns, 2x2 combination to the 8x8 transform, magnitude sums
   * - 18 to 21
     - ``jv_ipre_rank``
     - Best-three insertion, 32x32 and 64x64 sums, NxN choice, candidate writes

Reference samples
~~~~~~~~~~~~~~~~~

Availability follows from positions alone. For a block at ``(x, y)`` of size ``N`` inside the CTU, the left,
above and above-left neighbors are available whenever they lie in the picture, because they are always earlier
in z-order. The below-left and above-right runs are available as a whole or not at all by the z-scan order of
the ``N x N`` block they lie in, and are cut by the picture edge in steps of 8 samples. The below-left run is
never available past the bottom of the CTU, and the above-right run is available past the right edge of the CTU
only for blocks in the CTU's first row, where it belongs to the above-right CTU. Substitution then reduces to
repeating the last available sample of each run, taking the first top sample when the left column is missing,
the first left sample when the top row is missing, and ``1 << (BitDepth - 1)`` when both are.

Prediction tiles
~~~~~~~~~~~~~~~~

Each of the sixteen tiles predicts one 4x4 tile of the group. Horizontal modes (2 to 17) are predicted as the
vertical mode ``36 - m`` with the left and top lines exchanged, and the tile transposes its result, so every
tile works on vertical directions only. A tile selects eight consecutive samples of the main line, which cover
its four rows because the row offsets of one tile differ by at most 3. Every sample is then computed as

.. code-block:: none

   pred = Clip((base + w1 * d1 + w2 * d2) >> shift)

.. list-table::
   :header-rows: 1

   * - Case
     - ``base``
     - ``w1 * d1``
     - ``w2 * d2``
     - ``shift``
   * - Angular
     - ``32 * a + 16``
     - ``iFact * (b - a)``
     - 0
     - 5
   * - Vertical edge of modes 10 and 26, ``N < 32``
     - ``2 * ref[1] - ref[0]``
     - ``side[y]``
     - 0
     - 1
   * - Planar
     - ``N * (left[y] + top[x]) + N``
     - ``(x + 1) * (top[N] - left[y])``
     - ``(y + 1) * (left[N] - top[x])``
     - ``log2(N) + 1``
   * - DC corner, ``N < 32``
     - ``2 * dc + 2``
     - ``left[0]``
     - ``top[0]``
     - 2
   * - DC first row or column, ``N < 32``
     - ``3 * dc + 2``
     - ``top[x]`` or ``left[y]``
     - 0
     - 2
   * - DC inside
     - ``dc``
     - 0
     - 0
     - 0

The clip only acts on the edge filter of modes 10 and 26. The other cases stay in range by construction.

SATD
~~~~

``H8`` is ``H2`` applied to ``H4``, with the high index bit selecting the 4x4 quadrant. The stage therefore
transforms all sixteen 4x4 tiles with ``H4`` first. In the NxN phase the sixteen transforms give SATD4 directly.
Otherwise the four transforms of each 8x8 block are combined with the 2x2 Hadamard into the 8x8 transform, and
the magnitudes are summed into SATD8. The widths are 11 bits for the residual, 15 bits after ``H4`` and 17 bits
after the combination.

Ranking and candidate words
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Modes reach a best-three list in increasing order, so a new mode enters only with a strictly lower cost and a
tie keeps the lower mode. A 32x32 cost is the sum of its four group sums, and the 64x64 cost of a mode is the
sum of the four 32x32 costs, kept in 35 accumulators and ranked while the fourth 32x32 PU runs. In the NxN phase
each 4x4 PU keeps the first rank with the lowest SATD4.

The ring has four banks, one per PU index modulo 4, so the four 8x8 PUs of a group are written in one cycle.
Each bank holds the best-three part (102 bits, 22 words per slot) and the NxN part (52 bits, 16 words per slot)
in two ``jv_ram_1r1w`` arrays. A set of written flags per slot is cleared when the slot is taken, and the read
port returns zero for a PU that was not written, which is how the words of PUs outside the picture read as
zero. The NxN fields of PUs larger than 8x8 are forced to zero on the read.

Busy cycles
-----------

``jv_busy`` counts from the accept to the commit, leaving out the cycles spent waiting for the output
register. The measured counts are below, from ``make test T=ipre``. Every run checks each CTU against the
schedule figure and the 64 cycles of fill and drain that the encoding specification allows.

.. list-table::
   :header-rows: 1

   * - CTU inside the picture
     - Schedule figure
     - Measured
     - Fill and drain
   * - 64x64
     - 1,728
     - 1,759
     - 31
   * - 64x56, 56x64
     - 1,308
     - 1,339
     - 31
   * - 48x64
     - 1,156
     - 1,187
     - 31
   * - 56x56
     - 1,063
     - 1,094
     - 31
   * - 64x40
     - 1,016
     - 1,047
     - 31
   * - 24x64, 64x24
     - 444
     - 475
     - 31
   * - 48x24
     - 333
     - 364
     - 31
   * - 24x40
     - 298
     - 329
     - 31
   * - 64x8, 8x64, 8x56
     - 152
     - 193
     - 41
   * - 8x8
     - 38
     - 88
     - 50

The 31 cycles are the start of the sweep after the first reads (about 10) and the depth of the pipeline to the
last candidate write (21). CTUs without 16x16 PUs add the wait of the NxN phase for the last 8x8 ranks.

Abort and reset
---------------

While ``abort`` is high, ``in_ready`` is low, the copy and the sweep stop, every pipeline valid bit is cleared,
the candidate ring is flushed and the output register is emptied. ``idle`` rises one cycle after ``abort``. The
stage has no outstanding transfer to wait for, because both source ports return their data in a fixed two
cycles. Reset clears the same state.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Structure
     - Words x bits
     - Bits
     - Built from
     - Access a cycle
   * - Source store (``jv_ipre_store``, ``g_bank[*].u_source``)
     - 4 banks of 16 x 640
     - 40,960
     - ``jv_ram_1r1w``, 14 ``fakeregfile_32x46`` macros a bank
     - One write into one bank, one read of all four at a shared address
   * - Edge store (``jv_ipre_store``, ``g_bank[*].u_edge``)
     - 4 banks of 16 x 320
     - 20,480
     - ``jv_ram_1r1w``, 7 ``fakeregfile_32x46`` macros a bank
     - One write into one bank, one read of all four at a shared address
   * - Candidate best-three banks (``jv_ipre_cand``, ``g_bank[*].u_best``)
     - 4 banks of 66 x 102
     - 26,928
     - ``jv_ram_1r1w``, 2 ``fakeregfile_128x64`` macros a bank
     - One write in each bank at its own address, one read at an address shared by the four banks
   * - Candidate NxN parts (``jv_ipre_cand``, ``u_nxn``)
     - 48 x 208, four lanes of 52 bits
     - 9,984
     - ``jv_ram_1r1w``, 4 ``fakeregfile_64x64`` macros, written through the bit mask
     - One write of up to four lanes, one read
   * - Outer lines (``jv_ipre_lines``, ``column_reg``, ``row_reg``, ``above_reg``)
     - 256, 192 and 129 samples of 10 bits
     - 5,770
     - Flops, because every job reads up to 179 samples a cycle at positions that depend on the group
     - One write of up to 16 samples, up to 179 reads
   * - 8x8 ranks for the NxN phase (``jv_ipre_rank``, ``rank_modes_reg``)
     - 64 x 18
     - 1,152
     - Flops, below 4,096 bits
     - Four writes, every entry read
   * - 64x64 accumulators (``jv_ipre_rank``, ``ctu_sum``)
     - 35 x 27
     - 945
     - Flops, below 4,096 bits
     - One read-modify-write

The four best-three banks are written at four different addresses in one cycle, because the four 8x8 PUs of a
group fall into two rows of the bank order, so they stay four RAMs. The NxN parts of a group share one address
and sit in one RAM with a write lane per quadrant. The outer lines are the only store over 4,096 bits in flops,
and their reads give the reason. Pipeline registers, such as the reference samples of ``jv_ipre_refs`` and the
registers of the tiles and the SATD, are not listed.

Each reference sample of a job is picked among the 16 groups (20 positions for the 16x16 and 32x32 PUs) from
constant positions of the outer lines, the side line of a negative angle among the eight angles, and a tile
window in two steps (16 samples at a multiple of 8, then 8 of them). A tile takes its four row angles and side
samples among the eight row positions of the PU, and the two samples of each row among the four row offsets
in its window. Synthesis then builds small multiplexers for these selections, where a part-select at a
computed sample position builds a shifter over the whole line.

The sixteen tiles are one module without parameters. Each tile gets its position in the group on two input
ports that the parent ties off, and each ``jv_ipre_satd`` instance takes one 8x8 block of the group, so
the hierarchical synthesis (``make synth TOP=jv_ipre HIER=1``) maps one tile and one SATD block and reuses them.

Verification
------------

The testbench ``dv/tests/ipre`` models port 0 of the source slot from a picture that ``gen.py`` writes, with the
edge replication of the source slot, and drives noise on the data ports in cycles with no answer due. It
offers CTUs in raster order with random gaps, stalls ``out_ready`` at random, and plays DECIDE: it holds up to
three searched CTUs, reads all 85 words of each in random order with random gaps, compares them with the words
of ``ipre_ctu`` from the reference model and releases the slot. It checks the source slot of every read, the
ring order of the candidate slots and the busy count of every CTU. The bound checker
``dv/checkers/jv_ipre_chk.sv`` asserts the handshakes, the use of the source ports, that no job runs before its
blocks, lines and 8x8 ranks are in place, that candidates are written only while a CTU runs, the busy count
against the schedule figure, the 3,000-cycle bound through ``jv_busy_chk``, and the abort, idle and reset rules.

.. list-table::
   :header-rows: 1

   * - Runs
     - Content
   * - ``noise8_s1``, ``noise10_s3``, ``smooth10_s2``, ``smooth8_s4``
     - 192x192 at 8 and 10 bits: every corner, edge and inner position of a CTU
   * - ``width200_s5``, ``rows56_s6``, ``corner8_s7``, ``mixed_sizes_s8``, ``shapes56_s14``, ``shapes48_s15``
     - Partial CTUs: width 200, a 56-line row, 8-sample CTUs and an 8x8 corner, and CTUs of 24, 40, 48 and 56
       samples
   * - ``extremes_s9``, ``flat_s10``
     - A 0 and full-scale checkerboard (clipping of the edge filters), and flat content (every tie)
   * - ``abort_s11``, ``reset_s12``
     - Abort and reset in the middle of a CTU, then the whole picture again
   * - ``backpressure_s13``
     - CTUs back to back, long output stalls and a slow DECIDE, so the ring fills

The pipeline is cut for about two adder levels a stage, except cycle 8 of the tiles, which adds two 6 x 11-bit
products to the base in one stage. The hierarchical synthesis meets WC setup with +850.3 ps and misses BC hold by
2.3 ps on a register that drives a data pin of the NxN parts macro directly ("Synthesis and static timing",
section "Results").
