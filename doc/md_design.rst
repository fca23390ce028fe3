Mode decision unit
==================

``jv_md`` is the mode-decision half of DECIDE. It takes one CTU at a time from SEARCH, ranks the intra
candidates that ``jv_ipre`` left in the intra-candidate ring, evaluates the best of them on transform engine A
(an instance of ``jv_xfm``) and its quantizer (an instance of ``jv_quant``) in the three passes of the
encoding specification, closes the CU quadtree and writes one decision word per 8x8 block into the decision
ring for RECON. Every decision follows the encoding specification's section on mode decision bit for bit, so
the unit's words, ``R_ctu`` and pass counts equal those of the reference model's ``md_ctu``.

In a CTU of a P picture outside the refresh column the unit also forms the merge and AMVP candidates of every
CU, scores the merge candidates on the prediction service ``jv_pred``, ranks them with the intra candidates,
evaluates the inter candidates that the passes pick from prediction samples of the service, and gives every
merge candidate its skip option in the closing decision.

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
     - Candidate words, estimated MPM lists, ``R_hdr``, ``J_satd`` ranking of the eight candidates and the
       pass lists
   * - ``jv_md_seq``
     - Passes 1 to 3, the time counter and the budget checks
   * - ``jv_md_fill``
     - Sample requests of the inter evaluations, and the copy of each result slot into the prediction ring
   * - ``jv_md_copy``
     - Prediction ring of 128 units of 8 rows by 16 samples
   * - ``jv_md_tugen``
     - Expands each evaluation into its TUs
   * - ``jv_md_ref``
     - Reference samples of each TU: substitution, filtering, extended main reference and DC sums
   * - ``jv_md_pred``, ``jv_md_lane``
     - Prediction and residual, 16 lanes, and the beat feed of engine A
   * - ``jv_md_eval``
     - ``D_tr`` and ``R_coef`` sums, ``J`` of each evaluation, and the best option of every CU among the
       evaluations and the skip options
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
that needs it. The intra costs and header bits of each CU are kept in a table.

In a CTU with motion, the ``J_satd`` of the merge and AMVP candidates of each CU arrive from ``jv_md_score`` in
post-order and wait in an eight-entry queue until the CU's intra candidates are ranked, which they always are
well before, because the intra walk takes one CU a cycle. In any other CTU the intra pipeline feeds the final
ranking directly. The final ranking takes all eight candidates of one CU in three stages: it registers the
costs with a mask of the existing candidates, compares every pair (a lower index wins a tie, and a missing
candidate loses every comparison), and counts the candidates ahead of each one. Rank 1 has none ahead and
rank 2 has one. The CU is then appended to two lists: all CUs in post-order, and all CUs by size in z-order.

``jv_md_seq`` walks the CUs in post-order and issues each CU's pass 1 evaluation and, right after it, its pass 2
evaluation, so that both read one prediction. The time counter ``t`` therefore starts at ``T_lead`` plus the pass 1
charges of every CU inside the CTU (6, 24, 96 and 384 for the four CU sizes, and 17, 35, 110 and 432 in a CTU with
motion), which is the value it has after pass 1 in the specification's order. ``jv_md`` forms the sum from the
CTU's CU counts and, in the cycle after the start, raises ``B_eff`` to ``A`` plus that sum. Each pass 2 check
``t + cycles + T_close <= B_eff`` is then made with exactly the value of ``t`` that the specification gives it, and
the first failing check stops pass 2 and rules out pass 3, while the pass 1 evaluations of the remaining CUs still
go out. Pass 3 follows on the size list with its own checks, and an inter pass 3 evaluation adds its fetch charge
(11, 11, 14 or 48). The checks use the counter, not results, so the sequencer runs ahead of engine A by up to 16
evaluations, and the final counter, the pass counts and every decision equal the specification's. Only the order in
which engine A sees the evaluations differs, which the specification allows.

Inter evaluations
~~~~~~~~~~~~~~~~~

