Reference window design
=======================

``jv_refc`` fills twelve column slots with the padded reference picture and serves them to the four motion and
reconstruction stages. The ports, the slot contents, the row-pair words and the bank phase rule are defined in the
microarchitecture document. This note gives the structure behind them and the points that the specification leaves to the design.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``jv_refc``
     - Phase and frame counter, ``idle``, the users of reader 0, connection of the parts below
   * - ``jv_refc_fetch``
     - Column sequence, reference readiness, burst addresses, bursts in flight
   * - ``jv_refc_recv``
     - Unpacking of read beats into rows, padding past the right picture edge, decimation
   * - ``jv_refc_fill``
     - Pairing of arriving rows into words, the word queue and the phased writes on reader 0
   * - ``jv_refc_pad``
     - Padding words above and below the picture, written after a column has been written
   * - ``jv_refc_store``
     - Bank RAMs of the three slot groups, their access multiplexers and the bank selection of each reader, and
       the decimated RAMs
   * - ``jv_refc_read``
     - Word reads of ports 1 and 3 and of the six lanes: column-to-slot decoding, replication of columns
       outside the picture, and the 72-sample cut of a lane
   * - ``jv_refc_port``
     - Decimated reads of port 0
   * - ``jv_refc_slot``
     - Slot group and place of a slot
   * - ``jv_refc_own``
     - Grants, the CTU of each port and the release of slots
   * - ``jv_refc_geom``
     - Rows and beats of one window column, used by the fetch, receive and padding parts

Slot ring
---------

Columns are filled in raster order of ``(r, c)`` and, because every port takes the CTUs in raster order, they are
also released in that order. The twelve slots therefore form a ring: the ``i``-th column of a picture is held in
slot ``i mod 12``, and no search for a column is ever needed. Four pointers walk the ring, each as a CTU row,
column and slot:

.. list-table::
   :header-rows: 1

   * - Pointer
     - Advances when
   * - Fetch (``jv_refc_fetch``)
     - The last burst of a column is presented
   * - Arrival (``jv_refc_recv``)
     - The last row of a column has been received
   * - Written (``jv_refc_fill``)
     - The last word of a column has been written
   * - Filled (``jv_refc_pad``)
     - The padding of a column is written
   * - Release (``jv_refc_own``)
     - Every port has passed the column

A column is fetched when fewer than twelve slots are occupied and the reference rows that it covers are reported.
A port is granted CTU ``(r, n)`` when the filled pointer lies beyond column ``(r, min(n + 2, C - 1))`` for ports
0 and 1 or ``(r, min(n + 3, C - 1))`` for ports 2 and 3, ``C`` being the picture's CTU columns. A port has passed
column ``(r, c)`` once it has freed CTU ``(r, min(c + 2, C - 1))`` or ``(r, min(c + 3, C - 1))`` respectively, so
the release of a column never precedes the last CTU of any port that names it.

The slot of a port's column ``x`` is found from the port's own slot counter. Each port counts its CTUs modulo
twelve from ``pic_start``, and column ``x`` of CTU ``(r, n)`` is in slot ``(s + x - n) mod 12``, where ``s`` is the slot of
column ``n``. A column outside the picture is read from the nearest column inside it.

Twelve slots never deadlock. Of all ports, the one that works on the oldest CTU needs at most seven columns,
starting no earlier than the release pointer, so its columns are always within the twelve slots after that
pointer and are filled without waiting for any other port. In the four-stage pipeline (SEARCH at CTU ``n + 3``,
REFINE at ``n + 2``, DECIDE at ``n + 1``, RECON at ``n``) the stages use columns ``n - 3`` to ``n + 5``, and the
three spare slots take columns ``n + 6`` to ``n + 8`` ahead of SEARCH. At the end of a row, RECON keeps four columns
of row ``r`` while the other stages use at most five of row ``r + 1``, so the first columns of the next row are
fetched while the previous row drains.

Fetch
-----

Each column is read as its luma rows ``max(0, y0 - 51)`` to ``min(H - 1, y0 + 114)``, then its chroma rows
``max(0, y0 / 2 - 25)`` to ``min(H / 2 - 1, y0 / 2 + 56)``, one burst per row. A row holds the samples of the column
that lie inside the picture, rounded up to whole 32-byte beats: four beats at 10 bits and two at 8 bits for a full
column, fewer for the last column of a picture whose width is not a multiple of 64. A row that would cross a 4 KB
boundary is split into two bursts at it. The first row address of each plane takes a 12-by-16-bit multiply and an
add in two cycles at the start of a column, and later rows add the stride.

