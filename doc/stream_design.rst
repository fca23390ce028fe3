Stream source design
====================

``jv_stream_src`` is the LOAD stage of the stream build. It takes raster lines on ``s_axis_*``, keeps two CTU
rows in a row store and the last line pair of each row in an above-line ring, and copies each CTU into a source
slot of the same ``jv_src_store`` that the frame build uses. Where the unit sits in the block is described in
the microarchitecture document (Stream build source). The line order, the faults and the row rules are those of
the interface specification (Stream input) and the encoding specification (Stream build).

The unit has four parts:

.. list-table::
   :header-rows: 1

   * - Module
     - Work
   * - ``jv_stream_src_intake``
     - Splits beats into row store words and ring entries, owns the two row halves, pads short lines and cut
       pictures, and reports stream faults
   * - ``jv_stream_src_rows``
     - The row store, eight ``jv_ram_sp`` banks
   * - ``jv_stream_src_load``
     - Copies a CTU from the row store and the ring into its slot, with the decimated luma and the neighbor lines
   * - ``jv_stream_src``
     - Descriptor handshakes, the source slot ring, the pair ring, the above-line RAM and the busy counter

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
words that LOAD reads go to the same bank numbers in the slot. The banks are single-port. The intake writes in
odd cycles and LOAD reads in even cycles, counted by a phase bit that toggles from reset, so a write never meets
a read. LOAD reads eight words in an even cycle, which keeps its rate at 32 samples a cycle. The intake writes
one word, or a Cb word and its Cr word, in an odd cycle. That is the peak rate of the stream, because a luma
word takes two beats and a Cb and Cr pair four.

Intake
------

Each beat is unpacked into four samples, the upper bits ignored and 8-bit samples zero-extended. Two luma beats
form a word, and four CbCr beats form a Cb word and a Cr word. A CbCr line whose Cb width is an odd multiple of 4
ends with half a word, and the intake fills its upper half with the last Cb and Cr samples. Words go through a
four-entry FIFO to the row store. The FIFO never holds more than two words, because at most one word is formed
every two beats and one is written every two cycles. The checker asserts this.

Every line is also copied into the row's pair of the above-line ring, so the pair ends the row holding its
last luma line and its last CbCr line. A ring entry holds 32 luma samples, or 16 Cb and 16 Cr samples. The
ring is a ``jv_ram_1r1w`` of three pairs, each with a luma and a CbCr line of ``MAX_WIDTH / 32`` entries.

The halves and pairs are owned as follows:

.. list-table::
   :header-rows: 1

   * - Event
     - Row half
     - Above-line pair
   * - First beat of a row
     - The intake takes the next half, which must be free (FREE to FILLING)
     - The pair ring must have a free pair
   * - Last beat of a row
     - The intake moves on to the other half
     - The pair is committed, except for the picture's last row, whose pair is reused
   * - Last word of the row written by the FIFO
     - The half is complete (FILLING to FULL) and LOAD may start the row
     -
   * - Last CTU of the row loaded
     - LOAD frees the half (FULL to FREE)
     - LOAD frees the pair of the row above, for every row but row 0

A row therefore starts loading only after its last CbCr line, which for the picture's last row is the
picture's last line, has been written. The last row of a picture has no pair, because no row of that picture
reads it. Row 0 takes its above line from line 0 of its own half.

``s_axis_tready`` is low while reset is asserted and while the first beat of a row finds no free half or no free
pair, which lasts until LOAD frees a half. It is high during an abort. The intake also holds it low in the cases
below, which the interface specification does not allow (see Known limitations).

.. list-table::
   :header-rows: 1

   * - Case
     - Duration
   * - A short line is padded
     - One cycle a missing beat, so a short line never takes longer than the full line would
   * - A start of frame arrives before the picture's last line
     - Until the rest of the picture has been padded
   * - A start of frame arrives while the beats of a long line are dropped
     - One cycle, then as above if the picture is not complete

