Source load and AXI master design
=================================

This note covers the AXI4 master ``jv_axi``, the LOAD stage of the frame build ``jv_src``, the slot-ownership
controller ``jv_ring`` and the RAM wrapper ``jv_ram_1r1w``. The ports that other units see are defined in the
microarchitecture document. This note gives the structure behind them and the points that the specification
leaves to the design.

AXI master
----------

``jv_axi`` has a read side and a write side that share no state, so a read is never held behind a write.

On the read side, the two read clients are arbitrated round-robin into one request register that drives
``m_axi_ar*``. A client request is granted in the cycle that it is copied into that register, so
``*_ar_ready`` is high for exactly the cycles in which a request is taken, one request per cycle at most.
``m_axi_rready`` and ``m_axi_bready`` are high from the second cycle after reset. The master's valid and ready outputs
are gated with ``rst_n``, so they are low for the whole reset, also before its first clock edge. Read data is registered once and routed by ID, so
``*_r_valid``, ``*_r_data``, ``*_r_last`` and ``*_r_error`` follow the AXI beat by one cycle. A beat with an ID
other than 0 or 1 is dropped.

On the write side, the two write clients are arbitrated round-robin into the AW register in the same way. The
grant also pushes the client into a four-entry W order FIFO, and the W beats of the oldest granted burst are
passed through a two-entry buffer to ``m_axi_w*``. W data can therefore be sent before its AW is accepted, as
AXI allows. A client's ``*_w_ready`` depends only on the order FIFO and the buffer level, never on
``m_axi_wready`` in the same cycle. Write responses are registered and routed by ID like read data.

.. list-table:: ``jv_axi`` parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``READ_OUTSTANDING``
     - 64
     - Read bursts that may be outstanding per read ID
   * - ``WRITE_OUTSTANDING``
     - 32
     - Write bursts that may wait for a response per write ID
   * - ``W_ORDER_DEPTH``
     - 4
     - Granted write bursts whose data is not yet sent

``jv_axi`` keeps the address of every outstanding burst in a FIFO per ID, because an error is reported with the
address of its burst. These FIFOs are the only limit on outstanding transactions: a client is not granted while
the FIFO of its ID is full. At 4K60 with 10-bit samples, the reference window reads about 1,000 beats per CTU in
4-beat bursts, which is 250 bursts in 3,000 cycles. At a read latency of 500 cycles about 42 of them are in
flight, against a limit of 64, so the reference stream keeps its rate up to a latency of about 770 cycles.
Source reads issue about 100 bursts back to back. The first 64 go out at once and the rest follow as the first
ones return, so a CTU loads in about two latencies plus 400 beats, well inside 3,000 cycles. At 8 bits the
bursts are half as long and just as many. Reconstruction writes are 96 bursts per CTU, so 32 outstanding bursts
cover a response latency of 1,000 cycles. Four order entries are enough because the W channel carries one beat
a cycle and AW only has to stay ahead of it.

Error reports
~~~~~~~~~~~~~

Every read beat with SLVERR or DECERR (``rresp[1]`` set) and every write response with an error produces one
report on ``err_valid``, with ``err_write`` and ``err_addr``, the start address of the burst. The report comes
two cycles after the beat or response on the AXI port. When a read error and a write error meet in one cycle,
the read error is reported first and the write error in the next cycle without a read error. While a write
error waits, further write errors are merged into it, so only the first of them is reported. The first error
that ``jv_ctl`` sees is therefore always the oldest one.

``idle`` is high when no burst is outstanding or waiting on any channel and no report is pending.

LOAD stage
----------

``jv_src`` loads one CTU at a time into a source slot. It accepts a descriptor when the source ring has a free
slot, fills that slot from memory, commits it to the ring and offers the descriptor with the slot number on
``out_*``. The descriptor waits in an output register while LOAD already loads the next CTU.

