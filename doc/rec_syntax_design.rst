Design of jv_rec_syntax and jv_rec_side
=======================================

``jv_rec_syntax`` turns the levels and CU decisions of the RECON core into the syntax-element records of a
CTU packet, and its submodule ``jv_rec_side`` produces the CTU's deblocking side data. The core writes every
level of a CU into a two-bank level store and then sends one CU event. The syntax side derives the QP of each
CU, the MPM coding, the coding quadtree, the transform tree and the residual records from these events alone,
exactly as the encoding specification's section "Reconstruction and syntax" defines them. Records leave on the
``se_*`` port at one record a cycle while the sink is ready.

The core only waits for the syntax side when a level bank is still being read or the event queue is full.
Records of CTU n can therefore still be sent while the core reconstructs CTU n + 1 into the other bank.

Inter CUs are coded from the motion of earlier CUs, as a decoder derives it. ``jv_rec_mv`` keeps the vectors
that the merge and AMVP processes of the CU can reach, and ``jv_rec_mv_list`` forms both lists and chooses the
coding of the CU, so the decision's own merge index is not needed and the core does not pass it on.

Ports
-----

``jv_rec`` instantiates ``jv_rec_syntax`` next to its core and connects the level store, the CU and CTU events
and ``side_done`` to the core by name. ``jv_rec_side`` sits inside ``jv_rec_syntax``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous active-low reset
   * - ``aborting``
     - in
     - Drop the work in progress and free both banks, for as long as it is high
   * - ``idle``
     - out
     - No event, record or side data is pending
   * - ``pic_ten_bit``, ``pic_qp``
     - in
     - Bit depth and slice QP of the picture
   * - ``lv_wr_en``, ``lv_wr_bank``, ``lv_wr_comp``, ``lv_wr_x4``, ``lv_wr_y4``, ``lv_wr_data``
     - in
     - One 4x4 block of levels, lane ``4 * r + c`` at row ``r`` and column ``c``
   * - ``lv_bank_free``
     - out
     - One bit per bank: the core may start a CTU in the bank
   * - ``cu_valid``, ``cu_ready`` and the ``cu_*`` fields
     - in, out
     - CU event after the last level write of the CU
   * - ``cu_mv_x``, ``cu_mv_y``
     - in
     - Vector of the CU event from the decision word (``JV_DEC_MV_X``, ``JV_DEC_MV_Y``), in quarter samples,
       signed
   * - ``ctu_start_valid``, ``ctu_start_ready``, ``ctu_desc``
     - in, out
     - CTU start with its descriptor, before the first CU
   * - ``ctu_end_valid``, ``ctu_end_ready``
     - in, out
     - CTU end, after the last CU
   * - ``ro_side_en``, ``ro_side_beat``, ``ro_side_data``, ``side_done``
     - out
     - Four 32-byte side-data beats after the CTU end, then a one-cycle ``side_done``
   * - ``se_valid``, ``se_ready``, ``se_data``, ``se_type``, ``se_last``
     - out, in
     - Syntax records to ``jv_rc``, ``se_last`` on the last record of the CTU packet

The CU events of a CTU follow its start event, and a skip CU has no coded block (its ``cu_cbf_*`` are zero).
``cu_ready`` is low in the cycle after a CTU start is taken, while the above motion of the CTU loads.
``ctu_desc`` must carry ``JV_DESC_ROW_LAST``, because the above-right neighbor of the CTU exists only when it
is clear.

The bank of a CTU is bit 0 of its address. ``lv_bank_free`` clears when the CTU start is taken and sets again
when the last record command of that CTU has read the bank. The ``cu_bank`` field is not needed, because the
events arrive in CTU order.

Level store
-----------

The level RAM is one ``jv_ram_1r1w`` of 768 words of 256 bits, 384 blocks per bank: 256 luma blocks, then 64
Cb and 64 Cr blocks, each in raster order of the CTU's 4x4 grid. Beside it, a flag per block and bank records
whether the block holds a nonzero level. The flags of a bank are cleared when a CTU takes the bank and are set
on each write, so the last coded group of a block is found from the flags and never by reading the RAM.

