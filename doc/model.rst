Reference model
===============

The reference model is a Python and NumPy package, ``jvmodel`` in ``dv/model``, that computes every decision
and every output word of the pipeline from the specifications alone. It is untimed. Each function takes the
source picture, the CTU position and the CTU's parameters and returns the words that the hardware writes, so
a testbench compares them bit for bit. Every value is an integer, and NumPy arrays hold ``int64`` samples.

The model follows the encoding specification and the transform and quantization path document. Where they
cite a process of ITU-T H.265 (first edition, 04/2013), the model implements that clause directly, with the
restrictions of the coding choices in the encoding specification (4:2:0, CTB 64x64, one slice, no tiles,
``strong_intra_smoothing_enabled_flag`` 0).

Modules
-------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
     - Source
   * - ``tables``
     - Lambda tables, evaluation cycles of mode decision, effective budget, ``split_transform_flag`` bins
     - Encoding specification, sections Lambda, Transform trees and Passes and budget
   * - ``transform``
     - Forward and inverse DCT and DST
     - Transform and quantization path document, H.265 clause 8.6.4.2
   * - ``quant``
     - Quantization, dequantization, chroma QP, ``R_coef`` and ``D_tr``
     - Transform and quantization path document, H.265 clause 8.6.1
   * - ``intra``
     - Reference samples with substitution, filtering, planar, DC and angular prediction with the boundary
       filters, z-scan availability, MPM list and the luma mode syntax
     - H.265 clauses 8.4.4.2.1 to 8.4.4.2.6, 6.4.1 and 8.4.2
   * - ``cost``
     - SAD, SSE, ``SATD8``, ``SATD4``, ``rnd``, ``sat40``, ``R_mvd``, ``R_mv``, ``R_mode``, ``R_hdr`` and
       ``R_tt``
     - Encoding specification, sections Conventions, Cost measures and Bit estimates
   * - ``ipre``
     - jv_ipre: the 35-mode sweep, the 64x64 ranking, the NxN phase and the candidate words
     - Encoding specification, section Intra preselection. Microarchitecture specification, section Intra
       candidates
   * - ``md``
     - jv_md: candidate lists, neighbor estimation, ``J_satd`` ranking, evaluations, the three passes with the
       time counter, the closing decision, decision words, ``R_ctu`` and the pass counts
     - Encoding specification, section Mode decision. Microarchitecture specification, section Decision
       records
   * - ``mvpred``
     - Merge list and AMVP list of a PART_2Nx2N PU from a neighbor lookup, with z-scan availability, for the
       estimated neighbors of mode decision and the final decisions of RECON
     - H.265 clauses 6.4.1, 6.4.2 and 8.5.3.2.2 to 8.5.3.2.7
   * - ``rec``
     - jv_rec: exact reconstruction of each TU from reconstructed neighbors, motion-compensated prediction of
       inter CUs, the MPM coding, the exact merge and AMVP coding with the skip and ``rqt_root_cbf`` rules, QpY
       per CU with the modular ``cu_qp_delta``, constrained intra prediction, the syntax records and the side
       data
     - Encoding specification, section Reconstruction and syntax. Interface specification, sections
       Syntax-element records and Side data. H.265 clauses 8.5.3.2, 8.6 and 8.7.2.4
   * - ``motion``
     - jv_refc, jv_ime and jv_fme: the padded reference, the window slots and port reads, the fetched bytes,
       the coarse search, the full-pel refinement, luma and chroma interpolation, the fractional refinement
       and the integer- and fractional-motion words
     - Encoding specification, section Motion search. Microarchitecture specification, sections Reference
       window and Motion search results. H.265 clauses 8.5.3.3.3.2, 8.5.3.3.3.3 and 8.5.3.3.4.2
   * - ``encoder``
     - The picture driver: the record stream, reconstruction planes, side data and done records of an I or P
       picture, the reference, picture index and forced-intra rule of a sequence of frame commands, and a
       command line that writes them as the testbench's expected files
     - Interface specification
   * - ``clips``
     - Test clips made with ffmpeg at test time: synthetic patterns, noise, scrolling and panning, 8 and 10 bits
     - None

Entry points
------------

