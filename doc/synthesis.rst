Synthesis and static timing
===========================

Every unit is synthesized on its own with the open reference flow (OpenROAD flow scripts, Yosys with the
slang frontend) onto the ASAP7 PDK, and its netlist is timed with OpenSTA at the slow (WC) and fast (BC)
corners against one clock of 2.6 ns (384 MHz). One flow configuration (``syn/config.mk``) and one SDC
(``syn/jv.sdc``) serve every unit. The unit is named by its top module, and its sources are the file list
``rtl/<top>.f``, with nested ``-f`` lists followed.

Running it
----------

Run ``make synth TOP=jv_quant`` for one unit. Without ``TOP`` every unit that has a file list is run in
turn, and a table of cells, area, macros, WC setup slack and BC hold slack is printed at the end. The target
needs Yosys, OpenSTA (``sta``) and the flow scripts in ``$FLOW_HOME``. It uses three cores and runs one unit
at a time.

``syn/synth.sh <top>`` does the work for one unit. It runs the flow's ``synth`` step in ``build/synth/<top>``,
times the netlist at both corners, writes ``summary.txt`` there and prints it. ``syn/synth.sh <top>
--time-only`` times the netlist of the last run again without synthesizing it.

.. list-table:: Exit status of ``syn/synth.sh``
   :header-rows: 1

   * - Status
     - Meaning
   * - 0
     - Both slacks are zero or positive
   * - 2
     - The WC setup slack or the BC hold slack is negative
   * - 1
     - The run could not produce its figures (flow error, refused memory, missing netlist, missing tool, an
       unparsed report, or an unconstrained endpoint or loop found by ``check_setup``)

``make synth`` fails when any unit ends with a status other than 0.

Landing rule
------------

A unit lands with its ``make synth`` figures: cells, area, macros, WC setup slack and BC hold slack, taken
from ``summary.txt`` of a run on the sources that land. Every unit that contains it is run again as well,
because a change in a shared unit moves their figures too. A negative slack is fixed in the RTL by
pipelining or restructuring, never by changing the clock, the port delays or the memory limit of the flow. A
run that cannot finish is listed with the time it ran.

Flow settings
-------------

.. list-table:: Settings in ``syn/config.mk``
   :header-rows: 1

   * - Setting
     - Value
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
   * - ``SYNTH_ARGS``
     - ``-noabc`` (the flow still maps the netlist with its own ABC script)
   * - ``VERILOG_DEFINES``
     - ``-DJV_ASAP7_MACROS``, so ``jv_ram_sp`` and ``jv_ram_1r1w`` place macros for arrays over 4,096 bits
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - The six fakeram7 shapes that ``jv_ram_sp`` can place and the three fakeregfile shapes that
       ``jv_ram_1r1w`` can place
   * - ``CORNER``, ``CORNERS``
     - ``WC``, ``WC BC``
   * - ``MACRO_PLACE_HALO``, ``GDS_ALLOW_EMPTY``, ``ADDER_MAP_FILE``
     - ``2 2``, ``fake.*``, empty

``SYNTH_MEMORY_MAX_BITS`` keeps the flow's default of 4,096 bits.

Memories
--------

Every RAM sits behind ``jv_ram_sp`` (one port) or ``jv_ram_1r1w`` (one read and one write port). With
``JV_ASAP7_MACROS`` defined, which only the synthesis flow does, a wrapper whose array holds more than 4,096
bits is built from PDK macros. Smaller arrays, and every simulation and lint build, use the behavioral array
inside the wrapper.

``jv_ram_1r1w`` tiles one of the PDK's three 1R1W register-file macros (``fakeregfile_128x64``,
``fakeregfile_64x64`` and ``fakeregfile_32x46``). It picks the shape whose tiling takes the least area,
counting the 2 um halo that the flow keeps around every macro. A word is split across macro columns, and
the upper address bits select a macro row, whose number is registered with the read so that the output
multiplexer switches one cycle later. Padding bits are written as zero, and the write mask is tied high.

