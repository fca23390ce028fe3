Microarchitecture
=================

The block is a pipeline of five CTU stages with one clock and one synchronous reset. ``jv_ctl`` issues CTU
descriptors in raster order. Each stage takes a descriptor when its input slots are full and its output slot is
free, works on that CTU within a fixed schedule of at most 3,000 busy cycles, and passes the descriptor on.

.. list-table::
   :header-rows: 1

   * - Stage
     - Units
   * - LOAD
     - ``jv_src``
   * - SEARCH
     - ``jv_ipre``, ``jv_ime`` (coarse search)
   * - REFINE
     - ``jv_ime`` (refinement)
   * - DECIDE
     - ``jv_fme``, ``jv_md`` with transform engine A and its quantizer
   * - RECON
     - ``jv_rec`` with transform engine B, its quantizer and ``jv_x4``; ``jv_rc`` packs its records

``jv_axi`` is the AXI4 master shared by the clients, and ``jv_refc`` fills the reference window. The shared
definitions (widths, record layouts, register offsets) are in ``rtl/include/jv_defs.vh``. The rest of this
document gives the interfaces between the units.

Picture parameters
------------------

``jv_ctl`` drives the parameters of the running picture on ``pic_*`` outputs. They change only while the
pipeline is empty, so every unit reads them directly.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Description
   * - ``pic_width``, ``pic_height``
     - 12 each
     - Picture size in luma samples
   * - ``pic_ten_bit``
     - 1
     - Bit depth
   * - ``pic_inter``
     - 1
     - P picture, after the forcing rule
   * - ``pic_constrained_intra``
     - 1
     - Constrained intra prediction
   * - ``pic_index``
     - 8
     - Picture index
   * - ``pic_qp``
     - 7
     - Slice QP, signed
   * - ``pic_md_budget``
     - 12
     - Mode-decision budget
   * - ``pic_src_luma``, ``pic_src_chroma``, ``pic_ref_luma``, ``pic_ref_chroma``, ``pic_rec_luma``,
       ``pic_rec_chroma``, ``pic_side``
     - 40 each
     - Base addresses
   * - ``pic_src_luma_stride``, ``pic_src_chroma_stride``, and the same for ``ref`` and ``rec``
     - 16 each
     - Strides in bytes

CTU descriptors
---------------

A descriptor travels with every CTU from ``jv_ctl`` through the stages. Its fields are ``JV_DESC_*`` in the
shared include: CTU address, column and row, QP, the width and height of the CTU inside the picture (1 to 64),
picture index, and flags for the first and last CTU of the picture, the first and last CTU of a row, intra-only
CTUs and the refresh column.

.. list-table:: Descriptor fields
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - CTU address
   * - 21:16
     - CTU column
   * - 27:22
     - CTU row
   * - 34:28
     - QP
   * - 41:35
     - Width of the CTU inside the picture
   * - 48:42
     - Height of the CTU inside the picture
   * - 56:49
     - Picture index
   * - 57
     - First CTU of the picture
   * - 58
     - Last CTU of the picture
   * - 59
     - Intra-only CTU
   * - 60
     - Refresh column
   * - 61
     - First CTU of a row
   * - 62
     - Last CTU of a row

Each stage boundary is a valid/ready handshake of a descriptor plus the ring slot numbers that the CTU occupies.
``jv_ctl`` offers the next descriptor on ``ctu_valid``, ``ctu_ready`` and ``ctu_desc``.

Rings
-----

Every buffer of the architecture's buffer table is a ring of slots owned through one controller, ``jv_ring``.
The producer fills slots in ring order and the last consumer frees them in the same order. Intermediate stages
learn the slot number from the descriptor handshake.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``prod_ready``
     - out
     - A free slot exists for the producer
   * - ``prod_slot``
     - out
     - The slot that the producer fills next. The producer writes only this slot, and only while
       ``prod_ready`` is high
   * - ``prod_commit``
     - in
     - Pulse: the producer has filled ``prod_slot``. Allowed only while ``prod_ready`` is high
   * - ``cons_valid``
     - out
     - At least one filled slot is not yet freed
   * - ``cons_slot``
     - out
     - The oldest filled slot
   * - ``cons_release``
     - in
     - Pulse: free ``cons_slot``. Allowed only while ``cons_valid`` is high
   * - ``flush``
     - in
     - Free every slot (abort)
   * - ``count``
     - out
     - Filled slots

The parameter ``SLOTS`` sets the ring size. A slot is never given to the producer before its consumer has freed
it, and no slot is lost or given twice.

AXI clients
-----------

``jv_axi`` connects four clients to the AXI4 master. A client issues legal bursts (1 to 16 beats, 32-byte
aligned, within 4 KB); ``jv_axi`` adds the ID and the fixed attributes. A read client issues a burst only when
it has room for all of its data, because read data has no backpressure.

.. list-table:: Read client ports (prefix ``ref_`` for ID 0, ``src_`` for ID 1)
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``*_ar_valid``, ``*_ar_ready``
     - in, out
     - Burst request handshake
   * - ``*_ar_addr``, ``*_ar_len``
     - in
     - Byte address (40 bits) and beats minus one (4 bits)
   * - ``*_r_valid``
     - out
     - Read data beat for this client
   * - ``*_r_data``, ``*_r_last``, ``*_r_error``
     - out
     - Data (256 bits), last beat of the burst, error response on this beat

