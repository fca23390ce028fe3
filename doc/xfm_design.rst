Design of jv_xfm and jv_tpm
===========================

``jv_xfm`` is one 1D transform datapath (``jv_xfm_core``), one transpose memory (``jv_tpm``) and a small
controller that alternates the first pass of one block with the second pass of another. Engine B adds a direct
path that transposes an 8x8 block in registers, which shortens the chain of intra 8x8 TUs in RECON. The
datapath is the factored DCT of the reference article "Video codec chip design principles, part 07: the
reconstruction loop", section "VLSI implementation: transform", and the memory is the diagonally mapped
single-port SRAM of its section "VLSI implementation: transpose memory", extended to 16x16, 8x8 and the 4x4
pair. The engine computes the arithmetic and the beat format of the transform and quantization path
specification exactly.

Datapath
--------

Factored transform
~~~~~~~~~~~~~~~~~~

The N-point DCT matrix factors into four matrix-vector blocks:

.. code-block:: none

   T_N = P_N * diag(T_N/2, R_N/2) * B_N

``B_N`` is the input butterfly (sums ``x[i] + x[N-1-i]`` and differences ``x[i] - x[N-1-i]``), ``T_N/2`` is
applied to the sums and recursively ends in ``A_2 = [64 64; 64 -64]``, ``R_N/2`` multiplies the differences by
the odd rows ``R[n][i] = T_N[2n+1][i]``, and ``P_N`` interleaves the even and odd outputs.

``B_N``, ``A_2`` and every ``R_N/2`` of the standard's matrix are symmetric, so the transpose is the same
blocks in reverse order:

.. code-block:: none

   T_N^T = B_N * diag(T_N/2^T, R_N/2) * P_N^T

The inverse therefore uses the same A and R blocks, which hold all the multipliers. The butterflies are
adders only. They appear twice, split before the multipliers for the forward direction and merged after them
for the inverse, because a forward beat and an inverse beat can follow each other in consecutive cycles.

The 4-point DST has no butterfly form. Its matrix ``D`` satisfies ``D^T[r][j] = D[s(r)][s(j)]`` with
``s = (0, 3, 1, 2)``, so one DST block serves both directions: the inverse reorders its inputs and outputs by
``s``.

Block lanes
~~~~~~~~~~~

Every block owns a fixed set of the 32 lanes. At each size a lane belongs to exactly one block in use, so
the same hardware carries one 32-point vector, two 16-point, four 8-point or eight 4-point vectors.

.. list-table:: Blocks and their lanes
   :header-rows: 1

   * - Block
     - Instances
     - Lanes
     - In use at size
   * - ``A_2`` (``jv_xfm_a``)
     - 8
     - 4e, 4e+1
     - every size, for the vectors of the beat
   * - ``R_2`` (``jv_xfm_r2``), constants 83, 36
     - 8
     - 4e+2, 4e+3
     - every size
   * - ``R_4`` (``jv_xfm_r``), constants 89, 75, 50, 18
     - 4
     - 8q+4 to 8q+7
     - 8, 16, 32
   * - ``R_8`` (``jv_xfm_r``), constants 90, 87, 80, 70, 57, 43, 25, 9
     - 2
     - 16h+8 to 16h+15
     - 16, 32
   * - ``R_16`` (``jv_xfm_r``), 15 distinct constants from 90 to 4
     - 1
     - 16 to 31
     - 32
   * - DST (``jv_xfm_dst``), constants 29, 55, 74, 84
     - 8
     - 4e to 4e+3
     - 4 with ``s_dst``

The forward butterflies leave the sums in the low half of each vector and the differences in the high half,
which is where the blocks read them. ``jv_xfm_p`` holds the two orders between natural coefficient order and
block lanes. Coefficient ``k`` of an N-point vector comes from lane ``N/2 + (k-1)/2`` when ``k`` is odd, and
otherwise from the lane of coefficient ``k/2`` of the ``N/2``-point vector.

Multiplierless constants
~~~~~~~~~~~~~~~~~~~~~~~~

Stage 2 forms ``3x``, ``5x`` and ``9x`` of every lane once. Every constant of the R and DST blocks is then one
addition or subtraction of two shifted terms from ``x``, ``3x``, ``5x`` and ``9x`` (for example
``85x = (5x << 4) + 5x`` and ``87x = (3x << 5) - 9x``), and ``R_2`` builds ``83x`` and ``36x`` from its own
``80x``, ``3x`` and ``9x``. There is no multiplier. Each R output sums its terms in a balanced tree whose
nodes add or subtract according to the signs of the matrix, so no term is negated.

Pipeline
~~~~~~~~

The datapath takes a beat in every cycle and returns it 7 cycles later, with at most two adder levels per
stage.

