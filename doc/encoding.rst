Encoding specification
======================

Jacinth-VENC decides every CTU from estimates and then codes it exactly. Intra preselection and motion search
work on source samples, and mode decision ranks and evaluates candidates with estimated neighbor data, so none
of them waits for reconstruction. RECON then rebuilds every prediction as a decoder would, derives the real
syntax from the final decisions and writes the reconstruction and the deblocking side data. This document
defines each of these decisions as integer arithmetic, so that a model written from it matches the hardware
bit for bit.

You find the forward and inverse transforms, quantization, dequantization and the per-TU estimates ``R_coef``
and ``D_tr`` in the transform and quantization path document, and this document uses them as defined there.
The record layouts, registers, memory formats and stream line order are in the interface specification.
Normative HEVC processes are cited from ITU-T H.265 by clause number and title, with the numbering of its first
edition (04/2013), and are not repeated here.

Conventions
-----------

Every quantity of a decision is an integer, and real numbers appear only in the formulas from which constant
tables were generated. Positions ``(x, y)`` are in luma samples from the top-left corner of the picture, and
vectors are in quarter luma samples unless a section says otherwise.

.. code-block:: none

   a >> b            arithmetic shift right (floor of a / 2^b)
   Clip3(lo, hi, x)  lo if x < lo, hi if x > hi, x otherwise (as in H.265, lo is tested first)
   bitlen(x)         floor(log2(x)) + 1 for x > 0, and 0 for x = 0
   rnd(lam, R)       (lam * R + 32768) >> 16, a lambda with 16 fraction bits times R bits
   sat40(x)          min(x, 2^40 - 1)

A block (CU, PU, search partition or TU) of size ``S`` at ``(x, y)`` is *inside* the picture when
``x + S <= W`` and ``y + S <= H``, where ``W`` and ``H`` are the picture width and height. Because both are
multiples of 8, every 8x8 block is either inside or entirely outside.

Coding choices
--------------

The encoder codes every picture with the parameter values below. The picture-start record carries the values
that change from picture to picture (size, bit depth, slice type, constrained intra prediction, slice QP and
the refresh settings). The other values are constant, and the bitstream writer must use them in its parameter
sets and slice headers.

.. list-table::
   :header-rows: 1

   * - Syntax element or parameter
     - Value
   * - ``general_profile_idc``
     - 1 (Main) at 8 bits, 2 (Main 10) at 10 bits
   * - ``chroma_format_idc``
     - 1 (4:2:0)
   * - ``pic_width_in_luma_samples``, ``pic_height_in_luma_samples``
     - The frame command's width and height, multiples of 8, with ``conformance_window_flag`` 0
   * - ``bit_depth_luma_minus8``, ``bit_depth_chroma_minus8``
     - 0 at 8 bits, 2 at 10 bits
   * - ``log2_min_luma_coding_block_size_minus3``
     - 0 (minimum CB 8x8)
   * - ``log2_diff_max_min_luma_coding_block_size``
     - 3 (CTB 64x64)
   * - ``log2_min_luma_transform_block_size_minus2``
     - 0 (TB 4x4)
   * - ``log2_diff_max_min_luma_transform_block_size``
     - 3 (TB 32x32)
   * - ``max_transform_hierarchy_depth_inter``, ``max_transform_hierarchy_depth_intra``
     - 2 each, so that a 64x64 CU can carry 16x16 TUs
   * - ``amp_enabled_flag``, ``scaling_list_enabled_flag``, ``pcm_enabled_flag``
     - 0
   * - ``sps_temporal_mvp_enabled_flag``, ``strong_intra_smoothing_enabled_flag``,
       ``long_term_ref_pics_present_flag``
     - 0
   * - ``sign_data_hiding_enabled_flag``, ``transform_skip_enabled_flag``, ``transquant_bypass_enabled_flag``
     - 0
   * - ``cu_qp_delta_enabled_flag``, ``diff_cu_qp_delta_depth``
     - 1 and 0 (the quantization group is the CTU)
   * - ``pps_cb_qp_offset``, ``pps_cr_qp_offset``, ``pps_slice_chroma_qp_offsets_present_flag``
     - 0
   * - ``weighted_pred_flag``, ``lists_modification_present_flag``
     - 0
   * - ``tiles_enabled_flag``, ``entropy_coding_sync_enabled_flag``
     - 0
   * - ``constrained_intra_pred_flag``
     - 1 in P pictures with column refresh on, 0 otherwise
   * - ``log2_parallel_merge_level_minus2``
     - 0
   * - ``num_ref_idx_l0_default_active_minus1``, ``num_ref_idx_active_override_flag``
     - 0 (one reference picture, the previous picture in coding order)
   * - Slices
     - One slice segment per picture, ``slice_type`` I or P, ``SliceQpY`` equal to the slice QP of the frame
       command
   * - ``slice_temporal_mvp_enabled_flag``
     - 0
   * - ``five_minus_max_num_merge_cand``
     - 2 (``MaxNumMergeCand`` 3)
   * - ``slice_cb_qp_offset``, ``slice_cr_qp_offset``
     - 0
   * - ``sample_adaptive_offset_enabled_flag``, SAO and deblocking control
     - Chosen by the filter engine and the bitstream writer. The syntax stream carries no ``sao()`` syntax,
       and the boundary strengths in the side data do not depend on these values

Within these parameters the encoder codes inter CUs only as ``PART_2Nx2N``, because the motion search covers
square partitions only, and uses ``PART_NxN`` only for intra 8x8 CUs. The chroma intra mode is always derived
from luma (``intra_chroma_pred_mode`` 4).

Picture and CTU kinds
---------------------

A picture is coded as I or P. The interface specification says when a P command is carried out as an I
picture. Each CTU of a picture is one of three kinds:

.. list-table::
   :header-rows: 1

   * - Kind
     - Where
     - Candidates
   * - Intra-only
     - Every CTU of an I picture. In a P picture with refresh on, every CTU whose column ``c`` satisfies
       ``R0 <= c < R0 + Rw``, with ``R0`` the first refresh column and ``Rw`` the refresh width
     - Intra only. jv_ime and jv_fme do no work on the CTU
   * - Clean
     - In a P picture with refresh on, every CTU with ``c < R0``
     - All, with the clean-area vector limits of the section on column intra refresh
   * - Open
     - Every other CTU of a P picture
     - All

A CTU at column ``c`` and row ``r`` covers ``w = min(64, W - 64c)`` by ``h = min(64, H - 64r)`` luma samples of
the picture. The counts below set every schedule of a CTU that is cut by the right or bottom edge. ``n8`` is
the number of valid 8x8 blocks.

.. code-block:: none

   n8  = (w / 8) * (h / 8)
   n16 = floor(w / 16) * floor(h / 16)      16x16 CUs inside
   n32 = floor(w / 32) * floor(h / 32)      32x32 CUs inside
   n64 = 1 if w = h = 64, else 0
   g   = ceil(w / 16) * ceil(h / 16)        16x16 groups with at least one valid 8x8 block

.. list-table::
   :header-rows: 1

   * - CTU
     - ``n8``
     - ``n16``
     - ``n32``
     - ``n64``
     - ``g``
   * - Full
     - 64
     - 16
     - 4
     - 1
     - 16
   * - Last row of a 1080-line picture (``h`` = 56)
     - 56
     - 12
     - 2
     - 0
     - 16
   * - Last row of a 2160-line picture (``h`` = 48)
     - 48
     - 12
     - 2
     - 0
     - 12