.. list-table:: Write client ports (prefix ``rec_`` for ID 2, ``side_`` for ID 3)
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``*_aw_valid``, ``*_aw_ready``, ``*_aw_addr``, ``*_aw_len``
     - in, out, in, in
     - Burst request
   * - ``*_w_valid``, ``*_w_ready``, ``*_w_data``, ``*_w_strb``, ``*_w_last``
     - in, out, in, in, in
     - Write data of the client's bursts, in request order
   * - ``*_b_valid``, ``*_b_error``
     - out
     - One per burst, in request order: the burst is acknowledged, with an error response

``jv_axi`` arbitrates the two read clients round-robin on AR, routes R by ID, and arbitrates the write clients on
AW, sending W data in AW order. Read and write paths share nothing. It reports error responses on
``err_valid``, ``err_write`` and ``err_addr`` (the address of the burst) to ``jv_ctl``, one report a cycle. A
read error goes first when both kinds occur in one cycle, and a write error that finds a write report already
waiting is merged into it. ``jv_ctl`` records only the first error address and sticky causes, so the merge loses
nothing that software sees.

Source slots
------------

``jv_src`` holds six source slots. A slot contains the CTU's luma (64x64), Cb and Cr (32x32 each), the 16x16
decimated luma (rounded mean of each 4x4 luma block), the above neighbor lines (luma x = -1 to 127, Cb and Cr
x = -1 to 63, at the row above the CTU) and the left neighbor columns (luma y = 0 to 63, Cb and Cr y = 0 to 31,
at the column left of the CTU). Positions outside the picture hold the nearest sample inside it. Consumers
decide availability from the descriptor.

Each consumer stage has a read port. A read returns one 8x8 block, 64 samples of 10 bits in raster order,
sample ``(y, x)`` in bits ``10*(8*y+x)+9`` to ``10*(8*y+x)``, two cycles after the request.

.. list-table:: Read port ``p`` (0 SEARCH, 1 REFINE, 2 DECIDE, 3 RECON)
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``rd_en[p]``
     - in
     - Read request
   * - ``rd_slot``
     - in
     - Slot, 3 bits per port
   * - ``rd_plane``
     - in
     - 0 luma, 1 Cb, 2 Cr, 3 decimated luma; 2 bits per port
   * - ``rd_block_x``, ``rd_block_y``
     - in
     - 8x8 block position inside the plane, 3 bits each per port
   * - ``rd_data``
     - out
     - 640 bits per port

.. list-table:: Neighbor port ``p``
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``nb_en[p]``, ``nb_slot``
     - in
     - Request and slot
   * - ``nb_line``
     - in
     - 0 luma above, 1 luma left, 2 Cb above, 3 Cb left, 4 Cr above, 5 Cr left; 3 bits per port
   * - ``nb_group``
     - in
     - Group of 8 samples along the line, 5 bits per port. Above lines start at x = -1, so group 0 holds
       x = -1 to 6. Left lines start at y = 0
   * - ``nb_data``
     - out
     - 80 bits per port, two cycles after the request, sample ``i`` of the group in bits ``10*i+9`` to ``10*i``

A slot is written only by LOAD, while the source ring gives it to LOAD, and it is freed by RECON. The stages
work on different CTUs, so two read ports never address the same slot in one cycle. If they do, only the
lowest-numbered port gets the data.

Stream build source
-------------------

In the stream build, ``jv_stream_src`` takes the place of ``jv_src``. It is a second implementation of
``jv_src``'s ports: the descriptor handshakes, ``src_release``, the four block and neighbor read ports, the six
source slots and their ``jv_src_store`` are the same, so every consumer stage is unchanged. It has no AXI
client, and AXI ID 1 stays idle. In place of the frame build's ``pic_src_*`` inputs it takes ``s_axis_*`` and
the geometry of the picture on the stream (``stream_width``, ``stream_height``, ``stream_ten_bit``), which it
samples with the picture's first beat, and it reports stream faults on ``err_line`` and ``err_sof`` (one-cycle
pulses for ERR_CAUSE[2] and ERR_CAUSE[3]).

Both top levels instantiate ``jv_core``, which holds ``jv_ctl``, ``jv_axi`` and every stage after LOAD, and add
their own source unit beside it: ``jv_frame`` adds ``jv_src`` on the AXI source port of ``jv_core``, and
``jv_stream`` adds ``jv_stream_src`` and ``s_axis_*`` and ties that port off. The parameter ``STREAM_BUILD`` of
``jv_core`` sets the build bit of the BUILD register. Inside ``jv_core`` the module ``jv_decide_pred`` holds
the prediction service ``jv_pred`` of DECIDE with its source copy and the six DECIDE lanes, and
``jv_decide_sync`` joins the end of ``jv_fme``, ``jv_md`` and the service.

A picture's lines can arrive while the previous picture is still in the pipeline, so ``jv_ctl`` presents the
geometry of the picture on the stream, not that of the running picture. It counts the pictures whose first beat
``jv_stream_src`` has taken (``picture_start``) against the commands it has popped, and selects the geometry of
the running picture or of the first, second or third queued command. A picture that is not yet running holds
the row-store half of its first row from its first beat on, because LOAD takes only the running picture. With
two halves, at most two pictures that have landed are not yet running, so the picture on the stream is at
most the third queued command, which the four-entry queue holds. It gets there only when the running picture
is fully loaded and the oldest queued picture is one CTU row high, and the first beat of the third command
then waits for a free half. The count restarts at reset and at the end of an abort, when the queue is
cleared.