Event front end
---------------

The front end handles one event a cycle and puts it into an eight-entry event queue together with the values
that depend on decoding order. Every event is held for two cycles before it enters the queue, so that the merge
and AMVP coding of an inter CU joins its entry, and ``cu_ready`` counts the two held events as queue entries.

* At a CTU start, ``qPY_PRED`` is the slice QP for the first CTU of the picture and otherwise the QpY of the
  last CU taken. ``CuQpDeltaVal`` is ``QP_n - qPY_PRED`` wrapped into the range of ``52 + QpBdOffsetY`` values
  around zero with one compare-and-add, as the encoding specification's section "QP of each CU" requires.
* At a CU, QpY is ``QP_n`` from the first CU with a nonzero cbf on, and ``qPY_PRED`` before it.
* Four MPM units code the PUs. Their neighbors come from a left column and an above line of 16 modes each, on
  the 4x4 grid inside the CTU. In z-order the last mode written into a row or column is always the neighbor,
  so no larger array is needed. The left column keeps the previous CTU's right column, and the above line is
  never read across the CTU's top edge, because clause 8.4.2 takes DC there. Inter CUs write DC.
* ``jv_rec_mv`` looks up the motion neighbors of the CU, as the next section describes.
* The last CU of the CTU is the one whose bottom-right corner meets the CTU's bottom-right 8x8 block inside the
  picture. It is marked here, so the sequencer can set ``se_last`` without waiting for the CTU end.

Motion neighbors
----------------

Every inter PU of this encoder is 2Nx2N with one vector and ``refIdxL0`` 0, and every CU is at least 8x8, so
``jv_rec_mv`` keeps motion on the 8x8 grid as one entry per block: an inter flag and the two vector
components. The merge candidates A1, B1, B0, A0 and B2 of clause 8.5.3.2.3 and the AMVP candidates of clause
8.5.3.2.7 all come from five locations around the CU. Because the z-scan order rises along every row, column
and down-right diagonal of 8x8 blocks, the last block written on each of them is always the neighbor that a CU
can reach there. Three register lines and one register therefore hold every neighbor:

.. list-table::
   :header-rows: 1

   * - Line
     - Entries
     - Neighbors
   * - Row line
     - 8, one per row of the CTU
     - A1 and A0, and the left CTU's right column for a CU in the first column
   * - Column line
     - 8, one per column of the CTU
     - B1 and B0 inside the CTU, and the above CTU's bottom row for a CU in the first row
   * - Diagonal line
     - 15, indexed by ``x - y + 7``
     - B2
   * - Above-right register
     - 1
     - B0 of a CU whose top-right corner is the CTU's, from the bottom-left block of the CTU above and to the
       right

A CU writes its entry into every row, column and diagonal that it covers when it is taken. The bottom row of
each CTU goes into a ``jv_ram_1r1w`` of 64 words of 264 bits, one word per CTU column, and its first block into
a second RAM of 64 words of 33 bits at the address of the column to its left. Both are written in the cycle
after the CTU end and read at the next CTU start. In the cycle after the start the column line loads the word
of the CTU's own column, the above-right register loads its block, and the diagonal line is seeded with the 15
blocks just outside the CTU's top-left edges: the left CTU's right column from the row line, the above CTU's
bottom row, and the corner block, which is the last entry of the previous CTU's column word.

A neighbor is available when it lies in the picture, in an earlier CTU or earlier in z-scan order inside the
CTU (clause 6.4.1), and holds an inter PU (clause 6.4.2). Only B0 and A0 can lie later in z-scan order. The
parallel merge level is 4x4, so it never excludes a neighbor of an 8x8 CU.

