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
that depend on decoding order:

* At a CTU start, ``qPY_PRED`` is the slice QP for the first CTU of the picture and otherwise the QpY of the
  last CU taken. ``CuQpDeltaVal`` is ``QP_n - qPY_PRED`` wrapped into the range of ``52 + QpBdOffsetY`` values
  around zero with one compare-and-add, as the encoding specification's section "QP of each CU" requires.
* At a CU, QpY is ``QP_n`` from the first CU with a nonzero cbf on, and ``qPY_PRED`` before it.
* Four MPM units code the PUs. Their neighbors come from a left column and an above line of 16 modes each, on
  the 4x4 grid inside the CTU. In z-order the last mode written into a row or column is always the neighbor,
  so no larger array is needed. The left column keeps the previous CTU's right column, and the above line is
  never read across the CTU's top edge, because clause 8.4.2 takes DC there. Inter CUs write DC.
* The last CU of the CTU is the one whose bottom-right corner meets the CTU's bottom-right 8x8 block inside the
  picture. It is marked here, so the sequencer can set ``se_last`` without waiting for the CTU end.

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
8x8 block, and the nonzero flag of the luma transform block over every 4x4 block. An inter CU without residual
counts as one transform block. After the CTU end it forms the four beats combinationally from these and writes
them on consecutive cycles, then pulses ``side_done``. The strength of each 4-sample segment follows the side
data table of the encoding specification: 0 on the picture boundary or inside one transform block, 2 next to an
intra CU, 1 next to a nonzero transform block, otherwise 0. An 8x8 grid edge lies inside one transform block
when the block is 16x16 or larger and the edge is not on a multiple of its size.

The left edges of the CTU's first column use the intra and nonzero flags of the left CTU's last column, kept in
registers, and the top edges of its first row use those of the above CTU's last row. The latter are kept per
CTU column in a 64-word ``jv_ram_sp``, read at the CTU start and written after ``side_done``.

Throughput
----------

The sequencer issues a record every cycle while the sink is ready, including the first CQT record of each CU,
so a CTU packet takes its record count plus a few cycles of pipeline. The worst case of the requirements, noise
at QP 0 with every TU at 4x4, gives 1,622 records per CTU. The ``worst4x4_8`` run of ``make test`` measured
1,628 cycles from the CTU_START record to the last record of each CTU, and the testbench fails a packet above
2,560 cycles when the sink is always ready.

Abort and reset
---------------

While ``aborting`` is high, the event queue, the sequencer, the forming stage and the side-data writer return
to idle and both banks are freed. A record that is already presented on ``se_*`` stays there until it is taken,
and every later record is dropped. In reset, and while ``aborting`` is high, ``cu_ready``, ``ctu_start_ready``
and ``ctu_end_ready`` are low, and ``se_valid`` is low in reset.

Inter CUs
---------

The CU event carries no merge index or motion vector. For inter CUs the records therefore carry the skip, merge
and ``rqt_root_cbf`` rules of the encoding specification with ``merge_idx``, ``mvp_l0_flag`` and ``MvdL0``
zero, and the side data applies every strength rule except the vector comparison. Both need vector fields on
the CU event before inter CUs can be coded.

Verification
------------

The testbench ``dv/tests/rec_syntax`` drives the level writes and events as the core would, from the RECON
model's levels and CU results of a picture, and compares every record and side-data beat with the model. Its
runs cover 8 and 10 bits, QP -12 and 51, runs of CTUs without residual with the modular delta cases of the
encoding specification, NxN CUs, TU splits of every CU size, pictures cut at the right and bottom edges,
random sink stalls, abort in mid-picture followed by the same picture, and the all-4x4 worst case. The checker
``jv_rec_syntax_chk`` asserts the record and event handshakes, the packet and group order on the port, bank
ownership of level writes and the side-data beat order.