Reference window
----------------

``jv_refc`` keeps twelve column slots of the reference picture. A slot holds one CTU column ``c`` of the
reference for one CTU row ``r`` (``y0 = 64 * r``) in three planes. Every stored sample is a sample of the
padded reference, the nearest sample inside the picture for any position outside it, and decimated samples
are the decimation of the padded luma as the encoding specification defines it. Samples are stored with 10
bits, zero-extended at 8 bits.

.. list-table::
   :header-rows: 1

   * - Plane
     - Window row ``k``
     - Picture row of window row ``k``
     - Samples of a row
   * - Luma
     - 0 to 165
     - ``y0 - 51 + k``
     - 64, at ``x = 64 * c`` to ``64 * c + 63``
   * - Chroma
     - 0 to 81
     - chroma row ``y0 / 2 - 25 + k``
     - 32 Cb and Cr pairs at chroma ``x = 32 * c`` to ``32 * c + 31``, Cb in the even sample and Cr in the odd
   * - Decimated
     - 0 to 39
     - decimated row ``16 * r - 12 + k``
     - 16, at decimated ``i = 16 * c`` to ``16 * c + 15``

In a P picture, ``jv_refc`` fills slots with the columns that lie in the picture, in raster order of
``(r, c)``, starting at every ``pic_start``. It fetches each column over AXI ID 0 once, and only when the
reference rows that it covers are reported: ``ref_rows >= min(r + 2, R)``, with ``R`` the picture's CTU rows,
or ``ref_last``, or ``pic_ref_complete``. In an I picture it fetches nothing.

Four consumer ports use the window, each working on one CTU at a time in raster order and taking every CTU of
a P picture, intra-only CTUs included.

.. list-table::
   :header-rows: 1

   * - Port
     - Consumer
     - Planes
     - Columns of CTU ``(r, n)``
   * - 0
     - SEARCH, ``jv_ime`` coarse search
     - decimated
     - ``n - 2`` to ``n + 2``
   * - 1
     - REFINE, ``jv_ime`` refinement
     - luma
     - ``n - 2`` to ``n + 2``
   * - 2
     - DECIDE, ``jv_fme`` and the prediction service, on the lanes
     - luma, chroma
     - ``n - 3`` to ``n + 3``
   * - 3
     - RECON, ``jv_rec``
     - luma, chroma
     - ``n - 3`` to ``n + 3``

In an I picture no port requests the window. Otherwise a port names its CTU on ``win_req`` with
``win_req_col`` and ``win_req_row`` and holds the request until ``win_grant`` rises, which happens once every
column of its range that lies in the picture is filled. ``win_grant`` is high for one cycle, in which the
request is taken, and the port raises ``win_req`` for its next CTU only after it has freed this one.
``jv_refc`` takes reference progress for a new picture from the cycle after ``pic_start``. The port may read
the window from the grant cycle up to the cycle in which it pulses ``win_free``, which ends its use of that
CTU. After every ``pic_start`` each port starts again at CTU ``(0, 0)``. A slot is
free again when every port has freed every CTU whose range contains its column. The waits for a grant are
waits on an external port and are not counted as busy.

.. list-table:: Window ports, port ``p`` in bits ``p`` times the field width upward
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``win_req[p]``, ``win_grant[p]``, ``win_free[p]``
     - in, out, in
     - CTU handshake as above
   * - ``win_req_col``, ``win_req_row``
     - in
     - CTU column and row, 6 bits each per port
   * - ``win_rd_en[p]``
     - in
     - Read request of ports 0, 1 and 3. Port 2 reads on the lanes, and its fields of ``win_rd_*`` must be 0
   * - ``win_rd_plane``
     - in
     - 0 luma, 1 chroma, 1 bit per port (port 0 reads the decimated plane and ignores it)
   * - ``win_rd_col``
     - in
     - Middle column of the read, signed, 8 bits per port
   * - ``win_rd_row``
     - in
     - 8 bits per port: the decimated row of port 0, and the row-pair word ``w`` of ports 1 and 3 in the low 7
       bits
   * - ``win_rd_data``
     - out
     - 3,840 bits per port, two cycles after the request, held until the port's next read
   * - ``win_phase``, ``win_frame``
     - out
     - Bank phase (3 bits) and frame (1 bit), together a 4-bit count that goes up by one every cycle from 0
       after reset

.. list-table:: DECIDE lanes, lane ``l`` of 0 to 5 in bits ``l`` times the field width upward
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``win_lane_rd_en``
     - in
     - 1
     - Read request of lane ``l``
   * - ``win_lane_rd_plane``
     - in
     - 1
     - 0 luma, 1 chroma
   * - ``win_lane_rd_x``
     - in
     - 10, signed
     - First sample of the read in the stored row, relative to ``64 * n``. For luma this is ``x - 64 * n``,
       and for chroma the interleaved CbCr index, pair ``p`` at ``2 p`` and ``2 p + 1``. The 72 samples of
       the read lie in ``-192`` to ``255``
   * - ``win_lane_rd_word``
     - in
     - 7
     - Row-pair word ``w`` with ``(w - win_phase) mod 8 = l + 2``
   * - ``win_lane_rd_data``
     - out
     - 1,440
     - Two cycles after the request: row ``2 w`` in bits 719 to 0, sample ``j`` in bits ``10 j + 9`` to
       ``10 j``, and row ``2 w + 1`` in bits 1,439 to 720. Held until the lane's next read