.. list-table:: ``jv_src`` ports beyond the microarchitecture document
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``pic_width``, ``pic_ten_bit``, ``pic_src_luma``, ``pic_src_chroma``, ``pic_src_luma_stride``,
       ``pic_src_chroma_stride``
     - in
     - 12, 1, 40, 40, 16, 16
     - Picture parameters from ``jv_ctl``
   * - ``ctu_valid``, ``ctu_ready``, ``ctu_desc``
     - in, out, in
     - 1, 1, 64
     - CTU descriptor from ``jv_ctl``
   * - ``out_valid``, ``out_ready``, ``out_desc``, ``out_slot``
     - out, in, out, out
     - 1, 1, 64, 3
     - Loaded CTU and its slot, to SEARCH
   * - ``src_release``
     - in
     - 1
     - Pulse from RECON: free the oldest slot (the ring's ``cons_release``)
   * - ``src_cons_valid``, ``src_cons_slot``
     - out
     - 1, 3
     - The ring's ``cons_valid`` and ``cons_slot``: the slot that ``src_release`` frees
   * - ``src_ar_*``, ``src_r_*``
     - 
     - 
     - Read client of ``jv_axi``, ID 1. ``src_r_last`` and ``src_r_error`` are not used, because the data is used
       as returned and the beats are counted
   * - ``rd_*``, ``nb_*``
     - 
     - 
     - Block and neighbor read ports, port ``p`` in bits ``p`` times the field width upward
   * - ``stat_valid``, ``stat_cycles``
     - out
     - 1, 16
     - Busy cycles of the CTU just committed
   * - ``aborting``
     - in
     - 1
     - Abort level from ``jv_ctl``
   * - ``idle``
     - out
     - 1
     - No CTU in progress, no read outstanding and no descriptor offered

Sequence and schedule
~~~~~~~~~~~~~~~~~~~~~

A CTU goes through the steps below. Only the beats that hold samples of the picture are fetched, so the
fetch step shrinks with the part of the CTU inside the picture.

.. list-table:: LOAD steps at 10 bits (8 bits in parentheses)
   :header-rows: 1

   * - Step
     - Busy cycles
     - Work
   * - Accept and set up
     - 2
     - Latch the descriptor and the slot, derive the beat positions of the CTU
   * - Left column
     - 4 (not for column 0)
     - Write the left neighbor column kept from the previous CTU into the slot
   * - Fetch
     - 402 (202) beats, 400 (200) in column 0, plus 3
     - Luma above line (9 or 5 beats), CbCr above line (9 or 5), 64 luma lines (4 or 2 beats each), 32 CbCr
       lines (4 or 2 beats each), for a full CTU
   * - Drain
     - 18
     - Copy the 16 decimated rows into the slot, write the above and left groups outside the picture
   * - Commit
     - 1
     - Commit the slot and load the output register

A full CTU therefore takes 430 busy cycles at 10 bits and 230 at 8 bits (424 and 224 in column 0), counted by
a ``jv_busy`` counter and reported on ``stat_valid``. A CTU of ``w`` by ``h`` samples inside the picture fetches
``3 * h / 2`` lines of ``ceil(bytes * w / 32)`` beats and up to four above beats, so the 8x8 CTU at the right
edge of a 200-sample picture takes 44 busy cycles at 10 bits. ``make test T=src`` checks every CTU against
the schedule figure of the frame build. Only the cycles in which a source beat arrives count during the
fetch, and the cycles spent waiting for a free slot or for ``out_ready`` do not count. Requests are issued at one
burst every two cycles at most, ahead of the data.

Burst requests
~~~~~~~~~~~~~~

All lines are fetched as whole 32-byte beats, a CTU line being 4 beats at 10 bits and 2 at 8 bits. The above
lines cover x = -1 to 127 for luma and x = -1 to 63 for CbCr, one beat to the left of the CTU and one CTU width
to the right. A run of beats becomes one burst, split where it would cross a 4 KB boundary. The edge of the
picture limits what is read:

* only the lines inside the picture are fetched, ``h`` luma and ``h / 2`` CbCr lines for a CTU of height ``h``;
* a line ends at the last beat that holds picture samples, above lines included;
* the above line of CTU row 0 reads line 0, and its left beat is not fetched in CTU column 0.

Beats of one ID return in order, so the data side walks the same sequence of lines and beats and needs no
burst information.

Edge padding
~~~~~~~~~~~~

Each beat is split into samples (16 of 10 bits, LSB-aligned in 16-bit words, or 32 of 8 bits), and the CbCr
beats into Cb and Cr. A sample right of the picture width is replaced by the last sample of the picture line,
which is at a fixed position of the last beat because the width is a multiple of 8. In CTU column 0 the above
sample at x = -1 is the one at x = 0, and the left column is the CTU's own column 0. In other columns the left
column is column 63 (CbCr column 31) of the previous CTU, kept in registers while that CTU loads.

The slot holds only the lines and beats that were fetched, yet every position outside the picture reads as the
nearest sample inside it, as the microarchitecture specification requires:

* the block read port repeats the last column and the last line inside the picture into the rest of a block,
  from the width and height of the CTU that each slot keeps from its descriptor;
* the drain step writes the above groups past the last fetched beat with the last above sample, and the left
  groups below the picture with the left sample of the last line;
* the drain step completes each decimated row as described under Decimation.

Bank mapping
~~~~~~~~~~~~

A slot stores its samples as words of eight horizontally adjacent samples (80 bits) in eight banks. The
mapping is the concurrent memory of the article "Video codec chip design principles, part 07: the
reconstruction loop" (section "VLSI implementation: concurrent memory"), which places horizontally adjacent
1x8 rows, and vertically adjacent ones, in different banks so that the raster lines from the bus and the blocks
of the encoder both access every bank once. The article uses four banks. Here eight are used, so that an 8x8
block is read in one cycle.

The word ``k`` of line ``y`` of a plane is held in bank ``(k + y) mod 8``. For Cr, ``k`` runs from 4 to 7, so a CbCr
beat writes its Cb and Cr words to different banks.

.. list-table:: Bank of word ``k`` in luma line ``y``
   :header-rows: 1
   :stub-columns: 1

   * - ``y mod 8``
     - k = 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - 0
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - 1
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 0
   * - 2
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 0
     - 1
   * - 3
     - 3
     - 4
     - 5
     - 6
     - 7
     - 0
     - 1
     - 2
   * - 4
     - 4
     - 5
     - 6
     - 7
     - 0
     - 1
     - 2
     - 3
   * - 5
     - 5
     - 6
     - 7
     - 0
     - 1
     - 2
     - 3
     - 4
   * - 6
     - 6
     - 7
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
   * - 7
     - 7
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6

A beat writes two words (four at 8 bits) of one line, always to different banks. A read of block
(``bx``, ``by``) takes word ``bx`` of eight consecutive lines, one from each bank, and rotates the bank outputs by
``bx`` (``bx + 4`` for Cr) back into block rows. Each bank is a ``jv_ram_1r1w`` of 132 words:

.. list-table:: Word address in a main bank
   :header-rows: 1

   * - Plane
     - Address
   * - Luma line ``y`` (0 to 63)
     - ``y``
   * - Cb line ``y`` (0 to 31), words 0 to 3
     - ``64 + y``
   * - Cr line ``y`` (0 to 31), words 4 to 7
     - ``96 + y``
   * - Decimated line ``y`` (0 to 15), words 0 and 1
     - ``128 + 2 * (y / 8) + k``

The neighbor lines are held as groups of eight samples in four more banks of 16 words per slot, group ``g`` of a
line in bank ``g mod 4`` (``g + 2`` for the Cr lines). A luma above beat completes two groups (four at 8 bits) and
a CbCr above beat one Cb and one Cr group (two each), all in different banks, so the groups are written as the
beats arrive.

.. list-table:: Neighbor line layout
   :header-rows: 1

   * - ``nb_line``
     - Groups
     - Word addresses
   * - 0, luma above
     - 0 to 16
     - 0 to 4
   * - 1, luma left
     - 0 to 7
     - 5, 6
   * - 2, Cb above
     - 0 to 8
     - 7 to 9
   * - 3, Cb left
     - 0 to 3
     - 10
   * - 4, Cr above
     - 0 to 8
     - 11 to 13
   * - 5, Cr left
     - 0 to 3
     - 14

The last group of an above line (luma group 16, Cb and Cr group 8) holds x = 127 (63 for CbCr) in all eight
samples. A group number past the end of its line, and ``nb_line`` 6 or 7, return unspecified data.

Read ports
~~~~~~~~~~

Every slot has its own banks, and the stages work on different CTUs, so the four block ports and the four
neighbor ports read different slots and never wait for each other. In the request cycle, each slot takes the
bank addresses of the port that names it. One cycle later the banks deliver their words, and the port selects its
slot, rotates the words into block rows and registers them, so ``rd_data`` and ``nb_data`` are valid two cycles
after ``rd_en`` and ``nb_en`` and hold until the port's next read. A block that reaches past the picture is read at
the last block inside it, and the second cycle repeats its last column and line inside the picture before the
register. When two ports name the same slot in one cycle,
the lowest-numbered port is served and the other receives unspecified data. A port must read only a slot that
its stage holds, and never the slot being loaded. The checker asserts both rules. Block positions outside a
plane (``bx`` or ``by`` above 3 for Cb and Cr, above 1 for the decimated plane) return unspecified data.

Decimation
~~~~~~~~~~

While luma lines arrive, the sums of four adjacent samples are accumulated over four lines in 16 accumulators
of 14 bits. After every fourth line the row of 16 means, ``(sum + 8) >> 4``, is written to a 16-row staging
``jv_ram_1r1w``. The drain step copies the 16 rows into the slot, because the bank writes of the arriving beats
may use any bank in any cycle. The same rule holds at 8 and 10 bits.

The means of a CTU at the picture edge are those of its replicated samples. Because the width and height are
multiples of 8, a 4x4 block is either inside the picture or wholly outside it, and the drain step forms the
outside means without the missing lines:

* right of the picture, ``(e0 + e1 + e2 + e3 + 2) >> 2`` of the last samples of the block's four lines;
* below the picture, ``(b0 + b1 + b2 + b3 + 2) >> 2`` of the block's four samples of the last line, kept when
  that line arrives;
* below and right of the picture, the last sample of the last line.

Abort
~~~~~

While ``aborting`` is high, ``ctu_ready`` is low, the CTU in progress is dropped, the output register is cleared
and the source ring is flushed. A burst request that is waiting is still completed, then no more are issued.
Beats still outstanding are counted and discarded. ``idle`` rises when no beat is outstanding and LOAD is back
in its idle state.

Slot ownership
--------------

``jv_ring`` keeps a fill pointer, a free pointer and a count. ``prod_ready`` is high while the count is below
``SLOTS``, and ``cons_valid`` while it is above zero. A commit or release outside these conditions is ignored. A
commit and a release in one cycle leave the count unchanged. ``flush`` takes priority over both and returns the
ring to its reset state, so the next slot filled after a flush is slot 0.

The SymbiYosys proof in ``dv/formal/ring`` runs the controller at ``SLOTS = 3`` against a shadow queue of the
filled slots. It shows by k-induction that a slot is never given to the producer while it is held, that the
consumer always sees the oldest filled slot, that slots are filled in ring order with none lost or given twice,
that the count equals the number of filled slots, and that a flush frees every slot. ``make formal`` runs it.
The same properties, with a shadow of the held slots, are concurrent assertions in
``dv/checkers/jv_ring_chk.sv``, bound to every ring.

RAM wrapper
-----------

``jv_ram_1r1w`` has a write port (``we``, ``waddr``, ``wdata``) and a read port (``re``, ``raddr``, ``rdata``) on
one clock. Read data appears in the cycle after ``re`` and holds until the next read. A read of the address
written in the same cycle returns the old word. ``we`` has one bit per write lane (parameter ``LANES``, 1 by
default), and each bit writes ``WIDTH / LANES`` bits of the word. The behavioral array maps to the ASAP7
fakeregfile macros in synthesis when it holds more than 4,096 bits, or at any size with ``ALWAYS_MACRO`` set.
A macro whose bits all lie in one lane is written with that lane's enable on ``wen_in`` and its bit mask held
high. Only a macro that spans several lanes takes the lane enables on its bit mask. This keeps a lane enable
off the mask pins, where before placement one gate would drive every mask bit of the RAM.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Structure
     - Words x bits
     - Bits
     - Built from
     - Access a cycle
   * - Source slot main banks of ``jv_src`` (``jv_src_slot``, ``g_main[*].u_ram``)
     - 48 banks of 132 x 80 (8 a slot)
     - 506,880
     - ``jv_ram_1r1w``, 4 ``fakeregfile_128x64`` macros a bank
     - One write and one read in each bank, each at its own address
   * - Source slot neighbor banks of ``jv_src`` (``jv_src_slot``, ``g_neighbor[*].u_ram``)
     - 24 banks of 16 x 80 (4 a slot)
     - 30,720
     - ``jv_ram_1r1w`` with ``ALWAYS_MACRO``, 2 ``fakeregfile_32x46`` macros a bank
     - One write in each bank at its own address, one read at an address shared by the four banks of a slot
   * - Decimated row staging of ``jv_src`` (``jv_src_assemble``, ``u_dec_rows``)
     - 16 x 160
     - 2,560
     - ``jv_ram_1r1w``, flops, below 4,096 bits
     - One write and one read
   * - Burst address FIFOs of ``jv_axi``, read IDs (``jv_axi_rd``, ``u_ref_fifo`` and ``u_src_fifo``)
     - 2 FIFOs of 64 x 40
     - 2,560 each
     - ``jv_ram_1r1w``, flops, below 4,096 bits each
     - One push and one pop in each FIFO
   * - Burst address FIFOs of ``jv_axi``, write IDs (``jv_axi_wr``, ``u_rec_fifo`` and ``u_side_fifo``)
     - 2 FIFOs of 32 x 40
     - 1,280 each
     - ``jv_ram_1r1w``, flops, below 4,096 bits each
     - One push and one pop in each FIFO
   * - W beat buffer of ``jv_axi`` (``jv_axi_wr``, ``beat_reg``)
     - 2 x 289
     - 578
     - Flops, below 4,096 bits
     - One write and one read

Up to four neighbor groups land in one cycle, and a Cb and a Cr group of the same cycle go to different
addresses, so the four neighbor banks of a slot keep a write address each and are four RAMs. Each holds only
1,280 bits, and they are placed as macros because the 24 banks of the store hold 30,720 bits. Each burst
address FIFO serves one AXI ID with its own pointers, so the four FIFOs are separate structures, each below
4,096 bits. Neither unit keeps more than 4,096 bits in flops. Pipeline registers, such as the 2,560 bits of read
data of the four source read ports, are not listed. ``jv_ring`` holds only its two slot pointers and its count.
