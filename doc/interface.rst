Interface specification
=======================

Jacinth-VENC is the pixel pipeline of an HEVC Main and Main 10 encoder. You give it pictures in memory (or,
in the stream build, on an AXI4-Stream port) and frame commands over APB. It returns a syntax-element stream
for an external CABAC engine, writes unfiltered reconstruction and deblocking side data to memory for an
external in-loop filter engine, and reports each finished CTU. This document specifies everything that is seen
at the ports and registers. The encoding decisions are specified in the encoding specification, and the
transform arithmetic in the transform and quantization path document.

Two builds ship. ``jv_frame`` reads source pictures over the AXI4 master. ``jv_stream`` takes raster lines on
``s_axis_*`` and is otherwise identical.

Ports
-----

All ports are synchronous to ``clk``. Every AXI4 and AXI4-Stream port follows the AMBA rules: a transfer
happens in a cycle where valid and ready are both high, and a valid, once asserted, is held with stable payload
until the transfer.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 384 MHz nominal
   * - ``rst_n``
     - in
     - 1
     - Synchronous active-low reset
   * - ``irq``
     - out
     - 1
     - Level interrupt: ``IRQ_STATUS & IRQ_ENABLE`` is nonzero

APB4 slave
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1
   * - ``s_apb_paddr``
     - in
     - 12
   * - ``s_apb_pwdata``
     - in
     - 32
   * - ``s_apb_pstrb``
     - in
     - 4
   * - ``s_apb_pprot``
     - in
     - 3
   * - ``s_apb_prdata``
     - out
     - 32
   * - ``s_apb_pready``, ``s_apb_pslverr``
     - out
     - 1

Every access completes in its first access cycle (``s_apb_pready`` is high whenever the block is out of reset).
Registers are 32 bits wide at word-aligned addresses. A write with ``s_apb_pstrb`` other than ``4'b1111`` is
ignored and answered with PSLVERR. ``s_apb_pprot`` is ignored.

AXI4 master
~~~~~~~~~~~

One 256-bit AXI4 master with 40-bit addresses and 4-bit IDs carries all memory traffic. The signal set is
``m_axi_aw{id,addr,len,size,burst,lock,cache,prot,qos,valid,ready}``,
``m_axi_w{data,strb,last,valid,ready}``, ``m_axi_b{id,resp,valid,ready}``,
``m_axi_ar{id,addr,len,size,burst,lock,cache,prot,qos,valid,ready}`` and
``m_axi_r{id,data,resp,last,valid,ready}``.

.. list-table::
   :header-rows: 1

   * - ID
     - Client
     - Direction
   * - 0
     - Reference window reads
     - read
   * - 1
     - Source reads (frame build only)
     - read
   * - 2
     - Reconstruction writes
     - write
   * - 3
     - Side-data writes
     - write

Every burst is INCR (``burst = 2'b01``), full width (``size = 3'b101``), of 1 to 16 beats, starts at a 32-byte
aligned address and never crosses a 4 KB boundary. ``lock``, ``cache``, ``prot`` and ``qos`` are zero. Write
strobes are set for the bytes of samples inside the picture and clear for the others. Side-data writes set every
strobe. The master keeps ``rready`` and ``bready`` high out of reset: a client issues a read only when it has
room for all of its data. The memory may return read data of different IDs in any order and may
interleave them; data of one ID returns in order. Reads and writes share no queue, so a read is never held
behind a write.

The reference window reads one burst per row of a window column, 248 bursts for a column that lies inside the
picture, and it must receive about one column per CTU time. To keep one CTU per 3,000 cycles at a read latency
of ``L`` cycles, the memory must accept at least ``248 * L / 3000`` outstanding reads on ID 0 besides those of
ID 1, which is 48 at 1.5 us (576 cycles). With fewer, the window waits for its columns and the CTU period grows,
while every stage's busy count stays within its bound.