The window rows are stored in row-pair words: word ``w`` holds window rows ``2 w`` and ``2 w + 1`` of a column,
luma words 0 to 82 and chroma words 0 to 40. A read of port 1 or 3 returns word ``w`` of the columns
``col - 1``, ``col`` and ``col + 1``, row ``2 w`` in the low 1,920 bits and row ``2 w + 1`` above it. Each row
holds 192 samples of 10 bits, sample ``j`` at luma ``x = 64 * (col - 1) + j`` or, for chroma, pair ``j / 2`` at
chroma ``x = 32 * (col - 1) + j / 2``. A lane read returns the 72 samples from ``64 * n + win_lane_rd_x`` of both
rows of word ``w``, with ``n`` the column of port 2's CTU. A read of port 0 returns the five columns
``col - 2`` to ``col + 2`` of the decimated row, 80 samples in the low 800 bits, sample ``j`` at
``i = 16 * (col - 2) + j``. Columns outside the picture read as the padded reference of row ``r``, so a port
never needs a slot for them. Every column that a read returns lies in its CTU's range, counted as a column
number also left or right of the picture, so the middle column of port 0 is ``n``, that of port 1 lies between
``n - 1`` and ``n + 1`` and that of port 3 between ``n - 2`` and ``n + 2``, and a lane read lies in columns
``n - 3`` to ``n + 3``. The padding of a column outside the
picture is formed from the slot of the nearest column inside the picture, which then lies in the range too.
The decimated samples left and right of the picture are the decimation of the padded luma, which differs from
the nearest decimated sample inside the picture, so the slots of the first and the last column of a row also
keep, for every decimated row, the decimated value of the luma column ``x = 0`` and ``x = W - 1`` repeated four
times (``(4 * (p[y][x] + p[y+1][x] + p[y+2][x] + p[y+3][x]) + 8) >> 4``).

Banks and readers
~~~~~~~~~~~~~~~~~

The window has eight banks, and word ``w`` of every slot is in bank ``w mod 8``. Slots ``s``, ``s + 3``,
``s + 6`` and ``s + 9`` share the RAMs of each bank, so the three columns of a read always fall in RAMs of
different slot groups. Eight readers use the banks, and in every cycle bank ``b`` serves only reader
``(b - win_phase) mod 8``. Reader ``i`` may therefore access word ``w`` only in a cycle where
``(w - win_phase) mod 8 = i``, and a reader that steps through ascending words one a cycle keeps to the rule
once it has started.

.. list-table:: Readers
   :header-rows: 1

   * - Reader
     - User
     - Cycles
   * - 0
     - Fill and padding writes and padding reads of ``jv_refc``
     - ``win_frame`` low
   * - 0
     - Port 1, REFINE
     - ``win_frame`` high
   * - 1
     - Port 3, RECON
     - every cycle
   * - 2 to 7
     - DECIDE lanes 0 to 5
     - every cycle

``jv_fme`` reads its refinement footprints on lanes 0, 2 and 4. The prediction service of mode decision reads on
lanes 1, 3 and 5 in any cycle of the DECIDE CTU, and on all six lanes from the cycle in which ``jv_fme`` raises
``done`` until DECIDE ends the CTU. A footprint of ``S + 8`` rows takes ``(S + 8) / 2`` words, one more when it
starts on an odd window row, and ``jv_fme`` reads up to two of them a cycle. Port 1 reads eight words in every 16
cycles, which is the one row a cycle of the refinement's load schedule. Port 0 has a store of its own and no
phase rule.

The window is built this way because mode decision needs the inter predictions of three merge candidates and of
``mv_p`` for every CU, about 9,840 window rows a CTU beside the 1,640 rows of the refinement's own footprints
(section "Predictions for mode decision"). One port of two rows a cycle cannot carry them in the 2,900-cycle
DECIDE stage, while six lanes of one row-pair word each give DECIDE twelve rows a cycle. Words of two rows keep
the RAMs at ``fakeram7_64x256`` macros of 64 words, and the slot groups keep the macro count close to that of
ten private slots.

Three lanes alone are not enough for the service. Its worst request mix takes 2,971 cycles on lanes 1, 3 and 5
(``make test``, ``pred`` run ``mix_s17``), more than the 2,900 cycles of the whole DECIDE stage, because
requests of 8x8 to 32x32 CUs are limited by the lanes. ``jv_fme`` finishes a full CTU within 1,430 cycles and
never reads a lane again before its next grant, so its three lanes are lent to the service for the rest of the
CTU. The lending needs no change in ``jv_fme`` and keeps every lane's user fixed by the stage's own events, not
by content.

The fill writes a word only in a cycle where the phase gives its bank to reader 0 in a fill frame, so it never
meets a read in a RAM that it shares with a held slot. A slot is filled only while no port holds it. The
checker asserts these rules for every reader.

