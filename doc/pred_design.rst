Design of jv_pred
=================

``jv_pred`` is the prediction service of the DECIDE stage. For each request of ``jv_md`` (a CU of the DECIDE CTU
and a quarter-sample vector) it fetches the reference footprint from the window lanes, interpolates the luma
(8-tap) and chroma (4-tap) predictions with the default weighted prediction, and returns either the luma SATD
and the SSE of each plane against the CTU's source, or the prediction samples in one of two result slots. The
arithmetic is that of ITU-T H.265 clauses 8.5.3.3.3.2, 8.5.3.3.3.3 and 8.5.3.3.4.2 as the encoding
specification, sections "Fractional refinement" and "Cost measures", applies them. The ports, the rules for
the requester and the service figures are in the microarchitecture specification, section "Predictions for
mode decision".

The unit is three stages joined by small queues. A fetch stage turns each request into blocks of eight
row-pair words and reads them on the lanes into a footprint buffer. An evaluation stage reads a complete
footprint back, one step a cycle, through two luma and two chroma interpolators. The results go either to the
SATD and SSE accumulators and the score queue, or to the result slots. Every request has a fixed number of
blocks and steps set by its CU size, and no decision depends on a sample value.

Requests and buffers
--------------------

A request is taken into a queue of two entries while ``pred_req_ready`` is high. The ready also needs fewer than
16 score requests outstanding (taken and not yet popped from the score port), so the 16-entry score queue can
never overflow and the evaluation never stalls on a score.

There are four footprint buffers, used in turn. The fetch takes the head of the request queue when a
buffer is free, records the request beside the buffer and starts dispatching its blocks. The evaluation takes
the oldest fetched buffer once its last word has landed, and a sample request also waits for a free result
buffer. The buffer is given back in the cycle of the request's last step.

Fetch
-----

``jv_pred_geom`` places the footprints. The luma footprint of a CU at ``(8x, 8y)`` with vector
``(mvx, mvy)`` starts at window row ``48 + 8y + (mvy >> 2)`` and at sample ``8x + (mvx >> 2) - 3`` of the lane
read. The chroma footprint starts at chroma window row ``24 + 4y + (mvy >> 3)`` and at interleaved sample
``8x + 2 * (mvx >> 3) - 2``. The first word is the row divided by two, and the row's parity is kept for the
evaluation.

.. list-table::
   :header-rows: 1

   * - CU
     - Luma blocks
     - Chroma blocks
     - Lane cycles
   * - 8x8
     - 1
     - 1
     - 16
   * - 16x16
     - 2
     - 1
     - 24
   * - 32x32
     - 3
     - 2
     - 40
   * - 64x64
     - 5
     - 3
     - 64

A block is given to the lowest usable lane that is free in the next cycle, at most one block a cycle, so the
lanes take blocks in request order. The usable lanes are those of ``LANE_SET`` (lanes 1, 3 and 5), and all six
while ``all_lanes`` is high. Every lane has its own counter and landing pipe, so a lent lane works exactly like
an own one. In each of its eight cycles DECIDE lane ``l`` (0 to 5) reads the word
of the block whose bank is ``(win_phase + l + 2) mod 8``, which visits all eight words once whatever the starting phase.
Two cycles later the word lands in footprint bank ``w mod 8``. Because the lanes of one cycle have different
residues, the landing words of one cycle always go to different banks. Blocks take exactly eight cycles and
are dispatched in order, so requests finish their fetch in order, and the last block of a request marks it as
fetched.

Each of the eight banks is a ``jv_ram_1r1w`` of 40 words of 1,440 bits. A buffer takes ten words of every bank:
six for luma groups and four for chroma groups, where a group is the word index divided by eight, counted from
the footprint's first group.

Evaluation
----------

A luma step reads the eight words of rows ``8 * by`` to ``8 * by + 15`` of the footprint, one from every bank,
and interpolates two horizontally adjacent 8x8 blocks. A chroma step reads six words (12 chroma rows) and
interpolates one 8x8 block of Cb and of Cr from the interleaved samples. The steps of a CU run in raster order,
luma first.

