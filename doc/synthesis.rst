Synthesis and static timing
===========================

Every unit is synthesized on its own with the open reference flow (OpenROAD flow scripts, Yosys with the
slang frontend) onto the ASAP7 PDK, and its netlist is timed with OpenSTA at the slow (WC) and fast (BC)
corners against one clock of 2.6 ns (384 MHz). One flow configuration (``syn/config.mk``) and one SDC
(``syn/jv.sdc``) serve every unit. The unit is named by its top module, and its sources are the file list
``rtl/<top>.f``, with nested ``-f`` lists followed. The unit is flattened and mapped as one module unless
hierarchical mapping is asked for, and every figure is a whole-unit figure either way.

Running it
----------

Run ``make synth`` for the whole design. It synthesizes every unit with hierarchical mapping (section
"Hierarchical mapping"), two units at a time and the largest first, then times ``jv_rec``, ``jv_frame`` and
``jv_stream`` assembled from the timing models of their units (section "Whole design"), and prints a table of
cells, flops, area, macros, WC setup slack, BC hold slack, run time and peak memory. A file list that the
target does not name fails it at once. ``make synth TOP=jv_quant`` runs one unit, and ``make synth
TOP=jv_frame`` times one assembled level from the models already built. The target needs Yosys, OpenSTA
(``sta``), GNU ``time`` and the flow scripts in ``$FLOW_HOME``.

The largest units peak at about 7 GB in Yosys and 12 GB in OpenSTA (``jv_fme``, 3.0 million cells), so two runs
at once fit a machine of 24 GB only when nothing else large runs beside them. Set ``SYNTH_J=1`` on a smaller or
shared machine. ``SYNTH_LIMIT`` (10,800 s by default in ``make synth``) stops a unit that runs longer, and the
stopped unit fails the target.

``syn/synth.sh <top>`` does the work for one unit. It runs the flow's ``synth`` step in ``build/synth/<top>``,
times the netlist at both corners, writes ``summary.txt`` there and prints it. ``syn/synth.sh <top>
--time-only`` times the netlist of the last run again without synthesizing it.

.. list-table:: Options of ``make synth`` and ``syn/synth.sh``
   :header-rows: 1

   * - Variable
     - Effect
   * - ``TOP=<top>``
     - Runs one unit (``make synth`` only)
   * - ``HIER=1``
     - Maps each distinct module once and keeps the netlist hierarchical (section "Hierarchical mapping")
   * - ``TOP_PARAMS="NAME=VALUE ..."``
     - Sets parameters of the top module and runs in ``build/synth/<top>_<parameters>``, for a unit that an
       assembled top instantiates with other values than its defaults
   * - ``SYNTH_LIMIT=<seconds>``
     - Stops a run that takes longer, writes ``stopped.txt`` with the seconds it ran and its peak memory, and
       ends with status 1
   * - ``SYNTH_JOBS=<n>``
     - Cores given to the flow (3 by default)
   * - ``SYNTH_J=<n>``
     - Units synthesized at once (``make synth`` only, 2 by default)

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
       unparsed report, an unconstrained endpoint or loop found by ``check_setup``, a merged design that
       differs from the original, or a stop at ``SYNTH_LIMIT``)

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
   * - ``ABC_AREA``
     - ``1``, the flow's area script for ABC. The speed script repeats its mapping five times and ran for hours
       on the largest units, where the area script mapped ``jv_ime`` (1.46 million cells) in 31 minutes with
       790 ps of WC setup slack

``SYNTH_MEMORY_MAX_BITS`` keeps the flow's default of 4,096 bits. ``DESIGN_NICKNAME``, ``VERILOG_TOP_PARAMS``
and ``SYNTH_BLACKBOXES`` are empty for a unit run, and are set only by ``TOP_PARAMS`` and by the assembled
timing of a top (section "Whole design").

.. list-table:: Settings used only with ``HIER=1``
   :header-rows: 1

   * - Setting
     - Value
   * - ``SYNTH_HIERARCHICAL``
     - ``1``
   * - ``SYNTH_MINIMUM_KEEP_SIZE``
     - ``1000`` NAND2 equivalents, the PDK's default
   * - ``SYNTH_OPT_HIER``
     - ``1``, so constants and unused outputs are still propagated across kept boundaries
   * - ``SYNTH_CANONICALIZE_TCL``
     - ``syn/dedup.tcl``

Hierarchical mapping
--------------------

The large units repeat a few modules many times (SATD lanes, transform stages, filter lanes), and a flat
synthesis maps every copy again in one large ABC run. With ``HIER=1`` the flow's hierarchical mode instead
maps each module on its own, keeps the modules estimated above 1,000 NAND2 equivalents as separate modules in
the netlist and flattens the smaller ones into their parents.

The slang frontend writes one module for every instance when it keeps the hierarchy, named after the module
and the instance path (for example ``jv_xfm_r$jv_xfm.u_core.g_eight[0].u_r4``), so on its own the
hierarchical mode would still map every copy. ``syn/dedup.tcl`` runs right after the design is read and merges
these copies. ``syn/dedup.py`` numbers the internal names of each module in order of appearance, replaces
submodule types by the module kept for them, and treats two modules as copies when the results are equal.
It repeats this until no more modules merge, so that parents merge once their children have. Every instance
is then pointed at the kept module, and the copies are dropped. As a check, the merged and the original
design are both flattened and compared the same way, and the run fails if they differ. ``jv_fme``, for
example, is read as 1,026 modules, of which 18 remain.