``jv_refc`` issues bursts of whole 32-byte beats (INCR, at most 16 beats, never across 4 KB) and pads the
samples outside the picture as they arrive. For each slot it requests every luma and CbCr row of the slot that
lies in the picture exactly once, from the row's first byte of the column (``64 * c`` samples in) to the end of
the beat that holds the column's last sample in the picture. Rows above and below the picture are not
requested, and the bytes of a last beat that lie right of the picture are dropped. With ``S`` bytes a sample,
a column of ``w`` samples in the picture therefore takes ``ceil(S * w / 32)`` beats a row. A P picture then
reads 2.547 times the size of its reference at 3840x2160 and 2.501 times at 1920x1080, at both bit depths
(``make test``, reference model test of the read ratio). AXI error responses are handled by ``jv_axi`` and ``jv_ctl``, and
the data is used as returned. While ``aborting`` is high, ``jv_refc`` drops every grant and slot, issues no
burst and discards the data of bursts still outstanding. ``idle`` is high when nothing is outstanding.

Motion search results
---------------------

``jv_ime`` runs in two stages. In SEARCH it accepts each CTU together with ``jv_ipre`` and reads the CTU's
decimated luma on block port 0 in the cycles 65 to 68 after the accept (the accept cycle is cycle 0), which
``jv_ipre`` leaves free after its copy in cycles 1 to 64. In REFINE it owns block port 1 and reads the CTU's
luma there. The coarse result goes from SEARCH to REFINE in a ring of two slots inside ``jv_ime``. The
refinement writes the integer-motion ring of two slots (REFINE to DECIDE), one word of ``JV_IMV_W`` bits per PU index of ``JV_PU_*``, and one more word, index 85,
that holds the search predictor ``c2`` of the CTU (before it is moved into the range) with its valid bit set
and a zero SAD field.
A PU without an allowed position, a PU outside the picture, and every PU of an intra-only CTU have a zero
word. Word 85 of an intra-only CTU is zero too, because such a CTU has no search predictor. For an
intra-only CTU REFINE only clears its output slot, within the stage's allowance of 64 cycles.

.. list-table:: Integer-motion word
   :header-rows: 1

   * - Field
     - Bits
     - Description
   * - ``JV_IMV_VALID``
     - 0
     - The PU has a vector
   * - ``JV_IMV_X``, ``JV_IMV_Y``
     - 9:1, 16:10
     - Vector in full samples, signed
   * - ``JV_IMV_SAD``
     - 38:17
     - SAD at the vector

DECIDE reads the words on ``imv_rd_en``, ``imv_rd_slot`` and ``imv_rd_pu`` and gets ``imv_rd_data`` two cycles
later, and frees the slot with ``imv_release``.

``jv_fme`` refines the PUs of the DECIDE CTU in post-order (four 8x8 PUs, then their 16x16 PU, four 16x16
groups, then their 32x32 PU, and the 64x64 PU last) and writes one word of ``JV_FMV_W`` bits per PU into a
result store of its own, which ``jv_md`` reads on ``fmv_rd_en`` and ``fmv_rd_pu`` (data two cycles later).
``fmv_count`` counts the PU indices finished for the CTU in that order, all 85 of them, so a PU's word is
final once the count has passed it. The word of a PU outside the picture or without an integer vector, and
every word of an intra-only CTU, is zero, and such PUs are counted as they are passed. ``jv_fme`` reads the
source on block port 2 only in cycles where ``fme_rd_grant`` is high. The top level raises it in the odd
cycles counted from the cycle in which DECIDE accepts the CTU (cycle 0) and gives the even cycles to
``jv_md``.

.. list-table:: Fractional-motion word
   :header-rows: 1

   * - Field
     - Bits
     - Description
   * - ``JV_FMV_VALID``
     - 0
     - The PU has a vector
   * - ``JV_FMV_X``, ``JV_FMV_Y``
     - 11:1, 20:12
     - Vector ``mv_p`` in quarter samples, signed
   * - ``JV_FMV_SATD``
     - 48:21
     - ``SATD_p(mv_p)``


Predictions for mode decision
-----------------------------

``jv_pred`` is the prediction service of DECIDE. ``jv_md`` asks it for one CU of the DECIDE CTU and one
quarter-sample vector at a time, and gets back either the scores of that prediction or the prediction samples.
A prediction is the luma sample interpolation and the chroma sample interpolation of the encoding
specification, section "Fractional refinement", with the default weighted prediction, read from the CTU's
reference window. The vector must be allowed for the CU (encoding specification, section "Allowed vectors"),
and the CU must lie inside the picture.

Requests are taken in order. Scores come back in request order on the score port, and samples in request
order in two result slots, which are used in turn. A score request and a sample request can be mixed freely.
The service keeps three result buffers behind the two slots, so it can form the next result while two complete
ones wait to be read.

.. list-table:: Request port
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``pred_req_valid``, ``pred_req_ready``
     - in, out
     - 1, 1
     - Request handshake
   * - ``pred_req_x``, ``pred_req_y``
     - in
     - 3, 3
     - Top-left corner of the CU in the CTU, in units of 8 luma samples
   * - ``pred_req_size``
     - in
     - 2
     - ``log2(S) - 3`` for a CU of ``S`` x ``S`` luma samples
   * - ``pred_req_mvx``, ``pred_req_mvy``
     - in
     - 11, 9
     - Vector in quarter luma samples, signed, as in the fractional-motion word
   * - ``pred_req_score``
     - in
     - 1
     - 1 returns the scores only, 0 returns the luma, Cb and Cr prediction samples in a slot