Only blocks inside the picture are predicted, searched, evaluated and coded. A CU that is not inside is split,
and its ``split_cu_flag`` is inferred as H.265 clause 7.3.8.4 (coding quadtree syntax) requires. Children that
lie entirely outside the picture do not exist.

Stage schedules
---------------

Each stage works on one CTU at a time, with a schedule set by the CTU's geometry and kind. Every figure is an
upper bound. Those of DECIDE, which follows the mode-decision time counter, and of RECON hold over all content,
and the others do not depend on the sample values. A stage may add at most 64 cycles of pipeline fill and drain
to its figure, so no stage needs more than 2,964 cycles and every stage meets the 3,000-cycle bound.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
     - Busy cycles
     - Full CTU
   * - LOAD, stream build
     - 32 samples a cycle from the row store, then the neighbor lines
     - ``3 * n8 + 32``
     - 224
   * - LOAD, frame build
     - One AXI beat a cycle (luma rows, then CbCr rows), then the neighbor lines. ``bytes`` is 1 at 8 bits
       and 2 at 10 bits
     - ``(3 * h / 2) * ceil(bytes * w / 32) + 32``

     - 416 at 10 bits, 224 at 8 bits
   * - SEARCH
     - jv_ipre sweep and NxN phase, with the jv_ime coarse search in parallel
     - ``max(35 * (4 * n32 + n16 + g) + 3 * g, 1625 + 69)``, and the jv_ipre term alone for intra-only
       CTUs. The coarse search starts after its source reads in cycles 65 to 68
     - 1,728
   * - REFINE
     - The CTU's 64 luma blocks from the source slot, one a cycle, then 578 positions, ``ceil(h / 16)`` cycles
       each
     - ``64 + 578 * ceil(h / 16)``, and 0 for intra-only CTUs
     - 2,376
   * - DECIDE
     - jv_fme (22 cycles per 16x16 group and PU size) ahead of jv_md, whose time counter ends within its
       effective budget
     - ``max(22 * (g + n16 + 4 * n32 + 16 * n64), tend + T_close)``, with ``tend`` the final value of the
       mode-decision time counter, and the jv_fme term 0 for intra-only CTUs
     - at most 2,900
   * - RECON
     - Exact prediction and reconstruction in z-order. The worst case per 8x8 block is four chained intra 4x4
       TUs (10 cycles each) or one intra 8x8 TU (40 cycles)
     - at most ``40 * n8``
     - at most 2,560

REFINE reads the source before its first position, because every position needs all rows of the CTU within
its first ``ceil(h / 16)`` cycles, and the block port delivers one 8x8 block a cycle.

SEARCH takes 1,728 cycles rather than the 1,680 of the 35-mode sweep alone, because the NxN phase lets each
4x4 PU choose among the three modes of its 8x8 PU. jv_fme spends 17 of its 22 cycles per group on its own
positions and 5 on the predictions that mode decision needs (the luma predictions of three merge candidates
and the chroma predictions of the merge candidates and the AMVP vector), at 256 samples a cycle.

RECON's worst case is the chain of intra 4x4 TUs, which the reference article on the HEVC reconstruction loop
("Video codec chip design principles, part 07: the reconstruction loop", section Architecture optimization)
shows to be where most reconstruction-loop cycles go. The chroma chains are independent of luma and fill the
gaps of the luma chain.

Busy cycles are counted per CTU from the stage's first busy cycle on that CTU to its last. A cycle is not
counted when the stage waits on an external port (AXI read data, write address or data ready, write responses,
the syntax port or its FIFO, reference progress, or the bit count that rate control waits for) or on a full
output slot. The bound checker of each stage asserts that the count never exceeds 3,000, and the interface
specification gives the registers that report the counts.

Cost measures
-------------

The cost measures work on a source block ``A`` and a prediction ``B`` of the same size, and ``D = A - B``.

.. code-block:: none

   SAD(A, B)  = sum over samples of |A - B|
   SSE(A, B)  = sum over samples of (A - B)^2
   SATD8(D)   = (sum over v, u of |(H8 * D * H8)[v][u]| + 2) >> 2      D an 8x8 block
   SATD4(D)   = (sum over v, u of |(H4 * D * H4)[v][u]| + 1) >> 1      D a 4x4 block
   H8[i][j]   = (-1)^popcount(i & j), i, j = 0..7;  H4 the same for i, j = 0..3

The order of the Hadamard rows does not change the sums. The SATD of a block larger than 8x8 is the sum of
``SATD8`` over its 8x8 blocks. Chroma is never scored by SATD. It enters decisions through SSE and the
evaluations of mode decision.

The decimated luma, in the source slot and in the window for the coarse search, holds one sample per 4x4 block:

.. code-block:: none

   dec[j][i] = (sum over a, b = 0..3 of p[4j + b][4i + a] + 8) >> 4

For the reference, ``p`` is the reference picture padded by repeating its edge samples (every coordinate
clamped into the picture), and the decimated reference covers the padded area on the same 4x4 grid as the
picture.

Lambda
------

Every J weighs bits by a lambda of the CTU's QP (``QP_n`` from rate control, the same for luma and chroma). The
lambdas are fixed-point integers with 16 fraction bits:

.. code-block:: none

   lambda_sse(QP)  = floor(0.57 * 2^((QP - 12) / 3) * 65536 + 0.5)
   lambda_satd(QP) = floor(sqrt(0.57 * 2^((QP - 12) / 3)) * 65536 + 0.5)

The formula is evaluated in IEEE double precision for QP -12 to 51. One table serves both bit depths because
every distortion is measured in units of the samples' own bit depth, and the quantizer step in those units
does not depend on the bit depth. The table below was produced by ``dv/model/jvmodel/tables.py``, and the model
and the hardware use the table, not the formula.

===  ==========  ===========  ==  ==========  ===========
QP   lambda_sse  lambda_satd  QP  lambda_sse  lambda_satd
===  ==========  ===========  ==  ==========  ===========
-12         146         3092  20      237193       124678
-11         184         3471  21      298844       139947
-10         232         3896  22      376520       157085
 -9         292         4373  23      474386       176322
 -8         368         4909  24      597688       197914
 -7         463         5510  25      753040       222151
 -6         584         6185  26      948771       249356
 -5         735         6942  27     1195377       279893
 -4         927         7792  28     1506080       314169
 -3        1167         8747  29     1897542       352643
 -2        1471         9818  30     2390753       395829
 -1        1853        11020  31     3012160       444303
  0        2335        12370  32     3795084       498713
  1        2942        13884  33     4781507       559786
  2        3706        15585  34     6024321       628339
  3        4669        17493  35     7590169       705287
  4        5883        19636  36     9563013       791658
  5        7412        22040  37    12048642       888606
  6        9339        24739  38    15180337       997426
  7       11766        27769  39    19126026      1119573
  8       14825        31170  40    24097283      1256678
  9       18678        34987  41    30360674      1410573
 10       23533        39271  42    38252052      1583315
 11       29649        44080  43    48194566      1777211
 12       37356        49479  44    60721348      1994852
 13       47065        55538  45    76504105      2239146
 14       59298        62339  46    96389132      2513356
 15       74711        69973  47   121442697      2821147
 16       94130        78542  48   153008210      3166630
 17      118596        88161  49   192778264      3554422
 18      149422        98957  50   242885393      3989704
 19      188260       111076  51   306016420      4478291
