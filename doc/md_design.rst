Mode decision unit
==================

``jv_md`` is the mode-decision half of DECIDE. It takes one CTU at a time from SEARCH, ranks the intra
candidates that ``jv_ipre`` left in the intra-candidate ring, evaluates the best of them on transform engine A
(an instance of ``jv_xfm``) and its quantizer (an instance of ``jv_quant``) in the three passes of the
encoding specification, closes the CU quadtree and writes one decision word per 8x8 block into the decision
ring for RECON. Every decision follows the encoding specification's section on mode decision bit for bit, so
the unit's words, ``R_ctu`` and pass counts equal those of the reference model's ``md_ctu``.

This version decides from intra candidates only. For a CTU of a P picture outside the refresh column it also
forms the merge and AMVP candidates of every CU and scores the merge candidates on the prediction service, but
the ranking, the evaluations and the closing decision do not use them yet. A CTU that is not intra-only is
therefore decided as if it were, and its words differ from the model's where the model chooses an inter
candidate.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Work
   * - ``jv_md``
     - Stage control, CTU geometry, effective budget, lambdas, decision ring, busy counter, engine A and its
       quantizer
   * - ``jv_md_load``
     - Reads the CTU's 8x8 source blocks and neighbor lines from ``jv_src``
   * - ``jv_md_store``
     - Local copy of the CTU's luma, Cb and Cr, four banks of 4x4 sub-blocks
   * - ``jv_md_lines``
     - Rows ``4i + 3`` and columns ``4j + 3`` of every plane, the only lines that a TU inside the CTU uses as
       neighbors
   * - ``jv_md_rank``
     - Candidate words, estimated MPM lists, ``R_hdr``, ``J_satd`` ranking and the pass lists
   * - ``jv_md_seq``
     - Passes 1 to 3, the time counter and the budget checks
   * - ``jv_md_tugen``
     - Expands each evaluation into its TUs
   * - ``jv_md_ref``
     - Reference samples of each TU: substitution, filtering, extended main reference and DC sums
   * - ``jv_md_pred``, ``jv_md_lane``
     - Prediction and residual, 16 lanes, and the beat feed of engine A
   * - ``jv_md_eval``
     - ``D_tr`` and ``R_coef`` sums, ``J`` of each evaluation and the best option of every CU
   * - ``jv_md_close``
     - Closing decision, decision words, ``R_ctu`` and the neighbor updates
   * - ``jv_md_nbr``
     - Left-column and above-line buffers of final decisions
   * - ``jv_md_mvp``
     - Reads jv_fme's motion results, estimates the neighbors and forms the merge and AMVP candidates
   * - ``jv_md_score``
     - Score requests of the merge candidates, ``J_satd`` of the merge and AMVP candidates and ``J_skip``
   * - ``jv_md_lambda``, ``jv_md_fifo``
     - Lambda table of the encoding specification, register FIFO

Operation
---------

Loading
~~~~~~~

When a CTU is accepted, ``jv_md_load`` reads its source blocks in z-order of the 16x16 groups: the four luma
blocks of a group, then its Cb and Cr blocks. It requests a block only in every second cycle, so the other half
of read port 2 stays free for ``jv_fme``, and it passes over blocks outside the picture. Each block is written
into the source copy and into the line store in the two cycles after it returns. A TU waits until the group
that holds its last sample is stored, so it never reads a sample that has not arrived, and every neighbor that
z-scan availability allows lies in an earlier group.

The neighbor lines (above line, left column, for all three planes) come from the neighbor port at one group a
cycle, round-robin over the lines that still have groups inside the picture, with two turns in seven for the
luma above line. A TU in the CTU's top row or left column also waits for the groups of these lines that it
reaches. The first beat reaches engine A about 30 cycles after the CTU is accepted.

Ranking and passes
~~~~~~~~~~~~~~~~~~

``jv_md_rank`` reads the candidate words of the CUs inside the picture in post-order, one a cycle. The MPM list
of each PU is clause 8.4.2 on the estimated neighbors: the left CTU's final decision from the left-column
buffer, jv_ipre's rank 1 mode of the same-size CU inside the CTU, the candidate's own PU modes inside an NxN
candidate, and DC above the CTU row. Post-order brings every same-size left and above neighbor before the CU
that needs it. The candidates are ordered by ``(J_satd, index)`` and the CU is appended to three lists: all CUs
in post-order (pass 1), the CUs whose rank 1 is not NxN (pass 2), and all CUs by size in z-order (pass 3).

``jv_md_seq`` walks the lists with the time counter ``t``, starting at ``T_lead`` = 240, and checks
``t + cycles + T_close <= B_eff`` before each pass 2 and pass 3 evaluation exactly as the specification states.
The checks use the counter, not results, so the sequencer runs ahead of engine A by up to four evaluations.