.. list-table::
   :header-rows: 1

   * - Cycle after the step
     - Work
   * - 0
     - Footprint bank reads
   * - 1
     - 24 samples of both rows of every bank word taken from the step's column group, then the banks rotated into
       footprint order
   * - 2
     - Luma tiles of 16x16 into two ``jv_fme_interp`` (offset by the row parity), chroma windows of 11x11
       selected by the parity
   * - 3
     - Chroma windows into two ``jv_fme_chroma``
   * - 7
     - Source store read of a score request
   * - 8
     - Predictions out: slot writes, or the score datapath

The column group is a four-way select of fixed slices in every bank word, and the rotation is three stages
that each move the eight banks by one, two or four places. Neither is written as a part-select at a computed
position, which synthesis would build as a shifter over all 11,520 bits of the bank reads.

The score datapath registers the predictions with their source blocks, then runs two ``jv_fme_satd`` and two
``jv_pred_sse`` instances of six cycles each. For an 8x8 CU the second luma block is not counted, and the
chroma source quadrant is moved to the corner of its block and only that 4x4 is summed. The accumulators are
cleared by the first step of a request, and the last step pushes the four sums into the score queue.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Structure
     - Words x bits
     - Bits
     - Built from
     - Access a cycle
   * - Footprint banks (``jv_pred``, ``g_bank[*].u_footprint``), four footprint buffers of ten row-pair words a
       bank
     - 8 banks of 40 x 1,440
     - 460,800
     - ``jv_ram_1r1w``, 23 ``fakeregfile_64x64`` macros a bank, 184 in all
     - One write and one read in each bank, each at its own address
   * - Source store (``jv_pred``, ``u_source0`` and ``u_source1``), luma blocks of even columns and Cb in bank 0,
       odd columns and Cr in bank 1
     - 2 banks of 48 x 640
     - 61,440
     - ``jv_ram_1r1w``, 10 ``fakeregfile_64x64`` macros a bank
     - One write into one bank, one read in both banks at a shared address
   * - Result buffers (``jv_pred_slots``, ``u_bank0`` and ``u_bank1``), 48 blocks of each of three buffers in each
       bank, with the source store's split
     - 2 banks of 144 x 640
     - 184,320
     - ``jv_ram_1r1w``, 20 ``fakeregfile_128x64`` macros a bank
     - One write and one read in both banks, each at an address shared by the two banks
   * - Score queue (``jv_pred_score``, ``queue``), SATD and the three SSEs
     - 16 x 130
     - 2,080
     - Flops, below 4,096 bits
     - One write and one read

The unit keeps no store over 4,096 bits in flops. Pipeline registers are not listed, such as the tile of the two
luma blocks (16 x 240 bits, loaded whole from the eight banks every cycle), the chroma windows and the registers
of the filters and the SATD and SSE datapaths.

Result buffers
--------------

The requester sees two result slots used in turn, and the service keeps three result buffers, also used in
turn. A sample request takes the next buffer when its evaluation begins, and the buffer is freed by the release
of its request. The slot name of a request is the parity of its place among the sample requests, so
``pred_slot`` is the name of the oldest unreleased request. A read under that name goes to the oldest buffer,
and a read under the other name to the buffer after it. With two buffers, an 8x8 sample request waited about
six cycles for its slot to come back from the requester. The third buffer lets the next evaluation start while
two complete results wait to be read, so sample requests are limited by the lanes as score requests are.

Abort and reset
---------------

``aborting`` clears every queue, counter, lane and valid bit in its first cycle, so the lanes stop reading
and every request and result is dropped. ``pred_req_ready`` is low while reset is asserted and while
``aborting`` is high, and it is high again in the first cycle after either ends. The stores are RAMs and are
not cleared, and the top level writes the source of the CTU again before it issues score requests.

Verification
------------

