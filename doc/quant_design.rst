Design of jv_quant and jv_x4
============================

``jv_quant`` quantizes and dequantizes 32 coefficients a beat behind each transform engine, and ``jv_x4``
carries one 4x4 block per cycle from source and prediction to levels and reconstruction. Both implement the
arithmetic of the transform and quantization path specification exactly. The shared Q/IQ datapath with its
parameter unit and two lane stages follows the sections "Quantization and dequantization" and "VLSI
implementation: quantization" of the reference article "Video codec chip design principles, part 07: the
reconstruction loop". The dedicated 4x4 path follows its section "Architecture optimization".

Parameter unit
--------------

``jv_quant_param`` is combinational. It takes QpY, the chroma flag, the TU size, the bit depth, the intra flag
and the direction, and returns the multiplier factor, two rounding offsets and a right shift for the lanes.

QpY is first clamped to the legal range of the bit depth (-12 to 51 at 10 bits, 0 to 51 at 8 bits). If
you drive an illegal QP, the unit behaves as for the nearest legal one. Chroma QP goes through the 4:2:0
table, then the bit-depth offset is added to give qP from 0 to 63. qP / 6 is the count of the constants 6,
12, ..., 60 that qP reaches, and qP % 6 follows from it, so no divider is needed.

.. list-table:: Outputs of the parameter unit
   :header-rows: 1

   * - Output
     - Quantization
     - Dequantization
   * - ``m_factor``
     - ``f[qP % 6]``
     - ``16 * levelScale[qP % 6] << max(0, qP / 6 - bdShift)``
   * - ``m_shift``
     - ``qbits``
     - ``max(0, bdShift - qP / 6)``
   * - ``m_offset_pos``
     - ``(intra ? 171 : 85) << (qbits - 9)``
     - ``1 << (shift - 1)``, or 0 when the shift is 0
   * - ``m_offset_neg``
     - ``2^qbits - 1 - m_offset_pos``
     - ``2^shift - 1 - m_offset_pos``

Splitting the dequantization shift into a left shift of the factor and a right shift of the product gives the
same result as the specification's ``(x << (qP / 6)) >> bdShift`` with rounding, because the bits that the
left shift brings in are zero. The left shift never exceeds 3 in the legal range, so the factor fits 15 bits.
The negative offset is formed as ``(511 - round) << (qbits - 9)`` with ones below it, so the unit has no wide
subtractor.

Lane
----

``jv_quant_lane`` is one coefficient of the datapath. Its first stage multiplies the signed operand by the
factor and registers the 31-bit product. Its second stage adds an offset, shifts right arithmetically and
clips to 16 bits. The second stage is combinational, and its parameters (``a_offset_pos``,
``a_offset_neg``, ``a_shift``) arrive one cycle after the operand from registers that every lane shares, so
the parent registers the result where it needs it.

Quantization uses the signed coefficient directly. For a negative coefficient the lane adds
``m_offset_neg`` instead of ``m_offset_pos``, and the floor of the arithmetic shift then equals
``-((|c| * f + offset) >> qbits)``. The sign and magnitude form of the specification therefore needs neither
an absolute value before the multiplier nor a negation after the shift. Dequantization always adds
``m_offset_pos``.

.. list-table:: Lane ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``s_inverse``
     - in
     - 1
     - 0 quantize, 1 dequantize
   * - ``s_value``
     - in
     - 16
     - Coefficient or level
   * - ``s_factor``
     - in
     - 15
     - Factor from the parameter unit
   * - ``a_offset_pos``, ``a_offset_neg``, ``a_shift``
     - in
     - 27, 27, 5
     - Second-stage parameters, one cycle after ``s_value``
   * - ``m_product``
     - out
     - 31
     - First-stage product register, used by the error estimate of ``jv_x4``
   * - ``m_result``
     - out
     - 16
     - Clipped second-stage result, combinational

jv_quant
--------

Schedule
~~~~~~~~

Input beats arrive at most every second cycle, so one set of 32 lanes serves both directions. A beat
quantizes in the multiply stage the cycle after it arrives, and its levels are back one cycle later. The
dequantization of the same levels then takes the multiply stage in the next cycle, unless a new beat
quantizes in that cycle. In that case it waits one cycle, which is always free because beats are at least two
cycles apart. The table shows the cycles relative to ``s_valid`` of the beat.

