Transform and quantization path
===============================

The transform and quantization path follows the reference article on the HEVC reconstruction loop
("Video codec chip design principles, part 07: the reconstruction loop"). From its section on the
transform, each engine factors the 1D DCT into the B, A, R and P matrix-vector blocks and uses one datapath
for the forward and the inverse direction. From its section on the transpose memory, the intermediate block
is held in diagonally mapped single-port SRAM banks, extended to 16x16, 8x8 and 4x4 blocks. From its section
on quantization, one parameter unit and a two-stage lane datapath serve quantization and dequantization.
From its section on architecture optimization, 4x4 TUs of the reconstruction loop take a dedicated path.

The path has four units:

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Purpose
   * - ``jv_xfm``
     - Engine A in DECIDE, engine B in RECON
     - 2D forward and inverse DCT, 4x4 to 32x32, and the 4x4 DST, at 32 1D points per cycle
   * - ``jv_tpm``
     - One inside each ``jv_xfm``
     - Transpose memory between the first and the second pass
   * - ``jv_quant``
     - One behind each engine
     - Quantization and dequantization of 32 coefficients a beat, with per-TU rate and error estimates
   * - ``jv_x4``
     - One in RECON
     - The dedicated 4x4 path: residual, forward transform, quantization, dequantization, inverse transform
       and reconstruction of one 4x4 block per cycle

Arithmetic
----------

The engines compute exactly the integer transforms below. In every formula, ``B`` is the bit depth (8 or 10),
``N`` the TU size, ``Clip16(x)`` is ``Clip3(-32768, 32767, x)`` and ``>>`` is an arithmetic shift.
``T`` is the standard's N-point DCT matrix of H.265 clause 8.6.4.2 (the 32x32 ``transMatrix`` and its
subsampled rows for 16, 8 and 4 points) or, for 4x4 luma intra TUs, the 4-point DST matrix of the same clause.

Forward transform of a residual block ``X`` (``X[y][x]``, row ``y``, column ``x``), rows first:

.. code-block:: none

   s1 = log2(N) + B - 9
   E[y][u] = Clip16((sum_x T[u][x] * X[y][x] + (1 << (s1 - 1))) >> s1)
   s2 = log2(N) + 6
   C[v][u] = Clip16((sum_y T[v][y] * E[y][u] + (1 << (s2 - 1))) >> s2)

Inverse transform of a coefficient block ``C``, columns first, as in H.265 clause 8.6.4.2:

.. code-block:: none

   G[y][u] = Clip16((sum_v T[v][y] * C[v][u] + 64) >> 7)
   s4 = 20 - B
   R[y][x] = Clip16((sum_u T[u][x] * G[y][u] + (1 << (s4 - 1))) >> s4)

The clip of ``R`` never acts on levels that the encoder produces from a real residual. It bounds the
datapath width for arbitrary test inputs, and the reference model applies it too.

Quantization and dequantization use ``qP``, the QP of the TU's component plus its bit-depth offset:

* Luma: ``qP = QpY + 6 * (B - 8)``.
* Chroma: ``qPi = Clip3(-6 * (B - 8), 57, QpY)``, mapped to ``QpC`` by the 4:2:0 table of H.265 clause 8.6.1
  (identity below 30, the table from 30 to 43, ``qPi - 6`` above 43), then ``qP = QpC + 6 * (B - 8)``.
  The chroma QP offsets of the picture and the slice are zero.

.. code-block:: none

   f          = {26214, 23302, 20560, 18396, 16384, 14564}[qP % 6]
   qbits      = 14 + qP / 6 + (15 - B - log2(N))
   offset     = (intra ? 171 : 85) << (qbits - 9)
   level      = Clip16(sign(c) * ((|c| * f + offset) >> qbits))

   levelScale = {40, 45, 51, 57, 64, 72}[qP % 6]
   bdShift    = B + log2(N) - 5
   c'         = Clip16(((level * 16 * levelScale << (qP / 6)) + (1 << (bdShift - 1))) >> bdShift)

The dequantization is the scaling process of H.265 clause 8.6.3 with flat scaling (``m = 16``). ``intra`` is
the prediction mode of the CU that the TU belongs to.

Every TU also gets two estimates for mode decision. ``bitlen(x)`` is ``floor(log2(x)) + 1``.