You run a picture CTU by CTU in raster order. For each CTU, ``ipre_ctu`` gives the intra candidates and
``md_ctu`` decides the CTU from them. Mode decision reads the final decisions of earlier CTUs for its MPM
estimates, so you pass the same ``NeighborMap`` to every CTU of a picture, and ``md_ctu`` records the CTU's
decisions into it.

.. code-block:: python

   from jvmodel import ipre, md

   neighbors = md.NeighborMap(width, height)
   for row in range(rows):
       for column in range(columns):
           cand = ipre.ipre_ctu(src_y, width, height, column, row, bitdepth)
           result = md.md_ctu(src_y, src_cb, src_cr, width, height, column, row, bitdepth,
                              qp, budget, cand, neighbors=neighbors)

.. list-table::
   :header-rows: 1

   * - Function
     - Arguments
     - Result
   * - ``ipre.ipre_ctu``
     - Source luma ``[y][x]``, picture width and height, CTU column and row, bit depth
     - 85 dicts indexed by PU index: ``valid``, ``modes`` and ``costs`` of ranks 1 to 3, ``nxn_modes`` and
       ``nxn_satd`` (8x8 PUs), and ``word``, the ``JV_CAND_W``-bit candidate word
   * - ``md.md_ctu``
     - Source planes, picture size, CTU column and row, bit depth, ``QP_n``, MD_BUDGET, the 85 candidates
       (dicts or words), ``is_p`` for the header bits of a P picture, the ``NeighborMap``, and ``inter``, the
       motion data of a CTU of a P picture (``None`` in an I picture)
     - ``words`` (64 decision words in z-order), ``cus`` (leaf CUs), ``r_ctu``, ``passes``, ``md_passes``
       (MD_PASSES layout), ``t_end`` (final time counter), ``b_eff``, ``n8`` and ``j_ctu``
   * - ``md.inter_ctu``
     - The ``motion.Reference``, one CTU of ``motion.picture_motion`` and the refresh ``(R0, Rw)`` or ``None``
     - The ``inter`` argument of ``md_ctu``: ``kind``, ``ref``, ``fmv_words`` and ``clean_x`` (``Xc`` of a clean
       CTU)
   * - ``mvpred.merge_list``, ``mvpred.amvp_list``
     - A ``mvpred.Picture`` (size and a lookup that returns ``None``, ``mvpred.INTRA`` or the vector at a luma
       position), the PU position and size
     - Three merge candidates or two AMVP predictors, each a ``(source, mv)`` pair
   * - ``intra.reference_samples``, ``filter_reference``, ``predict``
     - One block of one plane, with callbacks for the samples and their availability
     - ``(left, top, corner)`` references, or the prediction ``pred[y][x]``
   * - ``intra.zscan_available``, ``intra.mpm_list``
     - Positions in luma samples, or the two neighbor modes (``None`` when not available or not intra)
     - Availability, or ``candModeList``
   * - ``ipre.write_hex``, ``md.write_hex``
     - Words, a file name and the word width in bits
     - A text file with one word a line in hexadecimal, most significant digit first, for a testbench's
       ``$readmemh``

In a P picture you run ``motion.picture_motion`` first and pass each CTU's entry through ``md.inter_ctu``. An
open or clean CTU then gets its merge, AMVP and skip options, and an intra-only CTU of the refresh column is
decided from its intra candidates with the header bits of a P picture. The ``NeighborMap`` keeps the vector of
every inter CU, because later CTUs estimate their merge and AMVP neighbors from it.

.. code-block:: python

   ref = motion.Reference(ref_y, ref_cb, ref_cr, bitdepth)
   ctus = motion.picture_motion((src_y, src_cb, src_cr), ref, qps, bitdepth, refresh=refresh)
   for entry in ctus:
       cand = ipre.ipre_ctu(src_y, width, height, entry["column"], entry["row"], bitdepth)
       result = md.md_ctu(src_y, src_cb, src_cr, width, height, entry["column"], entry["row"], bitdepth,
                          qps[entry["address"]], budget, cand, neighbors=neighbors,
                          inter=md.inter_ctu(ref, entry, refresh))