===  ==========  ===========  ==  ==========  ===========

A cost adds the rounded lambda term to the distortion: ``J = D + rnd(lambda, R)``. SAD and SATD costs use
``lambda_satd``, and SSE and ``D_tr`` costs use ``lambda_sse``. ``lambda_sse`` needs 29 bits and
``lambda_satd`` 23 bits. SSE-based J values are unsigned 40-bit numbers, and every addition of them saturates
with ``sat40``. SAD- and SATD-based costs never exceed 28 bits and need no saturation.

Bit estimates
-------------

Bit estimates count one bit per bin of the syntax element. They are integers.

Motion vector differences
~~~~~~~~~~~~~~~~~~~~~~~~~

A component ``d`` of a vector difference, in quarter samples, costs ``abs_mvd_greater0_flag``,
``abs_mvd_greater1_flag``, the sign and the first-order Exp-Golomb code of ``abs_mvd_minus2``:

.. code-block:: none

   R_mvd(d) = 1                                     if d = 0
   R_mvd(d) = 3                                     if |d| = 1
   R_mvd(d) = 3 + 2 * bitlen(((|d| - 2) >> 1) + 1)  otherwise
   R_mv(dx, dy) = R_mvd(dx) + R_mvd(dy)

Intra modes
~~~~~~~~~~~

With an MPM list ``L`` of H.265 clause 8.4.2 (derivation process for luma intra prediction mode), a luma mode
``m`` costs ``prev_intra_luma_pred_flag`` and either ``mpm_idx`` or the five bits of
``rem_intra_luma_pred_mode``:

.. code-block:: none

   R_mode(m) = 2 if m = L[0],  3 if m = L[1] or m = L[2],  6 otherwise

Each stage uses its own MPM list. jv_ipre ranks modes by SATD alone and uses none, because it scores a PU before the
modes of its neighbors are decided. jv_md derives
the list by clause 8.4.2 from the estimated neighbors of the mode-decision section. jv_rec derives it exactly
from the final decisions, as a decoder does.

Header bits
~~~~~~~~~~~

``R_hdr`` counts the CU-level syntax of a candidate, without the coding quadtree and the transform tree.
``TU(i)`` is the truncated unary length of ``merge_idx`` with ``MaxNumMergeCand`` 3 (1 for index 0, 2 for
indices 1 and 2), and ``p8`` is 1 for an 8x8 CU and 0 otherwise (``part_mode`` of an intra CU is coded only at
the minimum CU size).

.. list-table::
   :header-rows: 1

   * - Candidate
     - ``R_hdr`` in a P picture
     - ``R_hdr`` in an I picture
   * - Skip, merge index ``i``
     - ``1 + TU(i)``
     - n/a
   * - Merge with residual, index ``i``
     - ``4 + TU(i)`` (skip flag, ``pred_mode_flag``, ``part_mode``, ``merge_flag``)
     - n/a
   * - AMVP with vector difference ``mvd``
     - ``6 + R_mv(mvd)`` (skip flag, ``pred_mode_flag``, ``part_mode``, ``merge_flag``, ``mvp_l0_flag``,
       ``rqt_root_cbf``)
     - n/a
   * - Intra 2Nx2N, mode ``m``
     - ``3 + p8 + R_mode(m)`` (skip flag, ``pred_mode_flag``, chroma mode)
     - ``1 + p8 + R_mode(m)``
   * - Intra NxN, modes ``m0`` to ``m3``
     - ``4 + sum of R_mode(mk)``
     - ``2 + sum of R_mode(mk)``

A coded ``split_cu_flag`` costs 1 bit, and an inferred one costs nothing. The ``cbf_luma``, ``cbf_cb`` and
``cbf_cr`` flags are not counted in ``R_hdr``, because ``R_coef`` already gives an all-zero TU one bit for its
cbf. ``cu_qp_delta`` is not estimated.

Transform trees
~~~~~~~~~~~~~~~

Mode decision evaluates two TU configurations: the largest TUs of the CU, and the largest TUs split once.
``R_tt`` counts the coded ``split_transform_flag`` bins of the tree under the conditions of H.265 clause
7.3.8.8 (transform tree syntax) with the depths of this encoder. The table was produced by
``dv/model/jvmodel/tables.py``.

=======  ===========  ==============
CU       Largest TUs  TUs split once
=======  ===========  ==============
    8x8            1               1
  16x16            1               5
  32x32            1               5
  64x64            4               4
8x8 NxN            0             n/a
=======  ===========  ==============

Intra preselection
------------------

``jv_ipre`` scores all 35 luma modes for every square PU of 32x32, 16x16 and 8x8 inside the picture, and keeps
the best three modes and their costs for each. It also picks the modes of the 4x4 PUs of the NxN candidate. It
works on source samples only and does not depend on the QP.

Prediction from source neighbors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

To predict a block of size ``N`` at ``(x, y)`` from source neighbors, you run the intra sample prediction of
H.265 clause 8.4.4.2 (general intra sample prediction, reference sample substitution, filtering of neighbouring
samples and the planar, DC and angular modes of clauses 8.4.4.2.1 to 8.4.4.2.6) for a luma block with
``cIdx`` 0 and ``nTbS`` equal to ``N``, with the source picture in place of the reconstructed picture and
``strong_intra_smoothing_enabled_flag`` 0. A neighbor sample is available when it lies inside the picture and
the z-scan order block availability of H.265 clause 6.4.1, with ``(x, y)`` as the current location, returns
TRUE. Availability therefore depends only on positions. Samples in earlier CTUs (the above-right CTU
included) and in earlier blocks of the z-scan are available, and samples in later blocks are not, even though
the source holds them. Constrained intra prediction is ignored, so every available sample is used. Unavailable
samples are substituted by clause 8.4.4.2.2.

jv_md predicts its intra candidates by the same rule, for chroma with ``cIdx`` 1 or 2, the source chroma
planes and the chroma block size.

Sweep and costs
~~~~~~~~~~~~~~~

Each PU is predicted at its own size, and its cost is the sum of ``SATD8`` over its 8x8 blocks:

.. code-block:: none

   cost_N(P, m) = sum over the 8x8 blocks b of P of SATD8(source(b) - pred_N(P, m)(b))
                                                     N = 32, 16, 8;  m = 0..34
   cost_64(m)   = sum over the four 32x32 PUs Q of the CTU of cost_32(Q, m)

The 64x64 CU is predicted as four 32x32 TUs, so its cost for a mode is the sum of the four 32x32 costs. A
64x64 CU or a PU exists only when it is inside the picture. For each PU and for the 64x64 CU, the modes are
sorted by ``(cost, m)`` in ascending order, and the first three become ranks 1, 2 and 3 with their costs. Ties
therefore go to the lower mode number.

NxN phase
~~~~~~~~~

The 4x4 PUs inherit the three modes ``r1``, ``r2``, ``r3`` of their 8x8 PU and each chooses one of them. For
4x4 block ``k`` (0 to 3 in z-order, at ``(x + 4 * (k & 1), y + 4 * (k >> 1))``) of an 8x8 PU at ``(x, y)``, each
of the three modes is predicted at ``N`` = 4 from source neighbors, with the availability of a 4x4 block at that
position:

.. code-block:: none

   c_k(r) = SATD4(source(k) - pred_4(k, r))      r = r1, r2, r3
   m_k    = the mode with the lowest c_k, ties to the lower rank
   SATD_NxN = c_0(m_0) + c_1(m_1) + c_2(m_2) + c_3(m_3)