The flow has no setting that does this. The flow's slang frontend always reads with ``--keep-hierarchy``, and
``read_slang`` has no option that shares one module body between instances of equal parameters
(``--disable-instance-caching`` changes only how elaboration is done). ``SYNTH_HIERARCHICAL``,
``SYNTH_MINIMUM_KEEP_SIZE`` and ``SYNTH_OPT_HIER`` choose which modules are kept, not which are equal. Only the
Yosys Verilog frontend (an empty ``SYNTH_HDL_FRONTEND``) keeps one module per parameter set, and the project
reads its sources with slang in every check. ``syn/dedup.py`` therefore stays, for ``HIER=1`` only. Its check
is stricter than an equivalence proof: the two flattened designs must be equal line by line once internal
names are numbered, so a merge that changed any cell or connection fails the run, even one that would be
logically equivalent. A failed comparison ends ``dedup.py`` with status 1, the ``exec`` in ``syn/dedup.tcl``
raises an error, Yosys stops and ``syn/synth.sh`` reports the unit as failed.

OpenSTA reads the hierarchical netlist and times the whole unit with the same SDC, corners, libraries and
macros as before. The cell count covers the leaf cells of every instance, and the area is the flow's figure
for the top module over the whole hierarchy.

Hierarchical mapping gives up the optimizations across the boundaries of kept modules that ``SYNTH_OPT_HIER``
does not cover, and ABC optimizes the paths through a boundary in two parts. The figures therefore differ
from those of a flat run. The table below gives both for two units, each measured with ``make synth
TOP=<top>`` (with ``HIER=1`` for the hierarchical rows), the flat figures from before hierarchical mapping was
added. ``jv_rc`` has not changed since its
flat run. The flat ``jv_xfm`` run predates the direct 8x8 path and the beat tags of ``jv_xfm.v``, which add
logic, so part of its difference in cells and area comes from the sources. The times are those of the whole
run, synthesis and timing, on a machine shared with other work (load average 15 to 20 on 8 cores).

.. list-table:: Flat and hierarchical mapping of the same unit
   :header-rows: 1

   * - Unit
     - Mapping
     - Cells
     - Area (um2)
     - WC setup slack (ps)
     - BC hold slack (ps)
     - Time (s)
   * - ``jv_rc``
     - Flat
     - 11,301
     - 2,202
     - +744.8
     - +4.5
     - 70
   * - ``jv_rc``
     - Hierarchical
     - 11,602
     - 2,229
     - +708.5
     - +4.5
     - 73
   * - ``jv_xfm``
     - Flat, earlier sources
     - 387,711
     - 53,650
     - +739.8
     - +19.6
     - 2,052
   * - ``jv_xfm``
     - Hierarchical
     - 437,330
     - 58,635
     - +923.3
     - +19.6
     - 1,789

On ``jv_rc`` the two mappings agree within 3 % in cells and area and within 40 ps in setup slack. Its worst
setup path moves from the input ``m_se_tready`` (1 level) to the path from the input ``pic_qp`` into
``u_qp.previous_reg`` (22 levels), which crosses a kept boundary. ``jv_xfm`` gains little time, because its
run is dominated by the ABC mapping of a few large modules that occur once (the 16-point adder tree ``u_r16``,
the 8-point trees and ``jv_xfm_core``), not by repeated ones. ABC took 1,106 s of its 1,467 s of synthesis.
Its worst setup path runs from ``u_core.u_r16`` to ``u_core.data_s5_reg`` (37 levels).

Hierarchical mapping did not shorten the runs of ``jv_rc`` and ``jv_xfm`` by a large factor. ``make synth``
still maps every unit hierarchically, because the flat runs of ``jv_fme``, ``jv_md`` and ``jv_pred`` outgrew the
machine's memory in Yosys or did not finish ABC, and because layout takes modules from the hierarchical
netlist. ``syn/synth.sh`` alone stays flat unless ``HIER=1`` is given. ABC took 676 s of the 1,088 s of synthesis of ``jv_src`` as well, mostly on the source store,
which occurs once. ``jv_fme`` did not finish (section "Known misses"). The hierarchical mode also runs the
coarse synthesis twice, once to estimate module sizes and once to map, and for ``jv_fme`` the first pass alone
took about 24 minutes.

Whole design
------------

``jv_frame`` and ``jv_stream`` are too large to synthesize flat on a machine of 24 GB, and so is ``jv_rec``,
which holds ``jv_rec_core``. ``jv_fme`` alone outgrew 17 GB flat, and the hierarchical netlists of the units add
up to more cells than OpenSTA can hold in 24 GB (3.0 million for ``jv_fme``, 1.46 million for ``jv_ime``). These
levels are therefore timed as an assembly of unit timing models:

#. Every unit is synthesized on its own, and ``syn/synth.sh`` writes a timing model of it at each corner
   (``model_WC.lib`` and ``model_BC.lib``, OpenSTA's ``write_timing_model``) beside its figures. A model holds
   the unit's own delays from its clock and inputs to its outputs and its setup and hold times at its inputs,
   without the port budgets of the SDC. A unit that the level instantiates with other parameter values is run
   with them (``TOP_PARAMS``).
#. ``syn/top.sh`` synthesizes the level with every unit kept as a black box (``SYNTH_BLACKBOXES``), which
   leaves the glue (``jv_ctl`` and the glue of ``jv_core`` in the tops, the connections of ``jv_rec``), and
   checks that the glue netlist does not define a unit module.
#. OpenSTA reads the glue netlist with the models, links the level, applies ``syn/jv.sdc`` to its ports and
   reports the same figures as ``syn/synth.sh`` at WC and BC, across the unit boundaries. A module that neither
   the glue nor a model defines, an unconstrained endpoint or a loop fails the run.

.. list-table:: Units of the assembled levels (``syn/synth.mk``)
   :header-rows: 1

   * - Level
     - Units synthesized on their own
   * - ``jv_rec``
     - ``jv_rec_core``, ``jv_rec_syntax``
   * - ``jv_frame``
     - ``jv_src``, ``jv_axi``, ``jv_refc``, ``jv_ipre``, ``jv_ime``, ``jv_fme``, ``jv_md``, ``jv_pred``,
       ``jv_rec_core``, ``jv_rec_syntax``, ``jv_recw``, ``jv_rc``
   * - ``jv_stream``
     - ``jv_stream_src`` and the same units after LOAD

The unit SDC budgets 30 % of the period at every unit port, which the assembly replaces by the real paths, so
the assembled figures are the ones that count for a path between units. Paths inside a unit are checked by
the unit's own run, and the cell count of an assembled level counts each unit model as one cell.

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
multiplexer switches one cycle later.

.. list-table:: Parameters of ``jv_ram_1r1w`` beside ``WIDTH`` and ``DEPTH``
   :header-rows: 1

   * - Parameter
     - Default
     - Effect
   * - ``LANES``
     - 1
     - Width of ``we``. Bit ``i`` writes bits ``i * WIDTH / LANES`` upward of the word, and ``WIDTH`` must be a
       multiple of ``LANES``. A macro column that lies inside one lane takes that lane's enable on its
       write enable (``wen_in``), with its bit mask (``wmask_in``) held high, so no gate drives the mask pins
       of many macros. A column that spans several lanes takes the lane enables as its bit mask. Padding bits
       are written as zero
   * - ``ALWAYS_MACRO``
     - 0
     - 1 places macros under the threshold too, for banks that are small each but large together

A structure whose banks or lanes together hold more than 4,096 bits is built from macros, unless one access
needs more words or addresses in a cycle than macros give. Banks that share the write address are one RAM
with a write lane each, and banks that each need an address of their own in a cycle stay separate RAMs. The
design note of each unit lists its storage, with the reason for every store that is kept in flops.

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
   * - ``jv_src``
     - Source slot neighbor banks (``jv_src_slot``, ``ALWAYS_MACRO``)
     - 16 x 80
     - 24
     - 32x46
     - 2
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
   * - ``jv_ipre``
     - NxN parts, four lanes (``jv_ipre_cand``)
     - 48 x 208
     - 1
     - 64x64
     - 4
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
   * - ``jv_recw``
     - Luma and chroma banks, 16 lanes (``jv_recw_store``)
     - 384 x 160
     - 2
     - 128x64
     - 9
   * - ``jv_refc``
     - Fill queue (``jv_refc_fill``)
     - 32 x 1,280
     - 1
     - 32x46
     - 28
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
``jv_ram_sp`` places the fakeram7 shapes in the same way. Its macros are the bank RAMs (64 x 1,280, five
``fakeram7_64x256`` each, 24 of them) and the decimated RAMs (40 x 180, one ``fakeram7_64x256`` each, 12 of
them) of ``jv_refc``.

Both wrappers gate the write data of each macro with the macro's write enable, and in ``jv_ram_1r1w`` also
with its bit mask. The data pins stay still while a macro is not written, and a register that supplies the
data reaches them through one gate. Without that gate a flop's clock-to-output at the fast corner can be
shorter than the flat 50 ps hold time of the fake macro libraries. A ``jv_ram_sp`` of several macro rows
registers the row of a read only on reads, so its output holds across writes as the behavioral array's does.

The PDK ships no simulation models for its fake macros, so ``dv/macros`` holds behavioral models of the three
register-file shapes and the six fakeram7 shapes. They define the behavior that the wrappers rely on, which
is that of the behavioral array: read data appears in the cycle after the read and holds until the next read,
and in a register file a read of the word written in the same cycle returns the old word. The testbench
``ram`` (``make test T=ram``) builds both wrappers with ``JV_ASAP7_MACROS`` on these models, for every shape,
for multi-row, padded and unpadded tilings, for write lanes that cross macro columns and for a small array
placed with ``ALWAYS_MACRO``, and compares each read, and the held output in every cycle, with a reference
array. Half of the ``jv_ram_1r1w`` writes enable a random set of lanes. The ``recw`` and ``ipre`` testbenches
are also built on the register-file models, so their masked RAMs run through the macro path.
The testbench ``ram_sp`` (``make test T=ram_sp``) does the same for ``jv_ram_sp`` with every fakeram7 shape,
padded and unpadded, in one and several macro columns and rows, and compares the held output in every cycle.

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
synthesized netlist, macros included. Flops count the edge-triggered register cells that OpenSTA finds,
macros excluded. The peak memory is the largest resident set of any process of the flow's synthesis step, and
``summary.txt`` gives that of the timing run as well (``sta_peak_mb``). It is the larger of the figure that GNU
``time`` reports and the peak that ``syn/synth.sh`` reads from ``/proc`` every 5 s for every process below it.
The sampling is needed for a run stopped at ``SYNTH_LIMIT``, because the stop ends Yosys after its parent, which
never waits for it, so GNU ``time`` never sees its memory.

In the fast-corner library of the PDK, some XOR, XNOR and half-adder cells have timing arcs that the
slow-corner library does not have, and OpenSTA warns about them (STA-1111) when it reads both corners. Those
cells are timed with the arcs that both libraries share. The macro libraries have a single corner, which is
used for both.

Layout
------

``make pnr`` takes every unit through the stock flow from the same ``syn/config.mk`` and ``syn/jv.sdc``, after
``make synth``, two units at a time (``PNR_JOBS``), and ``make pnr BLOCK=<unit>`` takes one. ``syn/pnr.sh``
does the work for one block in ``build/pnr/<block>``: it refuses a unit that ``make synth`` found past 40,000
cells, synthesizes the unit with the flow, runs floorplan, placement, clock tree, global and detailed route and
the final report with extraction, times the routed design at WC and BC with the extracted parasitics
(``syn/pnr.tcl``), and runs the gate-level checks below on the synthesized netlist. A block can also be one
module of a unit's hierarchical netlist (``<unit>.<module>``), taken through ``SYNTH_NETLIST_FILES``.

A block fails when any of these is not met or cannot be read: every net routed (``design_is_routed`` and no net
without a wire), no overflow in the last global route, no violation at the router's last iteration and none in
``5_route_drc.rpt``, no negative setup or hold slack at WC or at BC, no unconstrained endpoint, the X-start
reset check, and the unit's listed testbench run where ``dv/gate/runs`` lists one. ``PNR_LIMIT`` (10,800 s)
stops a block, which then fails.

.. list-table:: Layout settings in ``syn/config.mk``
   :header-rows: 1

   * - Setting
     - Value
   * - ``CORE_UTILIZATION``, ``CORE_ASPECT_RATIO``, ``CORE_MARGIN``
     - 40 %, 1, 2 um
   * - ``PLACE_DENSITY``
     - 0.60
   * - ``SETUP_SLACK_MARGIN``, ``HOLD_SLACK_MARGIN``
     - 0, 0

Only four units are within 40,000 cells (``jv_ring``, ``jv_ctl``, ``jv_rc`` and ``jv_recw``). The README lists
which layouts ran and what the larger units miss.

Gate-level checks
-----------------

``make gate TOP=<unit>`` runs two checks on the netlist of one unit, outside CI. It takes the netlist that
``make synth`` wrote (``1_2_yosys.v``) unless you give another one, such as a routed netlist, with
``NETLIST=<file>``. Both checks read the ASAP7 cell models where the flow keeps them (``*RVT*.v`` and
``empty.v`` in ``$FLOW_HOME/platforms/asap7/verilog/stdcell``), and the macro models of ``dv/macros``.
``syn/gate.sh <unit> [<netlist>]`` is the same command for the layout flow. It always runs both checks and
exits with one of the codes below. A check that cannot run, for a missing tool, netlist, port or run, fails.

.. list-table:: Exit status of ``syn/gate.sh``
   :header-rows: 1

   * - Status
     - Meaning
   * - 0
     - Both checks passed
   * - 1
     - The X-start reset check failed
   * - 2
     - The unit testbench run on the netlist failed, or ``dv/gate/runs`` lists no run for the unit
   * - 3
     - Both failed, or the netlist or a simulator is missing

The X-start reset check starts the netlist from unknown values and fails unless it leaves reset with every
control output known. ``dv/gate/gate.py`` writes a testbench for the unit from the netlist's port list into
``build/gate/<unit>/xstart`` and runs it in Icarus, where every flop and every macro word starts as X. The
testbench holds the reset for 16 clock cycles with every other input at zero, so every valid is low, and then
releases it. It checks every control output at the falling clock edge of the last reset cycle and of each of
the 32 cycles after, and a value with an X or Z bit in any of these 33 checks fails the run. At the end it
lists every other output that still has unknown bits, for information. The clock is the input named ``clk``
(or ending in ``_clk``), and the reset is the input named ``rst_n`` or ``reset_n`` (active low), or ``rst`` or
``reset`` (active high). A netlist without exactly one of each is refused.

An output is a control output when the last word of its name, after the last underscore, is one of
``valid``, ``ready``, ``last``, ``busy``, ``idle``, ``done``, ``start``, ``error``, ``req``, ``grant``,
``free``, ``release``, ``en``, ``commit``, ``irq`` and ``pslverr``. A channel prefix of AXI4, AXI4-Stream or APB
may stand before ``valid``, ``ready`` and ``last`` (``m_se_tvalid``, ``m_axi_wlast``, ``s_apb_pready``). A
one-bit output whose first word is ``err`` counts as well (``err_line``). The word list is kept in
``dv/gate/gate.py`` and nowhere else. Note that the rule takes ``last`` as a control output although AMBA
qualifies it with valid, so the register behind a ``tlast`` or ``wlast`` must be reset.

The second check runs one run of a unit testbench on the netlist. ``dv/gate/runs`` names the testbench folder and
the run of each unit. The testbench is built in Verilator with the options of ``make test`` into one binary, which
ignores the cell models' specify blocks. Its file list is taken with the file of the unit's top module replaced by
the netlist, and the cell and macro models are added. The run takes the plusargs of the test's ``runs`` file and a
random initial state, and is judged by the same rule as in ``make test``. Icarus cannot build the testbenches,
which use unpacked structs, classes and concurrent assertions. A checker that the testbench binds to a submodule of
the unit finds no instance in a flat netlist, so it does not run on the netlist.

.. list-table:: Gate-level checks of the unit netlists (``make gate TOP=<unit>`` on the ``make synth`` netlist)
   :header-rows: 1

   * - Unit
     - Control outputs
     - X-start reset check
     - Testbench run
   * - ``jv_rc``
     - ``idle``, ``qp_in_ready``, ``qp_out_valid``, ``se_ready``, ``se_abort_ready``, ``m_se_tvalid``,
       ``m_se_tlast``
     - Passes. For information, ``m_se_tdata`` and ``m_se_tuser`` are unknown
     - ``rc/random_s1`` passes, with its port checker
   * - ``jv_recw``
     - ``idle``, ``ro_ready``, ``rec_aw_valid``, ``rec_w_valid``, ``rec_w_last``, ``side_aw_valid``,
       ``side_w_valid``, ``side_w_last``, ``rec_done_valid``
     - Passes. For information, ``rec_aw_addr``, ``rec_aw_len``, ``rec_w_data``, ``rec_w_strb``,
       ``side_aw_addr``, ``side_aw_len``, ``side_w_data`` and ``rec_done_data`` have unknown bits
     - ``recw/edge10_s1`` passes, with the port checker of ``jv_recw``. The ring checker bound to ``jv_ring``
       does not run, because the ring is inside the flat netlist

The register behind every ``last`` and ``error`` output of a unit is reset, and where a FIFO keeps a ``last``
bit in its entries (the beat FIFO of ``jv_recw_beat``, the output queue of ``jv_rec_syntax`` and the transform
beat queue of ``jv_md_pred``), that bit sits in a column of reset flops beside the unreset data (parameter
``FLAG_W``). The transform core keeps the ``last`` bit of its tag in reset flops the same way, cleared in
cycles without a beat.

The check is sensitive to how synthesis maps a synchronous reset, because the PDK has no flop with one, so the
reset becomes part of the D logic. An earlier netlist of ``jv_recw`` kept ``idle`` unknown, because the burst
counts of each slot held their value through a path that ABC folded into the reset term, so a count depended
on its own unknown value in both polarities. The counts now add a step in every cycle, and the check passes on
the netlist of this revision. Any other change can bring such a structure back. The X-start check was shown to
find an uninitialised control flop on a copy of the ``jv_rc`` netlist outside the repository, in which
``out_valid_reg`` took its own output as its D input: ``idle`` and ``m_se_tvalid`` were reported unknown, and
the ``rc/random_s1`` run on the same copy failed on an assertion of its checker. No other unit's netlist has
been checked, and no unit other than these two has a run listed.

Results
-------

The figures below were measured with ``make synth TOP=<unit>`` under a 16 GB address-space limit (14 GB for the
runs of ``jv_md`` and ``jv_pred``, 6 to 10 GB for the runs of this revision of ``jv_ipre``, ``jv_src``,
``jv_stream_src``, ``jv_recw``, ``jv_refc``, ``jv_ime`` and ``jv_rec_core``, which ran up to five at a time), on a
machine shared with other work (load average about 6 to 30 on 8 cores), so the times are long and vary. The time is that of the whole run, synthesis and timing, and the peak memory is the largest resident set
of the synthesis step. Cells and area include the macros, and flops exclude them. Rows marked "This revision"
were run on the sources of this revision. Rows marked "Earlier" were run on earlier sources and are kept until
their unit is run again. Flops and peak memory were not recorded then. Since those runs, ``jv_ram_1r1w`` gained
its lane and macro parameters, whose defaults build the same logic as before, the storage of ``jv_ipre``,
``jv_recw`` and ``jv_src`` changed as their design notes describe, the reader selects of ``jv_refc`` became
selects of whole words, and ``jv_refc``, ``jv_ime`` and ``jv_rec_syntax`` changed in function. A flat figure of an earlier run is the latest one taken before hierarchical mapping was added.
The rows of this revision of ``jv_src``, ``jv_stream_src``, ``jv_refc`` and ``jv_rec_core`` were run before
``jv_ram_sp`` took its row select on reads only and before the ``last`` flags of ``jv_src_unpack``, ``jv_quant``,
``jv_xfm`` and RECON were given a reset, which add a few reset flops, and were not run again.
A run marked stopped was ended after the time given, with no netlist, a run marked killed was ended by the
machine's out-of-memory handler, a run marked refused was ended by the flow's check of inferred memories, and
a run marked ended failed when the machine's disk filled.
The earlier ``jv_frame`` figures are those of the unit before the stages after LOAD were connected, when
synthesis removed the logic whose results reach no output.

.. list-table:: Unit results at 384 MHz
   :header-rows: 1

   * - Unit
     - Sources
     - Mapping
     - Cells
     - Flops
     - Area (um2)
     - Macros
     - WC setup slack (ps)
     - BC hold slack (ps)
     - Time (s)
     - Peak memory (MB)
   * - ``jv_recw``
     - This revision
     - Flat
     - 25,057
     - 4,177
     - 8,366
     - 18
     - +102.6
     - +12.7
     - 70
     - 350
   * - ``jv_ime``
     - This revision
     - Hierarchical
     - stopped
     - -
     - -
     - -
     - -
     - -
     - 3,600
     - 2,724
   * - ``jv_ime``
     - Earlier
     - Flat
     - 1,207,448
     - -
     - 174,936
     - 0
     - +812.7
     - +19.2
     - 4,451
     - -
   * - ``jv_ipre``
     - This revision
     - Hierarchical
     - 790,637
     - 77,997
     - 115,454
     - 96
     - +849.4
     - +3.2
     - 1,343
     - 2,035
   * - ``jv_ipre``
     - Wrappers gating the write data, before the copy registered the landed block
     - Hierarchical
     - 790,275
     - 77,347
     - 115,290
     - 96
     - +850.4
     - -4.0
     - 2,229
     - 2,032
   * - ``jv_ipre``
     - Before the wrappers gated the write data
     - Hierarchical
     - 786,283
     - 77,347
     - 114,832
     - 96
     - +850.3
     - -2.3
     - 1,829
     - 2,023
   * - ``jv_ipre``
     - Tiles as one module, before the one-lane write enables
     - Hierarchical
     - 786,187
     - 77,347
     - 114,796
     - 96
     - -28,931.1
     - -2.3
     - 1,870
     - 2,023
   * - ``jv_ring``
     - Earlier
     - Flat
     - 29
     - -
     - 4
     - 0
     - +1645.7
     - +20.1
     - 24
     - -
   * - ``jv_axi``
     - Earlier
     - Flat
     - 47,494
     - -
     - 6,696
     - 0
     - +675.1
     - +19.2
     - 201
     - -
   * - ``jv_rc``
     - This revision
     - Flat
     - 11,255
     - 1,574
     - 2,193
     - 3
     - +612.6
     - +4.5
     - 71
     - 315
   * - ``jv_src``
     - This revision
     - Hierarchical
     - 173,651
     - 9,841
     - 76,667
     - 240
     - +132.9
     - +14.7
     - 672
     - 726
   * - ``jv_stream_src``
     - This revision
     - Hierarchical
     - 220,185
     - 10,831
     - 572,986
     - 416
     - +152.4
     - +1.4
     - 872
     - 3,385
   * - ``jv_quant``
     - Earlier
     - Flat
     - 138,553
     - -
     - 16,954
     - 0
     - +734.6
     - +19.2
     - 742
     - -
   * - ``jv_x4``
     - Earlier
     - Flat
     - 187,273
     - -
     - 22,440
     - 0
     - +107.9
     - +19.2
     - 1,165
     - -
   * - ``jv_xfm``
     - Earlier
     - Hierarchical
     - 437,330
     - -
     - 58,635
     - 0
     - +923.3
     - +19.6
     - 1,789
     - -
   * - ``jv_rec_syntax``
     - This revision
     - Flat
     - 72,395
     - 10,116
     - 17,171
     - 29
     - +764.7
     - +7.4
     - 280
     - 461
   * - ``jv_rec_syntax``
     - Before the wrappers gated the write data
     - Flat
     - 70,709
     - 10,116
     - 17,038
     - 29
     - +735.1
     - -1.9
     - 251
     - 458
   * - ``jv_refc``
     - This revision
     - Flat
     - 726,325
     - 22,294
     - 297,292
     - 175
     - +108.3
     - +14.4
     - 3,074
     - 2,508
   * - ``jv_refc``
     - Before the wrappers gated the write data
     - Flat
     - 683,340
     - 22,294
     - 293,552
     - 175
     - +61.4
     - +14.2
     - 2,854
     - 2,401
   * - ``jv_refc``
     - Earlier
     - Flat
     - 568,916
     - -
     - 253,552
     - 130
     - +386.6
     - +19.5
     - -
     - -
   * - ``jv_frame``
     - Earlier, LOAD only
     - Flat
     - 27,772
     - -
     - 3,825
     - 0
     - +870.0
     - +19.6
     - 122
     - -
   * - ``jv_fme``
     - Earlier
     - Hierarchical
     - killed
     - -
     - -
     - -
     - -
     - -
     - 3,211
     - 17,200
   * - ``jv_md``
     - Before the one-lane write enables
     - Flat
     - stopped
     - -
     - -
     - -
     - -
     - -
     - 2,545
     - 5,585
   * - ``jv_md``
     - Earlier, before its selects changed
     - Flat
     - killed
     - -
     - -
     - -
     - -
     - -
     - 2,393
     - 14,198
   * - ``jv_pred``
     - Before the one-lane write enables
     - Flat
     - stopped
     - -
     - -
     - -
     - -
     - -
     - 3,600
     - 8,110
   * - ``jv_rec_core``
     - This revision
     - Hierarchical
     - stopped
     - -
     - -
     - -
     - -
     - -
     - 3,600
     - 5,262
   * - ``jv_rec``
     - -
     - -
     - not run
     - -
     - -
     - -
     - -
     - -
     - -
     - -
   * - ``jv_stream``
     - -
     - -
     - not run
     - -
     - -
     - -
     - -
     - -
     - -
     - -

``jv_recw`` keeps its two sample banks in 18 ``fakeregfile_128x64`` macros, written through the bit mask, where
the earlier run built 32 lane RAMs of 384 x 10 bits from flops. Its cells fell from 698,849 to 25,526 and its
synthesis from 2,484 s to 172 s. Its worst setup path now runs from the input ``ro_wr_plane`` through the bank
and lane decode to the write enable of a bank macro (7 levels, with the 780 ps input budget). Its BC hold slack
fell from +12.7 ps to +1.4 ps when the wrappers began to gate the write data. The ``ro_wr_data`` input reaches
the bank macros through that gate alone (one ``AND3x1``, 21.9 ps after the 26 ps minimum input delay), where
before it drove the data pins of both banks directly and its heavier load slowed the input's driver.

The ``jv_ime`` run of this revision (``HIER=1 make synth TOP=jv_ime``) was stopped at the limit of 3,600 s
during the ABC mapping of ``jv_ime_sad``, its 1,024-lane difference array, at a peak of 2,724 MB. It passed the
flow's ``check`` passes in seconds, where the earlier run spent most of its first 15 minutes: the strips of
``jv_ime_strip`` and ``jv_ime_coarse`` are now written a row per process, so no multiplexer is wider than one
row. The unit keeps 179,000 bits of reference and source rows in registers, each read in full or by the
quarter every cycle (see its design note). Its earlier netlist predates the last change of the unit, which
holds two output valids low during abort, and that run ended during the timing of its reset paths.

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
     - input ``pic_qp[1]`` to ``u_qp.qp_reg[0]``
     - 26
     - ``u_fifo.write_address_reg[0]`` to ``u_fifo.u_ram`` macro pin ``waddr_in[0]``
   * - ``jv_recw``
     - input ``ro_wr_plane[0]`` to the ``wen_in`` pin of a bank B macro (``u_store.u_bank_b``)
     - 7
     - input ``ro_wr_data[19]`` through the write gate to the ``wdata_in[19]`` pin of a bank A macro
   * - ``jv_src``
     - input ``rd_plane[3]`` to ``u_store.g_slot[4].u_slot.g_main[0].u_ram`` macro pin ``raddr_in[3]``
     - 16
     - ``u_assemble`` register ``nb_data[0]`` to the ``wdata_in[0]`` pin of a neighbor bank macro
   * - ``jv_stream_src``
     - input ``rd_plane[1]`` to the ``raddr_in[4]`` pin of a source slot main bank macro
       (``u_store.g_slot[0].u_slot.g_main[0].u_ram``)
     - 16
     - register ``line_waddr_reg[0]`` to the ``waddr_in[0]`` pin of the line table macro (``u_lines``)
   * - ``jv_ipre``
     - input ``abort`` to output ``in_ready``
     - 4
     - ``u_rank`` register ``best_pu[2]`` to the ``waddr_in[0]`` pin of a best-three macro (``u_cand.g_bank[0].u_best``)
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
     - 6
     - input ``ctu_desc[16]`` to ``u_mv.u_above`` macro pin ``raddr_in[0]``
   * - ``jv_xfm``
     - ``u_core.u_r16`` adder-tree register ``g_output[4].g_node[1].left[0]`` to ``u_core.data_s5_reg[503]``
     - 37
     - ``s_ready`` to output ``s_ready``
   * - ``jv_refc``
     - input ``pic_width[0]`` to ``u_store.g_group[0].g_bank[0].g_overflow.u_overflow`` macro pin ``addr_in[1]``
     - 30
     - input ``win_rd_row[4]`` to ``u_store.g_dec[4].u_dec_ram`` macro pin ``addr_in[4]``
   * - ``jv_ime``
     - input ``abort`` to ``refine_ready``
     -
     -

Known misses
~~~~~~~~~~~~

* ``jv_rc`` meets BC hold by only 4.5 ps. Its worst hold path runs from the FIFO's write address register to
  the macro's ``waddr_in``, against the flat 50 ps hold time of the fake macro library. The write data of the
  FIFO, which missed hold by 1.9 ps when it drove the macro straight from its register, is gated in the wrapper
  (section "Memories").
* ``jv_rec_syntax`` missed BC hold by 1.9 ps, from ``u_mv.column_reg[10]`` straight into ``wdata_in[10]`` of the
  above-motion macro (48.1 ps against 50 ps), until the wrappers gated the write data. It now meets hold with
  +7.4 ps, on the ``ctu_desc`` input to a read address pin of the same macro.
* ``jv_fme`` has no figure. Its hierarchical run was killed by the out-of-memory handler after 3,211 s, at a
  peak of 17.2 GB, while Yosys was in the technology mapping (``techmap``) of the ``fine`` stage, before ABC.
  Testbench and elaboration builds shared the machine at the time. The first sizing pass had finished, and 18
  distinct modules remained of the 1,026 instances.
* ``jv_ipre`` meets WC setup with +849.4 ps and BC hold with +3.2 ps (``HIER=1 make synth TOP=jv_ipre``,
  1,343 s at a peak of 2,035 MB). The earlier flat runs were killed at 6.3 GB and 10.7 GB, and the earlier
  hierarchical run was stopped after 2,373 s in the ABC mapping of ``jv_ipre_satd``, one module of 337,643
  gates, with 16 differently parameterized copies of ``jv_ipre_tile`` still to map. The tiles now take their
  position on ports, so the 16 instances are one module, their row, side and window selects pick among the few
  legal positions instead of shifting the whole row vector, and the SATD is four instances of an 8x8 block.
  Each new module was proved equal to its earlier source with Yosys (the tile at each of its 16 positions with
  ``equiv_make`` and ``equiv_induct``, the SATD by a miter and temporal induction), outside the repository. A
  run of the same sources before the one-lane write enables of ``jv_ram_1r1w`` missed WC setup by 28,931 ps,
  on a valid register that drove the mask pins of the edge store's macros. BC hold was missed by 2.3 ps, on the
  register ``nxn_data[0]`` of ``jv_ipre_rank`` straight into ``wdata_in[0]`` of the NxN parts macro (47.7 ps
  against the flat 50 ps hold time). With the write data gated in the wrappers that path passes, and the worst
  became the ``rd_data`` input, at the 26 ps minimum input delay, through the gate into ``wdata_in[0]`` of a
  source store macro (-4.0 ps, where the same path had +1.1 ps before the gate lightened the load on the
  input). The copy now registers each landed block in front of the source and edge stores, so no input drives
  a macro pin. The worst hold path is a register of ``jv_ipre_rank`` straight into a write address pin of a
  best-three macro, with +3.2 ps.
* The flat run of ``jv_pred`` (``make synth TOP=jv_pred`` with ``SYNTH_LIMIT=3600``) was stopped at the limit
  of 3,600 s in ABC, at a peak of 8,110 MB. Yosys finished the coarse and fine synthesis and the technology
  mapping in about 36 minutes and gave ABC a netlist of about 2.26 million gates, which ABC had not mapped 24
  minutes later. The load average was about 7 on 8 cores at the end of the run. The unit as read by Yosys
  (``read_slang``, ``proc`` and ``flatten``) no longer holds part-selects at computed positions. It held 56
  (``$shiftx``) with 135,680 input bits: the bank rotation and column-group selects of ``jv_pred_eval``
  (115,200 bits) and the quadrant select of ``jv_pred_score`` (20,480 bits). With them, the run was stopped at
  the same limit just after ABC had started, at 9,073 MB. What remains large is the arithmetic of the four
  interpolators: the 8-tap filters of the two ``jv_fme_interp`` instances (11,040 adders and subtractors with
  229,440 result bits) and the 1,216 multipliers of the two ``jv_fme_chroma`` instances, whose taps are chosen
  by the fraction at run time. The next largest select is the lane-to-bank write multiplexer of ``jv_pred_fetch``
  (70,069 multiplexer bits). ``jv_fme_chroma`` now computes each filter output in ``jv_fme_chroma_filter``, so
  the hierarchical run maps one filter per pass. That run (``HIER=1``, ``SYNTH_LIMIT=5400``) finished synthesis
  in 3,346 s at 4,579 MB, and its timing was stopped at the limit at about 8.5 GB, after it had printed a WC
  setup slack of -529.2 ps (one level, ``u_eval/busy_reg`` to a footprint macro's ``ren_in``) and a BC hold
  slack of -10.6 ps (the input ``src_wr_data[0]`` into a source macro's ``wdata_in``), but before its path
  reports and its check for unconstrained endpoints.
* ``jv_md``: the earlier flat run (``make synth TOP=jv_md``) was killed by the machine's out-of-memory handler
  after 2,393 s, at a resident set of 14,198 MB, in the optimization passes right after the technology mapping
  (``techmap``) of the fine synthesis. Its memory stayed under 2.3 GB for the first 34 minutes and then rose to
  14 GB within 5 minutes. The unit then held many part-selects at computed positions (``$shiftx``), which the
  technology mapping builds as barrel shifters over the whole vector, most of them in the reference gather of
  ``jv_md_ref``, where each of the 65 top and 64 left samples was selected from the 1,290- or 640-bit neighbor
  line. The gather now shifts each line once, the closing decision reads its tables by 16x16 group, and the lanes
  of ``jv_md_pred`` pick among 16 samples (see the design of the mode decision unit, section "Storage"). The table
  below counts the part-selects as Yosys reads the unit for the flow (``read_slang`` with ``JV_ASAP7_MACROS`` and
  the macros as black boxes, then ``proc`` and ``flatten``), with the width of the selected vector summed over
  them. The changed modules were compared with their previous sources by a Yosys equivalence proof
  (``equiv_make``, ``equiv_simple`` and ``equiv_induct``) outside the repository, which proved every register and
  output equal. The run of this revision (``make synth TOP=jv_md`` with ``SYNTH_LIMIT=3600``) finished the
  technology mapping and the flip-flop mapping in about 27 minutes at a peak of 5,585 MB, and handed ABC a flat
  netlist of 978,745 gates. It was stopped by hand after 2,545 s, 15 minutes into ABC and before the limit, so the
  unit has no netlist and no timing figure yet.

  .. list-table:: Part-selects at computed positions in ``jv_md``
     :header-rows: 1

     * - Module
       - Before
       - Input bits before
       - After
       - Input bits after
     * - ``jv_md_ref``
       - 166
       - 148,500
       - 37
       - 13,450
     * - ``jv_md``
       - 7
       - 34,336
       - 3
       - 7,136
     * - ``jv_md_close``
       - 22
       - 30,252
       - 20
       - 12,572
     * - ``jv_md_pred``
       - 32
       - 20,480
       - 32
       - 5,120
     * - ``jv_md_lane``
       - 32
       - 31,040
       - 32
       - 31,040
     * - ``jv_md_fifo``
       - 15
       - 12,904
       - 15
       - 12,904
     * - ``jv_ram_1r1w``
       - 18
       - 4,380
       - 18
       - 4,380
     * - ``jv_md_eval``, ``jv_md_mvp``, ``jv_md_rank``, ``jv_md_seq``, ``jv_md_score``, ``jv_md_tugen``
       - 22
       - 6,568
       - 22
       - 6,568
     * - Total
       - 314
       - 288,460
       - 179
       - 93,170

  The largest that remain are the two reference samples of each of the 16 lanes of ``jv_md_lane``, each picked
  among the 97 samples of the extended reference at a position of the lane's own. The others are single read
  ports of register tables: the walk's read of the vectors in ``jv_md``, the heads of the register FIFOs and
  the best option that the evaluation compares.
* ``jv_rec_core`` has no figure. It now passes the flow's memory check: the prediction rows of ``jv_rec_mc_buf``
  sit in two RAMs of 16 x 640 bits, and the filter window of ``jv_rec_mc_filter`` is one packed vector of 5,120
  bits. Its part-selects at computed positions fell from 911 with 494,848 input bits to 797 with 177,360 (read
  by Yosys with ``read_slang`` and ``proc``), most of the rest in ``jv_rec_lane`` and ``jv_rec_level``. Its
  hierarchical run (``HIER=1 make synth TOP=jv_rec_core``) was stopped at the limit of 3,600 s twice, in ABC
  both times: on a loaded machine during the 18th kept module, and at a peak of 5,262 MB during the 53rd,
  ``jv_rec_mc_filter``.
* ``jv_rec`` and the connected ``jv_frame`` have not been run. ``jv_rec`` contains ``jv_rec_core``, and
  ``jv_xfm`` alone takes about 25 minutes of hierarchical synthesis on this machine.
* ``jv_refc`` (``make synth TOP=jv_refc``, flat) meets WC setup with +108.3 ps. A run made before the one-lane
  write enables of ``jv_ram_1r1w`` missed it by 24,463.8 ps, because the word queue's push drove the 1,280 mask
  pins of its macros through one buffer (1,317 loads, 6.5 pF). Those pins are now tied high and the push drives
  the 28 ``wen_in`` pins. No net of the netlist drives more than 37 loads apart from the clock and one tie-low
  cell on 6,880 constant pins. The worst path runs from ``pic_width`` through the lane read's column-to-slot
  decoding and the bank's access multiplexer to the slot bits (``sub``) of the address of group 0, bank 0. Its
  last gate, an ``AOI21x1``, drives those address pins of the ten macros of the bank RAM and its chroma-word-40
  RAM (50 fF) unbuffered and takes 330 ps of the path.
* The WC setup slack of ``jv_src`` is +132.9 ps (``HIER=1 make synth TOP=jv_src``), against +171.7 ps before
  its neighbor banks moved to macros and +432.1 ps in the flat run taken before its LOAD learned to read only
  the inside of a cut CTU. The worst path runs from the ``rd_plane`` input through the clamp of a block outside
  the picture and the bank address of the read port in ``jv_src_store`` to the address pin of a slot RAM macro
  (16 levels), and it includes the 780 ps input budget. The slack is positive, so no change was made.
* ``jv_stream_src`` meets WC setup with +152.4 ps (``HIER=1 make synth TOP=jv_stream_src``), because every macro
  pin is driven from a flop or through a short gate. A macro column that lies inside one lane of ``jv_ram_1r1w``
  takes the lane's enable on ``wen_in`` with its mask held high, and the write ports of the above-line ring and
  the line table are registered in front of their macros (see the stream source design note). The BC hold slack of
  +1.4 ps is that of the line table's address register driving a macro address pin directly. The worst setup path
  runs from the ``rd_plane`` input to a read address pin of a source slot RAM (16 levels).

Inputs of ``jv_x4``
~~~~~~~~~~~~~~~~~~~

The worst setup path of ``jv_x4`` on its own starts at the ``s_pred`` input and runs through the residual
subtraction and the forward row pass (stage 1) to ``row_sum_reg``, so its slack rests on the 780 ps input
budget. In ``jv_rec_core`` and ``jv_rec``, ``s_pred``, ``s_source`` and the block attributes come straight from
the registers of ``jv_rec_pred`` (``out_pred_reg``, ``out_source_reg``, ``out_comp_reg`` and
``out_intra_reg``), so this path has the whole period there, which their figures will show once they are
run. A register inside ``jv_x4`` would add one cycle to
the 4x4 path and break the 10-cycle chain of intra 4x4 TUs, so none is added.
