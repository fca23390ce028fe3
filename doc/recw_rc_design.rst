Recon-out writer, syntax packer and rate control
================================================

``jv_recw`` owns the recon-out ring of two slots between RECON and memory. RECON fills a slot through the
write port of the microarchitecture document and commits it with the CTU's descriptor. The writer then sends the
CTU's reconstruction on the ``rec_`` client and its side data on the ``side_`` client of ``jv_axi``, waits for
every write response, hands the done record to ``jv_ctl`` and frees the slot. ``jv_rc`` holds two parts. The
syntax packer queues RECON's records, frames each picture with PIC_START and PIC_END and drives ``m_se_*``. Rate
control chooses the QP of every CTU and hands the CTU from LOAD to SEARCH once that QP is known.

Slot store
----------

A slot holds the 64x64 luma block, the two 32x32 chroma blocks at 10 bits and four 32-byte beats of side data.
The write port carries 16 sample enables, which become the 16 write lanes of one ``jv_ram_1r1w`` per bank, so a
bank is one RAM of 160-bit words and its macros write only the enabled samples through their bit mask. Bank A
holds the even luma column groups and Cb, bank B the odd luma groups and Cr. One read address then serves every
beat: a 10-bit luma beat takes one bank, an 8-bit luma beat takes both, and a chroma beat takes Cb from A and Cr
from B.

.. list-table::
   :header-rows: 1

   * - Array
     - Instances
     - Words x bits
     - Address
   * - Luma and chroma banks
     - 2 (banks A and B, 16 lanes of 10 bits)
     - 384 x 160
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

Rate control
------------

``jv_rc_qp`` carries out the rule of the encoding specification's rate-control section. It sits on the
handshake from LOAD to SEARCH. With RATE_CONTROL off it passes every descriptor through unchanged, so each CTU
keeps the slice QP that ``jv_ctl`` wrote into it. With RATE_CONTROL on, it holds CTU ``n`` until ``QP_n`` is
ready and then passes the descriptor with its QP field replaced. Every later stage reads the QP from the
descriptor, so the lambdas of SEARCH, REFINE and DECIDE and the quantizer and syntax of RECON all follow
``QP_n``. LOAD keeps the slice QP, which it does not use. A CTU that waits here is not counted as busy by LOAD,
which has finished it, nor by SEARCH, which has not taken it.

At the picture start the unit multiplies out ``N8 = (W / 8) * (H / 8)``, finds ``s`` with a priority encoder and
divides ``F * 256`` by ``N8`` one quotient bit a cycle (40 cycles), which ends long before LOAD has read the first
CTU. For each CTU it then works through these steps, one state each:

.. list-table::
   :header-rows: 1

   * - Step
     - Work
     - Waits for
   * - Target
     - Adds ``b * n8(n - 3)`` to the running product ``b * C8(n - 3)``, one bit of ``n8`` a cycle (up to 7
       cycles), and takes ``T(n - 3)`` as the product shifted right by 8
     -
   * - Count
     - Adds the count of CTU ``n - 8`` to ``Spent`` and removes that CTU's estimate
     - The count of CTU ``n - 8``
   * - Base
     - Forms ``Spent - T(n - 3)`` and its negation
     -
   * - Rate
     - Adds the estimate of CTU ``n - 3`` to ``Spent`` and to both differences, which gives ``e`` and ``-e``
     - The estimate of CTU ``n - 3``, taken in the cycle it arrives
   * - Offset
     - Shifts ``|e|`` right by ``s`` and limits it to 12
     -
   * - QP
     - Moves from ``QP_(n-1)`` by at most the step and clips to the limits, the minimum first as Clip3 does
     -
   * - Hold
     - Offers ``QP_n`` to the CTU at the gate and moves on to ``n + 1`` when SEARCH takes it
     - CTU ``n`` and SEARCH

In steady state every input is in before the CTU reaches the gate. When the estimate comes last, the QP is
ready three cycles after ``rctu_valid``. The unit stops after the CTU with the last flag and starts again at the
next ``pic_start``. Empty terms of the sums (CTUs below 0) are zero, so the first three CTUs take
``Clip3(qmin, qmax, Qs)``.

Counts and estimates are kept in two stores of eight entries, indexed by the CTU address modulo 8. An entry is
overwritten only by the value of the CTU eight later, which arrives after that CTU has passed the gate, so the
old value has been read by then. The bit counts come from ``jv_ctl``, which matches every count on ``s_bits_*``
against the CTU packets sent and passes on only the ones that match (``rc_count_*``). Rate control takes a
matched count when its picture index is that of the running picture, so late counts of an earlier or aborted
picture are ignored, and a stray count never reaches it. Estimates come from ``jv_md`` in CTU order and carry no
address.

The sums are kept at 48 bits and ``e`` at 49 bits, which holds 2,040 CTUs of 32-bit counts. ``T`` needs 32 bits
because ``b * N8`` never exceeds ``F * 256``.

On ``abort`` the unit returns to idle and keeps the gate shut until the next picture starts.

.. list-table:: Rate-control ports of ``jv_rc``
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``pic_qp_min``, ``pic_qp_max``, ``pic_qp_step``, ``pic_rate_control``, ``pic_bits``
     - in
     - RC_LIMITS as clipped by ``jv_ctl``, the RATE_CONTROL flag and PIC_BITS of the running picture
   * - ``qp_in_valid``, ``qp_in_ready``, ``qp_in_desc``
     - in, out, in
     - Descriptor from LOAD
   * - ``qp_out_valid``, ``qp_out_ready``, ``qp_out_desc``
     - out, in, out
     - Descriptor to SEARCH, with ``QP_n`` when rate control is on. The source slot number passes beside it
   * - ``rctu_valid``, ``rctu_value``
     - in
     - ``R_ctu`` of each CTU from ``jv_md``
   * - ``count_valid``, ``count_bits``, ``count_addr``, ``count_pic``
     - in
     - Matched bit counts from ``jv_ctl``

