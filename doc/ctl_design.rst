Control unit design
===================

``jv_ctl`` owns the APB registers, the frame command queue, the picture sequence, the CTU issue, the
interrupts and the abort. It also owns the ``m_done_*`` port, checks the bit counts on ``s_bits_*`` and keeps
the reference progress from ``s_ref_*``. It is split into one module per job:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``jv_ctl_regs``
     - APB4 slave, global, configuration, frame and status registers, interrupt and error status, stage
       statistics
   * - ``jv_ctl_check``
     - Combinational validation of the frame registers, used when CMD is written
   * - ``jv_ctl_queue``
     - Four-entry queue of frame command snapshots
   * - ``jv_ctl_seq``
     - Pop, forcing rule, picture parameters, CTU issue, picture completion and the abort sequence
   * - ``jv_ctl_done``
     - Merge of the CTU done records from RECON and the abort record onto ``m_done_*``
   * - ``jv_ctl_bits``
     - Check of the bit counts against the CTU packets sent and not yet counted
   * - ``jv_ctl_refp``
     - Reference progress of the reference picture and of the picture being encoded

Every stage has a ``jv_busy`` counter, described at the end of this document.

Register access
---------------

The APB port decodes the address in the setup phase and registers the read value, the decoded register and
the error flags. The access phase then completes in its first cycle. ``s_apb_pready`` is low while ``rst_n``
is low and in the first cycle after reset, so an access whose setup phase falls in that first cycle completes
in the next one. A read therefore returns the register value of the setup cycle, which is one cycle before the
access cycle. Writes take effect at the end of the access cycle.

PSLVERR is raised in the access cycle for an offset outside the register map (including offsets that are not
word aligned), for a write with ``s_apb_pstrb`` other than ``4'b1111``, for a write to MD_BUDGET whose 32-bit
value is outside 1872 to 2900, and for a refused command. A write answered with PSLVERR changes nothing. An unmapped read
returns zero.

Command queue
-------------

A write of 1 to CMD.PUSH is checked in its access cycle. ``jv_ctl_check`` validates the frame registers
exactly by the list of the interface specification, and the command is accepted when it is valid, the queue
holds fewer than four commands and no abort is in progress. Because the queue level is a register, a pop in
the same cycle does not make room for the push. The queue stores a 454-bit snapshot of every frame register
field (sizes, control flags, slice QP, bit budget, seven 40-bit base addresses and six strides). It is built
from flip-flops, because 1,816 bits stay below the size at which arrays go to RAM macros.

Picture sequence
----------------

``jv_ctl_seq`` pops the oldest command when no picture is in the pipeline, no abort is in progress and CTRL is
not being written with ABORT in the same cycle. A push is never popped in the cycle it is accepted. In the pop
cycle it latches the command and the configuration registers (MD_BUDGET and RC_LIMITS, clipped to the QP
range of the bit depth), gives the picture the next 8-bit index, and applies the forcing rule. A P command
runs as an I picture when no valid reference exists or its width, height or bit depth differs from the last
completed picture. ``pic_start`` pulses in the cycle after the pop, when the ``pic_*`` outputs already hold the
new picture.

A picture is complete when both of these have been seen for its index:

* a PIC_END record without the abort flag has been transferred on ``m_se_*``;
* the done record of its last CTU (bit 36) has been transferred on ``m_done_*``.

The done record of the last CTU is the picture-complete indication from RECON, because RECON sends it only
after every write of the CTU is acknowledged and CTUs complete in order. Completion raises FRAME_DONE,
increments PIC_DONE_COUNT, makes the picture the valid reference and ends BUSY. The next pop can then happen
in the following cycle.

Picture parameters
~~~~~~~~~~~~~~~~~~

Besides the outputs of the microarchitecture document, ``jv_ctl`` drives the values that the packer and rate
control need for the picture-start record and the rate loop. Every output holds from ``pic_start`` until the
next pop.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Value
   * - ``pic_start``
     - 1
     - One-cycle pulse when a picture starts
   * - ``pic_forced_intra``
     - 1
     - The picture was commanded P and runs as I (also STATUS.FORCED_INTRA)
   * - ``pic_intra_distance``
     - 8
     - Pictures since the last I picture, 0 for an I picture, saturating at 255
   * - ``pic_qp_min``, ``pic_qp_max``, ``pic_qp_step``
     - 7, 7, 4
     - RC_LIMITS at the start, QP limits clipped to -12 (10 bits) or 0 (8 bits) to 51
   * - ``pic_rate_control``, ``pic_bits``
     - 1, 32
     - PIC_CTRL.RATE_CONTROL and PIC_BITS
   * - ``pic_ref_complete``, ``pic_refresh``, ``pic_refresh_column``, ``pic_refresh_width``
     - 1, 1, 6, 4
     - PIC_CTRL fields as commanded