An inter evaluation codes the merge candidate or the AMVP vector that the pass picks, with the luma and chroma
prediction of the whole CU from ``jv_pred``. When ``jv_md_seq`` issues a pass 1 or pass 3 inter evaluation, it
also puts the CU and vector into the 16-entry queue of ``jv_md_fill``. A pass 2 evaluation reuses the
prediction of the pass 1 evaluation just before it and sends no request.

The predictions wait in a ring of 128 units (``jv_md_copy``). A unit holds 8 rows of 16 samples of one plane,
in two sets of four banks (rows 0 to 3 and rows 4 to 7), each bank a 4x4 sub-block placed by its column in the
CTU as in the source copy, so that the lane selection of the source serves the prediction too. A CU takes its
luma units, then its Cb and Cr units: 3, 4, 12 and 48 units from the 8x8 to the 64x64 CU.

``jv_md_fill`` sends the sample request of the oldest waiting entry once the ring has room for the CU, and
allocates the units in request order. A result therefore always finds its place, and the slot it sits in is
emptied at once, because a slot that waits would hold up the score requests behind it in the service. Sample
requests share the request port with the score requests of ``jv_md_score`` and go first, because an evaluation
waits for its samples while a score only ranks a later CU.

The results come back in request order. For the oldest complete slot ``jv_md_fill`` reads every block of the
CU, one a cycle (luma, then Cb and Cr), and writes each block two cycles later into its unit. The chroma of an
8x8 CU is the top-left 4x4 of its block and is written as one sub-block. The slot is released in the cycle
after its last read, and the next slot is taken one cycle later, when ``pred_valid`` shows the release. The
units of a CU are freed when the last evaluation that reads them has issued its last residual half-beat.

``jv_md_tugen`` holds the first TU of an inter evaluation until its prediction is written, and keeps the same
running ring address as ``jv_md_fill``. Every TU carries the CU's place, size and ring address, and whether it
belongs to the last reader. ``jv_md_pred`` reads the unit of the TU's row band and 16-sample column in the
issue cycle, at the same time as the source copy, and each lane subtracts the prediction sample instead of its
own intra prediction. Every TU of an inter evaluation uses the DCT, and the quantizer takes the inter rounding
offset from a user bit of the block.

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
of each CU is the one with the lowest ``J``, ties to the smaller (candidate index, variant). The skip options
enter the same comparison: ``jv_md`` takes the lowest ``J_skip`` of each CU's merge candidates (ties to the
lower index) as the skip option with variant 0 and rate ``1 + TU(i)``, and ``jv_md_eval`` queues it until a
cycle without an evaluation result.

Once the last result is in, ``jv_md_close`` closes the 16 16x16 nodes, then the four 32x32 nodes, then the
64x64 node, applying the forced splits of nodes not wholly in the picture. It then writes the decision words
of four 8x8 blocks a cycle, adds ``R_ctu`` and updates the neighbor buffers. A leaf whose best option is a skip
or merge option carries the merge candidate's vector and its index in the estimated list, and an AMVP leaf
carries ``mv_p`` with merge index 0. RECON derives ``merge_flag``, ``mvp_l0_flag``, ``MvdL0`` and
``rqt_root_cbf`` from the word and its own exact lists, so the decision word keeps its format. ``jv_md`` commits the decision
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
units are done. ``jv_md`` keeps the four candidate vectors of every CU (11 bits of ``mvx`` and 9 of ``mvy``,
which hold every allowed vector) for the sequencer and the decision words.

Schedule
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Event, cycles after the CTU is accepted
     - Full CTU without motion, budget 2,900
     - Full CTU with motion, budget 2,900
   * - First beat into engine A
     - 30
     - 74 to 112
   * - Last beat into engine A
     - ``t_end - 212``
     - ``t_end - 492`` at the latest
   * - Busy cycles reported
     - ``t_end - 71``, at most 2,733
     - at most ``t_end - 351`` (2,453)

The figures were measured by ``make test T=md``, the second column on the runs ``p_pan8_s21`` and
``p_noise8_qp0_s23``. In a CTU without motion the last estimate trails the last beat by about 88 cycles,
because a 32x32 block delays the column pass of every later block by its own length, and DECIDE ends 231
cycles before the bound ``t_end + T_close + 64`` of the encoding specification.