Transform units and beats
~~~~~~~~~~~~~~~~~~~~~~~~~

Each evaluation becomes its luma TUs in z-order, then its Cb TUs, then its Cr TUs (the TU configurations of the
specification's evaluation table, chroma left out in pass 2). ``jv_md_ref`` prepares one TU a cycle in five
stages: it reads the row above and the column left of the TU from the line store or the neighbor lines,
replaces unavailable samples by the nearest end of the available run (the available samples of a TU always
form one run in search order, so this equals clause 8.4.4.2.2), applies the [1 2 1] filter of clause
8.4.4.2.3 to luma of 8x8 and larger, and builds the extended main reference ``E[-32..64]`` of the mode with
the projected side samples of negative angles. Because the references come from the source, they do not depend
on any earlier TU, and the references of the next TU are ready while the current one is predicted.

``jv_md_pred`` issues 16 samples a cycle to the lanes: half of a 32-sample row, one row of 16, two rows of 8
or one 4x4 TU. Every lane computes planar, DC with its edge filter, or the angular interpolation with the
vertical and horizontal edge filters, subtracts the prediction from the source copy and returns the residual
five cycles after issue. Two halves form one beat of 32 lanes in the transform document's format. A 4x4 beat
always carries a pair: two luma TUs of the same CU (DST), or the Cb and Cr TUs of an 8x8 CU. A beat needs a
free entry of the six-entry beat FIFO when its first half issues, so the FIFO never overflows.

Engine A takes a beat in every row cycle from the CTU's first beat to its last, so the beats of a CTU take
exactly ``t_end - T_lead`` cycles and the hardware meets the time counter by construction. The quantizer runs
at the CTU's QP with the intra rounding offset and returns ``R_coef`` and ``D_tr`` for every block.

Results and closing
~~~~~~~~~~~~~~~~~~~

``jv_md_eval`` adds the estimates of each evaluation into ``D_Y``, ``R_Y``, ``D_C`` and ``R_C`` (distortions
saturate at 40 bits), keeps the chroma terms of pass 1 for pass 2 of the same CU, and forms
``J = sat40(D_Y + D_C + rnd(lambda_sse, R_hdr + R_tt + R_Y + R_C))`` in five pipeline stages. The best option
of each CU is the one with the lowest ``J``, ties to the smaller (candidate index, variant).

Once the last result is in, ``jv_md_close`` closes the 16 16x16 nodes, then the four 32x32 nodes, then the
64x64 node, applying the forced splits of nodes not wholly in the picture. It then writes the decision words
of four 8x8 blocks a cycle, adds ``R_ctu`` and updates the neighbor buffers. ``jv_md`` commits the decision
slot, pulses ``rctu_valid`` and ``cand_release``, reports the busy cycles and offers the CTU to RECON.

Inter candidates
~~~~~~~~~~~~~~~~

``jv_md_mvp`` works on CTUs that are neither in an I picture nor in the refresh column. It reads the word of
every PU from ``jv_fme`` on the fmv port in post-order, each as soon as ``fmv_count`` has passed it, and keeps
the valid flag, vector and SATD of all 85 PUs. It also reads five words of the above line, from 8 columns left
of the CTU to 72 columns right of its left edge. The entry left of the CTU is taken from the previous CTU's
read instead, because the previous CTU has written its own bottom row over it by then.

Once a CU's own word is loaded, the CU's same-size neighbors inside the CTU are loaded too, because they come
earlier in post-order. The unit then takes one CU a cycle through three stages:

#. Neighbors A1, B1, B0, A0 and B2 by position (picture edges, z-scan order for B0 and A0 inside the CTU, no
   A0 below the CTU row), with their vectors from the same-size PU inside the CTU or from the left-column and
   above-line buffers outside it.
#. The merge list of three with the pruning pairs and zero candidates, and the two AMVP predictors.
#. The allowed merge candidates (range and, in a clean CTU, the clean area left of the refresh column) that
   differ from the candidates before them, and the predictor with fewer vector-difference bits, ties to index
   0, with ``R_hdr = 6 + R_mv(mvd)``.

``jv_md_score`` queues up to four CUs. It sends one score request per existing merge candidate, in candidate
order, and pairs each returning score with the oldest CU. It forms ``J_satd = SATD + rnd(lambda_satd, 4 +
TU(i))`` and ``J_skip = sat40(SSE_Y + SSE_Cb + SSE_Cr + rnd(lambda_sse, 1 + TU(i)))`` for each merge
candidate, and ``J_satd`` of the AMVP candidate from jv_fme's SATD. DECIDE does not close a CTU before both
units are done. A build without the prediction service sets ``PRED_SERVICE`` to 0, which scores nothing, so
that DECIDE never waits for a service that is not there.