AXI4-Stream ports
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Signals
     - Description
   * - ``m_se_*``
     - out
     - ``tvalid``, ``tready``, ``tdata[127:0]``, ``tuser[3:0]``, ``tlast``
     - Syntax-element records. ``tuser`` is the record type, ``tlast`` ends a packet
   * - ``s_bits_*``
     - in
     - ``tvalid``, ``tready``, ``tdata[63:0]``
     - Bit count of one CTU per transfer, from the CABAC engine
   * - ``m_done_*``
     - out
     - ``tvalid``, ``tready``, ``tdata[63:0]``
     - One record per CTU whose reconstruction and side data are acknowledged, and an abort record
   * - ``s_ref_*``
     - in
     - ``tvalid``, ``tready``, ``tdata[31:0]``
     - One record per CTU row of a picture that the filter engine has finished writing
   * - ``s_axis_*``
     - in
     - ``tvalid``, ``tready``, ``tdata[63:0]``, ``tuser[0:0]``, ``tlast``
     - ``jv_stream`` only: source samples, four per beat

Registers
---------

Offsets are bytes from the block's base. Access types: RO read only (writes ignored, no error), RW read and write,
W1C write one to clear, WO write only (reads return zero). Bits outside a register's fields read 0 and ignore
writes. An access to an offset not in the table returns zero and PSLVERR, and a write to it has no effect.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4A560001
     - Block identifier and version
   * - 0x004
     - BUILD
     - RO
     - see fields
     - [0] 1 in the stream build; [15:8] command queue depth, 4
   * - 0x008
     - CTRL
     - RW
     - 0
     - [0] ABORT: writing 1 starts an abort, reads 1 until the abort is done. [1] STATS_CLEAR: writing 1 clears
       the STAGE_MAX registers, reads 0
   * - 0x00C
     - STATUS
     - RO
     - 0
     - [0] BUSY, a picture is in the pipeline. [1] ABORTING. [2] REF_VALID, a valid reference exists.
       [3] FORCED_INTRA, the last started picture was commanded P and carried out as I. [6:4] queue level, 0 to 4.
       [15:8] picture index of the last started picture
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - [0] FRAME_DONE. [1] ERROR. [2] ABORT_DONE
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - Enables of the IRQ_STATUS bits
   * - 0x018
     - ERR_CAUSE
     - W1C
     - 0
     - Sticky causes: [0] AXI read error response. [1] AXI write error response. [2] stream line of wrong length.
       [3] early start of frame. [4] bit count with no CTU outstanding
   * - 0x01C
     - ERR_ADDR_LO
     - RO
     - 0
     - Bits 31 to 0 of the first error address
   * - 0x020
     - ERR_ADDR_HI
     - RO
     - 0
     - [7:0] bits 39 to 32 of the first error address

Configuration registers
~~~~~~~~~~~~~~~~~~~~~~~

These are sampled when a picture starts and hold for that picture.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x030
     - MD_BUDGET
     - RW
     - 2900
     - [11:0] mode-decision budget in cycles, 1872 to 2900. A write of a value outside this range is refused
       with PSLVERR
   * - 0x034
     - RC_LIMITS
     - RW
     - 0x00023374
     - [6:0] minimum QP (signed, reset -12). [14:8] maximum QP (reset 51). [19:16] maximum QP step per CTU
       (reset 2). The limits are further clipped to the bit depth's QP range

Frame registers
~~~~~~~~~~~~~~~

These are the shadow registers of a frame command. A write to CMD copies all of them into a command. They can be
rewritten at any time without effect on queued or running pictures.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x040
     - PIC_SIZE
     - RW
     - 0
     - [11:0] width in luma samples. [27:16] height in luma samples
   * - 0x044
     - PIC_CTRL
     - RW
     - 0
     - [0] TYPE, 0 I and 1 P. [1] TEN_BIT. [2] REF_COMPLETE, the reference is already complete and needs no
       reports. [3] REFRESH, column intra refresh on. [4] RATE_CONTROL on. [21:16] first refresh CTU column.
       [27:24] refresh width in CTU columns. The encoder assumes the reference is clean left of the first refresh
       column, so advance the first column by the previous picture's refresh width at every picture
   * - 0x048
     - PIC_QP
     - RW
     - 0
     - [6:0] slice QP, signed
   * - 0x04C
     - PIC_BITS
     - RW
     - 0
     - Bit budget of the picture
   * - 0x050, 0x054
     - SRC_LUMA_LO, SRC_LUMA_HI
     - RW
     - 0
     - Source luma base address, bits 31 to 0 and [7:0] bits 39 to 32
   * - 0x058, 0x05C
     - SRC_CHROMA_LO, SRC_CHROMA_HI
     - RW
     - 0
     - Source CbCr base address
   * - 0x060, 0x064
     - REF_LUMA_LO, REF_LUMA_HI
     - RW
     - 0
     - Reference luma base address
   * - 0x068, 0x06C
     - REF_CHROMA_LO, REF_CHROMA_HI
     - RW
     - 0
     - Reference CbCr base address
   * - 0x070, 0x074
     - REC_LUMA_LO, REC_LUMA_HI
     - RW
     - 0
     - Reconstruction luma base address
   * - 0x078, 0x07C
     - REC_CHROMA_LO, REC_CHROMA_HI
     - RW
     - 0
     - Reconstruction CbCr base address
   * - 0x080, 0x084
     - SIDE_LO, SIDE_HI
     - RW
     - 0
     - Side-data base address
   * - 0x088
     - SRC_STRIDE
     - RW
     - 0
     - [15:0] luma stride in bytes. [31:16] CbCr stride in bytes
   * - 0x08C
     - REF_STRIDE
     - RW
     - 0
     - As SRC_STRIDE, for the reference
   * - 0x090
     - REC_STRIDE
     - RW
     - 0
     - As SRC_STRIDE, for the reconstruction
   * - 0x0A0
     - CMD
     - WO
     - 0
     - [0] PUSH: writing 1 pushes a frame command built from the frame registers. Writing 0 has no effect