In a CTU with motion engine A waits for the ranking of the first CUs, which needs their motion results and
merge scores, and later for predictions whose requests queue behind score requests in the service. A full CTU
sends up to 255 score requests (1,344 cycles of service at the service's stream figures) and a sample request
for every inter pass 1 and pass 3 evaluation, and the 64x64 CU, which is ranked last, runs its evaluations
after its own scores and samples have returned. The time counter covers this with the fixed fetch charges of
the encoding specification (section "Passes and budget"). They were chosen for these reasons:

* The counter stays a model of engine A with a fixed charge per CU size on top, so the untimed model
  reproduces every decision, and no check depends on the service's timing or on the samples.
* Every CU of a CTU with motion is charged its fetch in pass 1, whatever its rank 1 candidate. The sequencer
  can then start the counter with the whole of pass 1 before the first CU is ranked, as in a CTU without
  motion, and make each pass 2 check right after the CU's pass 1 evaluation.
* The 32x32 and 64x64 charges are the service's stream time of one sample request. The 8x8 and 16x16 charges
  are 11 cycles, above their stream times of 6 and 8, so that pass 1 also pays for the merge scores, which
  the service computes on the same three lanes. A full CTU adds 984 cycles in pass 1, which cuts pass 2 by the
  same engine work. Under the worst request mix the last sample request goes out up to 2,145 cycles after the
  accept and the commit follows 713 cycles later, and the bound ``T_lead + 1,536 + 984 + T_close + 64`` of
  2,920 holds that with a margin of 61 cycles.
* The raised ``B_eff`` keeps pass 1 complete at every budget. At every budget up to 2,856 a full CTU with
  motion takes 2,856 cycles of the counter and DECIDE ends within 2,920, inside the 3,000-cycle bound of the
  stage.
* The cost is pass 2 in CTUs with motion. A full CTU with motion ends pass 1 at ``t = 2,760``, so at the full
  budget of 2,900 only 44 cycles remain for pass 2 (up to eleven 8x8 CUs), and below a budget of 2,860 it gets
  no pass 2 at all.

A two-counter model (engine and service, each evaluation starting when both are free) would be tighter, but the
pass 2 checks would then depend on the rank 1 candidates of every CU, which the sequencer knows only when the
64x64 CU is ranked.

On the ``p_*`` and ``lists_*`` runs every CTU with motion ends DECIDE at least 244 cycles inside the bound
(``p_cut10_s25``, a CTU 8 samples wide), and ``lists_reset10_s37``, a smooth CTU at budget 2,300, ends 485
cycles inside it. The run ``p_qp10_s26`` runs the service at twice its figures, which the fetch charges do not
cover, and ends a CTU after 3,871 busy cycles. It is kept as a known failing run.

``make test T=top_p`` runs the worst request mix in ``jv_frame`` on smooth texture whose every 8x8 block moves
on its own vector, so that nearly every CU has three distinct merge candidates and an inter rank 1 candidate.
Each full CTU of the P picture sends 239 to 254 score requests and 84 or 85 sample requests. With sample
stream charges alone (6 and 8 cycles for 8x8 and 16x16) the counter ended at 2,392 and DECIDE overran the bound
of 2,552 by up to 307 cycles, which is why the 8x8 and 16x16 charges are 11. These are the figures of the full
CTUs:

.. list-table::
   :header-rows: 1

   * - Run
     - Budget
     - ``t_end``
     - Bound ``t_end + T_close + 64``
     - DECIDE busy cycles
   * - ``worst_mix_8b_q30``
     - 1,872
     - 2,760
     - 2,920
     - 2,686 to 2,859
   * - ``worst_mix_10b_q30``
     - 1,872
     - 2,760
     - 2,920
     - 2,686 to 2,859
   * - ``worst_mix_b2900_8b_q30``
     - 2,900
     - 2,804
     - 2,964
     - 2,686 to 2,859

DECIDE takes the same time at both budgets, because the service sets it on this mix. The last score request
is taken 1,859 to 1,972 cycles after the accept and the last sample request, that of the 64x64 CU, 1,972 to
2,145 cycles after it. In every CTU the commit follows 713 cycles after that request, for that CU's evaluation
on engine A and the closing decision. DECIDE therefore ends at least 61 cycles inside the bound at budget
1,872 and 105 cycles inside it at 2,900, where the CTUs run 8 pass 2 evaluations. Their decisions, records and
reconstruction match the model.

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
       microarchitecture): score requests of the merge candidates and sample requests of the inter
       evaluations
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