Schedule
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Event, cycles after the CTU is accepted
     - Full CTU, budget 2,900
   * - First beat into engine A
     - 30
   * - Last beat into engine A
     - ``t_end - 212``
   * - Last estimate of the quantizer
     - ``t_end - 124``
   * - Decision slot committed
     - ``t_end - 72``
   * - Busy cycles reported
     - ``t_end - 71``, at most 2,733

The figures were measured by ``make test T=md``. The last estimate trails the last beat by about 88 cycles,
because a 32x32 block delays the column pass of every later block by its own length. DECIDE therefore ends
231 cycles before the bound ``t_end + T_close + 64`` of the encoding specification.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and synchronous active-low reset
   * - ``abort``, ``idle``
     - in, out
     - 1
     - Abort from ``jv_ctl``; nothing in flight
   * - ``pic_width``, ``pic_height``
     - in
     - 12
     - Picture size
   * - ``pic_ten_bit``, ``pic_inter``
     - in
     - 1
     - Bit depth; P picture, which selects the P-picture ``R_hdr``
   * - ``pic_md_budget``
     - in
     - 12
     - MD_BUDGET
   * - ``pic_refresh``, ``pic_refresh_column``
     - in
     - 1, 6
     - Column intra refresh on, and its first CTU column, which is the clean-area edge of the CTUs left of it
   * - ``in_valid``, ``in_ready``, ``in_desc``, ``in_src_slot``, ``in_cand_slot``
     - in, out, in, in, in
     - 1, 1, 64, 3, 2
     - CTU from SEARCH with its source and intra-candidate slots
   * - ``out_valid``, ``out_ready``, ``out_desc``, ``out_src_slot``, ``out_dec_slot``
     - out, in, out, out, out
     - 1, 1, 64, 3, 1
     - Decided CTU to RECON with its decision slot
   * - ``rd_en``, ``rd_slot``, ``rd_plane``, ``rd_block_x``, ``rd_block_y``, ``rd_data``
     - out, out, out, out, out, in
     - 1, 3, 2, 3, 3, 640
     - Read port 2 of ``jv_src``
   * - ``nb_en``, ``nb_slot``, ``nb_line``, ``nb_group``, ``nb_data``
     - out, out, out, out, in
     - 1, 3, 3, 5, 80
     - Neighbor port 2 of ``jv_src``
   * - ``cand_rd_en``, ``cand_rd_slot``, ``cand_rd_pu``, ``cand_rd_data``
     - out, out, out, in
     - 1, 2, 7, 155
     - Candidate read port of ``jv_ipre``
   * - ``cand_release``
     - out
     - 1
     - Frees the oldest intra-candidate slot, at the end of every CTU
   * - ``fmv_rd_en``, ``fmv_rd_pu``, ``fmv_rd_data``, ``fmv_count``
     - out, out, in, in
     - 1, 7, 49, 7
     - Motion-result port of ``jv_fme``, data two cycles after the read
   * - ``pred_req_*``, ``pred_score_*``, ``pred_valid``, ``pred_slot``, ``pred_rd_*``, ``pred_release``
     - out and in
     - as the service
     - Prediction service of the DECIDE stage (section "Predictions for mode decision" of the
       microarchitecture). This version sends score requests only and never reads a slot
   * - ``dec_rd_en``, ``dec_rd_slot``, ``dec_rd_block``, ``dec_rd_data``
     - in, in, in, out
     - 1, 1, 6, 64
     - Decision word of an 8x8 block in z-order, two cycles after the request
   * - ``dec_release``
     - in
     - 1
     - Frees the oldest decision slot
   * - ``rctu_valid``, ``rctu_value``
     - out
     - 1, 24
     - Estimated CTU rate, one pulse per CTU
   * - ``md_passes``
     - out
     - 30
     - Evaluations of passes 1, 2 and 3 in the MD_PASSES layout, updated with ``rctu_valid``
   * - ``stat_valid``, ``stat_cycles``
     - out
     - 1, 16
     - Busy cycles of the last CTU, from acceptance to the commit of its decision slot

``in_ready`` is high only in idle state with a free decision slot, out of reset and without abort. While the
unit works on a CTU it waits only for ``jv_fme`` and the prediction service, which belong to DECIDE, so only
the wait for ``out_ready`` is left out of the busy count.

.. list-table:: Parameter
   :header-rows: 1

   * - Name
     - Default
     - Description
   * - ``PRED_SERVICE``
     - 1
     - 0 in a build that has no prediction service: the merge candidates are then not scored

Decision ring and neighbor buffers
----------------------------------

The decision ring has two slots of sixteen 256-bit rows, four words a row, behind one ``jv_ring``. A slot is
written only while the ring gives it to the unit and freed by ``dec_release``. The read port takes any block of
the slot that RECON owns.