Status registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0C0 to 0x0D0
     - STAGE_LAST0 to STAGE_LAST4
     - RO
     - 0
     - [15:0] busy cycles of the last CTU of LOAD, SEARCH, REFINE, DECIDE and RECON, one register each,
       4 bytes apart
   * - 0x0E0 to 0x0F0
     - STAGE_MAX0 to STAGE_MAX4
     - RO
     - 0
     - [15:0] the largest busy-cycle count of a CTU since reset or STATS_CLEAR, per stage
   * - 0x100
     - MD_PASSES
     - RO
     - 0
     - Evaluations that mode decision completed for the last CTU: [9:0] pass 1, [19:10] pass 2, [29:20] pass 3
   * - 0x108
     - PIC_DONE_COUNT
     - RO
     - 0
     - Pictures completed since reset, aborted pictures excluded
   * - 0x10C
     - CTU_DONE_COUNT
     - RO
     - 0
     - CTUs of the running picture whose done record was sent. After the picture completes it holds that
       picture's count until the next picture starts. After an abort it holds the count of the aborted picture
       until the next picture starts

Frame commands
--------------

Software writes the frame registers and then 1 to CMD. The command is checked in the cycle of the write. A
command is refused with PSLVERR, and the queue does not change, when any of these holds:

* the queue holds four commands;
* an abort is in progress;
* the width is not a multiple of 8 or is outside 16 to 3840, or the height is not a multiple of 8 or is outside
  16 to 2160;
* the slice QP is outside 0 to 51 at 8 bits or outside -12 to 51 at 10 bits;
* a base address of the source, reconstruction or side data is not a multiple of 32, or a stride is not a
  multiple of 32 or is smaller than the width times the bytes per sample (the CbCr stride likewise, for the
  interleaved width);
* for a P command, a reference base address or stride fails the same test;
* with REFRESH set, the first refresh column is not inside the picture or the refresh width is zero.

``jv_ctl`` pops the oldest command when no picture is in the pipeline and every write of the previous picture
is acknowledged. The popped picture gets the next picture index (an 8-bit count of started pictures since
reset, starting at 0). A P command is carried out as an I picture, and STATUS.FORCED_INTRA is set, when no valid
reference exists (after reset or an abort) or when its width, height or bit depth differs from the previous
picture's. A completed picture becomes the valid reference of the next one.

The first picture after reset always starts from the slice QP, and every picture restarts rate control from its
own slice QP.

Concurrent events
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Events in one cycle
     - Outcome
   * - A push while the queue is full and a pop in the same cycle
     - The push is refused. Fullness is taken before the pop
   * - A push while the queue is empty and the pipeline idle
     - The command is queued and popped in a later cycle. A push never bypasses the queue
   * - An IRQ_STATUS write of 1 to a bit in the cycle the hardware sets that bit
     - The bit stays set
   * - An ERR_CAUSE write of 1 to a bit in the cycle the hardware sets it
     - The bit stays set
   * - A push during an abort
     - Refused with PSLVERR
   * - A write of ABORT while the queue holds commands
     - The queue is cleared with the abort
   * - A write of a configuration register in the cycle a picture starts
     - The picture uses the value before the write
   * - A write of a frame register in the cycle of a push
     - Not possible: APB carries one access at a time. The push uses the values written before it
   * - Two errors in one cycle
     - Both cause bits set. ERR_ADDR takes the address of the read error, if there is one

