Recon-out writer and syntax packer
==================================

``jv_recw`` owns the recon-out ring of two slots between RECON and memory. RECON fills a slot through the
write port of the microarchitecture document and commits it with the CTU's descriptor. The writer then sends the
CTU's reconstruction on the ``rec_`` client and its side data on the ``side_`` client of ``jv_axi``, waits for
every write response, hands the done record to ``jv_ctl`` and frees the slot. ``jv_rc`` is, for now, the syntax
packer. It queues RECON's records, frames each picture with PIC_START and PIC_END and drives ``m_se_*``.

Slot store
----------

A slot holds the 64x64 luma block, the two 32x32 chroma blocks at 10 bits and four 32-byte beats of side data.
The write port carries 16 sample enables, and the RAM macros have no write mask, so the samples are kept in one
``jv_ram_1r1w`` per sample lane. Bank A holds the even luma column groups and Cb, bank B the odd luma groups and
Cr. One read address then serves every beat: a 10-bit luma beat takes one bank, an 8-bit luma beat takes both,
and a chroma beat takes Cb from A and Cr from B.

.. list-table::
   :header-rows: 1

   * - Array
     - Instances
     - Words x bits
     - Address
   * - Luma and chroma lanes
     - 32 (16 lanes, banks A and B)
     - 384 x 10
     - luma ``{0, slot, y, group[1]}``, chroma ``{10, slot, y[4:0], group[0]}``
   * - Side data
     - 1
     - 8 x 256
     - ``{slot, beat}``

Writing a CTU
-------------

When a slot is committed, the burst walker ``jv_recw_addr`` scales the CTU row by the strides (a 6 by 16 bit
product in its own cycle), adds the CTU origin of both planes and walks the luma rows and then the CbCr rows
inside the picture. A row of a CTU is ``width * S`` bytes (``S`` is 1 at 8 bits and 2 at 10 bits), so it takes
``ceil(width * S / 32)`` beats, at most 4. Each row is one burst, cut in two where it crosses a 4 KB boundary.
The walker offers one burst a cycle.

A granted burst enters a queue of eight, which the data side ``jv_recw_beat`` reads one beat a cycle from the
store, packs into the memory format of the interface specification and buffers in four registers. Strobes are set
for bytes below ``width * S`` in the row and clear for the others. Rows below the CTU height are never addressed.

Side data goes out separately in ``jv_recw_side``: one burst of 4 beats at ``SIDE + 128 * ctu_address``, or two
bursts where the 128 bytes cross a 4 KB boundary. It sends one beat every two cycles, which is far below the
rate that one CTU per stage time needs.

Responses and done records
--------------------------

Responses of a client come back in request order, and the walkers issue CTUs in ring order, so each response
belongs to the oldest CTU that still has bursts of that client open. The writer keeps, per slot, the bursts in
flight of each client, whether every burst has been issued and whether a response carried an error. The oldest
slot is complete when all its bursts are issued and answered. Its done record then carries the CTU address,
column, row, picture index and last flag from the descriptor, and bit 38 when any of its responses was an error.
The slot is freed when ``jv_ctl`` takes the record, so records leave in CTU order.

``jv_axi`` holds up to 32 write bursts per client, and a full 10-bit CTU is 96 row bursts of 4 beats plus the
side data. With a write latency of 200 to 400 cycles the longest time from commit to done record was 1,926 cycles
(``make test``, run ``recw/latency_s4``).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``abort``, ``idle``
     - in, out
     - Abort request, and nothing outstanding
   * - ``pic_ten_bit``, ``pic_rec_luma``, ``pic_rec_chroma``, ``pic_side``, ``pic_rec_luma_stride``,
       ``pic_rec_chroma_stride``
     - in
     - Picture parameters from ``jv_ctl``
   * - ``ro_*``
     - in, out
     - Recon-out write port. ``ro_ready`` is low during an abort
   * - ``rec_aw_*``, ``rec_w_*``, ``rec_b_*``, ``side_aw_*``, ``side_w_*``, ``side_b_*``
     - out, in
     - Write clients of ``jv_axi``
   * - ``rec_done_valid``, ``rec_done_ready``, ``rec_done_data``
     - out, in, out
     - Done records in the layout of the interface specification

Abort in the writer
~~~~~~~~~~~~~~~~~~~

While ``abort`` is high no commit is taken and the walkers stop after the request they present. Every granted
burst still gets all of its data, and every response is still counted. A CTU that was complete in the first cycle
of the abort keeps its slot and sends its done record. Every other CTU in the ring is marked dropped and gets no
record, even if its last responses arrive during the abort. When nothing is open and no kept record is waiting,
the ring is flushed and ``idle`` rises.

