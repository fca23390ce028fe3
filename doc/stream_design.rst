Stream source design
====================

``jv_stream_src`` is the LOAD stage of the stream build. It takes raster lines on ``s_axis_*``, keeps two CTU
rows in a row store and the last line pair of each row in an above-line ring, and copies each CTU into a source
slot of the same ``jv_src_store`` that the frame build uses. Where the unit sits in the block is described in
the microarchitecture document (Stream build source). The line order, the faults and the row rules are those of
the interface specification (Stream input) and the encoding specification (Stream build).

The unit has five parts:

.. list-table::
   :header-rows: 1

   * - Module
     - Work
   * - ``jv_stream_src_intake``
     - Splits beats into row store words and ring entries, records the length of every line, owns the two row
       halves, hands the rest of a cut picture to the fill engine, and reports stream faults
   * - ``jv_stream_src_fill``
     - The fill engine: writes the rest of cut pictures beside the intake
   * - ``jv_stream_src_rows``
     - The row store, eight ``jv_ram_sp`` banks, each written by the intake or the fill engine
   * - ``jv_stream_src_load``
     - Copies a CTU from the row store and the ring into its slot, with the decimated luma and the neighbor lines
   * - ``jv_stream_src``
     - Descriptor handshakes, the source slot ring, the pair ring, the above-line RAM, the line table and the busy
       counter

Ports
-----

The descriptor, slot, read-port, busy and abort ports are those of ``jv_src``. The unit adds these:

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``stream_width``, ``stream_height``, ``stream_ten_bit``
     - in
     - 12, 12, 1
     - Geometry of the picture on the stream, sampled with its ``tuser[0]`` beat
   * - ``s_axis_tvalid``, ``s_axis_tready``, ``s_axis_tdata``, ``s_axis_tuser``, ``s_axis_tlast``
     - in, out, in, in, in
     - 1, 1, 64, 1, 1
     - Source lines in the order of the interface specification
   * - ``picture_start``
     - out
     - 1
     - Pulse: the first beat of a picture was taken, and the geometry inputs were sampled
   * - ``err_line``
     - out
     - 1
     - Pulse: a line was shorter or longer than the width (ERR_CAUSE[2])
   * - ``err_sof``
     - out
     - 1
     - Pulse: a start of frame arrived before the picture's last line (ERR_CAUSE[3])

The parameter ``MAX_WIDTH`` (3,840) sizes the row store and the ring. The unit takes no ``pic_*`` input.
Each row half records the width of its picture, and LOAD uses that width for the right edge.

Row store
---------

The row store holds two CTU rows, each of 64 luma lines and 32 CbCr lines, as words of eight samples of 10 bits
in eight banks. The mapping is the frame build's: word ``k`` of line ``y`` is in bank ``(k + y) mod 8``, with
``y`` the luma line or the CbCr line in the row. A CbCr line is kept as Cb and Cr words, the Cb word ``m`` at
``k = 8 * (m / 4) + m mod 4`` and the Cr word ``m`` four words later, so the eight words of a CTU line hold the
CTU's four Cb words and then its four Cr words, as in a slot. The word address in a bank is
``(96 * half + line) * (MAX_WIDTH / 64) + k / 8``, with ``line`` the luma line, or 64 plus the CbCr line.

Because the mapping is the slot's, word ``k`` of four consecutive lines lies in four different banks, and the
words that LOAD reads go to the same bank numbers in the slot. The eight words of a line that share one address
(words ``8c`` to ``8c + 7``) lie in eight different banks. The banks are single-port. The intake and the fill
engine write in odd cycles and LOAD reads in even cycles, counted by a phase bit that toggles from reset, so a
write never meets a read. LOAD reads eight words in an even cycle, which keeps its rate at 32 samples a cycle.
The intake writes up to three entries of its word FIFO in an odd cycle, each a word or a Cb word and its Cr word,
as described under Intake. The fill engine writes up to four words in the same odd cycle, to the banks that the
intake leaves free.

A line that ends early leaves the rest of its words unwritten. The words past the last one a line sent are
never read as stored. LOAD puts the line's last sample in their place, as described under Padding.

Intake
------