.. list-table:: Pipeline of jv_quant
   :header-rows: 1

   * - Cycle
     - Work
     - Registers loaded
   * - 0
     - Parameter units for both directions on the input ports
     - Multiply operands and factor, coefficients, attributes, parameters
   * - 1
     - Quantize multiply
     - Lane products, shared second-stage parameters
   * - 2
     - Quantize add, shift and clip
     - Levels, with the coefficients and dequantization parameters of the beat, and the levels again as
       multiply operands unless a beat arrived in this cycle
   * - 3, or 4 when a beat arrived in cycle 2
     - Dequantize multiply
     - Lane products, copies of the levels and coefficients
   * - 4, or 5
     - Dequantize add, shift and clip
     - ``m_level``, ``m_dequant`` and the attributes
   * - 6
     - ``m_valid``
     -

The multiply operands and the factor sit in registers that are loaded one cycle ahead with either the
arriving coefficients or the returning levels, so no select and no wide select fanout precede the
multipliers. ``m_valid`` follows ``s_valid`` by exactly 6 cycles. A beat that dequantizes early waits in
the output registers, and no other beat writes them before the output cycle, so both cases leave
together.

Estimates
~~~~~~~~~

``jv_quant_est`` takes the output beat and runs four register stages.

.. list-table:: Pipeline of the estimates
   :header-rows: 1

   * - Cycle after the result beat
     - Work
   * - 0
     - Error ``c - c'`` and level cost ``2 * bitlen(|L|) + 1`` per lane, nonzero flag per half beat
   * - 1
     - Squares of the errors, cost sums of each half beat
   * - 2
     - Sums of the squares of each half beat
   * - 3
     - Accumulation over the block, right shift by ``2 * (15 - B - log2(N))`` and saturation to 32 bits

The squares use ``jv_quant_square``, which forms every cross product once at twice its weight and so needs
about half the partial products of a general multiplier. A negative error is squared as its one's
complement ``m`` with ``2m + 1`` added, which avoids a negation. The two half-beat sums keep the two TUs of
a 4x4 pair apart. For larger TUs they are added into one block total. ``m_est_valid`` rises exactly 4
cycles after the last result beat of the block.

jv_x4
-----

The 4x4 path needs no sharing, so it has 16 quantize lanes and 16 dequantize lanes of its own, each a
``jv_quant_lane`` with a fixed direction, and a parameter unit for each direction. The four 1D passes use
``jv_x4_kernel``, which computes the 4-point DCT with the even and odd butterfly and the 4-point DST in its
fast form with shared sums (``x0 + x3``, ``x1 + x3``, ``x0 - x1``). Every constant multiply is written as
shift-add (for example ``83 * x = (x << 6) + (x << 4) + (x << 1) + x``), and each output ends in one
multi-operand sum, which synthesis maps to a carry-save tree with a single carry-propagate adder. Both
transforms are computed and ``s_dst`` selects one.

``X4_LATENCY`` is 8. A block enters in any cycle and leaves exactly 8 cycles later, and a new block can
follow in the next cycle.

.. list-table:: Pipeline of jv_x4
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - Residual ``source - pred`` and forward row sums with the rounding of ``s1 = B - 7``
   * - 2
     - Row shift and clip, forward column sums with rounding, quantization parameters
   * - 3
     - Column shift and clip, quantize multiply
   * - 4
     - Quantize add, shift and clip. ``s_no_residual`` forces the levels to zero. Dequantization parameters
   * - 5
     - Dequantize multiply, level costs
   * - 6
     - Dequantize add, shift and clip, quantization error, cost sum
   * - 7
     - Inverse column pass with shift 7 and clip, squares of the errors, rate
   * - 8
     - Inverse row pass with the prediction, shift ``20 - B``, clip to the sample range, distortion

In stage 8 the prediction enters the row sum as ``pred << (20 - B)``. Because this term is a multiple of the
final shift, the sum gives ``pred + R`` exactly. The specification's clip of ``R`` to 16 bits never acts
here, since the column values are already 16 bits wide and the row sum is at most 2^23.