Syntax packer
-------------

``jv_rc`` takes RECON's records into a FIFO of 64 records (``jv_ram_1r1w``, 133 bits a word) with a two-record
prefetch buffer, and presents them from an output register. RECON stalls only when the FIFO is full, and nothing
is dropped outside an abort. RECON and the port both move at most one record a cycle, so with a ready sink the FIFO
never fills. The 64 records cover the sink's short stalls (up to about 64 record times) without stalling RECON,
which is about one fully coded 16x16 luma block. Longer stalls reach RECON as the specified backpressure.

.. list-table:: Inputs besides the record ports
   :header-rows: 1

   * - Signal
     - Use
   * - ``pic_start``
     - Queues the PIC_START record and clears the packet count
   * - ``pic_width``, ``pic_height``, ``pic_ten_bit``, ``pic_inter``, ``pic_forced_intra``,
       ``pic_constrained_intra``, ``pic_index``, ``pic_qp``, ``pic_refresh``, ``pic_refresh_column``,
       ``pic_refresh_width``, ``pic_intra_distance``
     - PIC_START fields, read when the record is loaded
   * - ``se_abort_valid``, ``se_abort_ready``
     - ``jv_ctl`` asks for the abort PIC_END, and ``se_abort_ready`` pulses when it is transferred

The output register loads, in order of priority, a pending PIC_START, a pending PIC_END, the abort PIC_END and the
FIFO head. A packet is counted when its last record is loaded. When the last record of the CTU that has the last
flag in its CTU_START is loaded, the PIC_END follows with that count.

On ``abort`` the FIFO is flushed, records from RECON are accepted and dropped, and a pending normal PIC_END is
cancelled. The record in the output register is held until the sink takes it. A PIC_START that has not gone out
yet is kept, so that the abort PIC_END never arrives without its picture start. ``jv_rc`` is idle when the output
register, the FIFO and both pending flags are empty. The abort PIC_END counts the complete CTU packets sent,
so a packet cut short by the abort is not counted.

The QP of every CTU is the slice QP that ``jv_ctl`` puts in the descriptor. Rate control is not built yet, so
``jv_rc`` has no QP path and no bit-count inputs.

Checkers
--------

``dv/checkers/jv_recw_chk.sv`` checks the RECON port rules, the hold of every request, beat and done record, the
legality of each burst (aligned, at most 4 beats, inside 4 KB), that no response or data beat runs ahead of its
bursts, and that ``idle`` means nothing is open. ``dv/checkers/jv_rc_chk.sv`` checks the hold of the syntax port,
PIC_START and PIC_END alone in their packets, the abort handshake and that RECON is never stalled during an abort.
Attach them with::

   bind jv_recw jv_recw_chk u_recw_chk (.*);
   bind jv_rc jv_rc_chk u_rc_chk (.*);

Neither unit is a pipeline stage with a fixed schedule, so neither contains a ``jv_busy`` counter.

Testbenches
-----------

``tb_recw`` connects ``jv_recw`` to ``jv_axi`` and the AXI memory model. A RECON model writes random samples,
some groups first with stale data and then in two masked halves, and random side data. The testbench keeps the
expected picture, compares every sample and side byte in memory, and checks that the bytes right of and below the
picture stay unwritten. It checks the done records and their order, the error bit against error responses placed
on one CTU's side data and one luma row of the next CTU, and, for an abort, that exactly the CTUs whose responses
had all arrived before the abort get records. The expected burst counts come from the testbench's own layout
arithmetic. Runs cover 200x120 pictures at 8 and 10 bits, long write latency, heavy stalls and two aborts with
writes in flight.

``tb_rc`` sends random CTU packets with random gaps into ``jv_rc`` and a sink with random stalls and one
10,000-cycle stall. It compares every record out with the expected stream, which includes PIC_START built from
its own copy of the field table and PIC_END with the packet count, and after an abort checks the prefix and the
abort PIC_END.

.. list-table:: Test runs
   :header-rows: 1

   * - Test
     - Runs
   * - ``recw``
     - ``edge10_s1``, ``edge8_s2``, ``errors_s3``, ``latency_s4``, ``abort_s5``, ``abort_s6``, ``stalls_s7``
   * - ``rc``
     - ``random_s1``, ``ready_s2``, ``stall_s3``, ``abort_s4``, ``abort_stall_s5``, ``abort_s6``