The testbench ``dv/tests/pred`` drives ``jv_pred`` with a model of the six window lanes, a source writer, a
requester, a consumer of scores and slots, and the lending of the other lanes. The lane model answers every read
from the slots of columns ``n - 3`` to ``n + 3`` that ``gen.py`` writes with the reference model's ``window_slot``,
two cycles after the read and held until the lane's next read, and fails on a read outside the phase rule, outside
the window or outside a CTU. When a run lends the other lanes, ``all_lanes`` rises a set or random number of cycles
into each CTU and falls when the CTU has every result back, as ``jv_core`` does at the end of DECIDE, and the run
fails if no lent lane was read. The source writer writes the 96 blocks of each CTU in a scattered order with gaps,
and score requests wait until it is done. The expected scores come from the model's ``luma_pred``, ``chroma_pred``,
``cost.satd`` and ``cost.sse``, and the expected samples from ``luma_pred`` and ``chroma_pred``. The consumer reads
every block of every slot and compares it, including the zeros around the chroma of 8x8 CUs. Each run checks that
every taken request got exactly one result or was dropped by an abort or a reset, that a request waiting at the end
of a reset is taken in the first cycle after it, and that the service is idle at the end. The checker
``jv_pred_chk`` holds the handshake rules of the request, score and slot ports, the phase rule, the lane set
outside the lending, ``all_lanes`` falling only on an idle service, the word and sample ranges of every lane read,
and quiet outputs in reset and abort. In ``jv_frame`` and ``jv_stream`` a second checker, ``jv_decide_chk``,
asserts that every score request finds the source blocks of its CU written since the DECIDE accept, that ``jv_md``
commits only on an idle service, and that ``jv_fme`` and the service never read one lane in the same cycle.

.. list-table::
   :header-rows: 1

   * - Runs
     - Cases
   * - ``noise8_s1``, ``noise10_s2``, ``smooth10_s3``
     - Random CU sizes, equally likely among those that fit, random CUs of that size and random allowed
       vectors, often at the range limits, on noise and smooth pictures at 8 and 10 bits
   * - ``corner_tl_s4``, ``corner_tr_s5``, ``corner_bl_s6``, ``corner_br_s7``
     - The CTU at each corner of pictures of 200 by 120, 232 by 128 and 256 by 120 samples (cut CTUs of 56
       lines and 40 samples), with half of the vectors pointing past that corner into the padding
   * - ``cut56_s8``
     - A 168 by 120 picture: the last row has 56 lines and the last column 40 samples
   * - ``stall_s9``, ``stall10_s10``, ``gaps_s11``
     - Score port back-pressure (70 and 90 percent), slots released up to 40 and 120 cycles late, gaps between
       slot reads and between requests
   * - ``abort_s12``, ``abort10_s13``
     - Abort of 6 and 2 cycles in mid-request, then the remaining requests
   * - ``reset_s14``, ``reset10_s15``
     - Reset of 3 cycles and of 1 cycle in mid-traffic, then the remaining requests
   * - ``figures_s16``
     - Sixteen requests of each kind and CU size, each group on an idle service, with the slots released at
       once: the service figures
   * - ``mix_s17``, ``mix_read_s18``
     - The worst request mix of a full CTU, with slots released at once, and with every slot read
      * - ``timing_s19``
     - The same 64 requests on three other CTUs of the picture, with no stalls: every request must be taken and
       answered in the same cycles of its CTU as on the first of them
   * - ``share8_s20``, ``share10_s21``
     - Lanes lent from a random cycle of each CTU, at 8 and 10 bits, the second with score back-pressure, late
       releases and an abort of one cycle
   * - ``mix_share_s22``
     - The worst request mix with the other lanes lent from 1,430 cycles after the first request

Every run starts with a sample request that is waiting when reset ends. The figures runs print the cycles of
each group, and the figures of the microarchitecture specification are those of ``figures_s16``, ``mix_s17``
and ``mix_share_s22``.

The mutant rows M061 to M064 (deliberate test bugs, applied to a copy) cover the request queue count, the
step walk of the evaluation, the footprint bank addresses and the score pipe's reset, and all are killed by
``noise8_s1``.