``jv_rec_mv_list`` runs two stages. The first prunes the spatial merge candidates with the comparisons of
clause 8.5.3.2.3, finds the first of the first three listed candidates whose vector equals the CU's, or the
first zero candidate of clause 8.5.3.2.5 for a zero vector when fewer than three are listed, and forms the AMVP
list of clause 8.5.3.2.6 with B in the place of a missing A and the subtractions from both predictors. The
second stage counts the bins ``R_mv`` of both differences and takes predictor 1 only when it needs fewer. The
sequencer then codes the CU by the table of the encoding specification's section "Merge, AMVP and skip":

.. list-table::
   :header-rows: 1

   * - Decision
     - Vector in the merge list
     - Levels
     - Coded as
   * - Skip or merge
     - yes
     - none
     - skip, ``merge_idx`` of the list entry
   * - Merge
     - yes
     - some
     - merge, ``rqt_root_cbf`` 1
   * - Any other inter decision
     -
     -
     - AMVP, ``mvp_l0_flag``, ``MvdL0`` and ``rqt_root_cbf`` 1 exactly when a level is nonzero

Record sequencer
----------------

``jv_rec_syntax_seq`` issues one record command a cycle in the parse order of the interface specification. For
each CU it emits the CQT nodes whose top-left corner is the CU's own, from the largest aligned one down to the
leaf, then the CU record, then walks the transform tree in pre-order with a depth and two child indices. At a
leaf it latches, for luma, Cb and Cr, the block's flags in scan order (up to 64), the last coded group (a
two-level priority encoder) and the block position. It then emits each coded block as a RESIDUAL command and
one command per group, from the last coded group down to group 0: CG_ZERO for an empty group, CG_LOW and
CG_HIGH for a coded one. The chroma blocks of a split 8x8 node are emitted with its fourth 4x4 leaf.

RESIDUAL, CG_LOW and CG_HIGH commands read their group from the level RAM. ``jv_rec_syntax_form`` completes the
record one cycle later, when the levels arrive. It finds the last nonzero position of the group in the block's
scan for the RESIDUAL record, or copies half of the group for CG_LOW and CG_HIGH. A four-entry output queue
decouples the port. The sequencer issues only while the queue and the forming stage together hold fewer than
four records, so a record is never lost under backpressure.

Side data
---------

``jv_rec_side`` keeps, for the current CTU, QpY, the intra flag and the luma transform block size of every
8x8 block, the nonzero flag of the luma transform block over every 4x4 block, and for the left and top edge of
every 8x8 block whether the vectors on its two sides differ by 4 or more in a component. An inter CU without
residual counts as one transform block. After the CTU end it forms the four beats combinationally from these
and writes them on consecutive cycles, then pulses ``side_done``. The strength of each 4-sample segment follows
the side data table of the encoding specification: 0 on the picture boundary or inside one transform block, 2
next to an intra CU, 1 next to a nonzero transform block, 1 between vectors that differ by 4 or more, otherwise
0. An 8x8 grid edge lies inside one transform block when the block is 16x16 or larger and the edge is not on a
multiple of its size.

The vector flags are set when a CU is taken, from the CU's vector and the row and column lines of
``jv_rec_mv``, which hold the left and above neighbor of each row and column of the CU at that time, also across
the CTU's left and top edges. Edges inside a CU have one vector on both sides and are never flagged.