Interrupts
~~~~~~~~~~

IRQ_STATUS.FRAME_DONE is set when a picture completes: its picture-end record has been sent on ``m_se_*`` and the
done record of its last CTU has been sent on ``m_done_*``. IRQ_STATUS.ERROR is set in the cycle in which an error
sets its ERR_CAUSE bit, also when that bit is already set. IRQ_STATUS.ABORT_DONE is set when an abort completes.
ERR_ADDR is loaded by the error that sets ERR_CAUSE while ERR_CAUSE is zero, and it holds until ERR_CAUSE is
cleared to zero. An error without an address (a stream or bit-count error) loads zero.

Memory formats
--------------

A picture in memory has a luma plane and an interleaved CbCr plane. At 8 bits a sample is one byte. At 10 bits a
sample is a little-endian 16-bit word, LSB-aligned, with the upper six bits zero when written and ignored when
read.

.. list-table::
   :header-rows: 1

   * - Sample
     - Byte address
   * - Luma (x, y)
     - ``LUMA + y * LUMA_STRIDE + x * S``
   * - Cb (x, y), x below width / 2, y below height / 2
     - ``CHROMA + y * CHROMA_STRIDE + 2 * x * S``
   * - Cr (x, y)
     - ``CHROMA + y * CHROMA_STRIDE + (2 * x + 1) * S``

``S`` is 1 at 8 bits and 2 at 10 bits. The source, the reference and the reconstruction use this format with
their own base addresses and strides. The block writes only the bytes of samples inside the picture.

Side data
~~~~~~~~~

Each CTU has 128 bytes of side data at ``SIDE + 128 * ctu_address``, where ``ctu_address`` is the CTU's raster
index in the picture. An 8x8 block of the CTU has the index ``b = 8 * by + bx`` (``bx`` and ``by`` are its
column and row in the CTU, 0 to 7).

.. list-table::
   :header-rows: 1

   * - Bytes
     - Contents
   * - 0 to 63
     - Byte ``b``: QpY of the CU covering block ``b``, as a signed byte
   * - 64 to 95
     - Byte ``64 + b / 2``, nibble ``b % 2`` (nibble 0 in bits 3 to 0): boundary strength of the left edge of
       block ``b``, upper 4-sample segment in the nibble's bits 1 to 0 and lower segment in bits 3 to 2
   * - 96 to 127
     - Byte ``96 + b / 2``, nibble ``b % 2``: boundary strength of the top edge of block ``b``, left segment in
       bits 1 to 0 and right segment in bits 3 to 2

Blocks outside the picture have QpY and boundary strength zero. An edge on the picture boundary has strength 0.
Boundary strengths follow H.265 clause 8.7.2.4 and are computed on the 8x8 grid.

Syntax-element records
----------------------

The syntax port carries packets of 128-bit records. ``tuser`` gives the record type and ``tlast`` marks the last
record of a packet. A picture is sent as a picture-start packet of one record, one packet per CTU in raster order
and a picture-end packet of one record. Reserved bits are zero. Unsigned fields unless marked signed; a signed
field is two's complement.

.. list-table:: Record types
   :header-rows: 1

   * - ``tuser``
     - Record
     - Where
   * - 0
     - PIC_START
     - Alone in its packet, before the picture's first CTU
   * - 1
     - CTU_START
     - First record of a CTU packet
   * - 2
     - CQT
     - One per node of the coding quadtree, in the standard's parse order
   * - 3
     - CU
     - One per coding unit, after the CQT record of its leaf
   * - 4
     - TT
     - One per node of the transform tree, in parse order
   * - 5
     - RESIDUAL
     - Header of one component's residual in a transform unit
   * - 6
     - CG_LOW
     - Levels 0 to 7 of a coded 4x4 coefficient group
   * - 7
     - CG_HIGH
     - Levels 8 to 15 of the same group, right after its CG_LOW
   * - 8
     - CG_ZERO
     - A coefficient group whose levels are all zero
   * - 9
     - PIC_END
     - Alone in its packet after the picture's last CTU. After an abort it follows the last record sent, so it
       ends a CTU packet that the abort cut short