.. list-table:: Score port
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``pred_score_valid``, ``pred_score_ready``
     - out, in
     - 1, 1
     - Scores of the oldest score request
   * - ``pred_score_satd``
     - out
     - 28
     - Sum of ``SATD8`` of source minus prediction over the CU's 8x8 luma blocks, as ``JV_FMV_SATD``
   * - ``pred_score_sse_y``, ``pred_score_sse_cb``, ``pred_score_sse_cr``
     - out
     - 34 each
     - ``SSE`` of source and prediction over the CU, in luma and in each ``S / 2`` x ``S / 2`` chroma block

.. list-table:: Result slots
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``pred_valid``, ``pred_slot``
     - out
     - 1, 1
     - The oldest sample request that is not yet released is complete in slot ``pred_slot``
   * - ``pred_rd_en``, ``pred_rd_slot``, ``pred_rd_plane``
     - in
     - 1, 1, 2
     - Read of one 8x8 block of a complete slot: plane 0 luma, 1 Cb, 2 Cr
   * - ``pred_rd_block_x``, ``pred_rd_block_y``
     - in
     - 3, 3
     - 8x8 block of the plane inside the CU
   * - ``pred_rd_data``
     - out
     - 640
     - The block two cycles after the read, sample ``(y, x)`` in bits ``10*(8*y+x)+9`` to ``10*(8*y+x)``
   * - ``pred_release``
     - in
     - 1
     - Pulse: free the slot of the oldest complete request. Allowed only while ``pred_valid`` is high

The chroma prediction of an 8x8 CU is 4x4 and is returned in the top-left corner of block (0, 0) of each chroma
plane, with zeros in the rest of the block. A read of a block outside the CU returns unspecified data, and so
does a read of a slot that is not complete.

The scores need the CTU's source, which ``jv_pred`` keeps in a store of its own. ``jv_decide_pred`` writes
every block that is read on block port 2 into it, in the cycle in which the block lands, with the block layout
of the source slots (section "Source slots"). These are the luma blocks of ``jv_fme``'s source copy in the odd cycles
and the luma, Cb and Cr blocks of ``jv_md``'s copy in the even cycles. ``jv_fme`` reads luma only, so the chroma
of the scores comes from ``jv_md``'s copy, which reads every block of the CTU inside the picture, one every
second cycle from the accept. Taking the blocks from the port's own reads costs no read cycle and keeps the
port's fixed alternating schedule. A luma block written twice carries the same samples both times.

The store holds one CTU. You write the blocks of a CTU after the last score of the previous CTU has left the
score port, and issue a score request only once every block of its CU is written. ``jv_core`` meets the first
rule because it accepts a CTU only while the service is idle. ``jv_md`` meets the second because it issues score
requests behind ``jv_fme``'s results, which come long after its own copy of the same 16x16 group, and the
DECIDE checker asserts it for every score request. Sample requests do not read the store.

.. list-table:: Source write port
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``src_wr_en``
     - in
     - 1
     - Write of one block
   * - ``src_wr_plane``
     - in
     - 2
     - 0 luma, 1 Cb, 2 Cr
   * - ``src_wr_block_x``, ``src_wr_block_y``
     - in
     - 3, 3
     - 8x8 block inside the plane of the CTU (0 to 7 for luma, 0 to 3 for chroma)
   * - ``src_wr_data``
     - in
     - 640
     - The block, sample ``(y, x)`` in bits ``10*(8*y+x)+9`` to ``10*(8*y+x)``

.. list-table:: Other ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1, 1
     - Clock and synchronous active-low reset
   * - ``aborting``, ``idle``
     - in, out
     - 1, 1
     - Abort level from ``jv_ctl``, and no request outstanding
   * - ``all_lanes``
     - in
     - 1
     - Every DECIDE lane may take a block, not only those of ``LANE_SET``. It may fall only while ``idle`` is
       high, or during an abort or reset
   * - ``pic_ten_bit``
     - in
     - 1
     - Bit depth of the picture, 10 when set
   * - ``win_phase``, ``win_lane_rd_*``
     - in, out and in
     - 3, lanes
     - Bank phase and the six DECIDE lanes of the window, packed by lane (section "Reference window")

``jv_pred`` reads the reference on the DECIDE lanes of the window (section "Reference window"). It drives the
lanes of its parameter ``LANE_SET`` (``JV_PRED_LANE_SET``, lanes 1, 3 and 5) in any cycle, so ``jv_fme`` must
leave these lanes free, and every lane while ``all_lanes`` is high. ``jv_core`` raises ``all_lanes`` from
``jv_fme``'s ``done`` until DECIDE ends the CTU, and gives each even lane to ``jv_fme`` whenever ``jv_fme`` reads
on it. Its lane ports are packed by lane for all six lanes, and a lane's fields are valid only while its read
enable is high. You issue requests only while DECIDE holds its window grant for the CTU.
A request reads its footprint in blocks of eight consecutive row-pair words: ``S + 7`` luma rows in 1, 2, 3 or
5 blocks and ``S / 2 + 3`` chroma rows in 1, 1, 2 or 3 blocks, from the 8x8 to the 64x64 CU. A block takes one
lane for eight consecutive cycles and reads one word a cycle, the one that the phase rule gives the lane in
that cycle, so a block starts in any cycle and never waits for a phase. Each read covers 72 samples of two
rows from the footprint's left edge (three luma samples or one chroma pair left of the block). A word past the
last word of a plane is replaced by the word eight below it, in the same bank, because only zero filter taps
meet it.