.. list-table:: Pipeline stages of ``jv_xfm_core``
   :header-rows: 1

   * - Register
     - Forward DCT
     - Inverse DCT
     - DST
   * - Stage 0
     - Input beat
     - Input beat
     - Input beat
   * - Stage 1
     - ``B_32``, ``B_16``
     - Coefficients to block lanes (``P^T``)
     - Inverse: inputs in order ``s``
   * - Stage 2
     - ``B_8``, ``B_4``; ``3x``, ``5x``, ``9x``
     - ``3x``, ``5x``, ``9x``
     - ``3x``, ``5x``, ``9x``
   * - Stage 3
     - Products and first tree level; ``A_2`` sums
     - Same, and the rounding offset on the ``A_2`` outputs
     - Products and first tree level
   * - Stage 4
     - R trees
     - R trees, merging ``B_4``
     - Second tree level
   * - Stage 5
     - Last ``R_16`` level, coefficient order ``P``
     - Last ``R_16`` level, merging ``B_8`` and ``B_16``
     - Inverse: outputs in order ``s``
   * - Stage 6
     - Rounding offset, shift, Clip16
     - Merging ``B_32``, shift, Clip16
     - Rounding offset, shift, Clip16

Every inverse output contains exactly one ``A_2`` output with weight one, so stage 3 adds the rounding offset
divided by 64 to both ``A_2`` sums and stage 6 needs only one adder level. The forward rounding is added in
stage 6, where the forward direction has no butterfly. The datapath is exact for any 16-bit input: no sum
exceeds ``2048 * 32768`` (the largest absolute row sum of ``T_32`` times the largest input) plus the rounding
offset, so intermediate values use 28 bits.

Transpose memory
----------------

``jv_tpm`` has 32 banks, one per lane, each a 64 x 16 ``jv_ram_sp``. The 64 rows form one ring. Every beat
that the first pass writes takes the next row in all 32 banks, whatever the block size, so the ring packs
blocks of any size back to back. A block of ``n`` beats (32, 8, 2 or 1) occupies rows ``base`` to
``base + n - 1``, modulo 64.

Mapping
~~~~~~~

With ``p = 32 / N`` vectors per beat, element ``(v, k)`` of the first-pass result (vector ``v``, point ``k``) is
written in beat ``v / p`` at lane ``(v % p) * N + k``. The write rotates every N-lane group of the beat by
``p`` times the beat index, so the element lands in the bank below. A read of transposed beat ``b`` fetches
one element per bank at the row below, rotates every group back by ``p * b`` and reorders the lanes so that
lane ``j * N + v`` holds element ``(v, p * b + j)``.

.. list-table:: Bank and row of element (v, k), and the row that bank c reads for transposed beat b
   :header-rows: 1

   * - Size
     - Bank of (v, k)
     - Row of (v, k)
     - Row read by bank c
   * - 32x32
     - ``(k + v) % 32``
     - ``base + v``
     - ``base + (c - b) % 32``
   * - 16x16
     - ``16 * (v % 2) + (k + 2 * (v / 2)) % 16``
     - ``base + v / 2``
     - ``base + ((c % 16) / 2 - b) % 8``
   * - 8x8
     - ``8 * (v % 4) + (k + 4 * (v / 4)) % 8``
     - ``base + v / 4``
     - ``base + ((c % 8) / 4 - b) % 2``
   * - 4x4 pair, block h
     - ``16 * h + 4 * v + k``
     - ``base``
     - ``base``

32x32 blocks use the diagonal map of the article. 16x16 and 8x8 blocks use the first 8 and 2 rows of their
region in every bank, and the 4x4 pair uses one row. The rotation is a permutation of each group, so a row
write touches every bank once. The elements of one transposed beat are ``p`` columns of ``N`` points each,
and their banks ``N * (v % p) + (w + p * (v / p)) % N`` differ for every pair, so a column read also touches
every bank once. No access of any size ever meets another in a bank.

.. list-table:: Ports of ``jv_tpm``
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock; no bank is accessed while ``rst_n`` is low
   * - ``wr_en``
     - in
     - 1
     - Write one row beat
   * - ``wr_size``, ``wr_beat``, ``wr_row``
     - in
     - 2, 5, 6
     - Block size, beat index inside the block, ring row of the beat
   * - ``wr_data``
     - in
     - 512
     - First-pass vectors in beat format
   * - ``rd_en``
     - in
     - 1
     - Read one transposed beat. Never with ``wr_en`` in the same cycle
   * - ``rd_size``, ``rd_beat``, ``rd_base``
     - in
     - 2, 5, 6
     - Block size, transposed beat index, first ring row of the block
   * - ``rd_data``
     - out
     - 512
     - Transposed vectors in beat format, the cycle after ``rd_en``