The order of records inside a CTU packet follows the standard's syntax (H.265 clauses 7.3.8.2 to 7.3.8.11):
CTU_START, then for each node of the coding quadtree in depth-first order its CQT record, and for each leaf its
CU record followed by the TT records of its transform tree. A leaf TT record is followed by the RESIDUAL
records of its coded components (luma, Cb, Cr, in that order, only for components whose cbf is 1), each
followed by its coefficient groups. The encoding specification defines the values.

PIC_START (type 0)
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 11:0
     - Width in luma samples
   * - 23:12
     - Height in luma samples
   * - 24
     - Bit depth, 0 for 8 and 1 for 10
   * - 25
     - Slice type, 0 I and 1 P
   * - 26
     - The picture was commanded P and carried out as I
   * - 27
     - Constrained intra prediction
   * - 35:28
     - Picture index
   * - 42:36
     - Slice QP, signed
   * - 43
     - Column refresh on
   * - 49:44
     - First refresh CTU column
   * - 53:50
     - Refresh width in CTU columns
   * - 61:54
     - Pictures since the last I picture, 0 for an I picture (saturates at 255)

CTU_START (type 1)
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - CTU address (raster index)
   * - 21:16
     - CTU column
   * - 27:22
     - CTU row
   * - 34:28
     - QP chosen for the CTU, signed
   * - 41:35
     - Predicted QP (QpY of the previous CU in decoding order, or the slice QP), signed
   * - 42
     - The CTU is in the refresh column
   * - 43
     - Last CTU of the picture
   * - 51:44
     - Picture index

CQT (type 2)
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 8:0
     - x0 in units of 8 luma samples
   * - 17:9
     - y0 in units of 8 luma samples
   * - 20:18
     - log2 of the node size, 3 to 6
   * - 21
     - split_cu_flag
   * - 22
     - The flag is coded (0: inferred from the picture boundary or the minimum size)

CU (type 3)
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 8:0
     - x0 in units of 8 luma samples
   * - 17:9
     - y0 in units of 8 luma samples
   * - 20:18
     - log2 of the CU size, 3 to 6
   * - 21
     - cu_skip_flag
   * - 22
     - pred_mode_flag (1 intra). Not coded in I slices and for skipped CUs
   * - 23
     - part_mode: 0 PART_2Nx2N, 1 PART_NxN
   * - 24
     - merge_flag
   * - 26:25
     - merge_idx
   * - 30:27
     - prev_intra_luma_pred_flag of PUs 0 to 3 (bit 27 is PU 0)
   * - 38:31
     - mpm_idx of PUs 0 to 3, two bits each (bits 32:31 are PU 0)
   * - 58:39
     - rem_intra_luma_pred_mode of PUs 0 to 3, five bits each (bits 43:39 are PU 0)
   * - 61:59
     - intra_chroma_pred_mode, always 4
   * - 62
     - mvp_l0_flag
   * - 78:63
     - MvdL0[0], signed, quarter samples
   * - 94:79
     - MvdL0[1], signed, quarter samples
   * - 95
     - rqt_root_cbf (coded only for inter CUs that are not merge 2Nx2N, H.265 clause 7.3.8.5)
   * - 102:96
     - QpY of the CU, signed
   * - 127:103
     - IntraPredModeY of PUs 0 to 3, six bits each from bit 103 (bits 108:103 are PU 0, 114:109 PU 1, 120:115
       PU 2, 126:121 PU 3), for the CABAC engine's reference only; zero for inter CUs

Fields of PUs that do not exist, and flags that are not coded, are zero. The intra fields are zero for inter CUs and the inter fields zero for
intra CUs.

TT (type 4)
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 9:0
     - x0 in units of 4 luma samples
   * - 19:10
     - y0 in units of 4 luma samples
   * - 22:20
     - log2 of the transform block size, 2 to 5 (6 for the root of a 64x64 CU)
   * - 25:23
     - trafoDepth
   * - 26
     - split_transform_flag
   * - 27
     - split_transform_flag is coded
   * - 28
     - cbf_cb
   * - 29
     - cbf_cb is coded
   * - 30
     - cbf_cr
   * - 31
     - cbf_cr is coded
   * - 32
     - cbf_luma (leaf only)
   * - 33
     - cbf_luma is coded
   * - 34
     - cu_qp_delta is coded in this transform unit
   * - 41:35
     - CuQpDeltaVal, signed, zero where cu_qp_delta is not coded
   * - 42
     - Leaf (a transform unit follows)
   * - 43
     - Set on the fourth 4x4 luma block of a split 8x8 node only: the chroma blocks of the node are coded in this
       unit