Storage
-------

.. list-table::
   :header-rows: 1

   * - Structure
     - Words x bits
     - Bits
     - Built from
     - Access a cycle
   * - Luma and chroma banks of ``jv_recw`` (``jv_recw_store``, ``u_bank_a`` and ``u_bank_b``)
     - 2 banks of 384 x 160, 16 write lanes
     - 122,880
     - ``jv_ram_1r1w``, 9 ``fakeregfile_128x64`` macros a bank, written through the bit mask
     - One write of up to 16 samples into one bank, one read in each bank at a shared address
   * - Side data of ``jv_recw`` (``jv_recw_store``, ``u_side``)
     - 8 x 256
     - 2,048
     - ``jv_ram_1r1w``, flops, below 4,096 bits
     - One write and one read
   * - Beat buffer of ``jv_recw`` (``jv_recw_beat``)
     - 4 x 289
     - 1,156
     - Flops, below 4,096 bits
     - One write and one read
   * - Syntax record FIFO of ``jv_rc`` (``jv_rc_fifo``)
     - 64 x 133
     - 8,512
     - ``jv_ram_1r1w``, 3 ``fakeregfile_64x64`` macros
     - One write and one read
   * - Bit count and rate history of ``jv_rc`` (``jv_rc_qp``)
     - 8 x (32 + 24)
     - 448
     - Flops, below 4,096 bits
     - One write into each, one read of the counts and two of the rates

Neither unit keeps more than 4,096 bits in flops. The burst queue of ``jv_recw`` (8 x 12 bits) is smaller, and
pipeline registers are not listed.

Checkers
--------

``dv/checkers/jv_recw_chk.sv`` checks the RECON port rules, the hold of every request, beat and done record, the
legality of each burst (aligned, at most 4 beats, inside 4 KB), that no response or data beat runs ahead of its
bursts, and that ``idle`` means nothing is open. ``dv/checkers/jv_rc_chk.sv`` checks the hold of the syntax port,
PIC_START and PIC_END alone in their packets, the abort handshake and that RECON is never stalled during an abort.
Attach them with::

   bind jv_recw jv_recw_chk u_recw_chk (.*);
   bind jv_rc jv_rc_chk u_rc_chk (.*);

``dv/checkers/jv_rc_qp_chk.sv`` binds itself to ``jv_rc_qp`` when the file is compiled. It checks that both
sides of the gate agree, that a waiting descriptor holds, that the CTUs arrive in order with the running
picture's index, that only the QP field changes, that no CTU passes without its QP, that the QP stays within the
limits and moves by at most the step (when the minimum is not above the maximum), and that counts arrive in
order and never overwrite a history entry that is still needed.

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

``tb_rc`` ties the rate-control ports off and sends random CTU packets with random gaps into ``jv_rc`` and a sink with random stalls and one
10,000-cycle stall. It compares every record out with the expected stream, which includes PIC_START built from
its own copy of the field table and PIC_END with the packet count, and after an abort checks the prefix and the
abort PIC_END.

``tb_rc_qp`` drives ``jv_rc`` together with ``jv_ctl_bits``, the part of ``jv_ctl`` that matches bit counts.
``dv/tests/rc_qp/gen.py`` draws budgets, estimates and counts and takes the expected ``QP_n`` of every CTU from
the reference model's ``RateControl``. The testbench models LOAD with random gaps, the four later stages with a
random time per CTU each, DECIDE reporting ``R_ctu`` when it finishes, and an entropy engine that returns each
count after a random latency in CTU order, with random gaps on ``s_bits_*``. It compares the QP of every CTU as it
leaves the gate with the model and counts the cycles in which SEARCH was free while a CTU waited. Runs cover two
count latencies on the same pictures (the QPs must match each other and the model), a count held back by 4,000
cycles so that CTUs wait, budgets that drive QP to each limit at 8 and 10 bits, QP moving at every CTU from CTU 3
on, an abort whose counts return during the next picture, one stray count per picture (the error must rise once
per stray and QP must not change), rate control off in every second picture, budgets under 32 bits where ``s`` is
0, and the 1920x1080 and 3840x2160 grids.

``inverted_s12`` sets the minimum QP above the maximum. There the specification's Clip3, which tests the minimum
first, gives the minimum for a QP below both limits, and the model's ``RateControl`` gives the maximum, so the run
fails on its first CTU and is listed as a known issue.

.. list-table:: Test runs
   :header-rows: 1

   * - Test
     - Runs
   * - ``recw``
     - ``edge10_s1``, ``edge8_s2``, ``errors_s3``, ``latency_s4``, ``abort_s5``, ``abort_s6``, ``stalls_s7``
   * - ``rc``
     - ``random_s1``, ``ready_s2``, ``stall_s3``, ``abort_s4``, ``abort_stall_s5``, ``abort_s6``
   * - ``rc_qp``
     - ``random_s1``, ``off_s9``, ``latency_s2``, ``late_count_s3``, ``tiny_budget_s13``, ``limits_8b_s4``,
       ``limits_10b_s5``, ``changing_s6``, ``abort_s7``, ``stray_s8``, ``hd_10b_s10``, ``uhd_s17``, and
       ``inverted_s12`` known failing