Decision ring and neighbor buffers
----------------------------------

The decision ring has two slots of sixteen 256-bit rows, four words a row, behind one ``jv_ring``. A slot is
written only while the ring gives it to the unit and freed by ``dec_release``. The read port takes any block of
the slot that RECON owns.

The left-column buffer holds the final decision (kind, mode and vector) of each 4-row unit of the previous
CTU's last 4x4 column, which is the left neighbor of the next CTU in the row. The above-line buffer holds the
last 4x4 row of every CTU in one word per 16 columns of a picture up to 3,840 samples wide. Only the merge and
AMVP candidates read the above line, because the MPM estimate takes DC above the CTU row by clause 8.4.2.
The closing decision writes the kind (intra or inter), the intra modes and the vector of every leaf.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Structure
     - Words x bits
     - Bits
     - Built from
     - Access a cycle
   * - Prediction ring (``jv_md_copy``, ``g_bank[*].u_ram``)
     - 8 banks of 128 x 160
     - 163,840
     - ``jv_ram_1r1w``, 3 ``fakeregfile_128x64`` macros a bank, 24 in all
     - One write and one read, each at an address shared by the eight banks
   * - Source copy (``jv_md_store``, ``g_bank[*].u_ram``)
     - 4 banks of 96 x 160
     - 61,440
     - ``jv_ram_1r1w``, 3 ``fakeregfile_128x64`` macros a bank, 12 in all
     - One write and one read, each at an address shared by the four banks
   * - Decisions of the CTU row above (``jv_md_nbr``, ``u_above``)
     - 240 x 92
     - 22,080
     - ``jv_ram_1r1w``, 4 ``fakeregfile_128x64`` macros
     - One write and one read
   * - Decision ring (``jv_md``, ``u_decisions``)
     - 32 x 256
     - 8,192
     - ``jv_ram_1r1w``, 6 ``fakeregfile_32x46`` macros
     - One write and one read
   * - Chroma pass results (``jv_md_eval``, ``u_chroma``)
     - 85 x 60
     - 5,100
     - ``jv_ram_1r1w``, 1 ``fakeregfile_128x64`` macro
     - One write and one read
   * - Neighbor lines inside the CTU (``jv_md_lines``, ``u_row`` and ``u_column``)
     - 2 x 32 x 640, eight write lanes of 80 bits each
     - 40,960
     - ``jv_ram_1r1w``, 14 ``fakeregfile_32x46`` macros each, 28 in all
     - One write of any lanes and one read of all 640 bits in each RAM
   * - Intra costs and header bits of every PU (``jv_md_rank``, ``u_intra``)
     - 85 x 136 (116 + 20)
     - 11,560
     - ``jv_ram_1r1w``, 3 ``fakeregfile_128x64`` macros
     - One write at the PU of stage 5, one read at the PU that heads the inter score queue in the next cycle
   * - Transpose banks of engine A (``u_xfm.u_tpm``)
     - 32 banks of 64 x 16
     - 32,768
     - Flops, with no reason in their access (see the design of ``jv_xfm``)
     - One read or one write in every bank, each bank at a row of its own
   * - Merge and AMVP vectors of every CU (``jv_md``, ``vectors_reg``)
     - 85 x 80
     - 6,800
     - Flops, because five entries are read a cycle at computed PUs
     - One write, one read at the walk's PU and one read of the four blocks of a decision row
   * - Best option of every CU (``jv_md_eval``, ``best_j_reg``, ``best_key_reg``, ``best_rate_reg``)
     - 85 x (40 + 5 + 20)
     - 5,525
     - Flops, because the closing decision reads five costs, or four keys and four rates, a cycle at computed PUs
     - One read-modify-write by the evaluation, up to five reads by the closing decision
   * - Motion results of every PU (``jv_md_mvp``, ``motion_valid_reg``, ``motion_mv_reg``, ``motion_satd_reg``)
     - 85 x (1 + 32 + 28)
     - 5,185
     - Flops, because the candidates read the flag and vector of six PUs a cycle
     - One write, six reads of the flag and vector, one of the SATD
   * - Ranking tables (``jv_md_rank``): modes, NxN modes, ranking words, rank 1 modes and the two pass lists
     - 85 x 18, 64 x 24, 85 x 18, 85 x 6 and 2 x 85 x 7
     - 1,530, 1,536, 1,530, 510 and 1,190
     - Flops, each table below 4,096 bits
     - One write into each table at its own address, five reads of the modes and the NxN modes, two of the rank 1
       modes, one of the others
   * - Neighbor samples of the CTU (``jv_md_load``), above and left lines of luma, Cb and Cr
     - 129 + 65 + 65 + 64 + 32 + 32 samples of 10 bits
     - 3,870
     - Flops, below 4,096 bits
     - One group of eight samples written, every sample read
   * - Beat FIFO of engine A (``jv_md_pred``, ``u_beats``)
     - 6 x 520
     - 3,120
     - Flops, below 4,096 bits
     - One push and one pop
   * - Inter score queue (``jv_md_rank``, ``u_scores``)
     - 8 x 133
     - 1,064
     - Flops, below 4,096 bits
     - One push and one pop
   * - Evaluation queue (``jv_md``, ``u_evals``), evaluation information (``jv_md_eval``, ``u_info``), skip options
       (``jv_md_eval``, ``u_skips``), fill requests (``jv_md_fill``)
     - 16 x 55, 32 x 19, 8 x 49, 16 x 29
     - 880, 608, 392, 464
     - Flops, below 4,096 bits
     - One write and one or two reads each
   * - Left column of final decisions (``jv_md_nbr``, ``left_reg``) and the 16x16 results of the closing decision
       (``jv_md_close``, ``star16_reg``)
     - 16 x 40 each
     - 640 each
     - Flops, below 4,096 bits
     - Two writes, every entry read (left column), one write and four reads (16x16 results)