The reference rows of a column in CTU row ``r`` are ready when ``ref_rows >= min(r + 2, R)``, or ``ref_last`` or
``pic_ref_complete`` is set. In an I picture (``pic_inter`` low at ``pic_start``) nothing is fetched.
``pic_start`` only arms the fetch, and the first column can start in the next cycle, so the progress inputs are
first looked at in the cycle after ``pic_start``.

Read data has no backpressure. Every beat of a burst belongs to a column whose slot was allocated before the
burst was issued, and the row it completes waits only in the word queue of the fill. The number of bursts in
flight is limited only by ``jv_axi``, 64 per ID.

Receive path
------------

The receive path follows the fetch order on its own, since AXI returns the bursts of one ID in order. It places
the 16 (10-bit) or 32 (8-bit) samples of each beat into a row register and, on the last beat of a row, hands the
row on. The next stage replaces the samples past the picture width by the last luma sample, or by the last Cb and
Cr pair, and hands the row to the fill in the following cycle.

Luma rows 3 to 162 of a slot also pass through the decimator, which sums every four samples of a row into 16
lanes, accumulates four rows and rounds as the encoding specification defines. Two more lanes accumulate the first
and the last sample of each row four times. They give the decimated samples of the padded area left of column 0
and right of the last column, which differ from the nearest decimated sample inside the picture. The decimated
row is stored with these two lanes.

Fill
----

``jv_refc_fill`` pairs each even window row with the odd row after it into one word. A row that has no partner,
the top row of a plane that starts on an odd row or the last row of a plane that ends on an even row, is written
as a word of two copies of itself, and the padding later rewrites the other half. The words wait in a queue of
32 words (a ``jv_ram_1r1w`` of 32 x 1,280 bits with the slot, plane and word of each entry in registers). The
head is taken one cycle before the phase gives its bank to reader 0 in a fill frame, and written in that cycle,
so the words of a column go out one a cycle for eight cycles of every 16 once the queue runs ahead.

A column delivers at most one row a cycle, one word every two cycles, which is the rate of the fill frames, so
the queue holds the words that wait for their bank at the start of a plane or of a column. The checker asserts that no row arrives while the queue is full, because the data cannot be held back.

Padding
-------

After the last word of a column has been written, ``jv_refc_pad`` writes the words that lie above and below the
picture. It runs up to four segments, luma above, luma below, chroma above and chroma below, and skips those that
do not apply. A segment reads its edge row from the slot, then writes words of two copies of that row, from the
word of the first padded row to the last word of the plane, one a cycle whenever the phase gives the word's bank
to reader 0 in a fill frame and the fill does not write. For luma it also writes the decimated rows of the
padding from the same edge row, one a cycle. The word that holds the edge row and a padded row is rewritten with
two copies of the edge row. The column is filled when its padding is written, and the padding of the next column
waits behind it.

Slot store
----------

.. list-table::
   :header-rows: 1

   * - RAM
     - Count
     - Depth and width
     - Contents
   * - Bank
     - 3 slot groups x 8 banks
     - 64 x 1,280 bits
     - Slot ``s`` in group ``s mod 3`` at addresses ``16 * floor(s / 3)`` upward. Luma word ``w`` at
       ``floor(w / 8)`` (0 to 10), chroma word ``w`` at ``11 + floor(w / 8)`` (11 to 15), in bank ``w mod 8``
   * - Chroma word 40
     - 3 slot groups, bank 0 only
     - 4 x 1,280 bits
     - Chroma word 40 of the four slots of the group, which is the seventeenth word of bank 0
   * - Decimated
     - 12 slots
     - 40 x 180 bits
     - Row ``k`` of 16 samples, then the left and the right edge sample

All are single-port ``jv_ram_sp`` RAMs.

A bank RAM is accessed by at most one reader in a cycle by the phase rule, and a read returns the three columns
of a word from three different groups.

Read ports
----------

