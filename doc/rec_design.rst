Design of the RECON core
========================

The RECON core (``jv_rec_core``) rebuilds every TU of a CTU exactly as a decoder does and hands the levels and
CU information to the syntax side. It reads the decision words of the CTU, walks its CUs in z-order, predicts
each intra TU from reconstructed neighbors and each inter TU from the reference window, codes the residual on
the dedicated 4x4 path
(``jv_x4``) or on transform engine B (``jv_xfm``) with its quantizer (``jv_quant``), and writes the
reconstruction into the recon-out slot. The syntax records and the side data are built by ``jv_rec_syntax``
and the ``jv_rec_side`` inside it, which the RECON top ``jv_rec`` instantiates next to the core. Their design is
described in the syntax design note.

The arithmetic is that of the encoding specification, section "Reconstruction and syntax", and of the
transform and quantization path document. This note gives the structure, the schedule and the points the
specifications leave to the design.

Structure
---------

.. list-table:: Modules of the core
   :header-rows: 1

   * - Module
     - Purpose
   * - ``jv_rec_ctl``
     - CTU states, decision reads, CU walk, CU table, CU and CTU events, commit, busy counter
   * - ``jv_rec_tu``
     - One per component: the TUs of each CU in z-order, with the availability of their neighbors
   * - ``jv_rec_src``
     - Source prefetch through read port 3 into a beat RAM with a region per component
   * - ``jv_rec_nb``
     - One per component: neighbor buffers, reference gathering and substitution
   * - ``jv_rec_line``
     - Above-line RAMs of the picture, loaded and stored once per CTU
   * - ``jv_rec_pred``
     - Job issue, reference smoothing, DC value and the 32-lane prediction (``jv_rec_lane_ctl``,
       ``jv_rec_lane``)
   * - ``jv_rec_feed``
     - Engine B input, quantizer, dequantized-beat queue, prediction queue and reconstruction
   * - ``jv_rec_level``
     - Level writes of both paths to the syntax side
   * - ``jv_rec_out``
     - Reconstruction writes to the recon-out port
   * - ``jv_rec_mc``
     - Inter blocks of the CU table, window reads of port 3
   * - ``jv_rec_mc_filter``
     - Interpolation datapath, two rows a cycle
   * - ``jv_rec_mc_buf``
     - Two block banks and the queue of prediction beats
   * - ``jv_rec_win``
     - CTU handshake of window port 3
   * - ``jv_rec_fifo``, ``jv_rec_regfifo``
     - RAM queue with a visible head, and register queue

Normal operation
----------------

CTU sequence
~~~~~~~~~~~~

A CTU is accepted from DECIDE when the core is idle. From the accept on, the core reads the 64 decision
words (one a cycle, two cycles of latency), loads the above line and lets the TU generators and the source
prefetch run ahead. It then waits until the recon-out port has a free slot and the level bank of the CTU
(bit 0 of the CTU address) is free, and sends the CTU start event. Predictions start after that handshake.
When the last CU event has been taken, every TU is reconstructed and every write has left, the core sends
the CTU end event, stores the CTU's bottom row into the above line and waits for ``side_done``. It then raises
``ro_commit`` with the descriptor, releases the source and decision slots in the same cycle, and reports the
busy count one cycle later.

CU walk
~~~~~~~

The walker starts at block 0 and steps through the z-order by the size of the CU found in each word. A block
outside the picture is skipped. Each CU gets an entry in a table of four, which holds its position, size,
prediction, TU depth, modes, the cumulative TU counts of luma and chroma, and the cbf bits as they arrive. The
walker also marks the intra flag of every 8x8 block of the CU at once, so the TUs of a large CU see the flags
of blocks whose words arrive later.

.. list-table:: TUs of a CU
   :header-rows: 1

   * - CU
     - Luma TUs
     - Chroma TUs per component
   * - NxN (8x8 only)
     - four 4x4, mode of each PU
     - one 4x4 after the fourth luma TU
   * - 2Nx2N, TU split 0
     - ``min(size, 32)``, one or four
     - half the luma size, one per luma TU
   * - 2Nx2N, TU split 1
     - ``min(size, 32) / 2``, four or sixteen
     - half the luma size, one per luma TU, or one 4x4 for an 8x8 CU