A leaf CU record of an inter CU holds ``pred`` (skip, merge or AMVP), ``mv``, ``merge_idx`` (the index in the
estimated merge list, 0 for AMVP) and ``tu_split``, and an AMVP record also ``mvp_idx``, ``mvp`` and ``mvd`` of
the estimated AMVP list. RECON derives its own exact lists with ``mvpred`` from the final decisions.

To encode whole pictures you use ``encoder.Sequence``, which keeps the reference, the picture size and the
picture index as ``jv_ctl`` does. Each call takes one frame command, runs the motion search CTU by CTU with the
CTU's own ``QP_n`` (so rate control works in P pictures), decides and reconstructs. A P command runs as an I
picture with the forced-intra flag when there is no valid reference, after ``abort()`` or when the size or
bit depth changes.

.. code-block:: python

   from jvmodel import encoder

   sequence = encoder.Sequence()
   for frame in frames:
       result = sequence.encode(frame, width, height, bitdepth, qp, inter=True, refresh=(first, count))
       encoder.write_expected(result, folder, f"pic{result['pic_index']}_")

``rec.PictureState`` takes the reference as a ``motion.Reference`` and the constrained-intra flag. The CU
summaries of ``rec.rec_ctu`` add, for an inter CU, how it is coded (``coded``), the exact ``merge_list`` and
``amvp_list``, ``merge_idx``, ``mvp_flag``, ``mvd`` and the CU's luma and chroma ``prediction``. For a P
picture ``write_expected`` also writes ``imv.hex`` and ``fmv.hex`` with the motion words of every CTU.

Motion search
-------------

``motion.Reference`` holds the reference planes and answers reads at any position with the padded picture, so
you never pad a picture yourself. A P picture runs through ``motion.picture_motion``, which takes the CTUs in
raster order, passes each CTU's refinement to its right neighbor for ``c2`` and returns, per CTU, the words that
jv_ime and jv_fme write. The stage functions take the CTU row ``r`` and column ``n`` and can be called alone.

.. code-block:: python

   from jvmodel import motion

   ref = motion.Reference(ref_y, ref_cb, ref_cr, bitdepth)
   ctus = motion.picture_motion((src_y, src_cb, src_cr), ref, qps, bitdepth, refresh=(first, width))
   words = ctus[address]["imv_words"]

.. list-table::
   :header-rows: 1

   * - Function
     - Arguments
     - Result
   * - ``window_slot``
     - Reference, CTU row, column of the slot
     - Luma (166 x 64), interleaved CbCr (82 x 64) and decimated luma (40 x 16) of the slot
   * - ``window_read``
     - Reference, CTU row, port, plane, middle column, window row
     - The samples of the read (80 decimated or 192 luma or CbCr samples), columns outside the picture included
   * - ``window_fetch_bytes``, ``reference_read_ratio``
     - Width, height, bit depth
     - Bytes that jv_refc requests for one P picture, and their ratio to the reference picture size
   * - ``coarse_search``
     - Source planes or luma, reference, CTU row and column, ``QP_n``
     - ``(dx, dy, cost)`` in decimated samples
   * - ``left_center``
     - The left CTU's refinement (tuples or words), or ``None`` at a row start or after an intra-only CTU
     - ``c2`` in full samples
   * - ``refine``
     - Source, reference, CTU row and column, ``QP_n``, ``c1 = 4 * d`` and ``c2`` in full samples, ``clean_x``
       (``Xc`` of a clean CTU, ``None`` otherwise)
     - 85 tuples ``(valid, vx, vy, sad, cost)`` in PU order
   * - ``fme``
     - Source, reference, CTU row and column, ``QP_n``, the refinement (tuples or words), ``c2``, bit depth,
       ``clean_x``
     - 85 tuples ``(valid, mvx, mvy, satd)`` in PU order
   * - ``luma_pred``, ``chroma_pred``
     - Reference, block position and size (chroma samples for chroma), vector in quarter luma samples, bit depth
     - The prediction after default weighting, or the Cb and Cr predictions
   * - ``picture_motion``
     - Source planes, reference, ``QP_n`` per CTU address or one QP, bit depth, refresh ``(R0, Rw)`` or ``None``
     - Per CTU: ``kind`` (open, clean or intra), ``coarse``, ``c2``, ``imv_words`` (86) and ``fmv_words`` (85)

An intra-only CTU has no coarse result and no ``c2``, and every word of it is zero.