Timing depends only on the requests, on ``all_lanes`` and on the handshakes of the score port and the slots, never
on the samples. The table gives the figures of ``make test`` (``pred`` run ``figures_s16``) on lanes 1, 3 and 5
alone, with the score port always ready and a slot released in the cycle after ``pred_valid`` rises. A stream
figure is the time from the first to the last result of 16 equal requests divided by 15, and the other is the
latency of one request on an idle service. A request's interpolation takes ``max(1, S * S / 128)`` cycles of luma
and ``max(1, S * S / 256)`` of chroma. Requests of 8x8 to 32x32 CUs are limited by the three lanes, and requests of
64x64 CUs by the interpolation.

.. list-table:: Service figures (cycles)
   :header-rows: 1

   * - CU
     - Score requests in a stream, each
     - Score request alone, request to score
     - Sample requests in a stream, each
     - Sample request alone, request to ``pred_valid``
   * - 8x8
     - 5.3
     - 33
     - 5.3
     - 25
   * - 16x16
     - 8.0
     - 35
     - 8.0
     - 27
   * - 32x32
     - 13.3
     - 51
     - 13.3
     - 43
   * - 64x64
     - 48.0
     - 95
     - 48.0
     - 87

The worst request mix of a full CTU is three merge-candidate scores for each of the 85 CUs in post-order, then
one sample request per CU for pass 1 and one for pass 2, with the slots released at once. On lanes 1, 3 and 5
alone it takes 2,971 cycles from the first request to the last result (``make test``, ``pred`` run ``mix_s17``).
With ``all_lanes`` raised 1,430 cycles after the first request, the longest time that ``jv_fme`` takes for a
full CTU, it takes 2,600 cycles, with the last score after 1,681 (``pred`` run ``mix_share_s22``). Even with the
first request in the cycle of the accept, the last result then comes 204 cycles before the 2,804 cycles that
DECIDE's largest budget leaves before the closing decision.

``pred_req_ready`` is low while reset is asserted and during an abort, which drops every request and result,
and ``idle`` is high once every taken request has left on the score port or been released. Up to 16 score
requests can be outstanding, and ``pred_req_ready`` stays low while 16 are.


Stage statistics and bounds
---------------------------

Every stage contains a ``jv_busy`` counter. It starts at a CTU's first busy cycle, counts the cycles in which
the stage works on that CTU (``busy``), and at the CTU's end reports ``stat_valid`` with ``stat_cycles``.
Cycles spent waiting on an external port or on a full output slot are not counted. ``jv_ctl`` keeps the last and
the largest count per stage for the status registers. A bound checker asserts that no count exceeds 3,000.

Abort
-----

``jv_ctl`` holds its abort level (``abort_units``, an input named ``aborting`` at the units) high from the write
of CTRL.ABORT until every unit reports ``idle``. While ``abort``
is high, each stage drops its CTU, each ring is flushed, and each AXI client stops issuing and waits for its
outstanding bursts to complete, discarding read data. A unit raises ``idle`` when it has nothing outstanding.
Then ``jv_ctl`` sends the abort records, clears the queue, marks the reference invalid and raises ABORT_DONE.

Intra candidates
----------------

``jv_ipre`` owns the intra-candidate ring of three slots (SEARCH to DECIDE). It writes one word of
``JV_CAND_W`` bits per PU, and ``jv_md`` reads them. PU indices follow ``JV_PU_*``: 0 for the 64x64 CU, 1 to 4
for the 32x32 PUs, 5 to 20 for the 16x16 PUs and 21 to 84 for the 8x8 PUs, each size in z-order. A word holds
the three best modes with their costs and, for 8x8 PUs, the four modes of the NxN candidate and its
``SATD_NxN`` (fields ``JV_CAND_*``). The word of a PU outside the picture is zero, valid bit included, and the
NxN fields of PUs larger than 8x8 are zero.

.. list-table:: Candidate word fields
   :header-rows: 1

   * - Bits
     - Field
   * - ``34*k+5`` to ``34*k``
     - Mode of rank ``k`` (``k`` = 0 to 2, lowest cost first)
   * - ``34*k+33`` to ``34*k+6``
     - Cost of rank ``k``
   * - 107:102, 113:108, 119:114, 125:120
     - NxN modes of the four 4x4 PUs, in z-order
   * - 153:126
     - ``SATD_NxN``
   * - 154
     - Valid

.. list-table:: Candidate read port
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``cand_rd_en``, ``cand_rd_slot``, ``cand_rd_pu``
     - in
     - Request, slot (2 bits), PU index (7 bits)
   * - ``cand_rd_data``
     - out
     - The word, two cycles after the request
   * - ``cand_release``
     - in
     - Pulse from DECIDE: free the oldest slot

Decision records
----------------