In the request cycle each reader decodes its three columns into slots and edge flags, from the middle column for
ports 1 and 3 and from ``64 * n + x`` for a lane, and enables the RAM of each slot's group in the bank that the
phase assigns to it. A lane enables its third column only when the read reaches it (``x mod 64`` of 57 or more),
so a read from the last samples of the range never names a column beyond ``n + 3``. In the next cycle the reader
picks its columns from the group outputs, replicates the edge sample of any column outside the picture, cuts the
72 samples of a lane from the 192 of each row, and registers the result, which is the read data two cycles after
the request. The output holds until the reader's next read.

The selects are built so that synthesis finds no shifter over wide words:

- The store rotates the eight bank outputs of each group by the registered phase in three stages, so that
  reader ``r`` sees bank ``r + phase`` at output ``r``. The rotation takes three two-input multiplexers per
  output bit, where a bank select for each reader would take seven.
- A reader picks each column among the three groups as a whole word by the group number.
- The edge samples of a column outside the picture come from fixed positions of the word (samples 0 and 1,
  or 62 and 63, of each row), chosen by the plane.
- A lane shifts each row down by its offset ``x mod 64`` in six stages, one offset bit a stage, over the 135
  samples that a cut can reach, and keeps the low 72.
- Port 0 picks the decimated row of each column among the twelve slots as a whole word by the slot number.

Reader 0 serves port 1 whenever it reads. The fill and the padding use reader 0 only in fill frames, and the
padding yields to the fill, so the three never meet.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Structure
     - Words x bits
     - Bits
     - Built from
     - Access a cycle
   * - Bank RAMs (``jv_refc_store``, ``g_group[*].g_bank[*].u_ram``)
     - 24 RAMs of 64 x 1,280
     - 1,966,080
     - ``jv_ram_sp``, 5 ``fakeram7_64x256`` macros a RAM, 120 in all
     - One read or one write in each RAM, by the writer or the one reader that the phase gives the bank
   * - Decimated RAMs (``jv_refc_store``, ``g_dec[*].u_dec_ram``)
     - 12 RAMs of 40 x 180
     - 86,400
     - ``jv_ram_sp``, 1 ``fakeram7_64x256`` macro a RAM
     - One read or one write in each RAM
   * - Fill queue words (``jv_refc_fill``, ``u_words``)
     - 32 x 1,280
     - 40,960
     - ``jv_ram_1r1w``, 28 ``fakeregfile_32x46`` macros
     - One write and one read
   * - Chroma word 40 (``jv_refc_store``, ``g_group[*].g_bank[0].g_overflow.u_overflow``)
     - 3 RAMs of 4 x 1,280
     - 15,360
     - ``jv_ram_sp``, 5 ``fakeram7_64x256`` macros a RAM, 15 in all
     - One read or one write in each RAM, in place of an access to the bank 0 RAM of the group
   * - Fill queue entries (``jv_refc_fill``, ``meta_reg``)
     - 32 x 13
     - 416
     - Flops, below 4,096 bits
     - One write and one read

A chroma-word-40 RAM uses 4 of the 64 rows of its macros. The row registers of the receive path and the fill
(640 bits each) and the read data registers of the ports and lanes are pipeline registers and are not listed.

Abort, reset and idle
---------------------

While ``aborting`` is high, every pointer, grant and held CTU is cleared and the receive path discards its beats. A
burst already presented on ``ref_ar_*`` stays valid until it is accepted, as AXI requires, and no other is issued.
``idle`` is high when no burst is outstanding or presented, the receive pipeline is empty and the padding part has
no column. A ``pic_start`` clears the same state. Reset clears the control state and the bank phase, and the slot
contents are not used before they are filled again.

Verification
------------

``dv/checkers/jv_refc_chk.sv`` is bound to ``jv_refc`` and asserts:

- the phase rule of every reader: port 1 on reader 0 in frame 1, port 3 on reader 1, lane ``l`` on reader
  ``l + 2``, and the fill and padding on reader 0 in frame 0, never two users of reader 0 in a cycle, and that
  the phase and frame count up from 0 after reset;
- that words and lane reads lie inside the window, and that port 2 reads only on the lanes;
- that no row arrives while the word queue of the fill is full;
- that no port requests the window in an I picture;
- that a port or a lane reads only while its port holds a CTU, and only columns of its range;
- that requests name the next CTU in raster order;
- that no slot is written, by the receive path or the padding, while a port holds it;
- that a grant is given only when every column of the range inside the picture is filled;
- that bursts are aligned, at most 16 beats, within 4 KB, held until accepted and not started while aborting.