.. list-table:: 1R1W arrays placed as macros
   :header-rows: 1

   * - Unit
     - Array
     - Words x bits
     - Count
     - Shape
     - Macros each
   * - ``jv_src``
     - Source slot main banks (``jv_src_slot``)
     - 132 x 80
     - 48
     - 128x64
     - 4
   * - ``jv_ipre``
     - Source store (``jv_ipre_store``)
     - 16 x 640
     - 4
     - 32x46
     - 14
   * - ``jv_ipre``
     - Edge store (``jv_ipre_store``)
     - 16 x 320
     - 4
     - 32x46
     - 7
   * - ``jv_ipre``
     - Best modes (``jv_ipre_cand``)
     - 66 x 102
     - 4
     - 128x64
     - 2
   * - ``jv_md``
     - Source copy (``jv_md_store``)
     - 96 x 160
     - 4
     - 128x64
     - 3
   * - ``jv_md``
     - Decisions of the CTU row above (``jv_md_nbr``)
     - 240 x 92
     - 1
     - 128x64
     - 4
   * - ``jv_md``
     - Decision record ring (``jv_md``)
     - 32 x 256
     - 1
     - 32x46
     - 6
   * - ``jv_md``
     - Chroma pass results (``jv_md_eval``)
     - 85 x 60
     - 1
     - 128x64
     - 1
   * - ``jv_rc``
     - Syntax record FIFO (``jv_rc_fifo``)
     - 64 x 133
     - 1
     - 64x64
     - 3
   * - ``jv_rec_core``
     - Line buffers (``jv_rec_line``)
     - 120 x 320
     - 2
     - 128x64
     - 5
   * - ``jv_rec_core``
     - Source beats (``jv_rec_src``) and the prediction queue (``jv_rec_feed``)
     - 64 x 320
     - 2
     - 64x64
     - 5
   * - ``jv_rec_core``
     - Dequantized beat queue (``jv_rec_feed``)
     - 64 x 518
     - 1
     - 64x64
     - 9
   * - ``jv_rec_core``
     - Level groups (``jv_rec_level``)
     - 8 x 2,063
     - 1
     - 32x46
     - 45
   * - ``jv_rec_syntax``
     - Level RAM (``jv_rec_syntax``)
     - 768 x 256
     - 1
     - 128x64
     - 24

``jv_frame`` contains the arrays of ``jv_src``, and ``jv_rec`` those of ``jv_rec_core`` and ``jv_rec_syntax``.
No ``jv_ram_sp`` array is large enough for a macro at present.

The PDK ships no simulation models for its fake macros, so ``dv/macros`` holds behavioral models of the three
register-file shapes. They define the behavior that the wrapper relies on, which is that of the behavioral
array: read data appears in the cycle after ``ren_in`` and holds until the next read, and a read of the word
written in the same cycle returns the old word. The testbench ``ram`` (``make test T=ram``) builds the wrapper
with ``JV_ASAP7_MACROS`` on these models, for every shape and for multi-row, padded and unpadded tilings, and
compares each read, and the held output in every cycle, with a reference array.

Register arrays
---------------

The flow counts every array that Yosys infers as a memory, whether or not it is a RAM, and rounds its rows
up to a power of two (85 rows count as 128). It refuses any such array over 4,096 bits. Pipeline registers
and small tables are therefore written as packed vectors or as registers declared inside generate blocks,
whenever the array would count as more than 4,096 bits. The adder-tree registers of ``jv_xfm_r`` (240 x 28 in
the 16-point block), the best-option table of ``jv_md_eval`` (85 x 40) and the register FIFO ``jv_md_fifo``
(6 x 519 in ``jv_md_pred``) are written that way. Smaller register arrays stay as they are and are built from
flip-flops.

Constraints
-----------

The clock ``clk`` has a period of 2,600 ps. Every other port carries a maximum and a minimum delay given as
a fraction of the period. Inputs are driven by a ``BUFx2`` cell and outputs drive 2 fF. The SDC contains no
timing exception.

.. list-table:: Port delays in ``syn/jv.sdc``
   :header-rows: 1

   * - Port
     - Maximum delay
     - Minimum delay
   * - Inputs
     - 0.30 x period (780 ps)
     - 0.01 x period (26 ps)
   * - Outputs
     - 0.30 x period (780 ps)
     - -0.01 x period (-26 ps)

