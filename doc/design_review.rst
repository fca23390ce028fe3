Design review
=============

The plan was reviewed by working concrete cases through it: operations that meet on the same state, full
queues, errors and resets in mid-operation, and the cycle budgets. Each fault below was shown with its failing
case, and the plan was changed to fix it. The fixes are part of the interface specification and the encoding
specification. The interfaces of the reference window and of the motion-search units were reviewed the same way
before those units were built, and their findings close the table. Where no test covers a finding yet, its row
says why.

.. list-table:: Design review findings
   :header-rows: 1
   :widths: 34 9 33 24

   * - Failing case
     - Severity
     - Fix
     - Covering test
   * - An I and a P picture are queued back to back on a small picture. The P picture starts as soon as the
       I picture's writes are acknowledged, and the reference window reads rows 0 to 114 before the filter
       engine has filtered the I picture's last CTUs.
     - High: silent mismatch with every decoder
     - The filter engine reports each finished reference CTU row on ``s_ref_*``. A window column is fetched
       only after every row it covers is reported. The REF_COMPLETE command flag marks a reference that needs
       no reports.
     - Unit level: ``refc`` runs report reference rows late and only after the picture has started, set the
       complete flag, and check that no column is granted before its rows are reported, with every read
       compared with the model. Top level: every ``top_p`` run queues an I picture and P pictures back to back
       while the filter-engine model reports each row after its done records, and
       ``top_p/late_rows_10b_q22_three`` reports them 2,000 to 8,000 cycles late. ``top_p/ref_first_8b_q30``
       holds the reference rows back 15,000 to 20,000 cycles and reports the rows of the P picture being coded
       first. Every ``top_p`` run checks that each reference read lies in a CTU row already reported for the
       reference, and compares every motion word and the bytes read on ID 0 with the model
   * - In the stream build, row ``r`` needs line 63 of row ``r - 1`` as above neighbors, but that line lives in
       the row-store half that row ``r + 1`` is written into. A back-to-back source or a 12,000-cycle sink
       stall lets row ``r + 1`` overwrite it before the last CTUs of row ``r`` are loaded.
     - High: decisions depend on input timing
     - The last luma and CbCr lines of each row are copied into an above-line buffer as they land. A row-store
       half is freed only when every CTU of its row is loaded.
     - Unit level: the ``stream`` runs ``sink_stall_s16`` and ``sink_stall_48_s17`` hold one CTU for 12,000
       cycles mid-row under a back-to-back source and compare every slot with the model, and ``make formal``
       (``stream``) proves that no row half is written before LOAD frees it. At the top level, ``top_stream``
       runs ``back_to_back_10b_q22`` and ``sink_stall_10b_q30`` (a 10,000-cycle sink stall mid-row under a
       back-to-back source) compare every output of ``jv_stream`` with the model
   * - The first 32x32 CU of a CTU is skip and the second carries the QP delta, so a decoder gives the skip CU
       the predicted QP, not the CTU's QP. Ten CTUs without residual while rate control steps down by 3 leave a
       delta of -30 at 8 bits, outside -26 to 25.
     - High: deblocking drift and a non-conforming stream
     - Every CU before the first coded residual of the CTU takes the predicted QP, and the side data reports
       QpY per CU. ``cu_qp_delta`` is coded modulo ``52 + QpBdOffsetY``.
     - Unit level: the ``rec_syntax`` runs of CTUs without residual, with QPs from -12 to 51, check the coded
       delta and the side-data QP against the model, whose own tests cover the worked cases. At the top level,
       every ``top_intra`` run compares the records and the side-data QP of ``jv_frame`` with the model at slice
       QPs from -12 to 51, and ``top_intra/rc_on_8b_q30`` and ``top_p/refresh_rc_8b_q30`` do so with rate
       control moving the QP at every CTU from the fourth on. The case with skip CUs waits for inter
       decisions, because ``jv_md`` decides every CU as intra
   * - An abort at CTU 998 while bit counts lag to CTU 992. The late counts of CTUs 993 to 998 are booked
       against the next picture, and the filter engine waits for the rest of the aborted picture.
     - Medium-high
     - Bit counts carry the picture index and CTU address, and the counts of an aborted picture are dropped
       without error while its packets are held. ``m_done_*`` sends a record for every acknowledged CTU and
       then an abort record.
     - ``top_regs/abort_s7`` aborts with reads outstanding and the sink stalled, before any packet of the
       picture is sent, so a count of it sets ERR_CAUSE[4], and checks the abort record.
       ``top_intra/abort_counts_8b_q30`` and ``top_stream/abort_counts_8b_q30`` abort two pictures after their
       first packet with every count held back, then drop the counts of both without error. ``ctl`` runs
       ``bits_*`` add counts across an abort, after a later picture's counts, and after the picture index wraps
       (``top_intra/index_wrap_8b_q30`` with rate control). ``top_intra/abort_8b_q22`` aborts a
       twelve-CTU picture after its first CTU is done, with reads in flight and the sink's bit counts lagging by
       up to three CTUs. It checks the done records before the abort record, the abort PIC_END, the memory of
       every acknowledged CTU, no bit-count error, and a following picture against the model.
       ``top_p/abort_lag_rc_10b_q30`` aborts a P picture while reference reads, write bursts and bit counts of
       finished CTUs are all outstanding, with counts lagging by up to six CTUs, requires late counts of the
       aborted picture after the abort, and turns rate control on in the next picture, whose QPs a late count
       booked against it would move (``top_p/abort_8b_q30`` in ``long_runs`` without the lag and rate control)
   * - A P picture at 1280x720 after a 1920x1080 picture reads a crop of the old reference, and a width of
       4096 overruns the line buffers.
     - Medium
     - A command with an invalid size, bit depth or QP is refused with PSLVERR. A P command runs as an I
       picture, with a status flag, when its size or bit depth changed or no valid reference exists. Rate
       control restarts from the slice QP at every picture.
     - ``top_regs/commands_s3`` checks every command rule at both boundaries, and ``top_regs/picture_s4`` a P
       command after reset carried out as I. ``top_p/geometry_8b_q30`` runs a P command after a size change and
       one after a bit-depth change, both carried out as I, then a P picture, and ``top_p/abort_lag_rc_10b_q30`` and
       ``top_p/reset_10b_q37`` a P command after an abort and after a reset, each compared with the model
   * - The 48-line last row of a 2160-line picture lands 136,500 cycles after row 32, while row 32 still needs
       about 174,000 cycles, so the last row's last syntax element leaves about 28,000 cycles late.
     - High: the latency target is missed on every 4K60 picture
     - Mode decision's budget scales with the CTU's valid 8x8 blocks and the other stages shrink with the CTU.
       The last row starts on the picture's last line.
     - ``top_stream/uhd_timing_48_8b_q30`` holds every row of two I pictures with a 48-line last row to
       (CTUs per row + 4) x 3,000 cycles on the 4K60 line timing (``uhd_timing_p_10b_q30``, the same with a P
       picture, is known failing on a jv_fme schedule figure of a 48-line CTU), and the long run
       ``uhd_3840x176_8b_q30`` does the same for a 3840-wide picture. At unit level the ``stream`` runs with 48-line
       last rows start the last row on the picture's last line
   * - SEARCH also reads the decimated window columns, so the four stages hold all nine column slots and each
       column is fetched only after RECON frees one. With 1.5 us of memory latency the pipeline falls below
       one CTU per 3,000 cycles while the busy-cycle assertions, which exclude AXI waits, still pass.
     - Medium: the CTU rate falls under long memory latency
     - Ten column slots, with SEARCH counted as a consumer.
     - Unit level: ``refc/period_576_s10`` runs four consumers of 3,000 cycles a CTU in pipeline order at 576
       cycles of read latency, and the largest grant wait once the pipeline is full is 2 cycles. Top level:
       ``top_p`` ``long_runs`` run ``lat576_8b_q30`` waits at most 1 cycle for a grant at 576 cycles of read
       latency once the pipeline is full, with a memory that accepts 64 outstanding reads. There every stage
       boundary takes a CTU every 2,874 to 2,878 cycles, as at the default latency (``period`` long runs
       ``lat576_8b_q30``, ``lat_default_8b_q30`` and ``pan_lat576_8b_q30``, run by ``make test-long``). The
       largest gap between two done records is 3,473 cycles, because RECON's busy count varies by CTU (README
       known issues). In ``make test`` the unit run above covers the latency and ``period/pan_640_8b_q30``
       the interval checks at the top level
   * - In DECIDE, engine A takes 16 residual samples a cycle, jv_fme reads every PU's luma and chroma, and the
       intra candidates need source neighbors, about 58,000 samples in 2,900 cycles through a 32-sample port.
     - Low: pass 2 is cut short on intra content
     - Source slots deliver 64 samples a read, and DECIDE splits the port between jv_fme and jv_md by a fixed
       alternating schedule.
     - Unit level: every ``md`` run compares the evaluations completed per pass with the model, at budgets
       1,728, 2,300 and 2,900. At the top level, every ``top_intra`` run compares MD_PASSES of the last CTU with
       the model
   * - Two 128-bit records carry a coefficient group's sixteen 16-bit levels exactly, so a record has no room
       for its type and the sink cannot parse the stream.
     - Low
     - ``tuser`` carries the record type. The worst case is about 1,700 beats per CTU.
     - Unit level: ``rec_syntax`` sends the 1,622 records of a noise CTU at QP 0 with every TU 4x4 in 1,628
       cycles, and ``rc`` checks every record by type through the packer. At the top level, the sink model parses
       every record of ``jv_frame`` by type, and ``top_intra/worst_noise_10b_qm12`` sends a noise CTU of 1,615
       records in 2,610 cycles with a ready sink
   * - Reference-row reports carry no picture index. A report for the picture being encoded (the next
       reference) or for an aborted picture is credited to the reference in use, so a window column can be
       fetched before its rows are written.
     - High: silent mismatch with every decoder
     - Each ``s_ref_*`` record carries the picture index and the row. Progress is kept separately for the
       reference and for the picture being encoded, and the reports of an aborted picture are dropped.
     - ``top_p/late_rows_10b_q22_three``: the filter-engine model follows every row report with one for the
       next picture index and reports 2,000 to 8,000 cycles late. ``top_p/abort_lag_rc_10b_q30`` aborts a P
       picture with reference reads in flight and then runs a P command as an I picture. Both compare every motion
       word, record and reconstruction with the model
   * - The stream build starts a row when its last luma line lands, while the CbCr line that follows it is
       still arriving, so LOAD can read chroma that has not been written.
     - High: wrong samples, and decisions depend on input timing
     - A row starts loading only when the CbCr line after its last luma line has been completely written. The
       picture's last row starts on the picture's last line.
     - Unit level: the ``stream`` run ``row_end_stall_s5`` stalls the source for 500 cycles before the CbCr line
       that ends each row and compares every slot with the model, and the proof and the checker show that LOAD
       reads only a complete half. At the top level, ``top_stream/row_end_stall_8b_q37`` stalls the source for
       2,000 cycles before each such line and compares every output with the model
   * - A low budget register, or a partial CTU whose scaled budget no longer covers the FME lead and the
       closing decision, stops mode decision inside pass 1, so some CUs have no evaluated option.
     - High: no defined decision for those CUs
     - Pass 1 and the closing decision always complete, and the budget check applies only to passes 2 and 3.
       The scaled budget keeps an unscaled allowance of 336 cycles, and the budget register's legal range is
       1,872 to 2,900 cycles.
     - Unit level: the ``md`` runs at budget 1,872 (``smooth10_qp51_s4``, ``noise8_qp0_s5``, and ``short_s11`` on
       a 136x72 picture whose last row and column are 8 samples high and wide) complete pass 1 and compare every
       decision and pass count with the model. At the top level, ``top_intra/budget1872_8b_q37`` encodes a
       192x120 picture, whose last CTU row is 56 lines high, at budget 1,872 and compares every output and
       MD_PASSES with the model
   * - With two above-line pairs, the last lines of row ``r + 2`` overwrite the pair of row ``r`` while row
       ``r + 1``, which needs it, is still loading from a back-to-back source.
     - High: wrong above neighbors in the stream build
     - The above-line buffer holds three luma and CbCr line pairs in a ring, and a pair is freed only when
       every CTU of the row below it has been loaded.
     - Unit level: ``sink_stall_s16`` and ``sink_stall_48_s17`` (as above), and ``make formal`` (``stream``)
       proves that no above-line pair is written while held. At the top level, ``top_stream`` runs
       ``back_to_back_10b_q22`` and ``sink_stall_10b_q30`` compare every output of ``jv_stream`` with the model
   * - Rate control uses whatever bit counts have arrived when it chooses a CTU's QP, so the latency of the
       CABAC engine changes the chosen QPs and no untimed model can predict the output.
     - Medium: the output cannot be checked against the model
     - The QP of CTU ``n`` depends on the input, the bit counts of CTUs up to exactly ``n - 8`` and mode
       decision's estimates up to ``n - 3``. The pipeline waits when either is late.
     - Unit level: ``rc_qp/latency_s2`` runs each picture under count latencies of 10 to 60 and 800 to 2,500
       cycles, and the QPs match each other and the model. ``rc_qp/late_count_s3`` holds one count back by
       4,000 cycles, so CTUs wait before SEARCH, and still matches the model. At the top level the sink returns
       each count after a random lag of up to three CTUs (six in ``top_p/abort_lag_rc_10b_q30``), and
       ``top_intra/rc_on_8b_q30``, ``top_p/refresh_rc_8b_q30`` and ``top_p/abort_lag_rc_10b_q30`` compare every
       record, and with it every QP, with the untimed model
   * - The window's bank phase lets port ``p`` read row ``k`` only where ``(k + win_phase) mod 4 = p``, so a
       port reading ascending rows one a cycle never meets its phase again, and 80 ascending rows take about
       240 cycles instead of 80.
     - High: the refinement and FME schedules fail, and units built to different readings do not connect
     - Bank ``b`` serves the port whose number is ``(b - win_phase) mod 4``, so ascending runs keep the phase.
     - ``refc`` runs read ascending runs under the rule, and the checkers of ``jv_refc``, ``jv_ime`` and
       ``jv_fme`` assert it. The same checkers are bound in the shared top-level build, so every ``top_p`` run
       reads the window under them
   * - ``jv_ipre`` reads block port 0 in cycles 1 to 64 after the SEARCH accept, and ``jv_ime`` was to read
       the decimated luma in cycles 64 to 67, so in cycle 64 one of the two reads is lost.
     - High: a wrong block without any error
     - ``jv_ime`` reads in cycles 65 to 68, with the accept as cycle 0.
     - ``ime`` runs check the read cycles against the SEARCH accept. At the top level the connection checker
       of ``jv_frame`` fails any cycle in which ``jv_ipre`` and the coarse search both read block port 0, in
       every ``top_intra`` and ``top_p`` run
   * - FME needs ``S + 8`` window rows for each PU of size ``S``, 1,640 rows for a full CTU, while window port 2
       gives one row a cycle and the schedule gives jv_fme 1,408 cycles.
     - High: DECIDE misses its schedule
     - Port 2 has a second lane on the bank phase that no other port uses, so DECIDE reads two rows a cycle.
       The predictions that mode decision asks of jv_fme need far more rows and get their own design with the
       inter candidates.
     - ``refc`` runs compare second-lane reads with the model, and ``fme`` runs read two rows a cycle under the
       checker's phase assertions and meet the jv_fme term of the schedule on full and cut CTUs, at every window
       phase in the ``*_grant*`` runs
   * - A decimated sample left of the picture is the decimation of luma column ``x = 0`` repeated, which
       differs from the nearest stored decimated sample (0 against 767 for a step between ``x = 0`` and
       ``x = 1``).
     - Medium: the coarse search differs from the model at the picture edges
     - The slots of a row's first and last column keep the decimated edge values of every decimated row.
     - ``refc/edges_10bit_s2`` and the other ``refc`` runs compare every decimated read with the model,
       columns outside the picture included
   * - The decimated source of a cut CTU arrives at cycle 69, so its 1,625-position coarse search ends past the
       1,625 + 64 cycles of its schedule, and REFINE loads 64 source blocks before its first position.
     - Low: the schedule figures are wrong, the 3,000-cycle bound still holds
     - The SEARCH figure has a coarse term of 1,625 + 69 cycles, and REFINE's is ``64 + 578 * ceil(h / 16)``.
     - ``ime`` runs report both stages' busy cycles for full and cut CTUs against the figures
   * - A picture 72 samples wide reads its last column's 8 samples as a whole 32-byte beat a row, so a
       72x2160 picture at 8 bits reads 3.40 times its reference, against the 2.6 target.
     - Low to medium: the read target is missed for widths whose last CTU column is narrow
     - None in the design, because a column's rows are fetched at different times and a beat is the smallest
       transfer. The target holds for the sizes the requirements name, and the miss is a known issue.
     - The reference model's read-ratio test measures 3840x2160 and 1920x1080, and ``refc`` compares the
       requested bytes with the model on every run
   * - The worst prediction request mix of a full CTU (three merge scores for each of the 85 CUs, then one pass 1
       and one pass 2 sample request per CU) on the three window lanes that jv_fme leaves the prediction
       service, with two result slots, takes 3,058 cycles from the first request to the last result, more than
       DECIDE's 2,900-cycle budget before the lead and the closing decision are counted.
     - High: inter candidates of the last CUs are never evaluated, or DECIDE overruns its budget on inter
       content
     - The service reads on lanes 1, 3 and 5, and on all six lanes from jv_fme's done until DECIDE ends the CTU.
       DECIDE holds window port 2 until the service is idle, and the service keeps three result buffers behind
       its two slots.
     - ``pred/mix_share_s22`` (2,600 cycles with the lanes lent from 1,430 cycles), ``pred/share8_s20`` and
       ``pred/share10_s21`` (results over lent lanes compared with the model, with an abort), and the DECIDE
       checker ``jv_decide_chk`` bound in every top-level run, which asserts that jv_fme and the service never
       read one lane in the same cycle
   * - Mode decision's time counter models engine A only, but inter evaluations wait on the prediction
       service for their samples, after up to 255 merge score requests of a full CTU. On a panned P picture
       DECIDE took 2,994 busy cycles against its bound of 2,962, and jv_md 3,021, past the 3,000-cycle bound.
     - High: the stage bound fails on inter content
     - The counter charges every pass 1 evaluation of a CTU with motion, and every inter pass 3 evaluation, a
       fixed prediction fetch by CU size from the service's figures, raised for 8x8 and 16x16 CUs so that it
       also covers the merge scores of the service's worst request mix. The effective budget of such a CTU is
       at least the allowance plus its pass 1 charges, so pass 1 still always fits.
     - ``md`` runs ``p_*`` (panned, random and noise references, budgets 1,872 to 2,900, cut CTUs, refresh),
       which hold DECIDE within its bound with a service model at jv_pred's figures, and every P-picture run of
       ``top_p``, ``period`` and ``top_stream`` with the real service, including the worst mix in
       ``top_p/worst_mix_*``. ``md/p_qp10_s26`` runs the service at twice
       its figures and still fails (a known issue)