The unit test ``dv/tests/refc`` runs ``jv_refc`` with ``jv_axi`` and the AXI memory model. ``gen.py`` writes a
reference picture and, for every CTU and port, reads with the model's ``window_read`` result, and the model's
``window_fetch_bytes``, and the model's ``window_word_read`` for ports 1 and 3 and ``window_lane_read`` for
every lane. Half of the reads are single rows or words at random, and the others are ascending runs of 2 to 8.
Lane reads start at a random ``x`` of the range, and in a lane sweep ``x`` steps through all 377 values of the
range, luma and chroma in turn. The testbench drives four consumers that take the CTUs in raster order with
random pacing, DECIDE with its six lanes reading at once, waits for the phase before every read that does not
follow on, compares every reader two cycles after the request, checks that every burst reads only reported
reference rows and compares the bytes requested on ID 0 with the model. A lane sweep fails unless it read every
``x mod 64`` in both planes.

.. list-table:: Runs of ``make test T=refc``
   :header-rows: 1

   * - Run
     - Case
   * - ``small_8bit_s1``
     - Three columns and two CTU rows at 8 bits
   * - ``edges_10bit_s2``
     - Width 200 and a 56-line last CTU row at 10 bits
   * - ``narrow_8bit_s3``
     - A 72x56 picture, one row shorter than a CTU and a 8-sample last column
   * - ``tall_10bit_s4``
     - Five CTU rows, a stride that makes rows cross 4 KB boundaries
   * - ``late_rows_s5``
     - No REF_COMPLETE, reference rows reported one at a time after the picture has started
   * - ``slow_memory_s6``
     - Latency 100 to 700 cycles with 3,000-cycle outliers, AR stalls, gaps in the read data and one error
       response
   * - ``abort_s7``
     - Abort in mid-fetch, then the picture again with its rows reported late
   * - ``reset_s8``
     - Reset in mid-fetch, then the picture started and requested in the first cycle after reset
   * - ``fast_1080p_s9``
     - 1920x1080 at 10 bits with consumers that never pause, for the read ratio
   * - ``period_576_s10``
     - Four pipelined consumers of 3,000 cycles per CTU at a fixed read latency of 576 cycles
   * - ``tiny_10bit_s12``
     - A 16x16 picture, one slot padded on all four sides
   * - ``abort_busy_s13``
     - Abort while the consumers hold CTUs and read, then the picture again with its rows reported late
   * - ``reset_busy_s14``
     - Reset while the consumers hold CTUs and read, then the picture from the first cycle after reset
   * - ``intra_first_8bit_s15``
     - An I picture of 3,000 cycles with every reference row reported, in which no burst and no grant may
       occur, then a P picture whose rows are reported late, starting in the cycle after ``pic_start``
   * - ``lane_sweep_8bit_s16``
     - Lane sweep over a 200x120 pattern at 8 bits, 64 runs per reader and CTU
   * - ``lane_sweep_10bit_s17``
     - Lane sweep over a 264x184 noise picture at 10 bits, 24 runs per reader and CTU, with a 56-line last CTU
       row and five columns a row, so that the slots that the lanes name wrap around the ring of twelve

``dv/tests/refc/long_runs`` lists two 3840x2160 runs that ``make test`` does not read, because they take about
50 s (8 bits) and 150 s (10 bits). In every run the bytes requested on ID 0 equal the model's
``window_fetch_bytes``. ``make test-long T=refc`` runs them.

.. list-table:: Measured results
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - Reference read ratio, 1920x1080 at 10 bits (``make test T=refc``, ``fast_1080p_s9``)
     - 2.6
     - 2.501
   * - Reference read ratio, 3840x2160 at 10 and at 8 bits (``long_runs``, ``uhd_10bit_s11`` and ``uhd_8bit_s12``)
     - 2.6
     - 2.547 at both, measured on the earlier window. The fetch is unchanged, and the long runs have not been
       run on this design
   * - Largest grant wait once the pipeline is full, 576-cycle read latency (``period_576_s10``)
     - no wait
     - 2 cycles, the grant handshake itself
   * - Largest RECON period, same run
     - 3,000 cycles of work
     - 3,006 cycles

The synthesis figures of the earlier window, with ten slots of four row banks, no longer apply.
``make synth TOP=jv_refc`` was started on this design and stopped at its one-hour limit while still in
synthesis, on a machine shared with other work, so it gave no figures.