The left edges of the CTU's first column use the intra and nonzero flags of the left CTU's last column, kept in
registers, and the top edges of its first row use those of the above CTU's last row. The latter are kept per
CTU column in a 64-word ``jv_ram_sp``, read at the CTU start and written after ``side_done``.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Structure
     - Words x bits
     - Bits
     - Built from
     - Access a cycle
   * - Level RAM (``jv_rec_syntax``, ``u_levels``)
     - 768 x 256
     - 196,608
     - ``jv_ram_1r1w``, 24 ``fakeregfile_128x64`` macros
     - One write and one read
   * - Above motion line (``jv_rec_mv``, ``u_above``)
     - 64 x 264
     - 16,896
     - ``jv_ram_1r1w``, 5 ``fakeregfile_64x64`` macros
     - One write and one read
   * - Above-right motion entries (``jv_rec_mv``, ``u_above_right``)
     - 64 x 33
     - 2,112
     - ``jv_ram_1r1w``, flops, below 4,096 bits
     - One write at an address of its own (the CTU column before that of the above line), one read
   * - Side-data above line (``jv_rec_side``, ``u_above``)
     - 64 x 24
     - 1,536
     - ``jv_ram_sp``, flops, below 4,096 bits
     - One read or one write
   * - Event queue (``jv_rec_syntax_seq``, ``u_events``)
     - 8 x 162
     - 1,296
     - Flops, below 4,096 bits
     - One write and one read
   * - Record output queue (``jv_rec_syntax``, ``u_out``)
     - 4 x 133
     - 532
     - Flops, below 4,096 bits
     - One write and one read
   * - Nonzero flags of the level RAM (``jv_rec_syntax``, ``flag_y_reg``, ``flag_cb_reg``, ``flag_cr_reg``)
     - 2 banks of 256 + 64 + 64
     - 768
     - Flops, below 4,096 bits
     - One flag set, a bank cleared whole, a whole bank read
   * - QpY of every 8x8 block (``jv_rec_side``, ``qp_reg``)
     - 64 x 7
     - 448
     - Flops, below 4,096 bits
     - The blocks of a CU written together, every entry read

The unit keeps no store over 4,096 bits in flops. The motion neighbor registers of ``jv_rec_mv`` (the column, the
row and the diagonal, 264 to 495 bits each) and the nonzero flags of the side-data writer (256 bits) are read
whole, each below 4,096 bits, and are not listed.

Throughput
----------

The sequencer issues a record every cycle while the sink is ready, including the first CQT record of each CU,
so a CTU packet takes its record count plus a few cycles of pipeline. The worst case of the requirements, noise
at QP 0 with every TU at 4x4, gives 1,622 records per CTU. The ``worst4x4_8`` run of ``make test`` measured
1,628 cycles from the CTU_START record to the last record of each CTU, and the testbench fails a packet above
2,560 cycles when the sink is always ready.

Abort and reset
---------------

While ``aborting`` is high, the event queue and its two held events, the sequencer, the forming stage, the
motion stages and the side-data writer return to idle and both banks are freed. The motion lines and RAMs keep
their contents. A new picture never reads them before it writes them, because it starts at CTU 0, where every
neighbor outside the CTU lies outside the picture. A record that is already presented on ``se_*`` stays there until it is taken,
and every later record is dropped. In reset, and while ``aborting`` is high, ``cu_ready``, ``ctu_start_ready``
and ``ctu_end_ready`` are low, and ``se_valid`` is low in reset.

Verification
------------

The testbench ``dv/tests/rec_syntax`` drives the level writes and events as the core would, from the RECON
model's levels and CU results, and compares every record and side-data beat with the model. Its intra runs
code one I picture and cover 8 and 10 bits, QP -12 and 51, runs of CTUs without residual with the modular
delta cases of the encoding specification, NxN CUs, TU splits of every CU size, pictures cut at the right and
bottom edges, random sink stalls, abort in mid-picture followed by the same picture, and the all-4x4 worst
case.

The runs named ``ip_*`` drive an I picture and then one or two P pictures through the model's encoder, every
CTU in coding order, so that the motion lines and RAMs carry the previous picture's data when a picture starts.
The P pictures take random decisions of every size (skip, merge, AMVP, intra 2Nx2N and NxN) whose vectors
often repeat a neighbor's, so that merge vectors fall both in and outside the exact list, or mode decision's
own decisions (``+decisions=model``). The QP moves from CTU to CTU, so that skip CUs before the first residual
of a CTU take the predicted QP. ``gen.py`` prints how many CUs of each decision were coded as skip, merge and
AMVP, AMVP CUs without residual and skip CUs before the first residual.

The checker ``jv_rec_syntax_chk`` asserts the record and event handshakes, the packet and group order on the
port, bank ownership of level writes, the side-data beat order, that a skip CU event has no coded block, that
no delayed event meets a full queue, and that the motion lines never take a CU while they load or start a CTU
before the previous CTU's motion is stored.