The left-column buffer holds the final decision (kind, mode and vector) of each 4-row unit of the previous
CTU's last 4x4 column, which is the left neighbor of the next CTU in the row. The above-line buffer holds the
last 4x4 row of every CTU in one word per 16 columns of a picture up to 3,840 samples wide. Only the merge and
AMVP candidates read the above line, because the MPM estimate takes DC above the CTU row by clause 8.4.2.
Because every decision is still intra, the closing decision writes the intra kind and a zero vector.

Abort and reset
---------------

While ``abort`` is high the unit drops its CTU, returns to idle, flushes the decision ring and its queues, and
ignores returning read data and results. A block that engine A has partly taken is finished with zero beats,
because the engine counts beats per block. ``idle`` rises when no block is left in the engine or its quantizer,
so the next CTU after the abort starts with empty pipelines. A reset clears the same control state, and every
valid, ready and request output stays low while ``rst_n`` is low.

Verification
------------

The testbench ``tb_md`` stands in for ``jv_src``'s read and neighbor ports and ``jv_ipre``'s candidate port,
serving a picture and the reference model's candidate words. For every CTU it compares each beat that enters
engine A with the model's residual in the order above, every decision word, ``R_ctu``, the pass counts, the
output descriptor and slots, and it checks the busy cycles against ``t_end + T_close + 64`` from the model and
that engine A misses no row cycle. The expected values come from ``ipre_ctu`` and ``md_ctu`` through the
test's generator.

For P pictures with motion (the run options ``ref``, ``pan`` and ``refresh``), the generator searches a panned,
unrelated or noise reference with the model's ``picture_motion`` and decides each CTU with ``md_ctu`` on that
motion. The testbench module ``tb_md_pred`` then stands in for ``jv_fme``'s motion-result port, whose count
rises by one PU every 12 cycles after the accept, and for the prediction service. The service model answers
from the model's predictions (``motion.luma_pred``, ``motion.chroma_pred``, ``cost.satd`` and ``cost.sse``),
in request order, with the timing below, and flags any request that the model never makes and any read of a
slot that holds no result. The testbench compares every CU's merge and AMVP candidates, ``J_satd`` and
``J_skip`` with the model, in addition to the words, rates and beats.

.. list-table:: Prediction service model
   :header-rows: 1

   * - Figure
     - Value
   * - Occupancy of a score request
     - ``2 + 3 * S * S / 128`` cycles for an ``S`` x ``S`` CU, one request after another
   * - Occupancy of a sample request
     - ``4 + 3 * S * S / 128`` cycles
   * - Latency after the occupancy
     - 24 cycles
   * - Requests taken before ``pred_req_ready`` falls
     - 4
   * - Run options
     - ``pred_slow`` multiplies every figure, ``pred_stall`` drops ``pred_req_ready`` in that percentage of
       cycles

These figures stand in for the service's own until its design note gives them.

.. list-table::
   :header-rows: 1

   * - Runs
     - Content
   * - 8 and 10 bits
     - Noise, smooth gradients and a mix of both
   * - QP -12, 0, 22, 37, 51
     - One QP per picture, and a picture whose QP changes every CTU (P picture header bits)
   * - Budgets 1,872, 2,300, 2,900
     - Pass 1 only, pass 2 cut, and pass 3 reached
   * - Partial CTUs
     - 200x120 pictures (56-line last row, 8-sample last column) and a 136x72 picture (8-line last row)
   * - Flow control
     - Random gaps before descriptors and random ``out_ready`` stalls
   * - Abort and reset
     - Abort in the middle of a CTU and while a CTU waits at the output, reset in the middle of a CTU, each
       followed by the whole picture again
   * - P pictures (``p_*``)
     - Panned, unrelated and noise references, 8 and 10 bits, QP 0, -12 and 51, cut CTUs, budgets 1,872 and
       2,900, a clean CTU and a refresh-column CTU, a slow service. These runs are known to fail until the
       inter candidates are ranked, evaluated and decided
   * - Candidates (``lists_*``)
     - Single-CTU pictures (full and 56x40) and a clean CTU left of the refresh column, compared on candidates
       and costs only (``lists_only``), including abort and reset in the middle of the CTU

The bound checker ``jv_md_chk`` asserts the handshakes, the alternating source reads, one release and one rate
per commit, the time counter within ``B_eff - T_close``, the busy cycles within ``t_end + T_close + 64`` and
3,000, the engine fed in every row cycle while beats remain, and the room of every queue. ``jv_md_score_chk``
asserts that a score request is held until it is taken, that the CU queue never overflows, and that a score is
taken only while it is valid.

The ``lists_*`` runs compare candidates only on CTUs whose neighbors in earlier CTUs are not inter, because
the left-column and above-line buffers hold jv_md's own final decisions, which are still intra. The paths from
those buffers into the candidates are therefore exercised only by the known failing ``p_*`` runs.