The neighbor lines hold one 80-bit lane per group of eight samples. A row is written a group at a time at
one address and read whole at one address, so each set of lines (rows and columns) is one RAM whose write data
is repeated in all eight lanes and whose lane enables pick the group.

The final ranking takes the intra costs and header bits of a CU in the cycle that its inter costs leave the
score queue, so the table is read a cycle ahead, at the PU that the queue will have at its head in the next
cycle (``head_next`` of ``jv_md_fifo``, the next entry when the head is taken). The RAM returns the old word
when it reads the address that it writes in the same cycle, so a PU written by stage 5 in the cycle of the read
is taken from a copy of the write data instead. Note that no run of the ``md`` testbench reaches this bypass,
because the inter costs of a CU arrive long after its intra candidates are ranked.

One store of the unit keeps more than 4,096 bits in flops without a reason in its access and is listed among
the known issues: the transpose banks of engine A, as the design of ``jv_xfm`` describes.

The vectors, the best options and the motion results are read at several computed PUs in one cycle, more than
the one read port of a macro gives, so they stay in flops. The lambda table is a constant table built as logic,
and the reference samples of ``jv_md_ref`` and the lanes of ``jv_md_pred`` are pipeline registers, so they are
not listed.

Synthesis builds a part-select at a computed position as a shifter over the whole vector, one for each select.
The wide selects are therefore shared or narrowed:

* ``jv_md_ref`` shifts the above line and the left column down by the TU position in six steps, one for each
  bit of the position, and takes the 65 top and 64 left samples from fixed positions of the result.