Intra chroma uses the mode of PU 0. Every TU list is in z-order, and the cbf bits of the CU event follow that
order. Merge and AMVP CUs use the same two rows with the decided TU split, and every inter TU takes the DCT,
4x4 luma included. A skip CU also runs through these TUs (see Inter prediction), so its CU event carries
cbf bits that are all zero and its level positions are written with zeros. The CU event also carries the
vector of the decision word (``cu_mv_x``, ``cu_mv_y``). The merge index of the decision word is not read,
because it indexes mode decision's estimated list, and the syntax side finds the index in the exact list.

Chains and job issue
~~~~~~~~~~~~~~~~~~~~

Each component forms a chain: a component has at most one TU in flight, and its next TU is issued in the cycle
in which the previous one writes its reconstruction into the neighbor buffers. Luma, Cb and Cr run
independently, so the chroma TUs fill the gaps of the luma chain. A TU is issued when its chain is free, its
source beats are in the beat RAM, and, for a 4x4 TU, the 4x4 queues have room. Luma has priority over Cb,
and Cb over Cr. The reference article "Video codec chip design principles, part 07: the reconstruction
loop", section "Architecture optimization", shows why this chain of intra TUs, not throughput, bounds RECON.

Prediction
~~~~~~~~~~

The prediction pipeline has three stages:

#. Stage A (the issue cycle): the neighbor buffers of the component return the substituted references, and
   the pipeline registers them together with their [1 2 1]-smoothed copy.
#. Stage B, only for DC blocks of 16x16 and up: the DC value. Stage C computes the DC value of 4x4 and 8x8
   blocks itself, so their chains skip stage B.
#. Stage C: one beat a cycle of up to 32 samples, in the row order of the forward input. A 4x4 block is
   registered for ``jv_x4``, so ``jv_x4`` gets its prediction, source and attributes straight from registers
   (``out_pred_reg``, ``out_source_reg``, ``out_comp_reg`` and ``out_intra_reg``) and its first stage has the
   whole period. A beat of engine B goes straight into the engine without a register, which saves one cycle
   of the 8x8 chain.

Every lane computes ``(wa * a + wb * b + wc * c + wd * d + round) >> shift`` and clips it. ``a`` and ``b``
are two taps from the reference set (left 0 to 63, corner, top 0 to 63), ``c`` and ``d`` are block constants
(``top[n]`` and ``left[n]`` for planar, the DC value, ``top[0]`` or ``left[0]`` for the boundary filter of modes
26 and 10). ``jv_rec_lane_ctl`` derives the taps and weights of each lane one cycle ahead from the mode, size
and beat, including the projection of the side line by ``invAngle``. The boundary filters apply to luma below
32x32, and strong intra smoothing is off.

The stage A gather reads the next state of the neighbor buffers, so a TU can be issued in the cycle in which
the previous TU's reconstruction is written.

Inter prediction
~~~~~~~~~~~~~~~~

``jv_rec_mc`` follows the CU table with a pointer of its own, passes over intra CUs and predicts each inter
CU by H.265 clause 8.5.3.3 from its vector, with the default weighted prediction at 8 and 10 bits. It works
in blocks of ``min(size, 32)`` luma samples, so a 64x64 CU is four 32x32 quarters in z-order, and takes
each luma block and then the chroma block of the same quarter. Every block holds exactly one TU of its
component or the four TUs of a split, so the beats leave in the order in which the TU generators issue them.

A block reads its footprint from window port 3 as consecutive row-pair words: ``S / 2 + 4`` words for a luma
block of ``S`` samples (three rows above and four below) and ``S / 4 + 2`` words for its chroma block (one
above and two below), Cb and Cr together from the interleaved rows. The first read waits until
``(w - win_phase) mod 8 = 1`` for its word ``w``, which takes at most seven cycles, and the others follow one
a cycle. A read covers the three columns around its middle column, which is chosen so that the footprint
starts in the first 128 samples of the 192, and it lies between ``n - 2`` and ``n + 2`` for every allowed
vector. Near the bottom of the window a vector with a zero vertical fraction can ask for a word past the last
one (82 for luma, 40 for chroma). Its rows carry zero weight, so the block reads the word eight below, which
has the same phase.