A unit therefore keeps 70 % of the period for its own logic at each port. The minimum input delay stands
for the clock-to-output time of the launching register in the neighboring unit, and the matching negative
minimum output delay means that a unit must hold its outputs for 26 ps after the edge. The fast-corner
clock-to-output time of an ASAP7 flop is above 30 ps, so a registered output meets it.

What is measured
----------------

The timing is pre-placement. The clock is ideal, wires have no parasitics, and no buffer tree is built. The
reported slacks cover data paths only, that is every path that starts at a register or at an input other
than ``rst_n``. The reset net is not buffered before placement, so its paths are not representative. Their
WC setup slack is written to ``summary.txt`` (``wc_reset_setup_slack_ps``) for information only and does not
decide the exit status. Logic levels count the cells on the worst path after its launching register,
buffers included. Cells count standard cells and macros, and the area is the flow's own figure for the
synthesized netlist, macros included.

In the fast-corner library of the PDK, some XOR, XNOR and half-adder cells have timing arcs that the
slow-corner library does not have, and OpenSTA warns about them (STA-1111) when it reads both corners. Those
cells are timed with the arcs that both libraries share. The macro libraries have a single corner, which is
used for both.

Results
-------

The figures below were measured with ``make synth``, one unit at a time (``TOP=<top>``), on a machine shared
with other work (load average about 14 to 20 on 8 cores), so the times are long and vary. Cells and area
include the macros. The figures of ``jv_quant`` and ``jv_x4`` were measured on the same sources before the
macro mapping was added, which does not touch them. A run marked stopped was ended by hand after the time
given, with no netlist. ``jv_xfm`` was stopped once after 2,708 s and finished in a second run. ``jv_frame``
is measured as it stands, with the stages after LOAD not connected.
Synthesis removes the logic whose results reach no output, among it the source slots and their macros, so its
figures cover mainly ``jv_ctl``, ``jv_axi`` and the fetch path of ``jv_src``.

.. list-table:: Unit results at 384 MHz
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Macros
     - WC setup slack (ps)
     - BC hold slack (ps)
     - Synthesis time (s)
   * - ``jv_ring``
     - 29
     - 4
     - 0
     - +1645.7
     - +20.1
     - 24
   * - ``jv_axi``
     - 47,494
     - 6,696
     - 0
     - +675.1
     - +19.2
     - 201
   * - ``jv_rc``
     - 11,301
     - 2,202
     - 3
     - +744.8
     - +4.5
     - 70
   * - ``jv_recw``
     - 698,849
     - 96,219
     - 0
     - +677.3
     - +19.6
     - 2,484
   * - ``jv_src``
     - 283,325
     - 89,810
     - 192
     - +432.1
     - +19.2
     - 766
   * - ``jv_frame``
     - 27,772
     - 3,825
     - 0
     - +870.0
     - +19.6
     - 122
   * - ``jv_ipre``
     - stopped
     - stopped
     - stopped
     - stopped
     - stopped
     - 5,678, out of memory
   * - ``jv_stream_src``, before LOAD shrank with cut CTUs
     - 327,564
     - 585,169
     - 366
     - +24.2
     - +19.2
     - 1,613
   * - ``jv_quant``
     - 138,553
     - 16,954
     - 0
     - +734.6
     - +19.2
     - 742
   * - ``jv_x4``
     - 187,273
     - 22,440
     - 0
     - +107.9
     - +19.2
     - 1,165
   * - ``jv_xfm``
     - 387,711
     - 53,650
     - 0
     - +739.8
     - +19.6
     - 2,052
   * - ``jv_md``
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run
   * - ``jv_rec_syntax``
     - 40,068
     - 11,916
     - 24
     - +807.7
     - +13.4
     - 203
   * - ``jv_rec_core``
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run
   * - ``jv_rec``
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run
   * - ``jv_refc``
     - 568,916
     - 253,552
     - 130
     - +386.6
     - +19.5
     -
   * - ``jv_ime``
     - 1,207,448
     - 174,936
     - 0
     - +812.7
     - +19.2
     - 4,451
   * - ``jv_fme``
     - stopped
     - stopped
     - stopped
     - stopped
     - stopped
     - stopped

The ``jv_ime`` run ended during the timing of its reset paths, so its summary holds no reset figure, and its
netlist predates the last change of the unit, which holds two output valids low during abort.

