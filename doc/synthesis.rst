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
turn, and a table of cells, WC setup slack and BC hold slack is printed at the end. The target needs Yosys,
OpenSTA (``sta``) and the flow scripts in ``$FLOW_HOME``. It uses three cores and runs one unit at a time.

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
     - ``-DJV_ASAP7_MACROS``, so ``jv_ram_sp`` places fakeram macros for arrays over 4,096 bits
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - The six fakeram7 shapes that ``jv_ram_sp`` can place
   * - ``CORNER``, ``CORNERS``
     - ``WC``, ``WC BC``
   * - ``MACRO_PLACE_HALO``, ``GDS_ALLOW_EMPTY``, ``ADDER_MAP_FILE``
     - ``2 2``, ``fake.*``, empty

The flow refuses any memory over 4,096 bits that is not a macro. Only ``jv_ram_sp`` maps to macros.
``jv_ram_1r1w`` is always built from registers, so a unit whose 1R1W arrays are larger than 4,096 bits
stops in synthesis (see the results below).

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
buffers included.

In the fast-corner library of the PDK, some XOR, XNOR and half-adder cells have timing arcs that the
slow-corner library does not have, and OpenSTA warns about them (STA-1111) when it reads both corners. Those
cells are timed with the arcs that both libraries share.

Results
-------

The figures below were measured with ``make synth``, one unit at a time (``TOP=<top>``). For ``jv_x4`` the
script that the target runs for each unit (``syn/synth.sh jv_x4``) was started directly. Times are the wall
clock of the flow's synthesis step on a shared machine. None of the units below contains a memory that maps
to a macro, so every cell count is standard cells only.

.. list-table:: Unit results at 384 MHz
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - WC setup slack (ps)
     - BC hold slack (ps)
     - Synthesis time (s)
   * - ``jv_quant``
     - 138,553
     - 16,954
     - 734.6
     - 19.2
     - 742
   * - ``jv_x4``
     - 187,273
     - 22,440
     - 107.9
     - 19.2
     - 1,165
   * - ``jv_xfm``
     - refused
     - refused
     - no result
     - no result
     - 22
   * - ``jv_md``
     - refused
     - refused
     - no result
     - no result
     - 58

.. list-table:: Worst setup paths at WC
   :header-rows: 1

   * - Unit
     - Start point
     - End point
     - Logic levels
   * - ``jv_quant``
     - ``u_est.square_reg[547]``
     - ``u_est.sum_dist_reg[70]``
     - 36
   * - ``jv_x4``
     - input ``s_pred[121]``
     - ``row_sum_reg[299]``
     - 34

The worst hold paths of ``jv_quant`` and ``jv_x4`` both end at a registered output (``m_est_valid`` and
``m_dist[0]``), where the 26 ps that the SDC asks for is met by the flop's own clock-to-output time.

The worst setup path of ``jv_x4`` starts at an input port, so its 107.9 ps of slack rests on the 780 ps
input budget. It runs from ``s_pred`` through the residual subtraction and the forward row pass
(stage 1) to the first register.
If the neighboring unit drives ``s_pred`` from logic rather than straight from a register, this path fails.

Memories refused in ``jv_xfm`` and ``jv_md``
--------------------------------------------

The flow stops ``jv_xfm`` and ``jv_md`` before mapping, with the message
``Error: Synthesized memory size 4096 exceeds SYNTH_MEMORY_MAX_BITS``. Yosys has not yet turned arrays into
registers at that point, so the check also counts register arrays that are not RAMs. The arrays over 4,096
bits are listed below, with the shape that the flow reports (it rounds the rows of a register array up to a
power of two).

.. list-table:: Arrays over 4,096 bits
   :header-rows: 1

   * - Unit
     - Array
     - Rows x width
     - Kind
   * - ``jv_xfm``, ``jv_md``
     - ``node_reg`` of ``jv_xfm_r`` (16-point instance ``u_core.u_r16``)
     - 256 x 28
     - Register array, 240 adder-tree nodes
   * - ``jv_md``
     - ``best_j_reg`` of ``jv_md_eval``
     - 128 x 40
     - Register array, 85 entries
   * - ``jv_md``
     - ``jv_ram_1r1w`` in ``jv_md_eval`` (``u_chroma``)
     - 85 x 60
     - 1R1W RAM
   * - ``jv_md``
     - ``jv_ram_1r1w`` in ``jv_md_store``, four banks
     - 96 x 160
     - 1R1W RAM

A register array passes once it is declared as a packed vector or as separate registers, because the flow
then never sees a memory. A 1R1W RAM passes only as a macro, and ``jv_ram_1r1w`` has no macro mapping yet.
Until both are changed, ``jv_xfm``, ``jv_md`` and every build that contains them cannot be synthesized.
