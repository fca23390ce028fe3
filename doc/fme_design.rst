Design of jv_fme
================

``jv_fme`` is the fractional motion refinement of the DECIDE stage. For every PU of the DECIDE CTU that has an
integer vector, it evaluates the center and the eight half-sample positions, then the eight quarter-sample
positions around the best of them, and writes the winning vector with its SATD into a result store that
``jv_md`` reads. The arithmetic is that of the encoding specification, sections "Fractional refinement",
"Allowed vectors", "Search predictor" and "Cost measures", and the words are those of the microarchitecture
specification, section "Motion search results".

The unit is built around one datapath that scores one position of one 16x16 group a cycle: four 8x8 luma
interpolations (256 samples), four residuals and four 8x8 Hadamard transforms. The reference comes from
window lanes 0, 2 and 4 into a local footprint buffer, two row-pair words a cycle, while the datapath works on
the unit fetched before.

The predictions that mode decision asks of ``jv_fme`` (microarchitecture specification, section "Predictions
for mode decision") are not built yet. The 4-tap chroma interpolation that they will use exists as
``jv_fme_chroma`` and is tested on its own.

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
     - 1, 1
     - Clock and synchronous active-low reset
   * - ``aborting``, ``idle``
     - in, out
     - 1, 1
     - Abort level from ``jv_ctl``, and no CTU running
   * - ``pic_inter``, ``pic_ten_bit``, ``pic_refresh``, ``pic_refresh_column``
     - in
     - 1, 1, 1, 6
     - Picture parameters: P picture, bit depth, column refresh on and its first column ``R0``
   * - ``in_valid``, ``in_ready``, ``in_desc``, ``in_src_slot``, ``in_imv_slot``
     - in, out, in, in, in
     - 1, 1, 64, 3, 1
     - The DECIDE CTU with its source and integer-motion slots
   * - ``imv_rd_en``, ``imv_rd_slot``, ``imv_rd_pu``, ``imv_rd_data``
     - out, out, out, in
     - 1, 1, 7, 39
     - Integer-motion words, data two cycles after the request
   * - ``fme_rd_grant``
     - in
     - 1
     - Cycles in which block port 2 belongs to ``jv_fme``
   * - ``rd_en``, ``rd_slot``, ``rd_plane``, ``rd_block_x``, ``rd_block_y``, ``rd_data``
     - out, out, out, out, out, in
     - 1, 3, 2, 3, 3, 640
     - Block read port 2 of ``jv_src``, data two cycles after the request
   * - ``win_req``, ``win_req_col``, ``win_req_row``, ``win_grant``, ``win_free``
     - out, out, out, in, out
     - 1, 6, 6, 1, 1
     - CTU handshake of window port 2
   * - ``win_lane_rd_en``, ``win_lane_rd_plane``, ``win_lane_rd_x``, ``win_lane_rd_word``,
       ``win_lane_rd_data``
     - out, out, out, out, in
     - 1, 1, 10, 7, 1440 per lane, three lanes
     - Reads of window lanes 0, 2 and 4 as lanes 0 to 2, data two cycles after the request
   * - ``win_phase``
     - in
     - 3
     - Bank phase of the window
   * - ``fmv_rd_en``, ``fmv_rd_pu``, ``fmv_rd_data``
     - in, in, out
     - 1, 7, 49
     - Fractional-motion word of a PU, two cycles after the request
   * - ``fmv_count``
     - out
     - 7
     - PUs finished for the CTU, in post-order
   * - ``done``
     - out
     - 1
     - Pulse at the end of every CTU
   * - ``stat_valid``, ``stat_cycles``
     - out
     - 1, 16
     - Busy cycles of the CTU just finished

A CTU is accepted only while the unit is idle. In a P picture the unit then requests the CTU's window and
waits for the grant, and it frees the window when the CTU is done. In an I picture it uses no window. An
intra-only CTU (``JV_DESC_INTRA``, or any CTU of an I picture) does no work beyond the window handshake:
``done`` follows the grant, ``fmv_count`` reads 85 and every word reads zero. The result store holds one CTU, so you must not offer the
next CTU before mode decision has read the words it needs. ``jv_fme`` only reads the integer-motion slot, and the DECIDE
stage frees it with ``imv_release`` when mode decision is done with it.

Work units and order
--------------------

The CTU is worked through in units that follow the post-order of mode decision:

.. list-table::
   :header-rows: 1

   * - Unit
     - PUs
     - Footprint
     - Groups per position
   * - 8x8
     - the four 8x8 PUs of a 16x16 group, one per lane
     - four of 16x16
     - 1
   * - 16x16
     - one 16x16 PU
     - 24x24
     - 1
   * - 32x32
     - one 32x32 PU
     - 40x40
     - 4
   * - 64x64
     - the 64x64 PU
     - 72x72
     - 16

Each 16x16 group gives an 8x8 unit and a 16x16 unit, each quadrant ends with its 32x32 unit, and the 64x64 unit
comes last, 37 units in all. A unit whose PUs have no vector, which includes every PU outside the picture,
costs no fetch and no result write. The sequencer counts a run of such units into one marker that carries the
number of their PUs, keeps its place in post-order and passes the datapath in one cycle, and the result writer
only counts those PUs. Every PU index is counted, in post-order, so ``fmv_count`` ends at 85. The writer keeps a
written flag per PU, cleared at the accept, and a read of a word not written for the CTU returns zero.

At the start of a CTU the sequencer reads the integer-motion words on ``imv_rd_*``, one a cycle: word 85
(``c2``, giving ``pmv = 4 * c2``), then the PUs in post-order, so that each unit's words arrive just before
its turn. A unit waits only until its own words have arrived. A quadrant or a 16x16 group that lies wholly
outside the picture is passed over in one cycle, and its PUs take part in no unit. The source copy reads the
CTU's 64 luma blocks on block port 2 in the granted cycles, group by group in z-order, into a local copy of
four single-port banks, and passes over the groups that lie outside the picture. ``fme_rd_grant`` is high in
the odd cycles counted from the accept, and the copy reads in every granted cycle. A single-visit unit is
loaded once its own group is copied, and the load waits a cycle when a copied block is written in the cycle
of its source read, because the banks are single-port. A 32x32 or 64x64 unit starts after the whole copy.

Reference fetch and the footprint buffer
----------------------------------------

Every position of a PU lies within three quarter samples of ``mv0 = 4 * v``, so the 8-tap filter reads only
samples from ``v - 4`` to ``v + S + 3`` around the PU, a square of ``S + 8`` samples. The fetch reads this
footprint once per PU, two window words a cycle, and shifts the 72 samples starting at its left edge out of
each 192-sample row (by eight samples, then by one, in two stages).

The footprint buffer is a ring of 27 blocks of eight rows, row ``k`` of a block in bank ``k``, with each of
the eight banks a ``jv_ram_1r1w`` of 27 words of 720 bits, so the fetch writes while the evaluation loads.
The sequencer gives each unit consecutive blocks when it takes the unit for the fetch: two for each 8x8 PU
with a vector, 3, 5 and 9 for the 16x16, 32x32 and 64x64 PUs. A unit takes the fetch only when its blocks are
free and the queue of eight units has room, and its blocks are free again once its last block is loaded. The
queue holds the units in post-order from the take. The fetch reports a unit three cycles after its last read,
and a load that starts on the report reads the buffer in the cycle after the unit's last rows are written.
The load of an 8x8 unit reads the two blocks of each PU in turn, so the blocks of its last PU come last. An 8x8
unit of two PUs is therefore reported one cycle after its last read, one of three PUs at its last read, and
one of four PUs two cycles after its last footprint starts, because an 8x8 footprint takes at most six cycles.
The checker holds that bound. Markers are complete as they enter.

A read names the footprint's left sample ``x0 - 64 * n`` and one row-pair word, and the lane returns the 72
samples from ``x0`` of both rows. A footprint of ``S + 8`` rows from window row ``k0`` takes the words
``floor(k0 / 2)`` upward, ``N = (S + 8) / 2`` of them, one more when ``k0`` is odd. A word outside words 0 to
82 takes its turn but is not read, and a footprint row outside the footprint is not written. Such rows belong
only to positions outside the search range, which are never allowed.

Under the phase rule, window lane ``l`` may read word ``w`` only when ``(w - win_phase) mod 8 = l + 2``. The
fetch keeps a mask of the footprint's unread words. In every cycle it finds, for each of lanes 0, 2 and 4,
the lowest unread word that the lane may read, and reads on lane 2 and one neighbor, the neighbor pair that
reads more words. On a tie, a single-visit unit reads on lane 0, whose word next comes around in four cycles,
and a 32x32 or 64x64 unit takes the pair with the lower word. Lanes 0 and 4 never read together, because
their words are four apart and their rows would fall in the same banks. The two words of a cycle are two apart
modulo 8, so their four rows go to four different banks. The fetch needs no phase to start. Worked through for
each of the eight phases, the rule reads a footprint of ``N`` words in at most ``N / 2 + 2`` cycles:

.. list-table::
   :header-rows: 1

   * - PU
     - Words
     - Cycles, at most
     - Cycles, mean over the eight phases
   * - 8x8
     - 8 or 9
     - 4 or 6
     - 4.0 or 5.5
   * - 16x16
     - 12 or 13
     - 6 or 8
     - 6.0 or 7.5
   * - 32x32
     - 20 or 21
     - 10 or 12
     - 10.0 or 11.5
   * - 64x64
     - 36 or 37
     - 18 or 20
     - 18.0 or 19.5

Lanes 1, 3 and 5 are left to the prediction service.

Feeding the datapath
--------------------

The datapath has four lanes, each an 8x8 luma interpolation followed by an 8x8 SATD. A lane works from a tile
of 16x16 reference samples. The window of a position is the 15x15 part of the tile at offset ``(ox, oy)``,
``ox = 0`` for a horizontal step ``dx < 0`` and 1 otherwise, with fraction ``dx & 3`` (and likewise
vertically), so all 17 positions of a PU use the same tile.

For the 8x8 unit, lane ``q`` holds PU ``q``'s own footprint, loaded from the buffer in two reads of eight
rows for each PU with a vector. For the larger units a visit covers one 16x16 group of the PU. Its 24x24 part
of the footprint comes in three reads of eight rows, and the four lanes take the overlapping 16x16 quadrants
of it. The four source blocks of the group come from the source copy.

The lanes read one of three tile sets, each with the source of its group. A loader takes the 8x8 and 16x16
units from the queue in order into a free set, where the unit stays for both of its passes, and a set is
free again four cycles after its last quarter position, once that position has read its source. A 32x32 or
64x64 unit waits until no single-visit unit is loaded or waiting, then takes sets 0 and 1 in turn: the first
visit is loaded before its positions start (four cycles), and during every visit the tiles of the next visit,
or of the first quarter visit, are loaded into the other set, so the visits follow each other without a gap.
The next visit's source is read at the sixth position of the current visit, not with its tiles. The buffer it
overwrites belonged to the visit before, whose last positions reach the residual six cycles after their issue,
and an earlier read would change their source.

Interpolation is a separable pipeline. The horizontal stage filters 15 rows of 8 samples and shifts by
``BitDepth - 8``, which keeps the intermediate within 16 bits. The vertical stage filters 8 rows and shifts by
6. A fraction of 0 uses the unit tap (64 at the center), which gives the standard's results for the full,
horizontal and vertical cases from the same stages. Every tap is a choice among the four coefficients of its
position, each formed by shifts and adds (``jv_fme_filter``), so the lanes contain no multiplier. The default weighted prediction then rounds by
``14 - BitDepth`` and clips. Each stage is split into two register stages of four taps, and the SATD takes
six more, twelve cycles from issue to SATD8.

Positions and decision
----------------------

A unit runs its half pass over all its visits (positions ``mv0`` and ``mv0 + 2 * O``), waits for the half
decision, then runs its quarter pass (``h + O``). The half decision of a position issued in cycle ``t`` is
known in cycle ``t + 17``, so single-visit units overlap: the half pass of the next unit runs between the half
and the quarter pass of a unit, in the order ``h1 h2 q1 h3 q2 h4 q3 ...``. The decision stage keeps two
decision states, one for each of two units in flight, and every position carries its state. A quarter pass
starts when its unit's half decision is known and either the next unit has run its half pass or no unit is
loaded. Markers wait in the same list in post-order and issue as soon as they are the oldest. The 32x32 and
64x64 units run alone and wait for their own half decision.

For the 32x32 and 64x64 units the four lanes' SATD8 are added into one of nine per-position sums across the
visits of a pass, and the position is decided when its last visit arrives. The 8x8 unit keeps one decision
per lane. The rate term ``rnd(lambda_satd, R_mv(mv - pmv))`` and the allowed test (search range and, in clean
CTUs, the clean-area limits for ``Xc = 64 * R0``) are computed at issue and travel with the position. The
center takes the first place unconditionally, and a later allowed position replaces the best only with a
strictly lower cost. The quarter pass starts from ``h`` and its cost. The words of a unit go to the result
writer, which stores one word a cycle and counts ``fmv_count``. The counts of markers that arrive while words
are still being stored wait until those words are stored.

Busy cycles
-----------

``jv_busy`` counts from the accept to ``done`` without the wait for the window grant. The checker holds every
count to the jv_fme term of DECIDE's schedule, ``22 * (g + n16 + 4 * n32 + 16 * n64)`` plus 64 cycles of fill
and drain, and to 64 for an intra-only CTU. Measured by ``make test T=fme`` (the run in parentheses), with
every PU inside the picture holding a vector:

.. list-table::
   :header-rows: 1

   * - CTU
     - Measured
     - Figure of the schedule table, plus 64
   * - Full (``noise8_s1``)
     - 1,350
     - 1,472
   * - 56 lines (``pan_bl_s5``)
     - 781
     - 856
   * - 48 lines (``cut48_s15``)
     - 706
     - 768
   * - 8 samples wide, 64 or 56 lines (``pan_br_s6``)
     - 136
     - 152
   * - 56 samples wide, 40 lines (``wide56x40_s22``, ``wide56x40_grant1_s141``)
     - 498, 502
     - 548
   * - 24 samples wide, 24 lines (``square24_s21``, ``square24_grant7_s123``)
     - 162, 164
     - 174
   * - 40 samples wide, 64 lines (``narrow40_s16``)
     - 642
     - 680
   * - 40 samples wide, 48 lines (``narrow40x48_s20``, ``narrow40x48_grant4_s128``)
     - 459, 458
     - 482
   * - 64 samples wide, 24 lines (``short24_s17``)
     - 287
     - 328
   * - 24 samples wide, 32 lines (``small24_s18``, ``small24_grant0_s108``)
     - 183, 184
     - 196
   * - 16 by 16 samples (``tiny16_s19`` and the four ``tiny16_grant`` runs)
     - 98 to 104
     - 108

The counts do not depend on the sample values. They depend on which PUs have a vector, on the rows where the
footprints start (an odd row adds a word) and on the window phase at each read. The fetch of a 16x16 group
(four 8x8 footprints of 4 to 6 cycles and a 16x16 footprint of 6 to 8) takes no longer than the 34 cycles of
its positions, so the fetch keeps up after the first unit and gets ahead while a 32x32 or 64x64 unit is
evaluated. A CTU starts its first position once the first unit's words, fetch and load are done, and ends
about 20 cycles after its last position (the datapath, the decision and the result words).

The smallest CTUs have the least margin, because their figure leaves little beyond the 64 cycles of fill and
drain, and the half-decision wait of the last unit has no other unit to overlap with. Their counts move with
the window phase and the footprint rows, by six cycles for the 16x16 CTU.

Chroma interpolation
--------------------

``jv_fme_chroma`` computes the 8x8 chroma prediction of one plane from an 11x11 window that starts one sample
left of and above the block, with eighth-sample fractions. It is the 4-tap filter of H.265 clause
8.5.3.3.3.3 with the same separable structure, shifts and weighted rounding as the luma lanes, and delivers
the prediction five cycles after its inputs. Each of the 88 horizontal and 64 vertical outputs is one
``jv_fme_chroma_filter``, the sum of four sample and tap products, so that synthesis maps the filter once
per pass.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Structure
     - Words x bits
     - Bits
     - Built from
     - Access a cycle
   * - Footprint buffer (``jv_fme_fetch``, ``g_bank[*].u_rows``)
     - 8 banks of 27 x 720
     - 155,520
     - ``jv_ram_1r1w``, 16 ``fakeregfile_32x46`` macros a bank, 128 in all
     - One write in each of up to four banks at its own address, one read of all eight at a shared address
   * - Source copy (``jv_fme_src``, ``g_bank[*].u_blocks``)
     - 4 banks of 16 x 640
     - 40,960
     - ``jv_ram_sp``, 3 ``fakeram7_64x256`` macros a bank, 12 in all
     - One read or one write in each bank
   * - Lane tiles (``jv_fme_eval``, ``g_tile[*].g_row[*].row_reg``)
     - 3 sets x 4 lanes x 16 rows of 160
     - 30,720
     - Flops, because each lane's interpolation reads its whole tile of 16 rows every cycle
     - Up to eight rows of 160 bits written, one from each footprint bank, and 4 whole tiles read (10,240 bits)
   * - Source of the three sets (``jv_fme_eval``, ``source_reg``)
     - 3 x 2,560
     - 7,680
     - Flops, with no reason in its access
     - One set written whole, one set read whole
   * - Result store (``jv_fme``, ``u_store``)
     - 85 x 49
     - 4,165
     - ``jv_ram_1r1w``, 1 ``fakeregfile_128x64`` macro
     - One write and one read
   * - Integer vectors and ``c2`` (``jv_fme_seq``, ``vector_mem``)
     - 85 x 17 and 16
     - 1,461
     - Flops, below 4,096 bits
     - One write, up to four reads
   * - Queue of units (``jv_fme_seq``, ``entry_mem``)
     - 8 x 110
     - 880
     - Flops, below 4,096 bits
     - One write and one read
   * - Unit records of the three sets (``jv_fme_eval``, ``record_reg``)
     - 3 x 110
     - 330
     - Flops, below 4,096 bits
     - One write, three reads

The source of the three sets keeps more than 4,096 bits in flops without a reason in its access. It is written
whole from the source copy and read whole, one set a cycle, which one ``jv_ram_1r1w`` of 3 x 2,560 bits gives.
The wrapper would build it from 56 ``fakeregfile_32x46`` macros, each using 3 of its 32 rows, and the set is
known 12 cycles before its read, so the read can be issued a cycle early. It is listed among the known issues.
The pipeline registers of the interpolation and SATD lanes are not listed.

Every select of a wide register uses a constant index or a case over a small index, because a variable
part-select of a packed vector becomes a barrel shifter as wide as the vector in synthesis. The integer
vectors and the queue are arrays, which synthesis maps to flops with one read multiplexer per port.

Abort and reset
---------------

While ``aborting`` is high the unit drops its CTU, its queues and the positions in flight, does not accept a
CTU and reports ``idle`` from the next cycle. ``jv_refc`` drops the window grant itself, so no ``win_free`` is
sent for the dropped CTU. After reset the unit accepts a CTU in the first cycle, and ``in_ready`` is low while
reset is asserted.

Verification
------------

The testbench ``dv/tests/fme`` drives ``jv_fme`` with behavioral models of block port 2 (grant in the odd
cycles from the accept), window lanes 0, 2 and 4 (phase from reset, padded reference, data two
cycles after the read, unknown data and an error for a word read outside its phase) and the
integer-motion words, all from files that ``gen.py`` writes with the reference model's ``picture_motion``. It
reads every word of every CTU through ``fmv_rd_*`` and compares it with the model's ``fme()``. It also feeds
``jv_fme_chroma`` 64 windows of the reference per run and compares with the model's ``chroma_pred()``. The
checker ``jv_fme_chk`` holds the phase rule of the three lanes, the window word and sample range, reads only
while granted, the six-cycle bound of the last footprint of a four-PU 8x8 unit, source reads only in granted
cycles, the count order, quiet outputs in reset, the 3,000-cycle bound and the schedule figure of each CTU.

.. list-table::
   :header-rows: 1

   * - Runs
     - Cases
   * - ``noise8_s1``, ``noise10_s2``
     - Noise moved by a few samples, 8 and 10 bits, QP near 30 and near -8
   * - ``pan_tl_s3``, ``pan_tr_s4``, ``pan_bl_s5``, ``pan_br_s6``
     - A texture moved by about 24 by 10 samples plus a fraction toward each corner, so that the corner CTUs
       predict from the padded area, with widths of 200 and heights of 120 (cut CTUs) and QP 51
   * - ``clean_s7``, ``clean10_s8``
     - Refresh on, clean CTUs next to the refresh column, intra-only CTUs
   * - ``abort_s9``, ``reset_s10``
     - Abort or reset in mid-CTU, then the same CTU again from the first cycle after it
   * - ``reset_pulse_s14``
     - Three one-cycle resets, each in the cycle in which a PU's last quarter position enters the decision
   * - ``range_s12``, ``range_tl_s13``
     - Motion of about 126 by 46 samples, so that vectors reach the limits of the search range and footprints
       the top and bottom window rows
   * - ``intra_picture_s11``
     - An I picture: no window use, zero words
   * - ``cut48_s15``
     - Noise at 10 bits with a last row of 48 lines, as in a 2160-line picture
   * - ``wide56x40_s22``, ``square24_s21``
     - Single cut CTUs of 56 by 40 and 24 by 24 samples
   * - ``narrow40_s16``, ``narrow40x48_s20``, ``short24_s17``, ``small24_s18``, ``tiny16_s19``
     - Narrow and short CTUs (40 by 64, 40 by 48, 64 by 24, 24 by 32, 16 by 16)
   * - ``tiny16_grant0_s100``, ``tiny16_grant1_s101``, ``tiny16_grant4_s104``, ``tiny16_grant7_s107``,
       ``small24_grant0_s108``, ``square24_grant7_s123``, ``narrow40x48_grant4_s128``,
       ``wide56x40_grant1_s141``
     - The same cut CTUs with the window grant 0 to 7 cycles after the request, so that their reads start at
       other window phases