.. code-block:: none

   R_coef = 1                                                  if every level is zero
   R_coef = 2 * log2(N) + sum over levels L != 0 of (2 * bitlen(|L|) + 1)    otherwise
   D_tr   = min(2^32 - 1, (sum over the TU of (c - c')^2) >> (2 * (15 - B - log2(N))))

``R_coef`` is in bits and fits 16 bits. ``D_tr`` is the quantization error in the transform domain, scaled to
the units of a pixel-domain sum of squared errors.

Beat format
-----------

A beat carries 32 signed 16-bit lanes; lane ``i`` is bits ``16*i+15`` to ``16*i``. For a TU of size N, a beat
holds ``32 / N`` vectors of N points. Vector ``j`` of the beat occupies lanes ``j*N`` to ``j*N + N - 1`` with
its element ``k`` in lane ``j*N + k``.

.. list-table::
   :header-rows: 1

   * - Size
     - Vectors per beat
     - Beats per block
   * - 32
     - 1
     - 32
   * - 16
     - 2
     - 8
   * - 8
     - 4
     - 2
   * - 4
     - 8
     - 1 (a pair of 4x4 blocks)

A 4x4 beat carries two blocks. The first block takes lanes 0 to 15 and the second lanes 16 to 31, and both
have the same direction and transform type. A lone 4x4 block is sent with zeros in the second half.

The vectors of a beat are the vectors of the first pass, in order:

* Forward input: rows of the residual, top row first, element ``k`` at column ``k``.
* Forward output: columns of the coefficient block, ``u = 0`` first, element ``k`` at vertical frequency ``k``,
  so lane ``j*N + k`` of beat ``b`` holds ``C[k][b*32/N + j]``.
* Inverse input: the same column layout as the forward output.
* Inverse output: rows of the residual, as the forward input.

The forward output therefore feeds ``jv_quant`` and, after dequantization, the inverse input without any
reordering.

jv_xfm
------

.. list-table:: Parameters
   :header-rows: 1

   * - Name
     - Default
     - Description
   * - ``USER_W``
     - 8
     - Width of the user tag that travels with each block
   * - ``DIRECT_8X8``
     - 0
     - 1 adds the direct 8x8 path described below. Engine B sets it, engine A does not

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and synchronous active-low reset
   * - ``s_valid``
     - in
     - 1
     - Input beat valid
   * - ``s_ready``
     - out
     - 1
     - Input beat accepted when both are high. Depends only on the engine's state, never on ``s_valid`` or
       the beat
   * - ``s_data``
     - in
     - 512
     - 32 lanes of the first-pass vectors
   * - ``s_size``
     - in
     - 2
     - ``log2(N) - 2``: 0 for 4, 1 for 8, 2 for 16, 3 for 32
   * - ``s_inverse``
     - in
     - 1
     - 0 forward, 1 inverse
   * - ``s_dst``
     - in
     - 1
     - 4-point DST instead of DCT; only with ``s_size`` 0
   * - ``s_ten_bit``
     - in
     - 1
     - 0 for 8-bit, 1 for 10-bit video (``B``)
   * - ``s_last``
     - in
     - 1
     - Last beat of the block
   * - ``s_user``
     - in
     - ``USER_W``
     - Tag of the block, taken from its first beat
   * - ``m_valid``
     - out
     - 1
     - Output beat valid. There is no ready: the consumer takes every beat
   * - ``m_data``
     - out
     - 512
     - 32 lanes of the second-pass vectors
   * - ``m_size``, ``m_inverse``, ``m_dst``, ``m_ten_bit``, ``m_last``, ``m_user``
     - out
     - as above
     - The block's attributes, with every beat

The engine takes ``s_size``, ``s_inverse``, ``s_dst``, ``s_ten_bit`` and ``s_user`` from the first beat of a
block and ignores them on its other beats, where RECON and mode decision keep them constant. Blocks leave in
the order they entered.

Schedule
~~~~~~~~

The 1D datapath alternates two kinds of cycle. In a row cycle it takes one input beat and writes the first-pass
result into a transpose memory. In a column cycle it reads one beat of a block whose first pass is complete
from the other transpose memory and sends the second-pass result to ``m_data``. The alternation is fixed, so
without the direct 8x8 path ``m_valid`` is never high in two consecutive cycles. The engine therefore runs 32
1D points per cycle and finishes one 2D block every ``N * N / 16`` cycles in steady state, at every size and on
any mix of sizes, directions and transform types, with no bubble when the size changes.

The engine meets this rate when ``s_valid`` stays high: it then takes an input beat in every row cycle.
Blocks leave in order, and the column passes of consecutive blocks run back to back. A block's first output
beat therefore comes 16 cycles after its last input beat, or, when the column pass of the block ahead of it is
still running, in the second cycle after that block's last output beat, whichever is later. A small block that
follows a large one waits for the large block's column pass.

Direct 8x8 path
~~~~~~~~~~~~~~~

With ``DIRECT_8X8`` set, an 8x8 block whose first beat is accepted while no other block uses the transpose
memory is direct: it is transposed in registers instead. A block uses the transpose memory from its first input
beat until its last column beat enters the datapath, which is 7 cycles before that beat leaves. A direct block
may send its second beat in the cycle after its first, its first output beat leaves 14 cycles after its last
input beat, and its second output beat 2 cycles after the first for a forward block or 1 cycle after it for an
inverse block. Blocks still leave in order, and other blocks keep the timing above.

``s_ready`` is then also high outside row cycles, while the memory is free or between the two beats of a direct
block, and it is low in the cycles in which a direct block's column beats enter the datapath and in the two
cycles after the last beat of a forward direct block. Forward results never leave in consecutive cycles, but an
inverse result may follow any result in the next cycle. A direct block may take up to three row cycles from the
other blocks, so the rate above holds on any stream that keeps the transpose memory in use. A stream of 8x8
blocks alone stays on the direct path and runs at about 29 1D points per cycle.

jv_quant
--------

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and synchronous active-low reset
   * - ``s_valid``
     - in
     - 1
     - Coefficient beat valid. Never high in two consecutive cycles
   * - ``s_coeff``
     - in
     - 512
     - 32 lanes of forward coefficients in the beat format
   * - ``s_size``, ``s_last``, ``s_user``
     - in
     - 2, 1, ``USER_W``
     - As for ``jv_xfm``
   * - ``s_qp``
     - in
     - 7
     - Signed ``QpY`` of the CU, -12 to 51
   * - ``s_chroma``
     - in
     - 1
     - The block is Cb or Cr
   * - ``s_ten_bit``
     - in
     - 1
     - Bit depth
   * - ``s_intra``
     - in
     - 1
     - The CU is intra; selects the rounding offset
   * - ``m_valid``
     - out
     - 1
     - Result beat valid, a fixed number of cycles after ``s_valid``. No ready
   * - ``m_level``
     - out
     - 512
     - Quantized levels, same lanes
   * - ``m_dequant``
     - out
     - 512
     - Dequantized coefficients ``c'``, same lanes
   * - ``m_last``, ``m_size``, ``m_user``
     - out
     - 1, 2, ``USER_W``
     - The beat's attributes
   * - ``m_est_valid``
     - out
     - 1
     - Estimates of a block valid, once per block, in block order, at most four cycles after its last result
       beat
   * - ``m_est_rate``
     - out
     - 32
     - ``R_coef`` of the block's TU in bits 15 to 0, with bits 31 to 16 zero. For a 4x4 pair, bits 15 to 0 are
       the first TU and bits 31 to 16 the second
   * - ``m_est_dist``
     - out
     - 64
     - ``D_tr``, laid out as ``m_est_rate`` with 32 bits per TU
   * - ``m_est_nonzero``
     - out
     - 2
     - The TU has a nonzero level, per TU as above
   * - ``m_est_user``
     - out
     - ``USER_W``
     - Tag of the block

The parameter unit derives ``f`` or ``levelScale``, the offset and the shifts from ``s_qp``, ``s_chroma``,
``s_size``, ``s_ten_bit`` and ``s_intra``. Each lane multiplies in its first stage, then adds, shifts and clips
in its second. Because beats arrive at most every second cycle, the same lanes quantize a beat in one cycle
and dequantize its levels in the next.

jv_x4
-----

The 4x4 path serves the intra chains of RECON, where the latency of one TU bounds the next. It takes the
source and prediction of one 4x4 block and returns its levels and its reconstruction.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and synchronous active-low reset
   * - ``s_valid``
     - in
     - 1
     - Block valid; a block can enter in every cycle
   * - ``s_source``, ``s_pred``
     - in
     - 160 each
     - 16 unsigned 10-bit samples in raster order, sample ``(y, x)`` in bits ``10*(4*y+x)+9`` to
       ``10*(4*y+x)``. 8-bit samples are zero-extended
   * - ``s_dst``
     - in
     - 1
     - DST (luma intra) instead of DCT
   * - ``s_qp``, ``s_chroma``, ``s_ten_bit``, ``s_intra``
     - in
     - 7, 1, 1, 1
     - As for ``jv_quant``
   * - ``s_no_residual``
     - in
     - 1
     - Force every level to zero, so the reconstruction equals the prediction (skip, or a CU without residual).
       The estimates then take ``c' = 0``: ``R_coef`` is 1 and ``D_tr`` is the scaled sum of ``c^2``
   * - ``s_user``
     - in
     - ``USER_W``
     - Tag of the block
   * - ``m_valid``
     - out
     - 1
     - Result valid, exactly ``X4_LATENCY`` cycles after ``s_valid``. No ready
   * - ``m_level``
     - out
     - 256
     - 16 levels of 16 bits, level ``(v, u)`` (vertical frequency ``v``) in lane ``4*v+u``
   * - ``m_recon``
     - out
     - 160
     - Reconstruction ``Clip3(0, (1 << B) - 1, pred + R)``, raster order as the input
   * - ``m_rate``, ``m_dist``, ``m_nonzero``
     - out
     - 16, 32, 1
     - ``R_coef``, ``D_tr`` and the nonzero flag of the block
   * - ``m_user``
     - out
     - ``USER_W``
     - Tag of the block

``X4_LATENCY`` is 8 cycles. With one cycle to form the prediction from
the neighbors and one to write the reconstruction back, a 4x4 intra TU is ready 10 cycles after its neighbors,
which is the architecture's limit.

Accuracy
--------

The integer transforms of the transform and quantization path approximate the orthonormal DCT-II, and the
4-point DST approximates the orthonormal DST-VII. This section states how close they must stay, so that you
can check the reference model, and through it the engines, against a floating-point transform such as
``scipy.fft.dctn(x, norm="ortho")``.

Forward transform
~~~~~~~~~~~~~~~~~

Every N-point matrix ``T`` is close to ``K * D``, where ``D`` is the orthonormal matrix and ``K = 64 * sqrt(N)``
(``K = 128`` for the DST). The two passes divide by ``2^(s1 + s2)``, so the forward output of a residual
block ``X`` approximates the orthonormal 2D transform ``Y`` with the gain

.. code-block:: none

   S = K^2 / 2^(s1 + s2) = 2^(15 - B - log2(N))

Every coefficient must satisfy

.. code-block:: none

   |C[v][u] - S * Y[v][u]| <= epsilon * S * ||X|| + 1.0

where ``||X||`` is the Frobenius norm of the residual block (the square root of its sum of squares),
``epsilon`` is 0.034 for the DCT at every size and 0.005 for the DST, and 1.0 covers the rounding of the two
passes. The bound holds for any residual whose samples lie within ``±(2^B - 1)``.

The figures follow from the matrices. Writing ``T = K * D + Delta``, the error of the unrounded product is
``(Delta X T^T + K D X Delta^T) / 2^(s1 + s2)``, and the Cauchy-Schwarz inequality bounds each entry by
``max ||Delta_v|| * (max ||T_u|| + K) / K^2`` times ``S * ||X||``, with row norms ``||.||``. This gives 0.0331
for the DCT and 0.0041 for the DST, which are rounded up above. The rounding error of the first pass is at
most 0.5 and is multiplied by at most ``max_v sum_y |T[v][y]| / 2^s2 = 1`` in the second, which adds 0.5 to
the final rounding of 0.5. No clip acts on such a residual, because no row of ``T`` has an absolute sum above
``64 * N``, so both passes stay within 16 bits.

Round trip
~~~~~~~~~~

The inverse of the forward output returns the residual within

.. code-block:: none

   rms(inverse(forward(X)) - X) <= nu * rms(X) + tau

where ``rms`` is the root mean square over the block's samples.

.. list-table::
   :header-rows: 1

   * - Transform
     - ``nu``
     - ``tau`` at 8 bits
     - ``tau`` at 10 bits
   * - DCT 4x4
     - 0.0018
     - 0.55
     - 0.69
   * - DCT 8x8
     - 0.0061
     - 0.59
     - 0.84
   * - DCT 16x16
     - 0.0194
     - 0.66
     - 1.13
   * - DCT 32x32
     - 0.0194
     - 0.80
     - 1.69
   * - DST 4x4
     - 0.0055
     - 0.55
     - 0.69

``nu`` is ``2 * mu + mu^2`` with ``mu`` the spectral norm of ``T^T T / K^2 - I``, because the matrices are
only close to orthogonal. ``tau`` is the rounding of the four passes carried through the matrix norms,
divided by N. Note that the first term dominates for a full-scale residual. A 32x32 block of ±1023 can come
back with an RMS error near 9 and single samples off by about 30, which is a property of the standard's
matrices and not of an engine.

Measured figures
----------------

The model tests (``python3 -m unittest`` in ``dv/model``) check both bounds on random, full-scale,
alternating, smooth, basis-aligned and single-sample residuals at both bit depths. The largest values they
report are below.

.. list-table::
   :header-rows: 1

   * - Transform
     - Worst ``epsilon``, 8 bits
     - Worst ``epsilon``, 10 bits
     - Worst RMS round trip, 8 bits
     - Worst RMS round trip, 10 bits
   * - DCT 4x4
     - 0.0182
     - 0.0163
     - 0.000
     - 2.000
   * - DCT 8x8
     - 0.0155
     - 0.0155
     - 0.910
     - 3.435
   * - DCT 16x16
     - 0.0155
     - 0.0155
     - 2.601
     - 9.980
   * - DCT 32x32
     - 0.0155
     - 0.0155
     - 2.154
     - 8.562
   * - DST 4x4
     - 0.0023
     - 0.0025
     - 0.935
     - 5.123