.. list-table:: Interpolation pipeline
   :header-rows: 1

   * - Cycles after the read
     - Step
   * - 2
     - Row pair arrives, 40 samples of each row picked from the first sample of the footprint
   * - 3
     - Horizontal 8-tap (luma) or 4-tap (Cb, Cr) filter of both rows, shifted by ``BitDepth - 8``, into a
       shift register of the last ten intermediate rows
   * - 4
     - Vertical filter of two output rows from nine of the ten rows
   * - 5
     - ``(v + 2^(19 - BitDepth)) >> (20 - BitDepth)`` and clipping, which is the second shift and the
       default weighted prediction in one step
   * - 6
     - Two rows written into the block bank

The filter always runs both passes. A zero fraction selects the tap 64, and because ``64 >> (BitDepth - 8)``
is a whole power of two the result equals the copy and single-pass cases of clause 8.5.3.3.3. A footprint row
with an odd window row is handled by a ninth vertical weight, so every block starts on an even row. A word
completes an output row pair from the fifth word on (luma) or the third (chroma).

There are two block banks of 32 rows of 32 samples, so the reads of a block can start while the previous block is
drained. The banks are kept in two RAMs of row-pair words, one for the even pairs and one for the odd pairs, so a
pair from the interpolation is one write. Every beat takes its samples from four rows that start at a multiple of
four, which are one even and one odd pair, so the drain reads both RAMs at the same address, one beat a cycle. In
the next cycle it shifts the four rows to the first column of the TU, picks the lanes and writes the beat, in the
lane order of the source beats, into a RAM queue with 64 beats of luma and 32 each of Cb and Cr, Cb before Cr. The
drain counts a beat against the room of its queue from its read on, and the TU generators count it from its write.
A TU of an inter CU is issued only when the queue of its component holds all its beats, and stage C then takes the
prediction beat from the queue in place of the intra lanes. A skip CU takes the same beat as its source, so its
residual, its levels and its cbf bits are zero and its reconstruction is the prediction, written into the neighbor
buffers and the recon-out slot like any TU.

Window hold
~~~~~~~~~~~

In a P picture ``jv_rec_win`` requests window port 3 for the CTU at its accept, and ``jv_rec_mc`` reads only
after the grant. The window is freed in the cycle of the commit, or at the grant if the CTU, which then has no
inter CU, has already committed. The core takes the next CTU only once the window is freed, and reports
``idle`` only then. In an I picture the port is not requested.

Neighbor buffers
~~~~~~~~~~~~~~~~

Each component keeps three arrays for the CTU, in its own samples:

.. list-table::
   :header-rows: 1

   * - Array
     - Luma
     - Chroma
     - Contents
   * - Above
     - 128
     - 64
     - Per column, the last reconstructed sample. Columns 64 to 127 (32 to 63) hold the line above the next
       CTU and are used only by TUs at the top of the CTU
   * - Left
     - 64
     - 32
     - Per row, the last reconstructed sample. At the CTU start it holds the right column of the left CTU
   * - Diagonal
     - 31
     - 15
     - Per diagonal of 4x4 units, the bottom-right sample of the last unit written on it

The z-order is monotonic in both coordinates, so when a TU starts, every available sample above it is the
last sample written in its column, every available sample on its left is the last one written in its row, and
its corner is the last unit written on its diagonal. At the CTU start the above array is loaded from the line
RAMs, and the diagonals are set from the loaded line, from the left array and from the corner sample saved by
the left CTU.

The above line of the picture is kept in two RAMs of 120 words of 320 bits: one for luma (32 samples a word)
and one for chroma (16 Cb and 16 Cr samples a word). A CTU reads four words of each at its start and writes two
of each at its end. The intra flags of the above line are kept per 8x8 column in registers.

Availability
~~~~~~~~~~~~

The TU generator decides the availability of each 4-sample unit of the neighbors (8 luma samples for chroma)
from positions alone: inside the picture, inside the CTU row, and before the TU in z-order by a comparison of
the interleaved 4x4 coordinates. Units in the left CTU and in the CTUs above are available when they are inside
the picture. With ``pic_constrained_intra``, a unit of a CU that is not intra is unavailable. The intra flag of
each 8x8 block comes from the walk for the CTU, from the right column of the left CTU and from a line of flags
per 8x8 column for the CTUs above, corner and above-right included, so skip, merge and AMVP neighbors are all
excluded. Substitution
fills each missing unit with the last sample of the nearest available unit before it in the search order, or
with the first sample of the first available unit, by two prefix networks of six levels.

Engine B path
~~~~~~~~~~~~~

