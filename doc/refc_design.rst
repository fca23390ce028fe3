Reference window design
=======================

``jv_refc`` fills ten column slots with the padded reference picture and serves them to the four motion and
reconstruction stages. The ports, the slot contents and the bank phase rule are defined in the microarchitecture
document. This note gives the structure behind them and the points that the specification leaves to the design.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``jv_refc``
     - Bank phase counter, ``idle``, connection of the parts below
   * - ``jv_refc_fetch``
     - Column sequence, reference readiness, burst addresses, bursts in flight
   * - ``jv_refc_recv``
     - Unpacking of read beats into rows, padding past the right picture edge, decimation
   * - ``jv_refc_pad``
     - Padding rows above and below the picture, written after a column has arrived
   * - ``jv_refc_store``
     - Slot RAMs, their access multiplexers and the bank selection of each bank reader
   * - ``jv_refc_port``
     - Column-to-slot decoding of a read, the replication of columns outside the picture, and the second lane
       of DECIDE
   * - ``jv_refc_own``
     - Grants, the CTU of each port and the release of slots
   * - ``jv_refc_geom``
     - Rows and beats of one window column, used by the fetch, receive and padding parts

Slot ring
---------

Columns are filled in raster order of ``(r, c)`` and, because every port takes the CTUs in raster order, they are
also released in that order. The ten slots therefore form a ring: the ``i``-th column of a picture is held in
slot ``i mod 10``, and no search for a column is ever needed. Four pointers walk the ring, each as a CTU row,
column and slot:

.. list-table::
   :header-rows: 1

   * - Pointer
     - Advances when
   * - Fetch (``jv_refc_fetch``)
     - The last burst of a column is presented
   * - Arrival (``jv_refc_recv``)
     - The last row of a column has been written
   * - Filled (``jv_refc_pad``)
     - The padding of a column is written
   * - Release (``jv_refc_own``)
     - Every port has passed the column

A column is fetched when fewer than ten slots are occupied and the reference rows that it covers are reported.
A port is granted CTU ``(r, n)`` when the filled pointer lies beyond column ``(r, min(n + 2, C - 1))`` for ports
0 and 1 or ``(r, min(n + 3, C - 1))`` for ports 2 and 3, ``C`` being the picture's CTU columns. A port has passed
column ``(r, c)`` once it has freed CTU ``(r, min(c + 2, C - 1))`` or ``(r, min(c + 3, C - 1))`` respectively, so
the release of a column never precedes the last CTU of any port that names it.

The slot of a port's column ``x`` is found from the port's own slot counter. Each port counts its CTUs modulo ten
from ``pic_start``, and column ``x`` of CTU ``(r, n)`` is in slot ``(s + x - n) mod 10``, where ``s`` is the slot of
column ``n``. A column outside the picture is read from the nearest column inside it.

Ten slots never deadlock. Of all ports, the one that works on the oldest CTU needs at most seven columns,
starting no earlier than the release pointer, so its columns are always within the ten slots after that pointer
and are filled without waiting for any other port. In the four-stage pipeline (SEARCH at CTU ``n + 3``, REFINE at
``n + 2``, DECIDE at ``n + 1``, RECON at ``n``) the stages use columns ``n - 3`` to ``n + 5`` and the tenth slot
takes column ``n + 6`` a whole stage time before SEARCH asks for it. At the end of a row, RECON keeps four columns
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

Read data has no backpressure. ``jv_refc`` needs no receive buffer for it, because every beat of a burst belongs to
a column whose slot was allocated before the burst was issued, and the beat is written into that slot at once.
The number of bursts in flight is limited only by ``jv_axi``, 64 per ID.

Receive path
------------

The receive path follows the fetch order on its own, since AXI returns the bursts of one ID in order. It places
the 16 (10-bit) or 32 (8-bit) samples of each beat into a row register and, on the last beat of a row, hands the
row on. The next stage replaces the samples past the picture width by the last luma sample, or by the last Cb and
Cr pair, and writes the row into its bank in the following cycle.

Luma rows 3 to 162 of a slot also pass through the decimator, which sums every four samples of a row into 16
lanes, accumulates four rows and rounds as the encoding specification defines. Two more lanes accumulate the first
and the last sample of each row four times. They give the decimated samples of the padded area left of column 0
and right of the last column, which differ from the nearest decimated sample inside the picture. The decimated
row is stored with these two lanes.

Padding
-------