``pic_constrained_intra`` is set for a P picture (after forcing) with REFRESH set.

CTU issue
~~~~~~~~~

CTUs are offered on ``ctu_valid``, ``ctu_ready`` and ``ctu_desc`` in raster order, one per handshake. The
descriptor fields are filled as follows:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``JV_DESC_QP``
     - The slice QP (rate control replaces it later)
   * - ``JV_DESC_WIDTH``, ``JV_DESC_HEIGHT``
     - ``min(64, W - 64c)`` and ``min(64, H - 64r)``
   * - ``JV_DESC_INTRA``
     - Every CTU of an I picture, and the refresh-column CTUs of a P picture
   * - ``JV_DESC_REFRESH``
     - In a P picture with REFRESH set, columns ``R0`` to ``R0 + Rw - 1``. Columns past the picture edge are
       ignored, there is no wrap
   * - ``JV_DESC_FIRST``, ``JV_DESC_LAST``
     - The first and last CTU of the picture
   * - ``JV_DESC_ROW_FIRST``, ``JV_DESC_ROW_LAST``
     - Column 0 and the last column of the row

The descriptor is held until taken. An abort withdraws it in the cycle after CTRL is written.

Done records
------------

``jv_ctl`` owns ``m_done_*``. RECON offers one record per CTU on ``rec_done_valid``, ``rec_done_ready`` and
``rec_done_data`` in the layout of the done record, and ``jv_ctl_done`` forwards it through one output
register. The abort record is loaded into the same register only when RECON offers nothing, and only in the
record phase of the abort, after every unit is idle. Its order behind the last CTU record is therefore
guaranteed. The merge stays in ``jv_ctl`` because ``jv_ctl`` needs every transfer anyway: for the completion
of the picture, for CTU_DONE_COUNT and for the end of the abort. RECON keeps the per-CTU write bookkeeping and
sets bits 36 and 38 itself.

Bit counts
----------

``jv_ctl_bits`` watches ``m_se_*`` for CTU_START records. The packets that have been sent and not yet counted
are held as up to four runs in the order they were sent, each a range of consecutive CTU addresses of one
picture. When an abort that caught a running picture completes, the run of that picture, which is the newest,
is marked aborted and stays in the table. Each count is handled by the first rule that applies:

#. A count that matches the oldest packet (picture index and CTU address) of the oldest run that is not aborted
   is passed to rate control. The packet leaves its run, and the aborted runs in front of that run leave the
   table.
#. A count whose picture index is that of an aborted run still held is dropped without error.
#. Any other count is dropped and sets ERR_CAUSE[4].

The count is compared with all four runs in the same cycle. Aborted runs count toward the four. If packets of a
fifth picture are sent while four runs are held, the oldest run is dropped, aborted or not, so counts may lag by
at most three picture boundaries. A new run whose picture index is already held belongs to a picture 256 or more
pictures after the held one. The held run then loses its packets and is marked aborted, so that later counts
pass it and none is dropped for it. ``s_bits_tready`` is high from the first cycle after reset.

Reference progress
------------------

``jv_ctl_refp`` keeps, for the picture being encoded and for its reference, the number of CTU rows reported on
``s_ref_*`` (the reported row plus one) and whether the last row has been reported. At ``pic_start`` the
progress of the previous picture becomes the reference progress, and the new picture starts from zero. Records
for other picture indices are dropped. An abort drops both, so late records of the aborted picture are
dropped. The reference progress is driven on ``ref_rows`` and ``ref_last`` for ``jv_refc``, which also reads
``pic_ref_complete``.

Interrupts and errors
---------------------

A hardware set of an IRQ_STATUS or ERR_CAUSE bit wins over a W1C write of the same bit in the same cycle.
IRQ_STATUS.ERROR is set by every error event, including one whose ERR_CAUSE bit is already set. ERR_ADDR is
loaded only by an error event in a cycle where ERR_CAUSE is zero before that cycle's write. An AXI error loads
its burst address, and an error without an address (stream and bit-count errors) loads zero. ``jv_axi``
reports one error a cycle, so two errors in one cycle are an AXI error with a stream or bit-count error, and
ERR_ADDR then takes the AXI address. ``irq`` is the OR of ``IRQ_STATUS & IRQ_ENABLE``, forced low in reset.

A write of CTRL.STATS_CLEAR clears STAGE_MAX. A stage report in the same cycle is kept as the new maximum.
STAGE_LAST follows every report and MD_PASSES every ``md_passes_valid``.

Abort
-----

The abort sequence has three states:

.. list-table::
   :header-rows: 1

   * - State
     - Outputs
     - Leaves when
   * - IDLE
     - None
     - A write of 1 to CTRL.ABORT
   * - DRAIN
     - ``abort_units`` high, no CTU offered, no pop
     - After at least two cycles, ``units_idle`` is high and the done register is empty
   * - RECORD
     - The abort record is loaded, and ``se_abort_valid`` asks the packer for the PIC_END abort record
     - Both records have been taken