TUs of 8x8 and up go to engine B as forward blocks. The forward result is quantized as it leaves the engine,
and the dequantized beats go back into the engine as an inverse block. The engine input never interleaves the
beats of two blocks, so a dequantized beat that arrives while a forward block holds the input waits in a
64-beat RAM queue. At a block boundary a waiting inverse block goes before the next forward block. When that queue is empty
and the input is free, the beat enters the engine in the cycle it leaves the quantizer. Predictions wait in a
second 64-beat RAM queue in engine order and are added to the inverse results. With one TU per component in
flight, neither queue holds more than 48 beats.

Engine B is built with its direct 8x8 path, which the transform design note describes. An 8x8 block that starts
while no block of another size is in the engine's transpose memory is transposed in registers. Its two beats
enter back to back and its inverse results leave back to back, so an intra 8x8 TU is reconstructed 40 cycles
after its issue:

.. list-table:: Intra 8x8 TU on the direct path
   :header-rows: 1

   * - Cycles after the issue
     - Step
   * - 0
     - Stage A
   * - 1, 2
     - Stage C, forward beats into engine B
   * - 16, 18
     - Coefficients into the quantizer
   * - 22, 24
     - Dequantized beats into engine B
   * - 38, 39
     - Residual added to the prediction
   * - 40
     - Reconstruction registered and written into the neighbor buffers, and the next TU of the chain issued

A chroma 8x8 TU in flight on engine B can delay a luma 8x8 TU by a few cycles, because the engine has one
datapath. A chroma TU of 16x16 or larger uses the transpose memory, and a luma 8x8 TU that starts while it is
there goes through the memory as well, which takes at least 46 cycles.

4x4 path
~~~~~~~~

4x4 TUs, luma with the DST and chroma with the DCT, go to ``jv_x4``. With stage A in the issue cycle, stage C
in the next and eight cycles in ``jv_x4``, the next 4x4 TU of the same component is issued ten cycles after the
previous one.

Levels and reconstruction writes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The quantizer returns the levels as columns of the block. Four columns make a group of up to eight 4x4 blocks,
which queue whole in a RAM of eight groups and are written one block a cycle. The 4x4 path writes one block
per TU through a register queue, after the groups. A TU's level at (xC, yC) goes to plane position
(x + xC, y + yC) of its component. The CU event is sent once every TU of the CU has its levels written and its
cbf known.

Reconstructed beats and 4x4 blocks are split into row segments of at most 16 samples for the recon-out port.
Beats of engine B go first, because the engine has no backpressure.

Interfaces
----------

The core has the ports of ``jv_rec`` that are not driven by the syntax side, and the interface to it.

.. list-table:: Interface to the syntax side
   :header-rows: 1

   * - Signal
     - Direction
     - Description
   * - ``lv_wr_en``, ``lv_wr_bank``, ``lv_wr_comp``, ``lv_wr_x4``, ``lv_wr_y4``, ``lv_wr_data``
     - out
     - One 4x4 block of levels a cycle, lane ``4 * r + c`` for row ``r`` and column ``c``
   * - ``lv_bank_free``
     - in
     - Per bank, the syntax side has finished with the bank's previous CTU
   * - ``cu_valid``, ``cu_ready`` and the ``cu_*`` fields
     - out, in
     - CU event after all levels of the CU are written
   * - ``ctu_start_valid``, ``ctu_start_ready``, ``ctu_desc``
     - out, in
     - Before the CTU's first level write
   * - ``ctu_end_valid``, ``ctu_end_ready``
     - out, in
     - After the CTU's last CU event
   * - ``side_done``
     - in
     - The side data of the CTU is written. Taken as a pulse at any time after the start event
   * - ``cu_mv_x``, ``cu_mv_y``
     - out
     - Vector (16 bits each, signed) of the CU's decision word, with the CU event