Faults and abort
----------------

A short line (``tlast`` before the width) is completed with synthetic beats that repeat its last sample, Cb and
Cr separately on a CbCr line, and ``err_line`` pulses. The beats of a long line past the width are dropped up to
its ``tlast``, and ``err_line`` pulses with the line's last beat. A ``tuser[0]`` beat before the picture's last
line pulses ``err_sof`` and is held. The line in progress is padded as a short line, and every later line of the
picture is replayed from the ring: a luma line repeats the last luma line received and a CbCr line the last CbCr
line. The replay reads the ring in odd cycles, where LOAD never reads it. Every row of the cut picture is then
complete, the descriptors of ``jv_ctl`` find their rows, and the held beat starts the next picture. If the cut
comes before the picture's first CbCr line, there is no CbCr line to repeat, so the replayed CbCr lines take the
mid-level value (128 at 8 bits, 512 at 10 bits) in place of the ring entry.

While ``aborting`` is high every beat is taken and dropped, the FIFO is cleared, both halves are freed, and
the pair ring and the source slot ring are flushed. After the abort, beats are dropped until a ``tuser[0]``
beat. After reset the unit waits for a ``tuser[0]`` beat in the same way.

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

``dv/formal/stream/stream.sby`` proves, by k-induction at depth 12 with the intake, the pair ring and LOAD at
``MAX_WIDTH = 64`` and every stream, descriptor and abort input free, that:

* a row store write goes only to the half that the intake is filling;
* LOAD reads only a complete half, which stays complete until LOAD frees it;
* a complete half is freed only by LOAD, after the last CTU of its row;
* an above-line write goes only to a free pair, never to a held one;
* LOAD reads only the oldest held pair.

The harness adds helper assertions on the FIFO contents, the line counters and the ring pointers, which the
induction also proves. A cover task reaches the first row store and ring writes. ``make formal`` runs both tasks.

The same ownership properties, the FIFO level, the reasons for a low ``s_axis_tready``, the handshakes and the
busy bound are concurrent assertions in ``dv/checkers/jv_stream_src_chk.sv``, bound to every ``jv_stream_src``.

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
row (a held start of frame included) while both halves are held. Runs ``ready_short_s22`` and ``ready_sof_s23`` set it with
a back-to-back source and a short line or an early start of frame, and are listed as known failing.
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
     - 15,314 (picture 0, row 0); 14,481 on a 48-line row
   * - ``uhd_timing_p_10b_q30``
     - 4K60 line timing, 256x112, an I and a P picture at 10 bits
     - 24,000
     - 18,388 (picture 1, row 0)
   * - ``uhd_3840x176_8b_q30`` (``make test-long T=top_stream``)
     - 4K60 line timing, 3840x176 (48-line last row), one I picture
     - 192,000
     - 175,845 (row 1); 166,131 on the 48-line row
   * - ``sink_stall_uhd_8b_q30`` (reported, not checked)
     - 4K60 line timing, 256x112, a 10,000-cycle sink stall in CTU 5
     - 24,000
     - 20,748 (picture 1, row 1)

Known limitations
-----------------

* ``s_axis_tready`` is low while a short line or a cut picture is padded, as listed under Intake, and not only
  while the store is full as the interface specification requires. Runs ``ready_short_s22`` (30 cycles) and
  ``ready_sof_s23`` (9,967 cycles) fail on it.
* Synthesis has not been run.

RAMs
----

.. list-table::
   :header-rows: 1

   * - Instance
     - Wrapper
     - Words x bits
     - Count
   * - Row store bank
     - ``jv_ram_sp``
     - 11,520 x 80
     - 8
   * - Above-line ring
     - ``jv_ram_1r1w``
     - 720 x 320
     - 1
   * - Source slot main and neighbor banks
     - ``jv_ram_1r1w``
     - as in ``jv_src``
     - 48 and 24

The row store holds 7,372,800 bits at ``MAX_WIDTH = 3840``.