The NxN candidate of the 8x8 CU uses modes ``m_0`` to ``m_3``, and ranks with ``SATD_NxN``.

Schedule
~~~~~~~~

Each cycle scores one mode on one 16x16 group (four 8x8 SATDs). The sweep takes the groups of 8x8 PUs first,
then the 16x16 PUs, then the 32x32 PUs, each through all 35 modes before the next, so it can start while the
CTU is still being copied in. The NxN phase then scores one mode rank on one group per cycle. Only groups that
hold valid blocks are visited, which gives the SEARCH figure of the schedule table. The order does not change
any result.

Motion search
-------------

``jv_ime`` searches integer vectors in two steps, a coarse search on decimated samples in SEARCH and a full-pel
refinement in REFINE, and ``jv_fme`` refines each PU to quarter samples in DECIDE. Intra-only CTUs are not
searched.

Allowed vectors
~~~~~~~~~~~~~~~

A vector ``(mvx, mvy)`` of a PU is allowed when both hold:

* It lies in the search range, ``|mvx| <= 512`` and ``|mvy| <= 192`` (128 by 48 luma samples), so every
  prediction footprint lies inside the CTU's reference window.
* In a clean CTU, its luma and chroma footprints stay inside the clean area of the reference, by the limits of
  the section on column intra refresh.

Every stage that produces or uses a vector tests it: the refinement positions, the FME positions and the merge
candidates of mode decision.

Search predictor
~~~~~~~~~~~~~~~~

The refinement and FME weigh vector bits against one search predictor per CTU, ``pmv = 4 * c2``, where ``c2``
is the second refinement center before it is moved into the range (the left CTU's vector, defined below). Mode
decision uses the AMVP predictor instead.

Coarse search
~~~~~~~~~~~~~

The coarse search compares the CTU's decimated luma ``S4`` (``w / 4`` by ``h / 4`` samples) with the decimated
reference ``R4`` at every decimated displacement. ``X0`` and ``Y0`` are the CTU's position divided by 4:

.. code-block:: none

   for dy = -12..12 (outer), dx = -32..32 (inner):
       SADc(dx, dy) = sum over i < w/4, j < h/4 of |S4[j][i] - R4[Y0 + j + dy][X0 + i + dx]|
       cost(dx, dy) = SADc(dx, dy) + ((lambda_satd * R_mv(16 * dx, 16 * dy) + 2^19) >> 20)
   d = the first (dx, dy) in this order with the lowest cost

The bit term is divided by 16 because a decimated sample stands for 16 samples. It is measured against the zero
vector, because the coarse search of a CTU runs while the left CTU is still in REFINE. There are 1,625
positions, one a cycle, and the clean-area limits are not applied here.

Full-pel refinement
~~~~~~~~~~~~~~~~~~~

The refinement searches two windows of 17 by 17 full-pel positions:

* Center 1 is ``c1 = 4 * d``, the coarse result in full samples.
* Center 2, ``c2``, is the full-pel refinement result of the CTU to the left in the same row for its 64x64
  partition (its integer-motion word, not its FME result). When that
  partition has no vector, the left CTU's 32x32, 16x16 and 8x8 partitions at its top-left corner are tried in
  that order. ``c2`` is (0, 0) for the first CTU of a row, when the left CTU is intra-only, or when none of
  these partitions has a vector.

Each center is moved inside the range, ``c' = (Clip3(-120, 120, cx), Clip3(-40, 40, cy))``, so both windows
lie inside the search range and every CTU evaluates exactly 578 positions. The positions are evaluated in this
order: the 289 positions ``c1' + (i, j)`` with ``j`` from -8 to 8 (outer) and ``i`` from -8 to 8 (inner), then
the 289 positions around ``c2'`` in the same order. A position that appears in both windows is evaluated twice
with the same result.

Each position yields the SAD of all 85 square partitions (one 64x64, four 32x32, sixteen 16x16 and
sixty-four 8x8) that are inside the picture. For partition ``p`` at position ``v`` (full samples):

.. code-block:: none

   SAD_p(v)  = sum over the luma samples (x, y) of p of |src(x, y) - ref(x + vx, y + vy)|
   cost_p(v) = SAD_p(v) + rnd(lambda_satd, R_mv(4 * v - pmv))

``ref`` is the padded reference picture. Only positions where ``4 * v`` is allowed for ``p`` take part. Each
partition keeps the first position in evaluation order with the lowest cost (a later position replaces it only
with a strictly lower cost). A partition with no allowed position has no vector, so it has no FME result and no
AMVP candidate. The array covers 16 rows of the CTU a cycle, so a position takes ``ceil(h / 16)`` cycles.

Fractional refinement
~~~~~~~~~~~~~~~~~~~~~

``jv_fme`` refines every partition ``p`` that has an integer vector ``v_p``, in the post-order that mode
decision consumes. Its luma prediction ``pred_p(mv)`` is the luma sample interpolation of H.265 clause
8.5.3.3.3.2 followed by the default weighted sample prediction of clause 8.5.3.3.4.2 for one reference, from the
padded reference picture. The cost of a vector is

.. code-block:: none

   SATD_p(mv) = sum over the 8x8 blocks of p of SATD8(src - pred_p(mv))
   cost_p(mv) = SATD_p(mv) + rnd(lambda_satd, R_mv(mv - pmv))

and the search visits the neighbors of a vector in the order ``O`` = (-1, -1), (0, -1), (1, -1), (-1, 0),
(1, 0), (-1, 1), (0, 1), (1, 1), as ``(i, j)`` offsets:

.. code-block:: none

   half:    mv0 = 4 * v_p, then mv0 + 2 * (i, j) for (i, j) in O     h = first lowest cost
   quarter: h, then h + (i, j) for (i, j) in O                       q = first lowest cost

Only allowed vectors take part, and ``mv0`` is always allowed. The result of the partition is ``mv_p = q`` with
``SATD_p(q)``. The 17 positions of every partition are evaluated at 256 luma samples a cycle. The predictions
that mode decision asks for, the luma and chroma predictions of each merge candidate and of ``mv_p``, come
from the prediction service jv_pred with the same interpolation. Chroma prediction is the chroma sample interpolation of clause
8.5.3.3.3.3 with the chroma vector of clause 8.5.3.2.10 (equal to the luma vector in 4:2:0).

Mode decision
-------------

``jv_md`` decides the CU quadtree of the CTU and, for each leaf CU, its prediction and TU configuration. For
every CU inside the picture it forms a list of candidates, ranks them by a SATD cost, gives each merge
candidate an exact skip cost, and evaluates the best candidates on transform engine A in three passes. A
closing decision then chooses the options and the splits.

Candidates
~~~~~~~~~~

Every candidate has a fixed index, which decides ties throughout:

.. list-table::
   :header-rows: 1

   * - Index
     - Candidate
     - Exists when
   * - 0, 1, 2
     - Merge candidate 0, 1, 2
     - The CTU is open or clean, the entry of the estimated merge list is allowed for the CU, and its vector
       differs from the vectors of the existing merge candidates with a lower index
   * - 3
     - AMVP with the FME vector ``mv_p`` of the CU's PU
     - The CTU is open or clean and jv_fme has a result for the PU
   * - 4, 5, 6
     - Intra 2Nx2N with jv_ipre's rank 1, 2, 3 mode
     - Always
   * - 7
     - Intra NxN with the modes of the NxN phase
     - The CU is 8x8

Neighbor estimation
~~~~~~~~~~~~~~~~~~~

Mode decision derives merge lists, AMVP predictors and MPM lists with the standard processes, on neighbor data
that it estimates. For a CU ``C`` of size ``S`` and a neighbor location ``N`` used by one of those processes:

#. A location that the process finds unavailable by position (outside the picture, or later in the z-scan by
   clauses 6.4.1 and 6.4.2) stays unavailable.