``jv_md`` owns the decision ring of two slots (DECIDE to RECON). It writes one word of ``JV_DEC_W`` bits per 8x8
block of the CTU, in z-order, describing the leaf CU that covers the block: its size, prediction, TU
configuration, merge index, vector and the four PU modes (fields ``JV_DEC_*``). Every 8x8 block of a CU holds
the same word. ``JV_DEC_SIZE`` is the log2 of the CU size minus 3. Fields that do not apply are zero: the modes
of PUs 1 to 3 of a 2Nx2N CU, the TU split of an NxN CU, the merge index and vector of an intra CU. The word of an
8x8 block outside the picture is zero. ``jv_rec`` reads the words on ``dec_rd_en``, ``dec_rd_slot`` and ``dec_rd_block`` (6 bits) and
gets ``dec_rd_data`` two cycles later, and frees the slot with ``dec_release``. ``jv_md`` also reports the
estimated CTU rate ``R_ctu`` to rate control (``rctu_valid``, ``rctu_value``) and the pass counts of the CTU
(``md_passes``, the MD_PASSES layout) to ``jv_ctl``.

Stage handshakes
----------------

.. list-table::
   :header-rows: 1

   * - Boundary
     - Payload
   * - ``jv_ctl`` to LOAD
     - descriptor
   * - LOAD to SEARCH
     - descriptor, source slot
   * - SEARCH to REFINE
     - descriptor, source slot, intra-candidate slot
   * - REFINE to DECIDE
     - descriptor, source slot, intra-candidate slot, integer-motion slot
   * - DECIDE to RECON
     - descriptor, source slot, decision slot

Each is ``*_valid``, ``*_ready`` and the payload signals. RECON frees the source slot through ``jv_src``'s
``src_release`` and the decision slot through ``dec_release``. DECIDE frees the intra-candidate slot.

SEARCH and DECIDE each hold two units that take a CTU in the same cycle. The stage accepts only when both units
are ready, and each unit sees the other's ready in its valid, so neither takes a CTU alone. The SEARCH to REFINE
handshake waits for both the output of ``jv_ipre`` and the coarse result of ``jv_ime``. A joined stage reports the
larger of its two units' busy counts for each CTU. DECIDE ends a CTU once ``jv_md`` has committed its decision,
``jv_fme`` has raised ``done`` and the prediction service is idle, and in that cycle it frees the integer-motion
slot and window port 2. ``jv_fme`` lets the window go at its ``done``, so DECIDE holds the port until the service
has read its last footprint. DECIDE accepts the next CTU only while the service is idle, so the service's source
store and lanes are never used for two CTUs at once.

RECON holds window port 3 itself. In a P picture it requests the port for the CTU that it accepts, reads the
footprints of its inter CUs as row-pair words after the grant, and frees the port at the CTU's commit. It takes
its next CTU only after the port has freed the last one.

The descriptor from LOAD to SEARCH passes through ``jv_rc``, which holds the CTU until its QP is chosen and
writes that QP into the descriptor. ``jv_rc`` takes ``R_ctu`` from ``jv_md`` and the bit counts that ``jv_ctl``
has matched to their CTU packets (``rc_count_valid``, ``rc_count_bits``, ``rc_count_addr``, ``rc_count_pic``).

Reconstruction output
---------------------

``jv_rec`` writes each CTU's reconstruction and side data into the recon-out ring of two slots, and the writer
``jv_recw`` sends them to memory with the ``rec_`` and ``side_`` AXI clients, waits for every write response,
sends the CTU's done record to ``jv_ctl`` on ``rec_done_*`` and frees the slot. ``jv_ctl`` owns ``m_done_*``: it
forwards the CTU records and adds the abort record once every unit is idle. It watches the records on ``m_se_*``
for CTU_START and PIC_END, so a picture completes when its PIC_END and the done record of its last CTU have
both been sent. ``jv_rc`` takes the picture-start event and the fields of PIC_START from ``jv_ctl``
(``pic_start``, ``pic_forced_intra``, ``pic_intra_distance`` and the refresh fields) and sends the abort PIC_END
on the ``se_abort_valid`` and ``se_abort_ready`` handshake. ``jv_rec`` sends its syntax
records to ``jv_rc`` on ``se_valid``, ``se_ready``, ``se_data``, ``se_type`` and ``se_last``, in the layouts of
the interface specification, and ``jv_rc`` adds the picture-start and picture-end records and drives
``m_se_*``.

.. list-table:: Recon-out write port of ``jv_recw``
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``ro_ready``, ``ro_slot``
     - out
     - A free slot exists, and the slot that RECON fills next (from ``jv_recw``'s ring)
   * - ``ro_wr_en``, ``ro_wr_plane``, ``ro_wr_y``, ``ro_wr_x16``
     - in
     - Sample write: plane (0 luma, 1 Cb, 2 Cr), row in the plane (6 bits), 16-sample column group (2 bits)
   * - ``ro_wr_mask``, ``ro_wr_data``
     - in
     - 16 sample enables and 16 samples of 10 bits, sample ``i`` at column ``16 * x16 + i``
   * - ``ro_side_en``, ``ro_side_beat``, ``ro_side_data``
     - in
     - Side data: one of the CTU's four 32-byte beats in the interface specification's layout
   * - ``ro_commit``, ``ro_desc``
     - in
     - Pulse: the slot is complete, with the CTU's descriptor