After all rows of a column have arrived, ``jv_refc_pad`` writes the rows that lie above and below the picture.
It runs up to four segments, luma above, luma below, chroma above and chroma below, and skips those that do not
apply. A segment reads its edge row from the slot, then writes that row into all four banks at once, one address
a cycle, and, for luma, writes the decimated rows of the padding from the same edge row. Because the heights are
multiples of 8, every group of four luma rows lies wholly inside or wholly outside the picture. A column of CTU row
0 of a tall picture takes about 30 cycles of padding, and a column of a 64-line picture about 60. The column is
filled when its padding is written, and the padding of the next column waits behind it.

Slot store
----------

.. list-table::
   :header-rows: 1

   * - RAM
     - Count
     - Depth and width
     - Contents
   * - Slot bank
     - 10 slots x 4 banks
     - 64 x 640 bits
     - Luma window row ``k`` at address ``k / 4`` (0 to 41), chroma row ``k`` at ``42 + k / 4`` (42 to 62), in bank ``k mod 4``
   * - Decimated
     - 10 slots
     - 40 x 180 bits
     - Row ``k`` of 16 samples, then the left and the right edge sample

All are single-port ``jv_ram_sp`` RAMs, which the synthesis flow maps to ``fakeram7_64x256`` macros (three per
slot bank and one per decimated RAM, 130 in all). A slot is written only while no port holds it, so writes never
meet reads in one RAM, and a slot bank is read by at most one port or lane in a cycle by the phase rule. The padding part
and the receive path write different slots, because the padding lags the arrival by less than ten columns.

Read ports
----------

Each slot bank has four readers, and bank ``b`` serves reader ``(b - win_phase) mod 4``. Readers 1 to 3 are
ports 1 to 3, and reader 0, which port 0 does not need because it reads the decimated RAMs, is the second lane
of DECIDE. A port whose rows ascend by one a cycle therefore meets the bank of its next row in the next cycle.

In the request cycle each port decodes its three columns (five for port 0) into slots and edge flags and enables
those slots' RAMs in the bank that the phase assigns to it. In the next cycle the port picks its columns from the
RAM outputs, replicates the edge sample of any column outside the picture, and registers the result, which is
``win_rd_data`` two cycles after the request. The output holds until the port's next read.

DECIDE decodes its columns once for both lanes. Its second lane addresses ``win_rd_row_b`` in the banks of
reader 0, picks the same columns from their outputs and registers ``win_rd_data_b`` in the same cycle as
``win_rd_data``.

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

- the bank phase rule of ports 1 to 3 and of the second lane of DECIDE, and that the phase counts up from 0
  after reset;
- that no port requests the window in an I picture;
- that a port reads only while it holds a CTU, and only columns of its range;
- that requests name the next CTU in raster order;
- that no slot is written, by the receive path or the padding, while a port holds it;
- that a grant is given only when every column of the range inside the picture is filled;
- that bursts are aligned, at most 16 beats, within 4 KB, held until accepted and not started while aborting.

The unit test ``dv/tests/refc`` runs ``jv_refc`` with ``jv_axi`` and the AXI memory model. ``gen.py`` writes a
reference picture and, for every CTU and port, reads with the model's ``window_read`` result, and the model's
``window_fetch_bytes``. Half of the reads are single rows at random, and the others are ascending runs of 2 to 8
rows. Every read of DECIDE also names a random row of its second lane with the residue that the phase rule
allows, which ascends with the first lane in a run. The testbench drives four consumers that take the CTUs in
raster order with random pacing, waits for the phase only at the start of a run and issues the rest of the run
one row a cycle, compares both lanes two cycles after the request, checks that every burst reads only reported
reference rows and compares the bytes requested on ID 0 with the model.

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
     - 2.547 at both
   * - Largest grant wait once the pipeline is full, 576-cycle read latency (``period_576_s10``)
     - no wait
     - 2 cycles, the grant handshake itself
   * - Largest RECON period, same run
     - 3,000 cycles of work
     - 3,006 cycles
   * - Cells, macros and area of ``jv_refc`` (``make synth TOP=jv_refc``)
     -
     - 568,916 cells, 130 ``fakeram7_64x256`` macros, 253,552 um2
   * - Worst setup slack (slow corner) and hold slack (fast corner), same run
     - 0 ps or more
     - +386.6 ps and +19.5 ps

The worst setup path runs from ``pic_height`` through the padding geometry to a slot RAM's enable, in 25 logic
levels. The previous run gave 408,302 cells, and the only RTL change since then is the second lane of DECIDE,
with a column selection of its own, and the new bank phase. The run reports no breakdown of the cells by
module.