Schedule
--------

A phase register alternates two kinds of cycle. In an input cycle ``s_ready`` is high, the datapath takes the
input beat, and the memory reads one transposed beat. In the other cycle the datapath takes the beat read in
the cycle before, and the memory writes the first-pass result that leaves the datapath then. Row results
leave the datapath in the other cycles and column results in input cycles, so ``m_valid`` is never high in two
consecutive cycles and the single-port banks never see a read and a write together.

A block joins a 32-entry queue when its last row is written. The memory reads the queue head in the next input
cycle and its beats back to back after that, so column passes run in block order without gaps.
``s_ready`` depends only on the phase register. It never waits for buffer space, because the ring and the
queue are large enough for any mix:

* A block's column pass ends at most 70 cycles after its last input beat, since every pass ahead of it started
  no later than its own earliest start. The beat that reuses one of its rows is accepted at least
  ``2 * (64 - 31)`` cycles after that last beat and writes 7 cycles later, after the last read. 63 rows would
  suffice.
* When a block is queued, at most 32 column beats remain to be read, its own included, and every queued block
  has at least one, so 32 entries suffice. A 32x32 block followed by 4x4 pairs at full rate fills the queue.

Direct 8x8 path
~~~~~~~~~~~~~~~

With the parameter ``DIRECT_8X8`` set, as in engine B, an 8x8 block whose first beat arrives while no block of
the ring path is in flight skips the transpose memory. A ring-path block is in flight from its first input beat
until its last column beat enters the datapath. Such an 8x8 block is called direct, and it runs as follows:

#. Its two row beats may enter in any two cycles, back to back when the caller has them. The phase register
   restarts at its first beat.
#. Its first row result waits in a 512-bit register. In the cycle in which the second row result leaves the
   datapath, both transposed beats are formed by wiring, the first enters the datapath at once and the second
   is held in a second register.
#. The second column beat follows two cycles later for a forward block, because the quantizer takes a beat
   every second cycle, and one cycle later for an inverse block.

A direct block uses no ring row and no queue entry. Its column beats take datapath cycles that would otherwise
take an input beat, so ``s_ready`` is low in those cycles. It is also low in the two cycles after the last beat
of a forward direct block. The next block then ends at least four cycles after it, so its first column beat
cannot meet the direct block's second one and its forward results never follow the direct block's last one in
the next cycle. After an inverse direct block no such gap is needed, and its results may leave back to back
with those of the next block.

Several direct blocks can be in flight, each with its column beats at fixed times, and the two registers are
always free again before the next direct block needs them. Blocks still leave in order: a direct block starts
only when every earlier ring-path block has sent its last column beat into the datapath, and every later block
sends its column beats after the direct block's. A beat read from the memory never meets a direct column beat,
because the first column beat of a ring block behind a direct block enters the datapath at least 10 cycles
after the direct block's last input beat, after both of its column beats.

``s_ready`` is still a function of the engine's state alone. Outside a direct column beat and the two closed
cycles, it is high in a row cycle, in any cycle that starts a block while no ring-path block is in flight, and
in any cycle between the two beats of a direct block. The engine tells a direct block from its first beat's
size, so the caller needs no extra signal. A block of another size may also start in the other cycle while no
ring-path block is in flight. The phase register then restarts, so its rows are written and read in the usual
cycles.

.. list-table:: An intra 8x8 TU of RECON on the direct path, from its issue in cycle 0
   :header-rows: 1

   * - Cycle
     - Event
   * - 1, 2
     - Forward row beats enter
   * - 9, 11
     - Forward column beats enter
   * - 16, 18
     - Coefficient beats leave for the quantizer
   * - 22, 24
     - Dequantized beats return and enter as inverse row beats
   * - 31, 32
     - Inverse column beats enter
   * - 38, 39
     - Residual beats leave, and the reconstruction is registered in cycles 39 and 40

Latency and throughput
~~~~~~~~~~~~~~~~~~~~~~

A block's first output beat leaves 16 cycles after its last input beat, or 2 cycles after the last output
beat of the block ahead of it if that is later. Its other beats follow every second cycle.

.. list-table:: Latency in cycles
   :header-rows: 1

   * - Size
     - Last input to first output, engine idle
     - First input to last output, engine idle
     - Last input to first output behind a 32x32 block at full rate
   * - 4x4 pair
     - 16
     - 16
     - 78
   * - 8x8
     - 16
     - 20
     - 76
   * - 16x16
     - 16
     - 44
     - 64
   * - 32x32
     - 16
     - 140
     - 16

A direct block's first output beat leaves 14 cycles after its last input beat, and its second beat 2 cycles
later forward or 1 cycle later inverse. A direct block costs the ring path at most three row cycles, so
engine B keeps the full rate on a stream of 4x4 pairs and on any stream whose ring path never runs empty, but
not on a stream of 8x8 blocks alone.