Word conventions
----------------

The model packs the words with the field positions of ``JV_CAND_*`` and ``JV_DEC_*`` in the shared include, and
the unit tests check the positions against that file. The encoding of values that the specifications leave
open is:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - Candidate word of a PU outside the picture
     - 0
   * - ``JV_CAND_NXN_*`` of 64x64, 32x32 and 16x16 PUs
     - 0
   * - ``JV_DEC_SIZE``
     - log2 of the CU size minus 3
   * - ``JV_DEC_MODE1`` to ``JV_DEC_MODE3`` of an intra 2Nx2N CU
     - 0, as for the PUs that do not exist in the CU record
   * - ``JV_DEC_TU_SPLIT``
     - 1 for the option with TUs split once, 0 for the largest TUs and for NxN
   * - ``JV_DEC_MV_X``, ``JV_DEC_MV_Y``
     - Two's complement, 0 for intra CUs
   * - Decision word of an 8x8 block outside the picture
     - 0

Tests
-----

The unit tests run with ``python3 -m unittest discover -s tests -t .`` in ``dv/model`` and are part of
``make test``. They check the prediction modes against hand-derived values and against a scalar form of the
angular equations, substitution, filtering, z-scan availability, the MPM rules, SATD, the jv_ipre sweep of a
noise CTU against a brute-force sweep with an independent z-order, the budget arithmetic with its pass counts
on flat CTUs, the tie rules of the closing decision, the forced splits of a 56-line CTU and consistency checks
of noise pictures at 8 and 10 bits.

The motion tests check the interpolation of every luma and chroma phase at 8 and 10 bits against the equations
of the clauses written out one sample at a time, including blocks that reach into the padding past each corner,
and against values derived by hand from the filter taps on a step edge. They compare ``SATD8`` with the product
of a Hadamard matrix of the Sylvester construction, ``R_mvd`` with the Exp-Golomb binarization, the coarse
search, the refinement and the fractional refinement with brute-force loops over the positions (clean CTUs,
cut CTUs, overlapping windows and flat pictures, where the tie rules decide), the window slots and reads with
the padded picture, and the fetched bytes with a count of legal bursts at several strides. Two-picture pan and
scroll clips from ``clips`` run through ``picture_motion``. The read-ratio test prints the ratio for 3840x2160
and 1920x1080 at both bit depths.

The motion vector prediction tests work cases by hand from the rules of the merge and AMVP clauses: the pruned
pairs of the merge list and the pairs that are not compared, B2 only when fewer than four candidates are
available, zero candidates, z-scan availability inside a CTU and in the CTU above and to the right, A0 before
A1, B moved to A, duplicate predictors removed and the list padded with zero vectors. The inter tests of mode
decision check hand-worked merge and AMVP candidates from made-up jv_fme words and recorded decisions of the left
CTU, a merge vector dropped by the clean-area limit, a static picture (one 64x64 skip CU per CTU, with the J and
``R_ctu`` worked by hand) and a shifted picture (skip with the shift after the first CTU). They check every
inter candidate of a picture with a refresh column against the clean-area limits written out again in the
test, and decide noise at QP 0 after a noise reference twice, with identical decisions and ``t_end + T_close``
within ``B_eff``.

The inter reconstruction tests decode the record stream of P pictures with a decoder of their own, written from
the syntax, the merge and AMVP clauses and the deblocking clause, which predicts inter PUs with the
interpolation equations written out one sample at a time. It must reproduce the model's reconstruction, side
data and vector of every CU, for random decisions at 8 and 10 bits, cut CTUs, QP -12 to 51 and constrained
intra prediction, and for pictures of the whole model pipeline with a moving refresh column. Hand-worked cases
check the merge lists with pruning and B2, a merge and a skip vector outside the merge list coded as AMVP, a
merge CU without levels coded as skip, the choice of the AMVP predictor with ties, the smallest merge index
among repeated zero vectors, the QpY of skip CUs before and after the first residual, and the boundary strengths
of intra, nonzero and vector edges. Every inter TU is checked against ``clip(pred + inverse(dequant(levels)))``
with the levels quantized again from the source. The forced-intra rule is checked after an abort and a size
change, and the motion search of the encoder, which runs CTU by CTU, against ``picture_motion``.