The quantization error needs ``c - c'``, and a subtraction after the dequantize lane would not fit stage 6.
The error is therefore taken from the dequantize product ``P`` as
``((c << shift) + m_offset_neg - P) >>> shift``, which equals ``c - c'`` before the clip. When the lane
clips ``c'`` to 32767 or -32768, the error is taken against that bound instead. The coefficient term is
prepared in stage 5.

With ``s_no_residual`` the levels are zero, so ``c'`` is zero, the rate is 1, the nonzero flag is 0 and the
distortion is the sum of the squared coefficients, as the specification requires. Sixteen squares below 2^32
stay below 2^30 after the shift of at least 6, so ``m_dist`` never saturates.

Checkers
--------

You attach the bound checkers from a testbench with ``bind jv_quant jv_quant_chk u_chk (.*);`` and
``bind jv_x4 jv_x4_chk u_chk (.*);``. Their ports carry the names of the unit's own ports, and their
default ``USER_W`` is 8, so pass the unit's ``USER_W`` if you change it. They check the rules below.

.. list-table:: Checked rules
   :header-rows: 1

   * - Checker
     - Rule
   * - ``jv_quant_chk``
     - ``s_valid`` is never high in two consecutive cycles
   * - ``jv_quant_chk``
     - ``s_last`` falls on the last beat of the block's size, and size and tag stay constant within a block
   * - ``jv_quant_chk``
     - ``m_valid`` follows ``s_valid`` by 6 cycles, with the beat's tag, ``s_last`` and size
   * - ``jv_quant_chk``
     - One ``m_est_valid`` per block, 4 cycles after its last result beat, with the block's tag
   * - ``jv_quant_chk``
     - Result beats and estimates have no unknown bits, and a TU without a nonzero level has a rate of 1
   * - ``jv_x4_chk``
     - ``m_valid`` follows ``s_valid`` by ``X4_LATENCY`` cycles with the block's tag
   * - ``jv_x4_chk``
     - Results have no unknown bits
   * - ``jv_x4_chk``
     - ``m_nonzero`` matches the levels, and a block without a nonzero level has a rate of 1
   * - ``jv_x4_chk``
     - A block without residual has no nonzero level and reconstructs to its prediction
   * - ``jv_x4_chk``
     - 8-bit reconstructed samples stay below 256

Storage
-------

Neither unit holds a RAM or a store over 4,096 bits. Every register of ``jv_quant`` and ``jv_x4`` is a pipeline
register or a delay line that is written and read whole, so none of them is a candidate for a macro. The largest
registers of ``jv_quant`` hold one beat of 32 coefficients (512 bits each), and the largest of ``jv_x4`` are two
delay lines:

.. list-table::
   :header-rows: 1

   * - Structure
     - Words x bits
     - Bits
     - Built from
     - Access a cycle
   * - Prediction delay of ``jv_x4`` (``pred_pipe_reg``)
     - 7 x 160
     - 1,120
     - Flops, a shift register below 4,096 bits
     - Every stage written and the last one read
   * - Level delay of ``jv_x4`` (``level_pipe_reg``)
     - 4 x 256
     - 1,024
     - Flops, a shift register below 4,096 bits
     - Every stage written and the last one read

Latency and timing
------------------

.. list-table:: Latencies
   :header-rows: 1

   * - Figure
     - Value
     - Measured by
   * - ``jv_quant`` result latency
     - 6 cycles
     - ``make test`` (quant testbench)
   * - ``jv_quant`` estimate delay after the last result beat
     - 4 cycles
     - ``make test`` (quant testbench)
   * - ``jv_x4`` latency
     - 8 cycles
     - ``make test`` (x4 testbench)

Every register stage is sized for the 2.6 ns clock from the slow-corner figures of a 16x16 multiply (about
1.5 ns) and a 32-bit add (about 1.1 ns). A stage holds at most a multiply with a small operand select or
clip, one multi-operand sum with its carry-propagate adder and a clip, or an add with a shift and a clip.
The stage delays have not yet been measured by ``make synth``.