#. A location in an earlier CTU takes mode decision's final decisions for that CTU: prediction mode, vector and
   intra modes. These are exactly the data that RECON codes, because RECON keeps every vector and intra mode.
   Mode decision keeps them in its own left-column and above-line buffers.
#. A location in the current CTU takes the ``S`` x ``S`` block ``Q`` of the CTU that contains ``N``. For merge
   and AMVP derivation, ``Q`` is an inter PU with ``refIdxL0`` 0 and the FME vector of ``Q``, or unavailable
   when ``Q`` has no FME result. For MPM derivation, ``Q`` is an intra CU whose ``IntraPredModeY`` is
   jv_ipre's rank 1 mode for ``Q``. Inside an NxN candidate, the neighbors within the CU are the candidate's own
   PU modes.

With these data, the merge list is clause 8.5.3.2.2 (derivation process for luma motion vectors for merge mode)
for a P slice with ``MaxNumMergeCand`` 3, no temporal candidate, and zero candidates by clause 8.5.3.2.5. The
AMVP list is clause 8.5.3.2.6 (derivation process for luma motion vector prediction) with the spatial
candidates of clause 8.5.3.2.7 and no temporal candidate. Of the two AMVP predictors, mode decision takes the
one with the lower ``R_mv(mv_p - mvp)``, ties to index 0, and ``mvd = mv_p - mvp``. The MPM list is clause 8.4.2.

Ranking
~~~~~~~

.. code-block:: none

   J_satd = SATD + rnd(lambda_satd, R_hdr)

.. list-table::
   :header-rows: 1

   * - Candidate
     - SATD
   * - Merge ``i``
     - ``SATD8`` sum of the CU's luma prediction with the merge vector
   * - AMVP
     - ``SATD_p(mv_p)`` from jv_fme
   * - Intra rank ``r``
     - jv_ipre's cost of the mode for the CU's size (``cost_64`` for the 64x64 CU)
   * - NxN
     - ``SATD_NxN``

A merge candidate is ranked with the ``R_hdr`` of merge with residual, ``4 + TU(i)``, and the AMVP candidate
with ``6 + R_mv(mvd)``. The luma prediction of a merge candidate is the prediction ``pred_p`` of the section on
fractional refinement, taken with the merge vector over the CU.

The candidates are sorted by ``(J_satd, index)`` in ascending order. The first is the rank 1 candidate of the
CU and the second the rank 2 candidate. Every CU has at least three candidates, so both exist.

Skip costs
~~~~~~~~~~

Each existing merge candidate ``i`` is also a skip option, with an exact cost from the prediction alone:

.. code-block:: none

   J_skip(i) = sat40(SSE_Y + SSE_Cb + SSE_Cr + rnd(lambda_sse, 1 + TU(i)))

The SSEs are taken over the CU between the source and the luma and chroma predictions with the merge vector.
Skip costs use no time of engine A, so they do not advance the time counter of the passes.

Evaluations
~~~~~~~~~~~

An evaluation codes one candidate with one TU configuration on engine A and its quantizer. Every TU of the
configuration is predicted, its residual (source minus prediction) is transformed and quantized at the CTU's
QP ``QP_n`` with the offset of the candidate's prediction mode, and the quantizer returns ``R_coef`` and
``D_tr`` as the transform and quantization path document defines them. Inter candidates predict the luma and
both chroma components of the whole CU by motion compensation with the candidate's vector (the merge vector, or
``mv_p`` for AMVP), as jv_fme predicts them, and each TU takes its part of that prediction. Intra candidates use
source-neighbor prediction at the TU size, for luma with the mode of the PU that holds the TU and for chroma
with the mode of PU 0 (the chroma mode is DM). Luma 4x4 TUs of intra candidates use the DST, and every other TU
uses the DCT.

.. list-table::
   :header-rows: 1

   * - CU
     - Largest TUs (luma, and each chroma component)
     - TUs split once (luma)
   * - 64x64
     - four 32x32, four 16x16
     - sixteen 16x16
   * - 32x32
     - one 32x32, one 16x16
     - four 16x16
   * - 16x16
     - one 16x16, one 8x8
     - four 8x8
   * - 8x8, 2Nx2N
     - one 8x8, one 4x4
     - four 4x4
   * - 8x8, NxN
     - four 4x4, one 4x4
     - n/a

With ``D_Y`` and ``R_Y`` the sums of ``D_tr`` and ``R_coef`` over the luma TUs, and ``D_C`` and ``R_C`` over
both chroma components (every sum of ``D_tr`` saturating with ``sat40``), an evaluated option costs

.. code-block:: none

   J = sat40(D_Y + D_C + rnd(lambda_sse, R_hdr + R_tt + R_Y + R_C))

An evaluation with the largest TUs computes all four terms. An evaluation with TUs split once computes
``D_Y`` and ``R_Y`` only, and takes ``D_C`` and ``R_C`` from the pass 1 evaluation of the same candidate. The
chroma TUs of a CU of 16x16 or larger would split too, but the engine time is spent on luma, where the split
matters more.

Passes and budget
~~~~~~~~~~~~~~~~~

Mode decision keeps a time counter ``t``. It models the occupancy of engine A and is not a measurement, so an
untimed model reproduces every decision. Engine A finishes an ``N`` x ``N`` block every ``N * N / 16`` cycles,
so an evaluation occupies it for the cycles of this table, which was produced by
``dv/model/jvmodel/tables.py``:

==========  ===  =====  =====  =====
Evaluation  8x8  16x16  32x32  64x64
==========  ===  =====  =====  =====
    Pass 1    6     24     96    384
    Pass 2    4     16     64    256
    Pass 3    6     24     96    384
==========  ===  =====  =====  =====

In a CTU with motion (a CTU of a P picture outside the refresh column) an inter evaluation also needs its
prediction from the prediction service, which engine A cannot hide, because the service works for the merge
scores of later CUs at the same time. Each evaluation that fetches new prediction samples is therefore charged
the fetch cycles of this table on top of its engine cycles. The charge is fixed per CU size, so it does not
depend on the samples or on the service's timing:

======  ===  =====  =====  =====
Charge  8x8  16x16  32x32  64x64
======  ===  =====  =====  =====
 Fetch   11     11     14     48
======  ===  =====  =====  =====

The 32x32 and 64x64 charges are the service's stream time of one sample request on its own lanes 1, 3 and 5
(microarchitecture specification, section "Predictions for mode decision"), rounded up. The 8x8 and 16x16
charges are raised above that time (6 and 8 cycles) to carry the merge scores as well, as described below.