.. list-table:: Other ports of the core
   :header-rows: 1

   * - Port
     - Description
   * - ``aborting``, ``idle``
     - Abort request, and nothing outstanding
   * - ``pic_width``, ``pic_height``, ``pic_ten_bit``, ``pic_constrained_intra``, ``pic_inter``
     - Picture parameters (``pic_inter`` set in a P picture)
   * - ``win_req``, ``win_req_col``, ``win_req_row``, ``win_grant``, ``win_free``
     - CTU handshake of window port 3
   * - ``win_rd_en``, ``win_rd_plane``, ``win_rd_col``, ``win_rd_word``
     - Read of window port 3: plane (0 luma, 1 CbCr), middle column (signed, 8 bits), row-pair word (7 bits)
   * - ``win_rd_data``, ``win_phase``
     - Rows ``2w`` (bits 1,919 to 0) and ``2w + 1`` of the three columns two cycles after the read, and the
       3-bit bank phase
   * - ``in_valid``, ``in_ready``, ``in_desc``, ``in_src_slot``, ``in_dec_slot``
     - CTU from DECIDE
   * - ``src_rd_*``, ``src_release``
     - Source read port 3 and the source slot release
   * - ``dec_rd_*``, ``dec_release``
     - Decision words and the decision slot release
   * - ``ro_ready``, ``ro_slot``, ``ro_wr_*``, ``ro_commit``, ``ro_desc``
     - Recon-out write port
   * - ``external_stall``, ``stat_valid``, ``stat_cycles``
     - Busy counter

RECON top
~~~~~~~~~

``jv_rec`` has the ports of the core except the interface to the syntax side and ``external_stall``, and adds
``pic_qp`` (the slice QP), the side-data beats ``ro_side_en``, ``ro_side_beat`` and ``ro_side_data`` and the
syntax port ``se_valid``, ``se_ready``, ``se_data``, ``se_type`` and ``se_last``. It reports ``idle`` when the
core and the syntax side are both idle.

Busy count
~~~~~~~~~~

The count starts at the accept. A cycle is not counted while the core waits for the recon-out slot or the
level bank before the start event, while ``external_stall`` is high, or while ``jv_rec_mc`` has an inter CU to
predict and waits for the window grant. ``jv_rec`` drives ``external_stall``
while the syntax port holds a record that the sink does not take.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Structure
     - Words x bits
     - Bits
     - Built from
     - Access a cycle
   * - Line buffers (``jv_rec_line``, ``u_luma`` and ``u_chroma``)
     - 2 x 120 x 320
     - 76,800
     - ``jv_ram_1r1w``, 5 ``fakeregfile_128x64`` macros each
     - One write and one read in each
   * - Motion beat queue (``jv_rec_mc_buf``, ``u_ram``), 64 luma and 32 each of Cb and Cr beats
     - 128 x 320
     - 40,960
     - ``jv_ram_1r1w``, 5 ``fakeregfile_128x64`` macros
     - One write and one read
   * - Dequantized beat queue (``jv_rec_feed``, ``u_dequant``)
     - 64 x 518
     - 33,152
     - ``jv_ram_1r1w``, 9 ``fakeregfile_64x64`` macros
     - One write and one read
   * - Source beats (``jv_rec_src``, ``u_ram``) and the prediction queue (``jv_rec_feed``, ``u_pred``)
     - 64 x 320 each
     - 20,480 each
     - ``jv_ram_1r1w``, 5 ``fakeregfile_64x64`` macros each
     - One write and one read in each
   * - Motion prediction rows (``jv_rec_mc_buf``, ``u_even`` and ``u_odd``), two banks of 32 rows
     - 2 x 16 x 640
     - 20,480
     - ``jv_ram_1r1w``, 14 ``fakeregfile_32x46`` macros each
     - One row pair written, and one read in each
   * - Level groups (``jv_rec_level``, ``u_groups``)
     - 8 x 2,063
     - 16,504
     - ``jv_ram_1r1w``, 45 ``fakeregfile_32x46`` macros
     - One write and one read
   * - Transpose banks of engine B (``u_feed.u_engine.u_tpm``)
     - 32 banks of 64 x 16
     - 32,768
     - Flops, with no reason in their access (see the design of ``jv_xfm``)
     - One read or one write in every bank, each bank at a row of its own
   * - Vertical filter window (``jv_rec_mc_filter``, ``window_reg``)
     - 10 x 32 x 16
     - 5,120
     - Flops, because the window shifts by two rows and the filter reads all ten rows every cycle
     - Every row written, every row read
   * - Output beat queue (``jv_rec_out``, ``u_beats``)
     - 8 x 342
     - 2,736
     - Flops, below 4,096 bits
     - One write and one read
   * - Source band (``jv_rec_src``, ``band_sample``)
     - 8 x 32 samples of 10 bits
     - 2,560
     - Flops, below 4,096 bits
     - Eight rows of eight samples written, 32 samples read at computed positions
   * - Level block queue (``jv_rec_level``, ``u_blocks``)
     - 8 x 266
     - 2,128
     - Flops, below 4,096 bits
     - One write and one read
   * - Decision words and vectors of the CTU (``jv_rec_ctl``, ``word_reg`` and ``motion_reg``)
     - 64 x (30 + 32)
     - 3,968
     - Flops, below 4,096 bits
     - One write and one read at shared addresses
   * - Neighbor buffers (``jv_rec_nb``, ``u_nb_luma``, ``u_nb_cb``, ``u_nb_cr``): above, left and corner samples
     - 223 luma and 111 Cb and Cr samples of 10 bits
     - 2,230, 1,110 and 1,110
     - Flops, each below 4,096 bits
     - Up to a whole edge written, every sample read
   * - TU job queues (``jv_rec_tu``, ``u_jobs``)
     - 3 x 4 x 56
     - 672
     - Flops, below 4,096 bits
     - One write and one read in each