At the end of RECORD, in one cycle, the queue is cleared, the reference becomes invalid, BUSY ends, the
progress of both pictures is dropped, the run of the aborted picture is marked aborted, ABORT_DONE is set and
CTRL.ABORT reads 0. The PIC_END abort record is requested only when a picture was running and its normal PIC_END
had not been sent. A picture that completes in the cycle of the abort write is complete and not aborted. Once the
abort has started, a completion is no longer taken.

The abort record carries the index of the last started picture (STATUS[15:8]), also when no picture was
running. A write of ABORT during an abort has no effect. Pushes are refused from the abort write until
ABORT_DONE.

Stage busy counter
------------------

``jv_busy`` counts the cycles of one CTU in which ``busy`` is high. ``start`` begins a CTU and ``done`` ends
it. Both cycles count if ``busy`` is high in them, and both may fall in one cycle. One cycle after ``done``,
``stat_valid`` pulses with ``stat_cycles``, which saturates at 65,535. A ``done`` without a CTU in progress is
ignored, and a ``start`` during a CTU restarts the count.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Structure
     - Words x bits
     - Bits
     - Built from
     - Access a cycle
   * - Frame command queue (``jv_ctl_queue``, ``entry_reg``)
     - 4 x 454
     - 1,816
     - Flops, below 4,096 bits
     - One push, the head and the two entries after it read
   * - Picture parameters of the running picture (``jv_ctl_seq``)
     - 1 x 501
     - 501
     - Flops, below 4,096 bits
     - Written whole at the pop, read whole
   * - Frame registers (``jv_ctl_regs``, PIC_SIZE to REC_STRIDE)
     - 1 x 471
     - 471
     - Flops, below 4,096 bits
     - One register written over APB, read whole by the check and the push

``jv_ctl`` holds no RAM and no store over 4,096 bits. The stage statistics and the bit-count runs of
``jv_ctl_bits`` are smaller than 256 bits each and are not listed.

Checkers
--------

``dv/checkers/jv_ctl_chk.sv`` checks the queue level and its steps, that no pop takes an empty queue, the abort
sequence, the interrupt against IRQ_STATUS and IRQ_ENABLE, the hold of the CTU and done handshakes, that
every valid and ready output of ``jv_ctl`` is low in reset, and the bound of the stream picture described in
the microarchitecture document (Stream build source). No first beat arrives while the picture on the stream is
already the third queued command, and once a stream has been seen, no pop comes before the first beat of the
running picture. You attach it from the testbench with::

   bind jv_ctl jv_ctl_chk u_ctl_chk (.*, .irq_status(u_regs.irq_status_reg),
                                     .irq_enable(u_regs.irq_enable_reg));

The same file binds ``jv_ctl_bits_chk`` to ``jv_ctl_bits``. It checks that the run level stays within four
and agrees with the pointers, that every held run that is not aborted holds a packet, that no count is matched
while no run is held and that such a count sets the error, that every count is matched, dropped or flagged and
only one of these, and that a new run drops the oldest one from a full table.

``dv/checkers/jv_busy_chk.sv`` asserts that no reported CTU exceeds 3,000 busy cycles. Attach it with
``bind jv_busy jv_busy_chk u_busy_chk (.*);``.

Frame build status
------------------

The frame build connects ``jv_ctl`` to every unit: LOAD (``jv_src``), SEARCH (``jv_ipre`` and the coarse
search of ``jv_ime``), REFINE (``jv_ime``), DECIDE (``jv_fme`` and ``jv_md``), RECON (``jv_rec``), the writer
``jv_recw``, the packer ``jv_rc`` and the reference window ``jv_refc``, which reads ``ref_rows``, ``ref_last``
and ``pic_ref_complete``. The stage statistics come from these units:

.. list-table::
   :header-rows: 1

   * - Input
     - Source
   * - ``stat_valid[0]``, LOAD
     - ``jv_src``
   * - ``stat_valid[1]``, SEARCH
     - The larger count of ``jv_ipre`` and the coarse search, once both have finished the CTU
   * - ``stat_valid[2]``, REFINE
     - The refinement of ``jv_ime``
   * - ``stat_valid[3]``, DECIDE
     - The larger count of ``jv_md`` and ``jv_fme``, once both have finished the CTU
   * - ``stat_valid[4]``, RECON
     - ``jv_rec``

``units_idle`` is the AND of the idle outputs of ``jv_axi``, ``jv_src``, ``jv_refc``, ``jv_ipre``, ``jv_ime``,
``jv_fme``, ``jv_md``, ``jv_rec``, ``jv_recw``, ``jv_rc`` and the RECON window port.