Beats enter a three-entry input FIFO, and the intake takes at most one beat a cycle from its head.
``s_axis_tready`` is high while the FIFO has room or its head is taken in the same cycle. The head waits only
when it opens a CTU row and the store is full, so with room in the store every beat is taken in the cycle after it
arrives. The FIFO also shows the beat behind the head, or the beat on the port when the FIFO holds only the
head, which an early start of frame uses (see Faults and abort).

Each beat is unpacked into four samples, the upper bits ignored and 8-bit samples zero-extended. Two luma beats
form a word, and four CbCr beats form a Cb word and a Cr word. A CbCr line whose Cb width is an odd multiple of 4
ends with half a word, and the intake fills its upper half with the last Cb and Cr samples. The beat that ends a
line completes its word with its last sample (the last Cb and Cr samples on a CbCr line).

Words go through a four-entry word FIFO to the row store. Each odd cycle writes the oldest entries, up to three,
as long as their banks differ. The first entry that shares a bank with an older one waits for the next odd
cycle. A line of ``n`` beats queues ``ceil(n / 2)`` luma entries or ``ceil(n / 4)`` CbCr entries, so lines of
one beat queue an entry in every cycle, twice the rate of one write an odd cycle. The FIFO never holds more than
four entries, for any sequence of line lengths. This bound was found by a search over every state of the FIFO
and the line position (odd or even cycle, luma or CbCr line, line pair and beat modulo the bank pattern), with
a beat, a beat that ends its line, or no beat in every cycle. In the search a new picture starts at line 0
after any CbCr line that ends a multiple of four line pairs, as picture heights are multiples of 8, and after
any other line when the previous such start is at least three cycles back. A start of frame that cuts a
picture comes at least 37 cycles after the previous cut, because the picture after it needs the half of the
earlier cut picture, which LOAD frees no sooner than one CTU load after that cut. With two writes an odd cycle
the search finds no bound, because a write lost to a shared bank can never be made up under lines of one beat.
The checker asserts the level of four.

Every line is also copied into the row's pair of the above-line ring, so the pair ends the row holding its
last luma line and its last CbCr line. A ring entry holds 32 luma samples, or 16 Cb and 16 Cr samples. The
ring is a ``jv_ram_1r1w`` of three pairs, each with a luma and a CbCr line of ``MAX_WIDTH / 32`` entries. The
intake has priority on its write port, and the fill engine writes in the cycles that the intake leaves.
The write port is registered in front of the RAM, so an entry reaches the RAM one cycle after the intake or
the fill engine writes it. This is safe because no entry is read within two cycles of its write. The fill
engine reads a source line at the earliest two cycles after the line was ended, and LOAD reads only the pair of
a row that it has already loaded.

A short line (``tlast`` before the width) ends at once. Its last beat completes the word and the ring entry it
falls in with its last sample and pulses ``err_line``, and the next line's beats are taken in the following
cycle. Nothing else is written for the line. When any line ends, the intake records in the line table the index
of the line's last word (the last Cb word on a CbCr line) and its last sample (its last Cb and Cr samples), and
in a register of the line's ring pair the index of its last ring entry and the same samples.

The halves and pairs are owned as follows:

.. list-table::
   :header-rows: 1

   * - Event
     - Row half
     - Above-line pair
   * - A row opens (its first beat, or the fill engine's claim for a row of a cut picture)
     - The row takes the next half in stream order, which must be free (FREE to FILLING)
     - The row takes the next pair, which must be free, and commits it at once
   * - Last word of the row written by the FIFO, or last line of the row issued by the fill engine
     - The half is marked done
     -
   * - Done, and no replayed line of the half being written
     - The half is complete (FILLING to FULL) and LOAD may start the row
     -
   * - Last CTU of the row loaded
     - LOAD frees the half (FULL to FREE)
     - LOAD frees the pair of the row above, for every row but row 0. For the picture's last row, the intake
       frees the row's own pair in the next cycle

A row therefore starts loading only after its last CbCr line, which for the picture's last row is the
picture's last line, and every replayed line of the row have been written. The intake counts the replayed
lines of each half, from the cycle the fill engine issues one to the cycle its last entry is written. Row 0
takes its above line from line 0 of its own half. The last row of a picture holds a pair too, although no row
reads it, so that the rest of a cut picture can be replayed from it while the next picture fills another pair.

When a half is free, the row two rows back has been loaded, which freed the pair above it. At most the pairs
of the two rows since then are held, so a row that finds a free half also finds a free pair.

``s_axis_tready`` is low while reset is asserted and while the beat in hand opens a row and both halves are held,
which lasts until LOAD frees a half. It is high during an abort.

Padding
-------

The line table is a ``jv_ram_1r1w`` of 48 words, one for each band of four lines of a half (16 luma bands and
8 CbCr bands), with a write lane for each line. A lane holds the index of the line's last word (9 bits) and two
samples: the luma sample, or the Cb and Cr samples. Its write port is registered in front of the RAM like the
ring's, and LOAD reads a line no earlier than two cycles after its write, once the row's last word has left the
word FIFO.

LOAD reads the band's word of the table beside every row store read, in the same even cycle. In the next cycle,
before the lane register, each of the eight words takes the line's sample in all eight places when its index
in the line (``8 * col + word`` for luma, ``4 * col + word`` for Cb and Cr) is past the line's last word. The
above entries from line 0 of row 0 are treated the same way. The above entries of the other rows come from the
ring, and an entry past the last one that the pair's line sent takes the pair's samples. The fill engine's
replay reads the ring through the same substitution. Each half records the first line that the fill engine
replays (none for a row that the stream fills), because a replayed line is written whole and its table lane
holds an older line. The substituted words feed the right-edge handling, the decimation and the neighbor lines
unchanged, so the slots hold the padding rule of the interface specification. No line length or number of
short lines in a row changes any write or the schedule of LOAD.

Faults and abort
----------------

A short line is padded on the read paths, as described under Padding. The beats of a long line past the width
are dropped up to its ``tlast``, and ``err_line`` pulses with the beat at the width.

A ``tuser[0]`` beat before the picture's last line pulses ``err_sof``. The line in progress is ended in a way
that costs the stream no cycle. When the beat is already behind the head (or on the port behind a lone head),
the head beat ends the line as if it carried ``tlast``, without ``err_line``. When it arrives while the FIFO is
empty, the intake ends the line in that cycle with a beat of its last samples. Either way the line becomes a
short line. In the same cycle, the rest of the picture is handed to the fill engine, which replays every later
line from the ring: a luma line repeats the last luma line received and a CbCr line the last CbCr line. If the
cut comes before the picture's first CbCr line, there is no CbCr line to repeat, so the replayed CbCr lines take
the mid-level value (128 at 8 bits, 512 at 10 bits). If the ended line was the picture's last line, nothing is
handed over. Every row of the cut picture is then complete, the descriptors of ``jv_ctl`` find their rows, and
the ``tuser[0]`` beat starts the next picture when it reaches the head.

The rows of the cut picture take their halves and pairs ahead of the next picture, and the ``tuser[0]`` beat
waits until the cut picture's last row has both, as the interface specification allows. The fill engine claims
a free half in the cycle of the cut, with its pair when the pair ring has room, and later halves in the cycle
LOAD frees them, so in the runs with the ready check the beat waits only while both halves are held. A further ``tuser[0]`` that would cut the next picture waits until the fill engine
has issued every line of the earlier cut. That wait also falls only on a full store: while the fill engine
issues lines it holds a half, and the next picture holds the other from its first beat until its rows are
loaded, which comes after those of the cut picture. The checker asserts it. The last line of an earlier cut may
still be written when the next cut starts, and it does not become a source of the new one.

While ``aborting`` is high every beat is taken and dropped, the FIFOs and the fill engine are cleared, both
halves are freed, and the pair ring and the source slot ring are flushed. After the abort, beats are dropped
until a ``tuser[0]`` beat. After reset the unit waits for a ``tuser[0]`` beat in the same way.

Fill engine
-----------

The fill engine writes the rest of a cut picture one ring entry at a time: 32 luma samples, or 16 Cb and 16 Cr
samples. An entry covers four row store words of one line, luma words ``4e`` to ``4e + 3`` or Cb and Cr words
``2e`` and ``2e + 1``, which share one address and lie in four different banks. A walker issues the lines of the
cut picture one at a time in stream order. A replayed line reads each entry of the source line from the ring and
writes it to the row store and to the ring pair of its own row. After a replayed line, the pair it was written to
becomes the source of the next line of its kind, because the older pair may be freed once the row below it is
loaded.

.. list-table:: Schedule of one entry
   :header-rows: 1

   * - Step
     - Cycle
   * - Ring read of the source entry
     - Odd cycle, where LOAD never reads the ring
   * - Row store write of the four words
     - Next odd cycle. A word whose bank the intake writes in that cycle waits for the following odd cycle
   * - Ring write of the entry
     - Any cycle in which the intake does not write the ring
   * - Next entry
     - After both writes, so an entry takes four cycles, plus two when a word waits

The walker keeps the position, geometry and sources of the cut picture, and the halves and pairs of its current
row and of the row after it. It claims a half for its current row if that row has none, and then one for the
row after it, each as soon as the half is free, from the cycle of the cut on, and takes the pairs in row order
when the pair ring has room. While it has rows without a half or a pair, the intake opens no row. Before its
first line, it waits until the word FIFO has written every word that the intake queued for the cut picture. It
marks a half done when it issues the row's last line, and the row completes when that line is written.

LOAD
----

LOAD accepts a descriptor when it is idle and a source slot is free, waits until the CTU's row is complete and,
for rows below the first, until the pair above is committed, and then runs a schedule set by the size of the
CTU inside the picture, ``w`` by ``h`` samples.

.. list-table::
   :header-rows: 1

   * - Step
     - Busy cycles
     - Work
   * - Accept
     - 1
     - Latch the descriptor and the slot, and give the slot the CTU size. Copy the left column kept from the
       previous CTU
   * - Block reads
     - ``2 * (luma + chroma)``
     - One read in each even cycle, band by band. A luma read takes words ``s`` and ``s + 4`` of a band of four
       lines, and a CbCr read the Cb and Cr words ``s`` of four CbCr lines. Each read writes eight slot words.
       The last read of a luma band completes its two decimated words, written in the next odd cycle
   * - Above lines
     - 20
     - Five luma and five CbCr ring entries in even cycles, the first being the entry left of the CTU, each
       forming four neighbor groups. The decimated rows below the picture are written in the same cycles
   * - Tail
     - 9
     - Drain the pipeline, write the left columns and the last group of each above line
   * - Commit
     - 1
     - Commit the slot and offer the CTU on ``out_*``

Only the bands and word pairs that hold picture samples are read: ``luma = (h / 4) * min(4, w / 8)`` and
``chroma = (h / 8) * ceil(w / 16)``. A CTU therefore takes ``31 + 2 * (luma + chroma)`` busy cycles, 223 for a
full CTU and 37 for an 8x8 CTU. Waits for the row, the pair and ``out_ready`` are not counted. The checker holds
every CTU to the encoding specification's ``3 * n8 + 32`` plus 64 cycles of fill and drain. The closest case is
a CTU 32 samples wide and 64 lines high, which takes 191 cycles against 192, because its reads of words ``s + 4``
carry no picture samples.

The slot keeps the CTU size, and its block read ports repeat the last column and line inside the picture into the
rest of each block, as in the frame build (Source load and AXI master design, Read ports). The words that LOAD
does not write are therefore never seen, and both builds present the same blocks. Within a band, the first read
takes the pair that holds the line's last word, and the words right of the picture are filled with the last
sample of their line. The remaining edges are written as follows:

* the decimated samples of a word pair right of a narrow CTU, which is not read, are the rounded mean of the
  four lines' last samples;
* the decimated rows below the picture repeat the rounded means of the last line, taken from the last band;
* the left column below the picture repeats the column's last sample inside it;
* above entries past the picture's last sample repeat that sample.

The decimated samples equal the means of the padded block, as the model computes them. In CTU column 0 the left
column is the CTU's own column 0 and the above sample at x = -1 is the one at x = 0. In other columns the left
column is the last column of the previous CTU, kept in registers while that CTU loads.

Proofs and assertions
---------------------

``dv/formal/stream/stream.sby`` proves, by k-induction at depth 12 with the intake, the fill engine, the pair
ring and LOAD at ``MAX_WIDTH = 64``, that:

* a row store write, by the intake or the fill engine, goes only to a half that is being filled, and the two never
  write one bank in the same cycle;
* a line table write goes only to a half that is being filled, or opened in the same cycle;
* LOAD reads only a complete half, which stays complete until LOAD frees it;
* a complete half is freed only by LOAD, after the last CTU of its row;
* an above-line write, by the intake or the fill engine, goes only to a held pair whose row is not yet complete;
* LOAD reads only the oldest held pair, and only once the row that wrote it is complete.

Every stream and abort input is free. The descriptors are free too, except that a descriptor names row 0 exactly
when the previous row that LOAD freed was the last row of its picture (or none was), as the descriptors of
``jv_ctl`` do, because LOAD frees the pair above every other row. The harness also assumes that the word FIFO
never holds more than four entries, because its bound rests on the timing of lines and pictures that the free
stream of the harness does not keep (see Intake). The harness follows each pair with the half of the row that
took it and whether that row is complete, and adds helper assertions on the FIFOs, the replayed line counts,
the walker's halves and pairs, the line counters and the ring pointers, which the induction also proves. A cover task reaches the first row store writes of both writers and the first ring
write. ``make formal`` runs both tasks.

The ownership properties, the FIFO level, the reason for a low ``s_axis_tready``, the handshakes and the busy
bound are concurrent assertions in ``dv/checkers/jv_stream_src_chk.sv``, bound to every ``jv_stream_src``. For
the fill engine it also asserts that its writes fall in write-phase cycles, on banks and ring ports that the
intake and LOAD leave free, that the count of replayed lines of a half never wraps and no half completes with
one outstanding, that rows open in stream order, that a start of frame waits for an earlier cut only while
both halves are held, and that a row's own pair is freed only right after its half.

Test
----

``dv/tests/stream`` drives ``s_axis_*`` with ``jv_axis_source`` and checks every block and neighbor group of
every loaded slot. ``gen.py`` makes random pictures and computes the slot contents from the source picture with
the model's decimation, after applying the padding rules of the faults. The runs file covers 8 and 10 bits,
widths that are not multiples of 64, 48-line and 56-line last rows, a back-to-back source, a 500-cycle stall
before the CbCr line that ends each row, blanking, a slow consumer that fills the store, a 12,000-cycle consumer
stall mid-row with a back-to-back source, a short luma line and a short CbCr line, a long line, a start of frame
in mid-picture and at a row boundary, an abort mid-picture followed by a clean picture, and a reset mid-picture.
Run ``cut_kinds_s19`` loads CTUs of every width and height from 8 to 64 inside the picture, and the testbench
checks each CTU's busy cycles against the LOAD figure. Runs ``early_sof_luma_s20`` and ``early_sof_first_s21``
cut a picture after two luma lines and after one. The testbench checks that ``s_axis_tready`` is high in the
first cycle after every reset, and in run ``reset_quick_s18`` the next picture's first beat is taken in the second
cycle after the reset. With ``+ready_check=1`` it also counts the cycles in which ``s_axis_tready`` is low although
the store is not full by the rule of the interface specification, that is, unless the beat in hand opens a CTU
row (a held start of frame included) while both halves are held, and fails the run if there is one. The beat in
hand is the head of the input FIFO, or the beat on the port when the FIFO is empty. These runs set it with a
source that never pauses:

.. list-table::
   :header-rows: 1

   * - Run
     - Case
   * - ``ready_short_s22``
     - One short luma line
   * - ``short_burst_s24``
     - 60 short lines back to back, luma and CbCr, each 24 of 64 beats
   * - ``short_burst_cbcr_s25``
     - 50 short CbCr lines, each 14 of 50 beats, between full luma lines
   * - ``short_last_s26``
     - The picture's last line short, 6 of 50 beats, with the next picture right behind it
   * - ``ready_sof_s23``, ``sof_mid_row_s27``
     - An early start of frame in the middle of the second of three rows
   * - ``sof_first_row_s29``
     - An early start of frame in the middle of the first of three rows
   * - ``sof_last_row_s28``
     - An early start of frame in the middle of the last row
   * - ``sof_padding_s30``
     - Three short lines of 8 beats, then an early start of frame right after them
   * - ``mid_cut_luma_s32``, ``mid_cut_word_s34``
     - An early start of frame in the middle of a luma line, after an odd and an even number of beats
   * - ``mid_cut_cbcr_s33``
     - An early start of frame in the middle of a CbCr line, in the middle of a Cb and Cr word
   * - ``mid_cut_last_row_s35``
     - An early start of frame in the middle of a luma line of the last row
   * - ``short_tiny_s31``, ``tiny_*_s36`` to ``tiny_*_s39``
     - 12 lines of one beat back to back, pictures 64 to 200 wide
   * - ``odd_17_*_s40`` to ``odd_17_*_s43``, ``odd_17_full_row_s60``
     - 16 lines, and a whole 64-line row, of 17 of 20 beats back to back
   * - ``short_random_s44`` to ``short_random_s46``
     - Every line of a picture short, of random length
   * - ``sof_chain_s47``, ``sof_chain_s48``
     - Four pictures in a row, each cut by the next

``fault_count`` and ``fault_step`` make a run of short lines, and ``+fault=short_sof`` adds an early start of
frame at ``sof_line``. ``jv_axis_source`` cuts a picture only at a line boundary, so with ``+mid_cut=1`` the
testbench hides from the unit the ``tlast`` of the short line just before ``sof_line``, which the unit then sees
as a line cut in its middle.
``dv/tests/stream/long_runs`` lists two 3840-wide pictures, of three rows at 10 bits and two rows at 8 bits, that
``make test`` does not read because of their length. You run them with ``make test-long T=stream``.

.. list-table:: Measured results
   :header-rows: 1

   * - Figure
     - Requirement
     - Measured
   * - LOAD busy cycles, every CTU of every run (``make test T=stream``)
     - ``3 * n8 + 32`` plus 64, and 3,000
     - 223 at most, 63 over the schedule figure at most (32x64 CTU, run ``cut_kinds_s19``)
   * - LOAD busy cycles of an 8x8 CTU (run ``cut_kinds_s19``)
     - 99
     - 37
   * - Cycles with ``s_axis_tready`` low, back-to-back source and a ready consumer (run ``back_to_back_s4``)
     - 0
     - 0
   * - Cycles with ``s_axis_tready`` low while the store is not full, every run with ``+ready_check=1``
     - 0
     - 0 (store full for 3,325 cycles in ``ready_sof_s23``, 0 in ``sof_last_row_s28``)
   * - Row half and pair ownership (``make formal``, ``stream``)
     - proof
     - pass, k-induction at depth 12

Top level
---------

``jv_stream`` is ``jv_core`` with this unit as its LOAD stage, so every stage after LOAD, ``jv_ctl`` and
``jv_axi`` are the frame build's. The geometry inputs come from ``jv_ctl``, which follows the picture on the
stream with ``picture_start`` as described in the microarchitecture document (Stream build source), and the fault
pulses go to ERR_CAUSE. The AXI source port of ``jv_core`` is tied off, so AXI ID 1 stays idle.

``dv/tests/top_stream`` builds the shared top-level environment with ``JV_TOP_STREAM`` around ``jv_stream`` and
runs the frame build's picture tests on it unchanged: ``+flow=intra`` the checks of ``top_intra`` and
``+flow=p`` those of ``top_p``, so records, reconstruction, side data, done records and every stage's busy bound
are compared with the reference model. The testbench streams each source frame of the plan once its command has
been pushed, checks the geometry that ``jv_stream_src`` samples at every start of frame, and measures each CTU
row's latency from the row's last input beat to the ``tlast`` of the row's last CTU packet. Runs with
``+latency_check=1`` hold every row to (CTUs per row + 4) x 3,000 cycles, and ``+uhd_timing=1`` starts a stream
line every 2,844 x 2 / 3 x (CTUs per row) / 60 cycles and leaves 90 luma line times between pictures, which
keeps the 4K60 ratio of line time to CTU time at 384 MHz (2,250 lines a frame, 2,160 of them active).
``dv/tests/top_stream/long_runs`` holds a 3840x176 picture on that timing, which you run with
``make test-long T=top_stream``. The other runs cover a back-to-back source, a source that stalls 2,000 cycles
before the CbCr line that ends each row, blanking, and a 10,000-cycle sink stall mid-row, with a back-to-back
source and on the 4K60 timing.

.. list-table:: Row latency
   :header-rows: 1

   * - Run (``make test T=top_stream``)
     - Source
     - Bound (cycles)
     - Worst row (cycles)
   * - ``uhd_timing_48_8b_q30``
     - 4K60 line timing, 256x112 (48-line last row), two I pictures
     - 24,000
     - 14,768 (picture 0, row 0); 13,433 on a 48-line row
   * - ``uhd_timing_p_10b_q30``
     - 4K60 line timing, 256x112, an I and a P picture at 10 bits
     - 24,000
     - 18,388 (picture 1, row 0)
   * - ``uhd_3840x176_8b_q30`` (``make test-long T=top_stream``)
     - 4K60 line timing, 3840x176 (48-line last row), one I picture
     - 192,000
     - 175,845 (row 1); 166,131 on the 48-line row
   * - ``sink_stall_uhd_8b_q30`` (``make test-long T=top_stream``, reported, not checked)
     - 4K60 line timing, 256x112, a 10,000-cycle sink stall in CTU 5
     - 24,000
     - 20,748 (picture 1, row 1)

Storage
-------

.. list-table::
   :header-rows: 1

   * - Structure
     - Words x bits
     - Bits
     - Built from
     - Access a cycle
   * - Row store (``jv_stream_src_rows``, ``g_bank[*].u_ram``)
     - 8 banks of 11,520 x 80
     - 7,372,800
     - ``jv_ram_sp``, 18 ``fakeram7_2048x39`` macros a bank
     - One read or one write in each bank
   * - Above-line ring (``jv_stream_src``, ``u_above``)
     - 720 x 320
     - 230,400
     - ``jv_ram_1r1w``, 30 ``fakeregfile_128x64`` macros
     - One write and one read
   * - Line table (``jv_stream_src``, ``u_lines``), four lanes of 29 bits a word
     - 48 x 116
     - 5,568
     - ``jv_ram_1r1w``, 2 ``fakeregfile_64x64`` macros
     - One write of one lane and one read
   * - Source slot main banks (``jv_src_slot``)
     - 48 banks of 132 x 80
     - 506,880
     - ``jv_ram_1r1w``, 4 ``fakeregfile_128x64`` macros a bank
     - One write and one read in each bank, each at its own address
   * - Source slot neighbor banks (``jv_src_slot``)
     - 24 banks of 16 x 80
     - 30,720
     - ``jv_ram_1r1w`` with ``ALWAYS_MACRO``, 2 ``fakeregfile_32x46`` macros a bank
     - One write in each bank at its own address, one read at an address shared by the four banks of a slot
   * - Word FIFO of the intake (``jv_stream_src_intake``, ``fifo_reg``)
     - 4 x 192
     - 768
     - Flops, below 4,096 bits
     - One push, and the three oldest entries read in the cycle they are popped
   * - Entry being written by the fill engine, with its line (``jv_stream_src_fill``)
     - 1 x 356
     - 356
     - Flops, below 4,096 bits
     - Written and read whole
   * - Input FIFO (``jv_stream_src_intake``, ``input_reg``), 64 data bits, ``tuser[0]`` and ``tlast`` a beat
     - 3 x 66
     - 198
     - Flops, below 4,096 bits
     - One push, and the head read in the cycle it is popped
   * - Last entry and samples of the line in each pair (``jv_stream_src_intake``, ``pair_last_reg`` and
       ``pair_value_*_reg``)
     - 6 x 27
     - 162
     - Flops, below 4,096 bits
     - Written at a line's end, read by LOAD and the fill engine in any cycle

The row store holds 7,372,800 bits at ``MAX_WIDTH = 3840``, and the source slots are those of ``jv_src``. The
FIFOs of the intake and the pair registers are flip-flops, because each is far below the 4,096 bits above which an
array becomes a macro, and their readers use them in the cycle they read them, without the cycle of a RAM read. The unit keeps no store over 4,096 bits in flops. The assembly registers of LOAD (the lane words, the
left and next neighbor samples) are pipeline registers of a few hundred bits each and are not listed.