Pass 1 of a CTU with motion charges the fetch to every CU, also to a CU whose rank 1 candidate is intra,
because the rank of a CU is known only once its merge scores have returned, while the pass 2 checks of the
first CUs are made long before. The merge scores have no charge of their own. The service computes them while
engine A works on the pass 1 evaluations of earlier CUs, but under the worst request mix (every CU with three
distinct merge candidates and an inter rank 1 candidate) a full CTU sends up to 254 score and 85 sample
requests, and the last sample request, that of the 64x64 CU, is taken up to 2,145 cycles after the CTU is
accepted. The 64x64 CU's evaluation on engine A and the closing decision then take 713 more cycles, and DECIDE
ends after up to 2,859 cycles (``make test T=top_p``). The pass 1 fetch charges of a full CTU add up to 984
cycles, so the bound ``T_lead + 1,536 + 984 + T_close + 64 = 2,920`` stays 61 cycles above it. A pass 3
evaluation is charged the fetch when its candidate is inter, and a pass 2 evaluation never is, because it
reuses the prediction of its pass 1 evaluation.

You set ``budget`` in the MD_BUDGET register, whose legal range is 1,872 to 2,900 cycles. The budget of a
CTU is scaled by its valid 8x8 blocks, with an unscaled allowance ``A`` for the lead and the closing decision,
because those latencies do not shrink with the CTU. In a CTU with motion it is raised to what pass 1 needs,
where ``P1`` is the sum of the pass 1 charges of the CTU's CUs (0 in every other CTU):

.. code-block:: none

   T_lead  = 240       T_close = 96        A = T_lead + T_close = 336
   B_eff   = max(A + (((budget - A) * n8) >> 6), A + P1)

``T_lead`` covers what must arrive before engine A can take the first evaluation of a P-picture CTU: jv_fme's
results for the first CUs, the merge scores from the prediction service that rank those CUs, and the samples of
the first inter candidate. It is the same for every CTU, so intra-only CTUs keep the same decisions in every
picture kind.

The passes run in this order, over the CUs inside the picture:

#. Pass 1: ``t = T_lead``. For every CU in post-order (four children before their parent), evaluate the rank 1
   candidate with its largest TUs, and add its pass 1 charge to ``t``. Pass 1 has no budget check and always
   completes.
#. Pass 2: for every CU in post-order whose rank 1 candidate is not NxN, first check
   ``t + (pass 2 cycles) + T_close <= B_eff``. If the check fails, mode decision evaluates nothing more for the
   CTU. Otherwise evaluate the rank 1 candidate with its TUs split once and add the cycles.
#. Pass 3: for the 8x8 CUs in z-order, then the 16x16, 32x32 and 64x64 CUs, check
   ``t + (pass 3 charge) + T_close <= B_eff``. If the check fails, stop. Otherwise evaluate the rank 2
   candidate with its largest TUs and add the charge.
#. The closing decision always runs.

Pass 1 always fits. Without motion it costs at most 24 cycles per valid 8x8 block (6 for each of the four CU
sizes that can hold the block), so ``T_lead + (pass 1) + T_close <= A + 24 * n8 <= B_eff`` for every
``budget`` of at least ``A + 1536 = 1872``. With motion ``B_eff`` is at least ``A + P1`` by its definition. A
full CTU with motion has ``P1 = 2,520``, so its ``B_eff`` is at least 2,856 and a CTU with motion takes more
than ``budget`` when ``budget`` is below that, but never more than 2,900. Every CU therefore has at least one
evaluated option. Hardware meets the counter by construction and ends DECIDE within 64 cycles of
``t + T_close``, while the decisions depend on ``t`` alone. Hardware may therefore take the evaluations in
another order than the counter does. For example, the 64x64 CU's pass 1 evaluation can follow the pass 2
evaluations of the smaller CUs, because its jv_fme result and merge scores arrive last.

At the full budget a full CTU without motion completes pass 1 and pass 2 (``t`` reaches 2,800). Pass 3 is then
reached only when some rank 1 candidates are NxN, because those CUs have no pass 2 evaluation. A full CTU with
motion ends pass 1 at 2,760 and has only 44 cycles left for pass 2 at the full budget, enough for up to eleven
8x8 CUs, and none at budgets below 2,860. This is the cost of charging the merge scores to pass 1. The
numbers of completed evaluations of each pass are reported in the MD_PASSES register.

Closing decision
~~~~~~~~~~~~~~~~

The options of a CU are its skip options and its evaluated options. They are ordered by the key
``(candidate index, variant)``, with the variants skip, largest TUs and TUs split once in that order. ``J_best``
is the lowest J among the options, and ties go to the smaller key.

The quadtree is closed bottom-up, in post-order. ``s(C)`` is 1 when ``split_cu_flag`` is coded for ``C`` (``C``
is inside the picture and larger than 8x8) and 0 otherwise.

.. code-block:: none

   C inside, 8x8:      J*(C) = sat40(J_best(C))                               leaf
   C inside, larger:   J_leaf  = sat40(J_best(C) + rnd(lambda_sse, s(C)))
                       J_split = sat40(sum of J* of the four children + rnd(lambda_sse, s(C)))
                       split when J_split < J_leaf, and J*(C) = min(J_leaf, J_split)
   C not inside:       split (forced), J*(C) = sat40(sum of J* of the children that are not outside)

Ties go to the leaf (no split). The split flag term is the same on both sides, so it changes only the sums of
the parent levels.

Outputs
~~~~~~~