Engine B carries the only store of the unit that is kept in flops over 4,096 bits without a reason in its access,
the transpose banks that the design of ``jv_xfm`` describes. They are listed among the known issues. The vertical
filter window needs more rows a cycle than a macro port gives, and it is written as one vector so that it is not
inferred as a memory. The registers at the heads of the level and dequantized queues, the staging of a level group
and the pipelines of engine B, the quantizer and ``jv_x4`` are not listed.

Abort and reset
---------------

On ``aborting`` the core drops the CTU and flushes its queues. In the first cycle of the abort it can still
issue a decision, source or window read, whose data it drops. Engine B has no flush, so a block that is half
fed is completed with zero beats, and the core reports ``idle`` only when the engine, the quantizer and
``jv_x4`` are empty. Results that leave them during the abort are dropped. The above line, the neighbor arrays
and the intra flags are not cleared: a new picture starts at CTU 0, where none of them is available. After
reset every control register, pointer and counter is cleared.

Verification
------------

The testbench ``tb_rec`` runs the whole stage, the core with ``jv_rec_syntax``, and stands in for the source
slots, the decision ring, ``jv_recw`` and the syntax sink, which stalls at random and once for 10,000 cycles.
It compares with the RECON model (``rec_ctu`` of the model package): the reconstruction of every CTU sample by
sample, every record in order, the side data, and, at the interface of the core, the levels of each bank and
every CU event. It also checks the busy count of every CTU. During an abort the sink keeps taking records and
drops them, as the packer does. The checker ``jv_rec_chk`` asserts the handshakes, the ownership of the
recon-out slot and the level bank, one TU per component in flight, a valid prediction code in every CU event,
window reads only under the grant, in the phase of reader 1 and within the rows of the plane, interpolated
rows written only into a block bank that a block holds, and that no queue without backpressure overflows. The
checkers of ``jv_xfm``, ``jv_tpm``, ``jv_quant``, ``jv_x4``, ``jv_busy`` and ``jv_rec_syntax`` are bound as
well.

The runs named ``inter_*`` code P pictures. ``gen.py`` makes a reference picture and gives it to the model
(``PictureState`` with its reference), and either draws random skip, merge and AMVP decisions with allowed
vectors or takes the decisions of the mode-decision model after its motion search. A window model in the
testbench grants port 3 after a random delay, checks that requests follow the CTUs in raster order, and
answers each read from the padded reference two cycles later, checking the grant, the column range
``n - 2`` to ``n + 2``, the word range and the phase rule. These runs compare the reconstruction, the levels,
the CU events with their vectors, the syntax records and the side data.

.. list-table:: P-picture runs
   :header-rows: 1

   * - Run
     - Stimulus
   * - ``inter_random_8``, ``inter_cut_8``
     - Random inter and intra CUs with any allowed vector, often at the range limits. Cut CTUs of 8 and 56
       lines and 8 columns
   * - ``inter_corners_10``
     - Every vector points at the nearest picture corner at the range limit, with random fractions
   * - ``inter_qpm12_10``, ``inter_qp51_10``
     - QP -12 and 51 at 10 bits
   * - ``inter_constrained_10``, ``inter_constrained_8``
     - Constrained intra prediction, intra CUs next to inter CUs in the same and in neighboring CTUs
   * - ``inter_cu*``
     - Inter CUs of one size and TU split, noise at QP 0, with the schedule checked
   * - ``inter_md_8``
     - A panned picture decided by the mode-decision model with its motion search
   * - ``inter_abort_10``
     - Abort while the window is held
   * - ``inter_abort_short_8``
     - Abort in the cycle in which the first luma block of CTU 1 reads its last word. The abort is held only
       until RECON reports ``idle``, as ``jv_ctl`` holds it, and CTU 0 is offered again in the first cycle
       after it, so the core is flushed for four cycles while the block's words are in the interpolation
       pipeline. The run fails if the flush is longer or the last word was not read in the abort's first cycle