RESIDUAL (type 5)
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 1:0
     - cIdx: 0 luma, 1 Cb, 2 Cr
   * - 4:2
     - log2TrafoSize of this block, 2 to 5
   * - 6:5
     - scanIdx: 0 diagonal, 1 horizontal, 2 vertical (H.265 clause 7.4.9.11)
   * - 11:7
     - LastSignificantCoeffX
   * - 16:12
     - LastSignificantCoeffY
   * - 23:17
     - Number of coefficient groups that follow, 1 to 64 (groups from the last significant one down to group 0)

LastSignificantCoeffX and LastSignificantCoeffY give the true column and row of the last significant coefficient
in the block. For ``scanIdx`` 2 the coded syntax elements are these two swapped (H.265 clause 7.4.9.11), so the
CABAC engine swaps them back.

The coefficient groups follow in the standard's coding order: from the group that holds the last significant
coefficient down to group 0, in reverse of the scan of 4x4 groups given by ``scanIdx``. Each group is a CG_ZERO
record, or a CG_LOW and a CG_HIGH record.

CG_LOW, CG_HIGH and CG_ZERO (types 6, 7 and 8)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

CG_LOW carries eight signed 16-bit levels, level ``i`` in bits ``16*i+15`` to ``16*i``, for positions 0 to 7 of
the group in raster order (position ``4*y + x``, with ``x`` and ``y`` from 0 to 3 inside the group). CG_HIGH
carries positions 8 to 15 in the same way. CG_ZERO carries the group's position in bits 3 to 0 (x) and 7 to 4
(y), in units of 4 coefficients inside the block, and the other record types give it by order. Levels are the
values of TransCoeffLevel.

PIC_END (type 9)
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - Picture index
   * - 8
     - Abort: the picture was aborted and is incomplete
   * - 24:9
     - Number of complete CTU packets sent for the picture

Bit counts
----------

The CABAC engine sends one record on ``s_bits_*`` per CTU packet, in CTU order.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 31:0
     - Bits that the CTU's syntax elements took
   * - 47:32
     - CTU address
   * - 55:48
     - Picture index

``s_bits_tready`` is high out of reset. A count that matches the oldest CTU packet sent and not yet counted of a
picture that was not aborted is taken. A count of an aborted picture whose packets are still held is dropped
without error. Any other count is dropped and sets ERR_CAUSE[4].

The block holds the packets sent and not yet counted of at most four pictures, aborted pictures included. When
a fifth picture sends its first CTU packet, the oldest picture's packets are dropped, and their counts then set
ERR_CAUSE[4]. An aborted picture's packets are also dropped once a count of a later picture is taken, or when a
later picture with the same index sends its first CTU packet.

Done records
------------

``m_done_*`` sends one record per CTU once all its reconstruction and side-data writes are acknowledged, in
CTU order, and one abort record at the end of an abort.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - CTU address
   * - 21:16
     - CTU column
   * - 27:22
     - CTU row
   * - 35:28
     - Picture index
   * - 36
     - Last CTU of the picture
   * - 37
     - Abort record: the picture with this index ends here, incomplete. The address fields are zero
   * - 38
     - A write of this CTU got an error response

Reference progress
------------------

The filter engine sends one record on ``s_ref_*`` for each CTU row of a picture whose filtered samples it has
written to memory, in row order.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 5:0
     - CTU row
   * - 15:8
     - Picture index
   * - 16
     - Last row of the picture

``s_ref_tready`` is high out of reset. The block keeps the progress of two pictures: the reference of the
picture being encoded, and the picture being encoded itself, which becomes the next reference. A record for
either is counted for it. A record for any other index is dropped. The reference window fetches a CTU column
only after every row that it covers has been reported for the reference, unless the frame command set
REF_COMPLETE. An abort marks the reference invalid and drops the progress of both pictures, so late records for
the aborted picture are dropped.

Stream input
------------