For each leaf CU the decision record holds the prediction (skip, merge, AMVP, intra 2Nx2N or intra NxN), the
vector (the merge candidate's vector for skip and merge), the merge index of the estimated list, the intra modes
and the TU configuration. Mode decision also passes to rate control the estimated rate of the CTU,

.. code-block:: none

   R_ctu = (number of coded split_cu_flag) + sum over the leaf CUs of R(option)
   R(skip i) = 1 + TU(i),   R(evaluated option) = R_hdr + R_tt + R_Y + R_C

and its final decisions to its own neighbor buffers.

Reconstruction and syntax
-------------------------

``jv_rec`` codes each CU of the decision record in z-order with the real neighbors and derives every syntax
element as a decoder would parse it.

Prediction and reconstruction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Intra CUs are predicted TU by TU by the decoding process for intra blocks of H.265 clause 8.4.4.1 and the intra
sample prediction of clause 8.4.4.2, from reconstructed samples before deblocking. With
``constrained_intra_pred_flag`` 1, the substitution process of clause 8.4.4.2.2 treats the samples of inter CUs
as unavailable. Inter CUs are predicted by clause 8.5.3.3 (decoding process for inter sample prediction) with the
decided vector, luma and chroma over the whole CU, and each TU takes its part of that prediction. The residual
is transformed, quantized, dequantized and inverse transformed as the transform and quantization path document
defines, which is the scaling and transformation process of clause 8.6.2. The reconstruction is
``Clip3(0, (1 << BitDepth) - 1, pred + r)``, the picture construction process of clause 8.6.

Quantization uses the CTU's chosen QP ``QP_n`` and the CU's prediction mode. This holds also for a CU that ends
up with ``QpY = qPY_PRED`` (see QP of each CU), because such a CU has no nonzero level. Merge and AMVP decisions
are coded with the decided TU configuration, from 32x32 down to 4x4, and every TU of an inter CU uses the DCT,
4x4 luma included. A skip decision has no residual, whatever its TU field holds.

The luma intra mode is coded against the exact MPM list of clause 8.4.2: ``prev_intra_luma_pred_flag`` and
``mpm_idx`` when the mode is in the list, otherwise ``rem_intra_luma_pred_mode``. The chroma mode is always
``intra_chroma_pred_mode`` 4, so ``IntraPredModeC`` equals the luma mode of PU 0 by clause 8.4.3.

Merge, AMVP and skip
~~~~~~~~~~~~~~~~~~~~

RECON derives the exact merge list (clause 8.5.3.2.2) and AMVP list (clause 8.5.3.2.6) from the final
decisions. ``v`` is the decided vector, and ``j`` the smallest index of the exact merge list whose vector equals
``v`` (every candidate has ``refIdxL0`` 0).

.. list-table::
   :header-rows: 1

   * - Decision
     - ``v`` in the merge list
     - ``v`` not in the merge list
   * - Skip
     - Skip with ``merge_idx`` ``j``
     - AMVP with ``rqt_root_cbf`` 0
   * - Merge with residual
     - Merge with ``merge_idx`` ``j``, or skip with ``merge_idx`` ``j`` when every level is zero
     - AMVP, ``rqt_root_cbf`` 1 when a level is nonzero, else 0
   * - AMVP
     - AMVP, ``rqt_root_cbf`` 1 when a level is nonzero, else 0
     - same

The prediction never changes. For AMVP, ``mvp_l0_flag`` selects the predictor with the lower
``R_mv(v - mvp)``, ties to 0, and ``MvdL0 = v - mvp``. A CU coded as skip or with ``rqt_root_cbf`` 0 has no
transform tree.

QP of each CU
~~~~~~~~~~~~~

The quantization group is the CTU, so the predicted QP ``qPY_PRED`` of clause 8.6.1 is the QpY of the previous
CU in decoding order, which is the last CU of the previous CTU, or the slice QP for the first CTU of the picture.
QpY is a per-CU value:

* Every CU before the first CU of the CTU with a coded residual (a TU with ``cbf_luma``, ``cbf_cb`` or
  ``cbf_cr`` 1) has ``QpY = qPY_PRED``.
* From that CU on, including the whole of that CU, ``QpY = QP_n``.
* A CTU without coded residual keeps ``qPY_PRED`` for all its CUs, and the next CTU's ``qPY_PRED`` is that value.

``cu_qp_delta`` is coded in the first TU of the CTU that has a cbf, as clause 7.3.8.10 (transform unit syntax)
requires. Because ``QP_n`` can drift far from ``qPY_PRED`` over a run of CTUs without residual, the coded value
is the difference taken modulo ``52 + QpBdOffsetY`` into the legal range, and the decoder's modular QpY
derivation of clause 8.6.1 restores ``QP_n``:

.. code-block:: none

   M    = 52 + QpBdOffsetY                 (52 at 8 bits, 64 at 10 bits)
   half = 26 + QpBdOffsetY / 2             (26 at 8 bits, 32 at 10 bits)
   CuQpDeltaVal = ((QP_n - qPY_PRED + half) mod M) - half        mod gives 0..M-1

.. list-table::
   :header-rows: 1

   * - Case
     - Result
   * - The first 32x32 CU of a CTU is skip, the second carries the first residual
     - The skip CU has ``QpY = qPY_PRED``, and the second CU and every later CU have ``QP_n``. The side data
       reports both values
   * - 8 bits, ten CTUs without residual while rate control steps down by 3, ``qPY_PRED`` 40, ``QP_n`` 10
     - The difference -30 is outside -26 to 25. ``CuQpDeltaVal = ((-30 + 26) mod 52) - 26 = 22``, and the
       decoder computes ``((40 + 22 + 52) mod 52) - 0 = 10``
   * - 10 bits, ``qPY_PRED`` -12, ``QP_n`` 51
     - ``CuQpDeltaVal = ((63 + 32) mod 64) - 32 = -1``, and the decoder computes
       ``((-12 - 1 + 52 + 24) mod 64) - 12 = 51``

Syntax records
~~~~~~~~~~~~~~

Each CTU is one packet of records in the order of the interface specification, which follows the standard's
parse order: the coding quadtree (clause 7.3.8.4) depth-first in z-order, each leaf's coding unit
(clause 7.3.8.5), and its transform tree (clause 7.3.8.8) with the transform units (clause 7.3.8.10) and the
residual coding (clause 7.3.8.11) of each coded block. The values are:

.. list-table::
   :header-rows: 1

   * - Record
     - Values
   * - CTU_START
     - ``QP_n`` as the chosen QP and ``qPY_PRED`` as the predicted QP
   * - CQT
     - One per node that the coding quadtree syntax of clause 7.3.8.4 parses (every node whose top-left sample
       lies in the picture). ``split_cu_flag`` is the closing decision's split, or the inferred value (1 for a
       node that is not inside the picture, 0 for an 8x8 node), with the coded flag of that clause

   * - CU
     - The coded prediction of the table below, ``QpY`` of the CU and ``IntraPredModeY`` of each PU
   * - TT
     - One per node of the transform tree. ``split_transform_flag`` follows the decided configuration.
       A coded ``cbf_cb`` or ``cbf_cr`` of a node is 1 when a Cb or Cr block in the node's subtree has a
       nonzero level, and a coded ``cbf_luma`` of a leaf is 1 when its luma block has one. The coded bits
       follow the conditions of clause 7.3.8.8, and a flag that is not coded carries the value that clause
       7.4.9.8 (transform tree semantics) infers. ``cu_qp_delta`` is marked in the first transform unit of the
       CTU for which clause 7.3.8.10 codes it, with ``CuQpDeltaVal`` as above
   * - RESIDUAL
     - One per block with cbf 1, luma then Cb then Cr. ``scanIdx`` follows clause 7.4.9.11 (residual coding
       semantics). ``LastSignificantCoeffX`` and ``LastSignificantCoeffY`` are the column and row of the last
       nonzero level in the scan order (the values after the exchange that clause 7.4.9.11 makes for the
       vertical scan), and the count is the index of the group holding that level plus one
   * - CG_LOW, CG_HIGH, CG_ZERO
     - The groups from the one holding the last nonzero level down to group 0, in reverse of the group scan
       of ``scanIdx``. A group whose levels are all zero is a CG_ZERO record

.. list-table:: CU record values
   :header-rows: 1

   * - Field
     - Skip
     - Merge
     - AMVP
     - Intra 2Nx2N
     - Intra NxN
   * - ``cu_skip_flag``
     - 1
     - 0
     - 0
     - 0
     - 0
   * - ``pred_mode_flag``
     - 0
     - 0
     - 0
     - 1
     - 1
   * - ``part_mode``
     - 0
     - 0
     - 0
     - 0
     - 1
   * - ``merge_flag``, ``merge_idx``
     - 1, ``j``
     - 1, ``j``
     - 0, 0
     - 0, 0
     - 0, 0
   * - Luma mode syntax of each PU
     - 0
     - 0
     - 0
     - PU 0
     - PUs 0 to 3
   * - ``intra_chroma_pred_mode``
     - 0
     - 0
     - 0
     - 4
     - 4
   * - ``mvp_l0_flag``, ``MvdL0``
     - 0
     - 0
     - as above
     - 0
     - 0
   * - ``rqt_root_cbf``
     - 0
     - 1 (inferred, not coded)
     - as above
     - 0
     - 0

The CU record carries the values of this table also where the standard infers a flag instead of coding it, so
a merge CU has ``rqt_root_cbf`` 1 and an intra CU of an I picture has ``pred_mode_flag`` 1.