.. list-table:: Worst paths
   :header-rows: 1

   * - Unit
     - Worst setup path
     - Logic levels
     - Worst hold path
   * - ``jv_ring``
     - ``count[1]`` to ``cons_valid``
     - 2
     - ``prod_slot`` to ``prod_slot``
   * - ``jv_axi``
     - input ``rec_aw_valid`` to ``rec_aw_ready``
     - 9
     - ``err_addr[0]`` to ``err_addr[0]``
   * - ``jv_rc``
     - input ``m_se_tready`` to ``se_abort_ready``
     - 1
     - ``u_fifo.write_data_reg[0]`` to ``u_fifo.u_ram`` macro pin ``wdata_in[0]``
   * - ``jv_src``
     - input ``rd_slot[3]`` to ``u_store.g_slot[0].u_slot.g_main[0].u_ram`` macro pin ``raddr_in[3]``
     - 7
     - ``u_busy.stat_valid`` to ``stat_valid``
   * - ``jv_frame``
     - input ``s_apb_psel`` to ``s_apb_prdata[10]``
     - 3
     - ``u_axi.u_rd.m_axi_araddr[0]`` to ``m_axi_araddr[0]``
   * - ``jv_quant``
     - ``u_est.square_reg[547]`` to ``u_est.sum_dist_reg[70]``
     - 36
     - register to output ``m_est_valid``
   * - ``jv_x4``
     - input ``s_pred[121]`` to ``row_sum_reg[299]``
     - 34
     - register to output ``m_dist[0]``
   * - ``jv_rec_syntax``
     - input ``aborting`` to ``cu_ready``
     - 5
     - ``level_wdata_reg[0]`` to ``u_levels`` macro pin ``wdata_in[0]``
   * - ``jv_xfm``
     - ``u_core.data_s2_reg[203]`` to ``u_core.g_four[2].u_dst.pair_reg[0][54]``
     - 39
     - ``u_core.size_reg[6][0]`` to output ``m_size[0]``
   * - ``jv_refc``
     - input ``pic_height`` to a slot RAM enable
     - 25
     -
   * - ``jv_ime``
     - input ``abort`` to ``refine_ready``
     -
     -

Known misses
~~~~~~~~~~~~

* ``jv_rc`` met BC hold by only 4.5 ps, and missed it by 1.9 ps before its record FIFO gated the RAM write data
  with the write enable. The worst hold path now runs from the FIFO's write address register to the macro's
  ``waddr_in``, against the flat 50 ps hold time of the fake macro library.
* ``jv_ipre`` has no figure. Its synthesis ran for 5,678 s and was then killed by the machine's out-of-memory
  handler in the flow's ABC mapping, at a peak of 10.7 GB, while a second synthesis and several testbench builds
  shared the 23 GB of memory. It passes the flow's memory check.
* The ``jv_stream_src`` figures are those of the unit before its LOAD learned to read only the inside of a cut
  CTU. That change adds per-CTU read counts and edge repetition on the slot read ports, which have not been
  timed.
* ``jv_md``, ``jv_rec_core`` and ``jv_rec`` have not been run. Each contains ``jv_xfm``, whose synthesis alone
  did not finish in 45 minutes on this machine. A Yosys run by hand of the steps in which the flow counts
  memories (``read_slang`` and ``synth -run :fine`` with the flow's options) finds no array over 4,096 bits in
  any file list, so the flow no longer refuses a unit, but these three have no timing figure yet.

Inputs of ``jv_x4``
~~~~~~~~~~~~~~~~~~~

The worst setup path of ``jv_x4`` on its own starts at the ``s_pred`` input and runs through the residual
subtraction and the forward row pass (stage 1) to ``row_sum_reg``, so its slack rests on the 780 ps input
budget. In ``jv_rec_core`` and ``jv_rec``, ``s_pred``, ``s_source`` and the block attributes come straight from
the registers of ``jv_rec_pred`` (``out_pred_reg``, ``out_source_reg``, ``out_comp_reg`` and
``out_intra_reg``), so this path has the whole period there, which their figures will show once they are
run. A register inside ``jv_x4`` would add one cycle to
the 4x4 path and break the 10-cycle chain of intra 4x4 TUs, so none is added.