* ``jv_md_close`` reads the tables of the best options and the vectors by 16x16 group. All four blocks of a
  decision row lie in one leaf CU, or in the four 8x8 CUs of the group, whose entries are consecutive, so one
  read of a group and one of a larger CU serve the four blocks. The children of a 16x16 node are read the same
  way.
* Each lane of ``jv_md_pred`` first gathers the 16 samples of the four banks that it can take, and then picks
  one of them.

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
output descriptor and slots, and it checks the busy cycles against ``t_end + T_close + 64`` from the model. In
a CTU without motion it also checks that engine A misses no row cycle. Inter evaluations wait for the
prediction service, which the time counter charges by CU size only, so for a CTU with motion the testbench
reports the idle row cycles and holds the CTU to the busy bound only. The expected values come from
``ipre_ctu`` and ``md_ctu`` through the test's generator, and the generator puts the evaluations in the issue
order of ``jv_md_seq`` (pass 1 and 2 of each CU in post-order, then pass 3).

For P pictures with motion (the run options ``ref``, ``pan`` and ``refresh``), the generator searches a panned,
unrelated or noise reference with the model's ``picture_motion`` and decides each CTU with ``md_ctu`` on that
motion. The testbench module ``tb_md_pred`` then stands in for ``jv_fme``'s motion-result port, whose count
rises by one PU every 12 cycles after the accept (one cycle for a PU without a vector, such as a PU outside the
picture, which jv_fme passes as one marker), and for the prediction service. The service model answers
from the model's predictions (``motion.luma_pred``, ``motion.chroma_pred``, ``cost.satd`` and ``cost.sse``),
in request order, with the timing below, and flags any request that the model never makes and any read of a
slot that holds no result. The testbench compares every CU's merge and AMVP candidates, ``J_satd`` and
``J_skip`` with the model, in addition to the words, rates and beats.

.. list-table:: Prediction service model
   :header-rows: 1

   * - Figure
     - Value
   * - Occupancy of a score request, one request after another
     - 4, 6, 12 and 48 cycles for the 8x8 to 64x64 CU
   * - Occupancy of a sample request
     - 7, 7, 12 and 48 cycles
   * - Latency of a score after its occupancy
     - 29, 29, 38 and 41 cycles
   * - Latency of a sample result after its occupancy
     - 18, 20, 30 and 33 cycles
   * - Requests taken and not yet answered before ``pred_req_ready`` falls (a sample result that waits for a
       slot is not answered)
     - 16 score requests, as the service allows, or 4 sample requests
   * - Run options
     - ``pred_slow`` multiplies every figure, ``pred_stall`` drops ``pred_req_ready`` in that percentage of
       cycles

The occupancies are the stream figures of the service in the microarchitecture specification (section
"Predictions for mode decision"), rounded up, and the latencies are its single-request figures less the
occupancy. Slot reads return the block in the second cycle after the read, as the service does.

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
       2,900, a clean CTU and a refresh-column CTU, a slow service, and an abort and a reset in the middle of a
       CTU while predictions are in flight
   * - Candidates (``lists_*``)
     - Single-CTU pictures (full and 56x40) and a clean CTU left of the refresh column, compared on candidates
       and costs only (``lists_only``), including abort and reset in the middle of the CTU

The bound checker ``jv_md_chk`` asserts the handshakes, the alternating source reads, one release and one rate
per commit, the time counter within ``B_eff - T_close``, the busy cycles within ``t_end + T_close + 64`` and
3,000, the engine fed in every row cycle while beats remain in a CTU without motion, a slot released only while
``pred_valid`` is high, and the room of every queue (evaluations, sample requests, inter costs and skip
options). ``jv_md_score_chk``
asserts that a score request is held until it is taken, that the CU queue never overflows, and that a score is
taken only while it is valid.

The ``lists_*`` runs compare candidates and costs only, on single CTUs. The ``p_*`` runs compare everything on
pictures of two to six CTUs, so the paths from the left-column and above-line buffers into the candidates of
later CTUs are exercised there.