``make test T=xfm`` measures the rate with ``s_valid`` held high and checks every first output beat against
these rules.

.. list-table:: Measured throughput (``make test T=xfm``)
   :header-rows: 1

   * - Run
     - Stream
     - Cycles per input beat
     - 1D points per cycle
   * - ``thru_all4_fwd``, ``thru_all4_mix``
     - 2,000 4x4 pairs
     - 2.000
     - 32
   * - ``size8``, ``size32``
     - 8x8 blocks, 32x32 blocks
     - 2.000
     - 32
   * - ``thru_mix_s18``, ``thru_mix_s19``
     - 1,000 blocks of random size, direction and type
     - 2.000
     - 32
   * - ``direct_thru_all4``, with the direct path
     - 2,000 4x4 pairs
     - 2.000
     - 32
   * - ``direct_thru_mix``, with the direct path
     - 1,000 blocks of random size, direction and type
     - 2.000
     - 32
   * - ``direct_size8_back_to_back``, with the direct path
     - 400 8x8 blocks, every one direct
     - 2.213
     - 28.9

A stream of 8x8 blocks alone never fills the ring path, so with the direct path every block stays direct, and
the two closed cycles after each forward block cost the rate above. RECON never sends such a stream, because
each of its components has one TU in flight.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Structure
     - Words x bits
     - Bits
     - Built from
     - Access a cycle
   * - Transpose banks (``jv_tpm``, ``g_bank[*].u_bank``)
     - 32 banks of 64 x 16
     - 32,768
     - Flops, 32 ``jv_ram_sp`` arrays of 1,024 bits
     - One read or one write in every bank, each bank at a row of its own
   * - Command queue (``jv_xfm``, ``queue_mem``)
     - 32 x (11 + ``USER_W``)
     - 608 at ``USER_W = 8``
     - Flops, below 4,096 bits
     - One write and one read
   * - Direct 8x8 transpose (``direct_row_reg``, ``direct_column_reg``), with ``DIRECT_8X8`` only
     - 2 x 512
     - 1,024
     - Flops, below 4,096 bits
     - One row beat written, one column beat read

The transpose banks are the only store of the unit over 4,096 bits, and they are kept in flops although their
access does not require it. Every bank takes one access a cycle at its own row, which a single-port macro per bank
gives. Each bank holds only 1,024 bits, ``jv_ram_sp`` places macros only above 4,096 bits, and its only 64-row
shape is ``fakeram7_64x256``. The PDK also has ``fakeram7_64x21``, which would hold a bank, but neither wrapper
places it. Both engines carry this store, engine A in ``jv_md`` and engine B in ``jv_rec_core``, and it is listed
among the known issues. The adder-tree and stage registers of the datapath are pipeline registers and are not
listed.

Verification
------------

``dv/tests/tpm`` drives ``jv_tpm`` alone with random sequences of block sizes through the ring. It writes
random, patterned and full-scale data, interleaves writes and reads at random, and compares every transposed
beat with the transpose that the testbench computes from its own copy of the block. One run resets the memory
in mid-traffic while writing noise to every row, which must not reach the banks.

``dv/formal/tpm`` proves the mapping with SymbiYosys in bounded mode at depth 3. The block size, the ring base,
the beat that is written and the beat that is read are free constants, and every element of the written beat
is tagged with its beat and lane. The proof checks every lane of the read beat that comes from the written
beat. It therefore covers every element of every size at every base, which shows that the mapping is a
permutation and that no two elements of one access share a bank. Run it as ``make formal``.

``dv/tests/xfm`` holds both builds of the engine and drives one of them per run with the vectors of the
reference model. The runs named ``direct_*`` use the build with the direct path, most of them with pauses of
random length between blocks, so that many 8x8 blocks find the ring path empty. From the output times it has
seen, the testbench decides on its own which blocks must take the direct path, checks their two output cycles,
and fails a run in which fewer blocks than its ``+min_direct`` took it. The runs named ``attr_junk_*`` drive
random attributes on every beat but a block's first, which the engine must ignore.

``jv_tpm_chk`` repeats the transpose check in simulation against a shadow copy of the ring and asserts that a
read and a write never share a cycle. ``jv_xfm_chk`` asserts that ``s_last`` matches the size, that the block
attributes stay constant, that ``m_valid`` never lasts two cycles (forward results only, with the direct path),
that the queue and the ring never overflow, and that the outputs stay low in reset. With the direct path it
also asserts that one source at most feeds the datapath in a cycle, that only 8x8 blocks take the direct path
and only behind an empty ring path, and that no direct column beat is sent without a direct block.