This section applies to ``jv_stream``. A beat carries four samples, sample ``i`` in bits ``16*i+9`` to
``16*i`` (10-bit samples, or 8-bit samples in bits ``16*i+7`` to ``16*i``), with the upper bits ignored. The lines
of a picture come in this order: luma lines 0 and 1, CbCr line 0, luma lines 2 and 3, CbCr line 1, and so on. A
CbCr line carries Cb and Cr interleaved (Cb 0, Cr 0, Cb 1, ...), so every line has ``width`` samples and
``ceil(width / 4)`` beats. The samples of the last beat beyond the width are ignored. ``tuser[0]`` is set on the
first beat of a picture and ``tlast`` on the last beat of every line.

Pictures on the stream are paired with frame commands in order. The first picture after reset or after an abort
belongs to the first command pushed after it, the second picture to the second command, and so on. A picture takes its width, height and bit depth from its
own command, which must be in the queue or running when the picture's first beat arrives. A picture can start on
the stream while the previous one is still in the pipeline, so it may belong to the oldest queued command or the
one after it.

A CTU row starts loading when the CbCr line that follows its last luma line has been completely received. A line
shorter than the width is padded by repeating its last sample (on a CbCr line, its last Cb and its last Cr
sample, each into its own positions), and the samples beyond the width of a longer line
are dropped; both set ERR_CAUSE[2]. A ``tuser[0]`` before the picture's last line sets ERR_CAUSE[3] and starts the
new picture, and the rest of the cut picture is padded. Each missing luma line repeats the last luma line received
and each missing CbCr line the last CbCr line received. When the cut comes before the picture's first CbCr line,
every Cb and Cr sample of the picture is 128 at 8 bits and 512 at 10 bits. Beats outside a picture, after reset,
after an abort or after a picture's last line, are dropped without error until the next ``tuser[0]``.

``s_axis_tready`` is low only while the store is full or the logic is in reset. The store is full while the first
beat of a CTU row, a ``tuser[0]`` beat included, finds both row-store halves still held by rows that are not yet
loaded. The rows of a picture cut by an early ``tuser[0]`` take their halves before the new picture does, so the
``tuser[0]`` beat waits, as for a full store, until the cut picture's last row has a half. During an abort
``s_axis_tready`` is high and every beat is dropped.

Errors
------

.. list-table::
   :header-rows: 1

   * - Event
     - Behavior
   * - AXI SLVERR or DECERR on a read
     - The data is used as returned. ERR_CAUSE[0] and ERR_ADDR are recorded, the error interrupt is raised and the
       picture completes
   * - AXI SLVERR or DECERR on a write
     - The write counts as done. ERR_CAUSE[1] and ERR_ADDR are recorded, the done record of the CTU has bit 38
       set and the picture completes
   * - Syntax sink stalls
     - Backpressure reaches RECON, then every stage, then the stream input. Nothing is lost
   * - Unmapped APB address
     - PSLVERR, read data zero
   * - Stream line shorter or longer than the width (``jv_stream``)
     - The line is padded or cut as described under Stream input, ERR_CAUSE[2] is set and the picture completes
   * - Start of frame before the picture's last line (``jv_stream``)
     - The rest of the picture is padded as described under Stream input, ERR_CAUSE[3] is set and the new
       picture starts

Abort
-----

Writing CTRL.ABORT starts an abort. New CTUs stop at once and every stage drops its work. AXI reads already issued
complete and their data is discarded, and write bursts already issued complete. The syntax port finishes the
record it presents, then sends a PIC_END record with the abort flag for the aborted picture (when a picture was
running). ``m_done_*`` sends a record for every CTU whose writes were acknowledged and then an abort record. The
command queue is cleared, the reference is marked invalid and, in the stream build, input is discarded until the
next start of frame. IRQ_STATUS.ABORT_DONE is then set and CTRL.ABORT reads 0. An abort with no picture running
and an empty queue completes with only the abort record on ``m_done_*``, carrying the index of the last started
picture, and ABORT_DONE.

Reset
-----

While ``rst_n`` is low, every valid and ready output is low (``s_apb_pready``, ``m_axi_*valid``,
``m_axi_rready``, ``m_axi_bready``, ``m_se_tvalid``, ``s_bits_tready``, ``m_done_tvalid``, ``s_ref_tready``,
``s_axis_tready``) and ``irq`` is low. In the first cycle after reset the APB port accepts the setup phase of an
access, and the other ready outputs may rise. Every register takes its reset value, the queue is empty and no
valid reference exists. The block has one clock domain and one reset, so there is no partial reset.