The scans are those of clause 6.5: up-right diagonal (clause 6.5.3) for ``scanIdx`` 0, horizontal (clause
6.5.4) for 1 and vertical (clause 6.5.5) for 2, for the positions inside a 4x4 group and for the groups inside
the block. Mode-dependent scans occur only in intra luma 4x4 and 8x8 blocks and intra chroma 4x4 blocks, so
every 16x16 and 32x32 block and every inter block uses the diagonal scan. A level of the block,
``TransCoeffLevel[xC][yC]`` at column ``xC`` and row ``yC``, is the quantized coefficient at horizontal
frequency ``xC`` and vertical frequency ``yC``, ``C[yC][xC]`` in the transform document's notation.

Side data
~~~~~~~~~

RECON writes, for each 8x8 block of the CTU inside the picture, the QpY of the CU that covers it and the
boundary strengths of its left and top edges, two 4-sample segments each, in the layout of the interface
specification. The strengths are those of H.265 clause 8.7.2.4 (derivation process of boundary filtering
strength) on the 8x8 luma grid, for the edges that clauses 8.7.2.2 and 8.7.2.3 mark. With ``p0`` and ``q0`` the
samples on the two sides of the segment:

.. list-table::
   :header-rows: 1

   * - Condition, in order
     - Strength
   * - The segment lies on the picture boundary, or ``p0`` and ``q0`` lie in the same luma transform block
     - 0
   * - ``p0`` or ``q0`` lies in an intra CU
     - 2
   * - ``p0`` or ``q0`` lies in a luma transform block with a nonzero level
     - 1
   * - The vectors of the two PUs differ by 4 or more in either component (in quarter samples)
     - 1
   * - Otherwise
     - 0

A CU boundary is always a transform block edge. A skip CU, or an inter CU with ``rqt_root_cbf`` 0, is one
transform block for this purpose. Inter PUs are 2Nx2N and the 4x4 PU edges of NxN CUs are off the 8x8 grid,
so the prediction block edges on the grid are CU boundaries. Every inter PU of this encoder has one vector and
reference index 0, so the reference picture and vector-count conditions of clause 8.7.2.4 never apply. The
left edges of the CTU's first column and the top edges of its first row use the decisions, vectors and nonzero
flags of the left and above CTUs, which RECON keeps.

Rate control
------------

``jv_rc`` chooses the QP ``QP_n`` of each CTU ``n`` (its raster address in the picture) before the CTU enters
SEARCH. The rule uses only the input and the bit counts of CTUs up to ``n - 8``, so it does not depend on when
the counts arrive, and an untimed model reproduces it.

If you turn RATE_CONTROL off in the frame command, every CTU takes the slice QP. Otherwise, with ``F`` the picture's
bit budget (PIC_BITS), ``N8`` the number of 8x8 blocks in the picture, ``Qs`` the slice QP, ``qmin``, ``qmax``
and ``step`` the fields of RC_LIMITS (limits clipped to the bit depth's QP range), ``bits_k`` the count that the
CABAC engine returned for CTU ``k`` and ``R_ctu(k)`` mode decision's estimate:

.. code-block:: none

   b      = floor(F * 256 / N8)                      per picture, by a sequential divider
   T(k)   = (b * C8(k)) >> 8, T(k) = 0 for k < 0     C8(k) = sum of n8 over CTUs 0..k
   s      = max(0, bitlen(F) - 5)

   Spent(n) = sum of bits_k for k = 0..n-8  +  sum of R_ctu(k) for k = max(0, n-7)..n-3
   e        = Spent(n) - T(n - 3)
   o        = min(12, e >> s) if e >= 0, else -min(12, (-e) >> s)
   QP_n     = Clip3(qmin, qmax, QP_{n-1} + Clip3(-step, step, Qs + o - QP_{n-1})),  QP_{-1} = Qs

Empty sums are zero, so the first three CTUs take ``Clip3(qmin, qmax, Qs)``. With rate control on,
``jv_rc`` computes ``QP_n`` only when the count of CTU ``n - 8`` has arrived (for ``n >= 8``) and mode
decision has finished CTU ``n - 3`` (for ``n >= 3``). If either is late, CTU ``n`` waits before SEARCH, and the
wait is not counted as busy. The lag of 8 CTUs is longer than the pipeline. When CTU ``n`` enters SEARCH in
steady state, CTU ``n - 4`` has left RECON, so the CABAC engine has four stage times to return the count of CTU
``n - 8``. In steady state mode decision has finished
CTU ``n - 3`` by then, so neither condition slows the pipeline.

The deviation ``o`` is at most 12 QP steps from the slice QP, the QP moves by at most ``step`` per CTU, and it
stays within the software limits. Rate control restarts from the slice QP at every picture, and a count whose
picture index is not that of the running picture is dropped as the interface specification describes.

Column intra refresh
--------------------

With refresh on, a P picture replaces the I picture by a refresh column, CTU columns ``R0`` to
``R0 + Rw - 1``, whose CTUs are intra-only. You move the column from picture to picture with the frame
command. The encoder assumes that the reference is clean up to the left edge of the current refresh column,
``Xc = 64 * R0``, which holds when you advance ``R0`` by the previous picture's refresh width at every picture
and restart at column 0.


The clean CTUs left of the column must predict only from clean samples of the reference. The in-loop filter
changes reference samples near ``Xc`` with data from the right of it. Luma deblocking modifies up to three
samples left of the edge, and the 4-sample segments of the horizontal edges take their filter decisions from
the columns ``Xc - 4`` and ``Xc - 1``, so the four columns left of ``Xc`` are unclean, and SAO spreads that by
one more column. Chroma deblocking modifies one sample and SAO spreads it by one. A vector ``mv`` of a PU of
size ``S`` at ``(xP, yP)`` in a clean CTU is therefore allowed only when both footprints end early enough:

.. code-block:: none

   luma:   xP + S - 1 + (mvx >> 2) + (4 if (mvx & 3) != 0 else 0)           <= Xc - 6
   chroma: xP/2 + S/2 - 1 + (mvx >> 3) + (2 if (mvx & 7) != 0 else 0)       <= Xc/2 - 3

There is no vertical limit, because the clean area spans the whole picture height. Near ``Xc`` the limit can
rule out the zero vector, and a PU with no allowed vector keeps its merge candidates that pass and its intra
candidates.

Constrained intra prediction is on in every P picture with refresh on. The intra CUs of the refresh column,
and every other intra CU, then read only intra neighbors, whose reconstruction depends only on the bitstream of
the current picture. jv_ipre and the source-neighbor predictions of mode decision ignore it, and RECON applies
it exactly.

A P command that is carried out as an I picture has no refresh column and no constrained intra prediction, so
the refresh flag of every CTU_START record is 0. Its PIC_START record still carries the commanded refresh
fields.

Stream build
------------

In ``jv_stream`` the source arrives as raster lines into a store of two CTU rows, with the line order of the
interface specification. Three rules keep LOAD independent of the input timing.

* A CTU row starts loading when the CbCr line that follows its last luma line has been completely written
  into the store. For the picture's last row, that CbCr line is the picture's last line.
* A half of the row store is freed when every CTU of its row has been loaded.
* The last luma line and the last CbCr line of each CTU row are copied, as they land, into an above-line buffer
  of three luma and CbCr line pairs in a ring. The pair of row ``r`` gives row ``r + 1`` its above neighbors,
  and is freed when every CTU of row ``r + 1`` has been loaded.

Three pairs are needed because while row ``r + 1`` is still loading, its own last lines have landed and row
``r + 2`` can already be landing in the half that row ``r`` freed. Each pair is therefore held by the row below
it until that row is loaded, and a fourth row cannot land before the oldest pair is free. Input that would
overwrite an unfreed half waits, with ``s_axis_tready`` low.