.. list-table:: Results of ``make test T=rec``
   :header-rows: 1

   * - Figure
     - Run
     - Measured
     - Target
   * - Luma 4x4 TU, issue to reconstruction
     - ``worst4x4_8``, ``worst4x4_10``
     - 10 cycles
     - 10 cycles
   * - Luma 8x8 TU, issue to reconstruction, every TU an intra 8x8
     - ``worst8x8_10``, ``chain8x8_8``
     - 40 cycles
     - 40 cycles
   * - Luma 8x8 TU, issue to reconstruction, decisions of the mode-decision model
     - ``md_8``
     - 40 to 42 cycles
     - not checked
   * - Busy cycles, every TU an intra 4x4, noise at QP 0
     - ``worst4x4_8``, ``worst4x4_10``
     - 2,585
     - 2,624 (2,560 and 64 of fill and drain)
   * - Busy cycles, every TU an intra 8x8, noise at QP 0
     - ``worst8x8_10``, ``chain8x8_8``
     - 2,589
     - 2,624
   * - Busy cycles, decisions of the mode-decision model, 8 bits, QP 27
     - ``md_8``
     - 2,441
     - 2,624
   * - Busy cycles, every CU an inter 8x8 with 8x8 TUs, noise at QP 0
     - ``inter_cu8_8``
     - 2,603
     - 2,624
   * - Busy cycles, every CU an inter 8x8 with 4x4 luma TUs
     - ``inter_cu8_split_10``
     - 2,600
     - 2,624
   * - Busy cycles, every CU an inter 16x16 with one 16x16 TU
     - ``inter_cu16_10``
     - 1,408
     - 2,624
   * - Busy cycles, every CU an inter 16x16 with 8x8 TUs
     - ``inter_cu16_8``
     - 2,610
     - 2,624
   * - Busy cycles, every CU an inter 32x32 with one 32x32 TU
     - ``inter_cu32_10``
     - 1,073
     - 2,624
   * - Busy cycles, every CU an inter 32x32 with 16x16 TUs
     - ``inter_cu32_split_8``
     - 1,434
     - 2,624
   * - Busy cycles, an inter 64x64 CU with 32x32 TUs
     - ``inter_cu64_10``
     - 1,073
     - 2,624
   * - Busy cycles, an inter 64x64 CU with 16x16 TUs
     - ``inter_cu64_8``
     - 1,441
     - 2,624

The runs ``worst4x4_8``, ``worst4x4_10``, ``worst8x8_10`` and ``chain8x8_8`` fail on a CTU above the schedule
of the encoding specification (``40 * n8 + 64`` busy cycles) and on a TU above the latency limit, and ``md_8``
and ``md_10`` on a CTU above the schedule. The 4x4 figure of 2,585 cycles includes 11 cycles from the start
event to the first TU and 12 cycles from the last TU to the commit, and the 8x8 figure of 2,589 cycles 12 and
15.

In the runs with random decisions, a luma 8x8 TU that starts while a chroma TU of 16x16 or larger is in engine
B's transpose memory waits for that TU's column pass and takes up to 75 cycles (``qp_step_10``, ``wide_10``).
These runs check the reconstruction and the records, not the schedule.

Limits
------

The inter figures are set by the TU chains, as for intra CUs: a component still has one TU in flight, and a
skip CU costs as much as a coded CU of its TU split. The interpolation runs ahead of the chains, limited by the
four CU table entries and the beat queue. A chain of inter TUs does not need the previous TU's reconstruction,
so inter TUs could overlap, which this design does not do.

The longest paths are stage A (next-state neighbor arrays, gather, substitution and smoothing) and stage C
(two 129-input taps and four small products per lane, and for engine B the residual and the engine's input
multiplexer), and in the interpolation the 40-sample pick from 192 samples (a shift in seven steps) and the 8-tap
horizontal filter, each in one cycle. They have not been synthesized for timing yet.
