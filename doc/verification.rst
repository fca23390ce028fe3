Verification
============

The testbenches are module-based SystemVerilog. A top-level testbench instantiates ``jv_frame`` or
``jv_stream`` and connects one bus-functional model to each port group, binds a protocol checker to each bus,
and runs a cycle watchdog. The expected results come from the Python reference model in ``dv/model/jvmodel``,
never from the design. Unit testbenches use the same models on the unit's own ports where these are AXI4,
APB4 or AXI4-Stream.

.. list-table:: Models at the top-level ports
   :header-rows: 1

   * - Port group
     - Model
     - Checker
   * - ``s_apb_*``
     - ``jv_apb_master``
     - ``jv_apb_chk`` with ``ALWAYS_READY = 1``
   * - ``m_axi_*``
     - ``jv_axi_mem``
     - ``jv_axi4_chk`` with ``READY_ALWAYS = 1``
   * - ``m_se_*``, ``s_bits_*``
     - ``jv_se_sink``
     - ``jv_axis_chk`` on each, ``READY_ALWAYS = 1`` on ``s_bits_*``
   * - ``m_done_*``, ``s_ref_*``
     - ``jv_filter_model``
     - ``jv_axis_chk`` on each, ``READY_ALWAYS = 1`` on ``s_ref_*``
   * - ``s_axis_*`` (``jv_stream``)
     - ``jv_axis_source``
     - ``jv_axis_chk``

The models live in ``dv/bfm`` and the checkers in ``dv/checkers``. The models are the design's outside world:
they check the framing and order of what they receive, and they fail the test when it is wrong, but they do not
know what the design should compute.

Running tests
-------------

Each testbench is a folder ``dv/tests/<name>`` with a file list ``test.f``, the top module ``tb_<name>`` in
``tb_<name>.sv`` and a file ``runs``. Every line of ``runs`` is one simulation, ``<run-name> <plusargs>``. A line
that starts with ``xfail:`` is a known failing case, which must also be listed in the README's known issues. An
optional ``gen.py`` writes the run's input files. It is called as ``python3 dv/tests/<name>/gen.py <rundir>
<plusargs>`` and the simulation then runs in ``<rundir>``.

``make test`` builds and runs everything, and ``python3 dv/run_tests.py --only <name>`` runs one testbench. The
runner generates C++ with ``verilator --cc --exe --main --timing --assert --x-assign unique --x-initial unique``
and the include paths ``rtl/include``, ``dv/bfm`` and the test folder. A unit testbench compiles at ``-O0``
(``--opt`` changes the level), because its compile takes longer than its runs. The top-level testbenches
``dv/tests/top`` and ``dv/tests/top_stream`` and the unit testbenches ``ime``, ``rec``, ``rec_syntax``,
``refc``, ``stream`` and ``xfm`` compile their design code at ``-O1`` (``--fast-opt``, the set
``FAST_BUILDS`` of ``dv/run_tests.py``), because their runs take two to five times longer at ``-O0``, by more
CPU time than the optimized build adds. A generated
file that holds a test program's coroutines compiles unoptimized in every build, because coroutines take many
CPU minutes to optimize and run no faster for it. Every run and build reports its CPU seconds, and the summary
of ``make test`` (``build/test_summary.json``) keeps them. The runner
recompiles only the generated files that changed. Both top-level builds turn Verilator's combinational-loop
warning (``UNOPTFLAT``) into an error in their ``test.f``, so ``make test`` fails on a loop anywhere in
``jv_frame`` or ``jv_stream``, across unit boundaries included. A run passes when the simulator exits with
status 0, printed a line that starts with ``TEST PASSED`` and printed no line with ``TEST FAILED``, ``%Error`` or
``%Fatal``. Build folders are ``build/tests/<name>``, and each run's log is ``build/tests/<name>/<run>/sim.log``.

A test folder may also hold a file ``long_runs`` in the format of ``runs``, for runs too long for CI. ``make
test-long`` runs them, on the same builds, and ``make test-long T=<name>`` runs those of one testbench.

Top-level environment
~~~~~~~~~~~~~~~~~~~~~

The top-level tests share one testbench build, ``dv/tests/top``. Its top module ``tb_top`` instantiates the
environment ``jv_top_env`` (``dv/bfm/jv_top_env.sv``) and one module per test, and runs the test that the
plusarg ``+test=<name>`` names. A test folder such as ``dv/tests/top_intra`` holds its runs, its ``gen.py`` and
its test module, and a file ``build`` that names the folder whose testbench it runs on. The runner builds that
testbench once for every test that names it and adds ``+test=<folder>`` to each of their runs.

The environment contains the design, the models and checkers of the table above, the cycle watchdog and the
checks that every top-level test needs:

* every valid and ready output and ``irq`` low in every cycle of a reset;
* ``irq`` equal to ``IRQ_STATUS`` under the enables at every read of ``IRQ_STATUS``, and falling only after a
  write of ``IRQ_STATUS`` or ``IRQ_ENABLE`` or a reset;
* the busy count of every stage at most 3,000 cycles on every CTU;
* the RECON invariants below, once a test gives the expected reconstruction of its pictures;
* the record and done checkers of the picture tests, once a test adds its pictures;
* the vector of every inter CU, decoded from its CU record and the motion neighbors that a decoder holds.

The record and done checkers compare every syntax record and every done record, in order, with the model's
files of each picture. A test adds each picture of its plan with ``env.track_picture()`` (a
``jv_picture_track`` of the package, which the test's own picture class extends) and reads its expected files
with ``env.read_records()`` and ``env.read_done()``, then sets ``env.picture_checks_on``. A picture marked
``abortable`` may end with an abort PIC_END and an abort done record anywhere. After 50 differing records the
run stops, because a picture whose record count differs would otherwise wait for the watchdog. For a reset in
mid-picture, ``env.drain_checkers()`` checks what has arrived and holds the checkers, and
``env.reset_and_resume(next)`` pulses the reset, drops what the design sent meanwhile, resumes the checkers at
the picture ``next`` and places an APB access in the first cycle after the reset. With ``env.keep_checked`` set
the checked records are also queued, with their picture, for the test to inspect.

A test calls the environment by hierarchical name (``env.power_up()``, ``env.apb_do(...)``, ``env.mem``). Every
register access goes through the environment's one APB process, because Verilator copies a model task into each
of its callers. The test ends with ``env.finish()``, which adds the checkers' and models' counts and prints the
verdict. The define ``JV_TOP_STREAM`` builds the environment around ``jv_stream`` with ``jv_axis_source`` on
``s_axis_*`` and its checker, and ``JV_TOP_CORE`` gives the path of the pipeline below the design instance
(``dut`` by default) for the taps of the statistics and of RECON. A test module keeps its own monitors quiet until its ``main`` task runs, because
every test module of the build is present in every run.

Seeds
~~~~~

Every run line sets ``+seed=N``. Each model seeds its own random stream from ``N`` and its instance name, so a
change of knobs in one model does not change the traffic of another. The runner derives
``+verilator+seed`` from the same ``N`` for Verilator's random initial state. A failing run is repeated exactly
by running its line again.

Writing a testbench
~~~~~~~~~~~~~~~~~~~

List ``dv/bfm/jv_tb_pkg.sv`` first in ``test.f``, then the models and checkers the testbench uses, then the RTL,
then the testbench. Hold every reset low for a few cycles at time zero, because the models start from reset.
Every testbench instantiates ``jv_watchdog`` with a limit that fits its longest run.

Call the model tasks right after a rising clock edge, as a task that waits on ``@(posedge clk)`` does. The
models return results sampled on rising edges. Four Verilator 5.052 behaviors shape the code, and a new
testbench must respect them too:

* Two non-blocking assignments to one signal in one time step, made by a task that resumed from a clock wait,
  may take effect in the wrong order. Task-driven outputs (``jv_apb_master``, ``jv_axis_source``) therefore
  change only in the low half of the clock, with blocking assignments, and those tasks return on a falling
  edge.
* Updates that a package function makes to a module variable through an ``inout`` argument can be lost by the
  optimizer. Random streams are objects of the class ``jv_rng`` for this reason.
* A variable declared with an initializer inside an ``always`` block is static, so the initializer runs once.
  Declare it ``automatic`` or assign it separately.
* ``before`` is a keyword.

Models
------

Knobs are set by plusargs at time zero or by the functions below at any time. A plusarg name is the model's
``NAME`` parameter, an underscore and the knob (``+mem_rd_lat_max=200`` for the default memory name ``mem``).
Probabilities are in permille. Counters and logs are public variables that a testbench reads by hierarchical
reference (``u_mem.rd_bytes[0]``).

AXI4 memory: ``jv_axi_mem``
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The memory is an AXI4 slave with 256-bit data, 40-bit addresses and 4-bit IDs, whose store is an associative
array of 32-byte lines. Bytes never written read as the fill byte. It accepts write data before its address,
applies the write strobes, returns the bursts of one ID in order and those of different IDs in any order, and
interleaves the beats of different IDs. Reads of a burst are answered from the store at the time each beat is
presented, and a write is in the store once its data and address have both been accepted.

It checks the master's bursts against the interface specification: INCR, 32-byte size, 1 to 16 beats, 32-byte
aligned start, no 4 KB crossing, zero ``lock``, ``cache``, ``prot`` and ``qos``, and WLAST on exactly the last
beat. A violation fails the test (``$error``) unless the parameter ``QUIET`` is set, and is counted in
``legal_errors``. Reset drops every transaction in progress, keeps the store, and holds every valid and ready
output low. Connect its ``rst_n`` to the design's reset.

.. list-table:: Plusargs (prefix ``mem_``)
   :header-rows: 1

   * - Knob
     - Default
     - Meaning
   * - ``rd_lat_min``, ``rd_lat_max``
     - 8, 60
     - Read latency range in cycles, from AR acceptance to the first beat offered
   * - ``wr_lat_min``, ``wr_lat_max``
     - 4, 40
     - Write response latency range, from the last beat written
   * - ``long_lat``, ``long_permille``
     - 500, 0
     - A burst takes ``long_lat`` cycles with probability ``long_permille`` (1000 for every burst)
   * - ``aw_stall``, ``w_stall``, ``ar_stall``
     - 150 each
     - Probability that the ready output is low in a cycle
   * - ``r_gap``, ``b_gap``
     - 150 each
     - Probability of no response in a cycle where one could be offered
   * - ``r_interleave``
     - 250
     - Probability of switching to another ID between two beats of a burst
   * - ``reorder``
     - 1
     - 1: any ready ID may go next. 0: bursts complete in acceptance order across all IDs
   * - ``max_reads``, ``max_writes``
     - 32, 32
     - Outstanding bursts before AR or AW is held off
   * - ``fill``
     - 0
     - Value of bytes never written
   * - ``junk_msb``
     - 0
     - 1: pictures loaded at 10 bits get nonzero junk in bits 15 to 10 of each sample
   * - ``err_lo``, ``err_hi``, ``err_resp``, ``err_dir``
     - none, 2, 3
     - Address range (hex) answered with ``err_resp`` (2 SLVERR, 3 DECERR); ``err_dir`` bit 0 reads, bit 1 writes
   * - ``rd_err_id``, ``rd_err_nth``, ``rd_err_resp``
     - none, 1, 2
     - The ``rd_err_nth`` read burst of ID ``rd_err_id`` is answered with ``rd_err_resp``
   * - ``wr_err_id``, ``wr_err_nth``, ``wr_err_resp``
     - none, 1, 2
     - The same for write bursts
   * - ``verbose``
     - 0
     - Print legality messages of a quiet memory

.. list-table:: Functions and tasks
   :header-rows: 1

   * - Call
     - Effect
   * - ``set_read_latency(low, high)``, ``set_write_latency(low, high)``, ``set_long_latency(cycles, permille)``,
       ``set_stalls(aw, w, ar)``, ``set_gaps(r, b)``, ``set_interleave(permille, random_order)``,
       ``set_outstanding(reads, writes)``
     - Change the knobs above
   * - ``add_error_burst(write, id, nth, resp)``
     - The ``nth`` next burst of ``id`` (1 is the next one) on the read or write channel gets ``resp`` on every
       beat or on its B
   * - ``add_error_range(low, high, resp, reads, writes)``
     - Read beats inside the range, and write bursts with a beat inside it, get ``resp``
   * - ``clear_error_rules()``
     - Remove both kinds of rule
   * - ``clear_counts()``, ``print_counts()``
     - Reset or print the statistics below
   * - ``outstanding()``, ``wait_idle()``
     - Bursts and buffered beats in flight; wait until there are none
   * - ``read_byte``, ``write_byte``, ``read_word``, ``write_word``, ``read_line``, ``write_line``,
       ``read_bytes``, ``write_bytes``, ``fill``, ``copy``, ``copy_region``, ``clear_memory``
     - Backdoor access in zero time; words are little-endian 16 bits
   * - ``load_picture(picture, luma, chroma, luma_stride, chroma_stride)``
     - Store a ``jv_picture`` in the memory format of the interface specification
   * - ``load_picture_file(path, frame, width, height, ten_bit, luma, chroma, luma_stride, chroma_stride)``
     - The same from a raw file; returns 0 and fails the test when the file is missing or short
   * - ``read_picture(x0, y0, width, height, ten_bit, luma, chroma, luma_stride, chroma_stride)``
     - Return a region as a ``jv_picture`` with the raw 16-bit samples
   * - ``capture_picture(path, x0, y0, width, height, ten_bit, luma, chroma, luma_stride, chroma_stride)``
     - Write a region to a raw file

.. list-table:: Statistics
   :header-rows: 1

   * - Variable
     - Contents
   * - ``rd_bursts[id]``, ``rd_beats[id]``, ``rd_bytes[id]``
     - Read bursts accepted, beats and bytes (32 a beat) transferred
   * - ``wr_bursts[id]``, ``wr_beats[id]``, ``wr_bytes[id]``
     - Write bursts accepted, beats written and bytes with their strobe set
   * - ``rd_error_bursts[id]``, ``wr_error_bursts[id]``, ``error_log``
     - Bursts answered with an error, and a queue of them (direction, ID, burst address, response, cycle)
   * - ``rd_latency_min[id]``, ``rd_latency_max[id]``
     - Cycles from AR acceptance to the first beat offered
   * - ``rd_outstanding_max[id]``, ``wr_outstanding_max[id]``
     - Largest number of bursts waiting for data or a response
   * - ``uninit_beats[id]``
     - Read beats of lines never written
   * - ``interleaves``, ``reorders``, ``w_before_aw``
     - Beats that switched ID inside a burst, bursts completed ahead of an older one, W beats taken before their AW
   * - ``legal_errors``
     - Burst legality violations

APB4 master: ``jv_apb_master``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The master serializes calls from several processes. Before each access it waits a random number of idle cycles,
with random values on the address and data lines while PSEL is low. Reads drive PSTRB to zero. A reset during an
access drops it and returns ``slverr = 1``. A call made right after the rising edge on which the testbench
releases reset (``rst_n <= 1``), preceded by ``immediate()``, drives the setup phase in the first cycle after
reset.

.. list-table:: Tasks
   :header-rows: 1

   * - Call
     - Effect
   * - ``write(addr, data, slverr)``, ``write_strb(addr, data, strb, slverr)``, ``read(addr, data, slverr)``
     - One access, returning PSLVERR
   * - ``write_ok(addr, data)``
     - Write, and fail the test on PSLVERR
   * - ``expect_read(addr, expected, mask = '1, expect_slverr = 0)``
     - Read, and fail the test when ``data & mask`` or PSLVERR differ
   * - ``poll(addr, mask, value, tries, found)``
     - Read until ``(data & mask) == value``
   * - ``write_frame_registers(cmd)``
     - Write the 21 frame registers from a ``jv_frame_cmd_t``
   * - ``push_frame(cmd, slverr)``
     - Write the frame registers, then 1 to CMD; ``slverr`` is the answer to the push
   * - ``set_idle(low, high)``, ``immediate()``
     - Idle cycles before each access; no idle cycles before the next one

.. list-table:: Plusargs (prefix ``apb_``)
   :header-rows: 1

   * - Knob
     - Default
     - Meaning
   * - ``idle_min``, ``idle_max``
     - 0, 3
     - Idle cycles before each access
   * - ``wait_limit``
     - 1000
     - Wait states after which the access fails the test
   * - ``junk_idle``, ``random_prot``
     - 1, 1
     - Random address and data while idle; random PPROT
   * - ``verbose``
     - 0
     - Print every access

The counters are ``writes``, ``reads``, ``slverrs``, ``wait_states`` and ``reset_drops``.

Entropy-engine sink: ``jv_se_sink``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sink takes syntax-element records on ``m_se_*`` and returns one bit count per CTU packet on ``s_bits_*``. It
follows the packet framing of the interface specification and fails the test on a violation: PIC_START and
PIC_END alone in their packets, CTU packets opened by CTU_START in raster order starting at address 0 with the
column, row and last-CTU flag that the PIC_START size gives, the picture index of PIC_START in every CTU_START
and PIC_END, and the PIC_END packet count. An aborted PIC_END may cut a CTU packet short; that packet gets no bit
count.

The bit count of a packet is ``bits_per_record`` times its records (CTU_START included) plus ``bits_per_ctu``,
with the packet's CTU address and picture index. Counts leave in packet order. Each count waits for a random
number of further packets, 0 to ``lag``, or for the next PIC_END, or for ``bits_wait`` cycles, whichever comes
first.

``tready`` is low at random, and for programmed stalls of a given length starting after a chosen cycle, record
or CTU_START. Records are kept in the queue ``records`` (type, data, tlast, cycle, index) and optionally written
to a log, one line per record: the type name, tlast, and the 128-bit data in 32 hex digits
(``CTU_START 0 0000...``).

.. list-table:: Plusargs (prefix ``se_``)
   :header-rows: 1

   * - Knob
     - Default
     - Meaning
   * - ``stall``
     - 50
     - Probability of ``tready`` low in a cycle
   * - ``stall_cycle``, ``stall_record``, ``stall_ctu``, ``stall_len``
     - none, 10000
     - A programmed stall of ``stall_len`` cycles after the given cycle, record number (from 0) or CTU address
   * - ``bits_per_record``, ``bits_per_ctu``
     - 32, 0
     - Bit count rule
   * - ``lag``, ``bits_wait``
     - 3, 20000
     - Largest lag in packets; cycles after which a count leaves anyway
   * - ``bits_gap``
     - 100
     - Probability of no count in a cycle where one could be offered
   * - ``bits``
     - 1
     - 0 sends no counts
   * - ``keep``, ``log``
     - 1, none
     - Keep records in the queue; log file name
   * - ``check``, ``verbose``
     - 1, 0
     - Framing checks; print messages of a quiet sink

.. list-table:: Functions, tasks and results
   :header-rows: 1

   * - Name
     - Use
   * - ``add_stall_at_cycle(cycle, cycles)``, ``add_stall_at_record(record, cycles)``,
       ``add_stall_at_ctu(index, address, cycles)``
     - Programmed stalls; ``index`` -1 matches every picture
   * - ``set_bits_rule(per_record, per_ctu)``, ``set_lag(ctus, wait_cycles)``
     - Bit count knobs
   * - ``inject_bits(index, address, count)``
     - Queue a count that matches no packet, behind the counts already queued
   * - ``open_log(path)``, ``close_log()``
     - Record log
   * - ``pop_record(record)``, ``wait_pictures(count)``, ``wait_bits_drained()``
     - Blocking queries
   * - ``ctu_log``
     - One entry per CTU packet: picture, address, beats, complete, first and last cycle, bit count
   * - ``picture_log``
     - One entry per picture: index, size, packets, aborted, start and end cycle
   * - ``record_count``, ``type_counts[type]``, ``packets_done``, ``pictures_ended``, ``bits_sent``,
       ``stall_cycles``, ``max_packet_beats``, ``errors``
     - Counters

Filter-engine model: ``jv_filter_model``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model takes done records on ``m_done_*`` with random ``tready`` stalls and sends one reference-progress
record on ``s_ref_*`` for each CTU row whose done records have all arrived, a random delay after the row's last
one, in row order. It checks that done records come in CTU order from address 0 with the column, row and last
flag of the picture size, that a picture ends (last flag or abort record) before the next one starts, and that
an abort record carries zero address fields. An abort record ends the picture, and rows not complete by then are
never reported. Reports already scheduled are still sent, as late reports that the design must drop.

The picture size comes from ``set_picture_size`` (or per picture index from ``set_picture_size_for``). Without a
size the model reports a row when the next row's first done record arrives, or at the last CTU, and skips the
column checks.

To make the reference follow the reports, wait on the event ``report_event`` and copy the row
(``report_index``, ``report_row``, ``report_last``) from the reconstruction to the reference buffer with the
memory's ``copy_region``. The event fires in the cycle the report is first offered, before the design can see
it. Injected and early reports do not fire it.

.. list-table:: Plusargs (prefix ``flt_``) and functions
   :header-rows: 1

   * - Knob or call
     - Default
     - Meaning
   * - ``stall``
     - 100
     - Probability of ``tready`` low in a cycle
   * - ``delay_min``, ``delay_max``; ``set_delay(low, high)``
     - 20, 200
     - Cycles from a row's last done record to its report
   * - ``gap``
     - 100
     - Probability of no report in a cycle where one could be offered
   * - ``withhold``; ``set_withhold(value)``
     - 0
     - Hold every report back until cleared
   * - ``early_next``; ``set_early_next(value)``
     - 0
     - After each report of picture ``p``, also report the same row of picture ``p + 1``, which has not started
   * - ``width``, ``height``; ``set_picture_size(width, height)``, ``set_picture_size_for(index, width, height)``
     - 0, 0
     - Picture size in luma samples
   * - ``inject_report(index, row, last)``
     -
     - Queue any report behind the queued ones
   * - ``inject_report_first(index, row, last)``
     -
     - Queue any report ahead of every report not yet presented, ready at once
   * - ``check``, ``verbose``
     - 1, 0
     - Order checks; print messages of a quiet model

Results are ``done_log`` (each record with its cycle), ``sent_log``, ``done_count``, ``abort_count``,
``error_flag_count`` (records with bit 38 set), ``reports_sent`` and ``errors``; ``wait_reports_drained()``
waits for the report queue to empty.

Stream source: ``jv_axis_source``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The source sends a picture in the line order of the interface specification: luma lines 0 and 1, CbCr line 0,
luma lines 2 and 3, and so on, four 16-bit samples a beat, ``tuser[0]`` on the first beat of the picture and
``tlast`` on the last beat of each line. With ``junk`` set the bits above the sample and the samples beyond the
width in the last beat are random. Blanking is a random number of idle cycles before each line and before each
picture. A line period, when set, starts every line (luma or CbCr) that many cycles after the previous one, so a
picture takes 1.5 times its height in line periods; a line that cannot start in time counts in
``period_overruns``. A reset while sending drops the rest of the picture and sets ``dropped``.

.. list-table:: Plusargs (prefix ``axis_``) and functions
   :header-rows: 1

   * - Knob or call
     - Default
     - Meaning
   * - ``hblank_min``, ``hblank_max``, ``vblank_min``, ``vblank_max``; ``set_blanking(hmin, hmax, vmin, vmax)``
     - 0, 8, 20, 100
     - Idle cycles before a line and before a picture
   * - ``gap``; ``set_gap(permille)``
     - 50
     - Probability of a valid gap before a beat
   * - ``line_period``; ``set_line_period(cycles)``
     - 0
     - Line cadence, 0 for none
   * - ``junk``
     - 1
     - Random bits above the samples and beyond the width
   * - ``fault_picture``, ``short_line``, ``short_beats``, ``long_line``, ``long_beats``, ``early_sof_line``
     - none
     - Faults of picture number ``fault_picture`` (from 0); line numbers count every line in stream order
   * - ``inject_short_line(line, beats)``, ``inject_long_line(line, beats)``, ``inject_early_sof(line)``
     -
     - Faults of the next picture: a line shorter or longer by ``beats`` beats, or a picture cut after
       ``line - 1`` so that the next one starts early
   * - ``inject_line_beats(line, beats)``
     -
     - Line ``line`` of the next picture has ``beats`` beats. Any number of lines can be set
   * - ``send_picture(picture)``, ``send_file(path, frame, width, height, ten_bit)``
     -
     - Send a ``jv_picture`` or a frame of a raw file
   * - ``verbose``
     - 0
     - Print each picture

Results are ``line_log`` (picture, line, beats and the cycles of its first and last transfer), ``pictures_sent``,
``lines_sent``, ``beats_sent``, ``stall_cycles``, ``period_overruns`` and ``reset_drops``.

Watchdog: ``jv_watchdog``
~~~~~~~~~~~~~~~~~~~~~~~~~

The watchdog counts cycles. At its limit it prints ``TEST FAILED`` with the cycle and stops with ``$fatal``. The
limit is the parameter ``LIMIT`` or ``+watchdog=N``, and ``set_limit`` raises it. With ``IDLE_LIMIT`` or
``+watchdog_idle=N`` it also fails after that many cycles without a pulse on its ``progress`` input, and
``+watchdog_report=N`` prints the cycle count every ``N`` cycles.

Shared package: ``jv_tb_pkg``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Item
     - Use
   * - ``jv_rng``
     - Random stream: ``new(name)`` seeds from ``+seed`` and the name; ``next()``, ``range(low, high)``,
       ``chance(permille)``
   * - ``jv_plusarg_int``, ``jv_plusarg_hex``, ``jv_plusarg_string``
     - A plusarg value or a default
   * - ``jv_frame_cmd_t``, ``jv_frame_cmd_layout(width, height, ten_bit, inter, qp, base)``
     - A frame command, and a legal one with minimum strides and its seven buffers placed one after another
   * - ``jv_pic_size_word``, ``jv_pic_ctrl_word``, ``jv_stride_word``
     - Register words of a command
   * - ``jv_min_stride``, ``jv_ctu_columns``, ``jv_ctu_rows``, ``jv_picture_footprint``
     - Geometry
   * - ``jv_pic_start_*``, ``jv_ctu_start_*``, ``jv_pic_end_*``, ``jv_bits_record``, ``jv_done_record``,
       ``jv_ref_record``, ``jv_se_type_name``, ``jv_se_record_t``
     - Record fields and builders
   * - ``jv_picture``
     - A 4:2:0 picture of raw 16-bit samples: ``get``, ``set``, ``fill_random``, ``read_file``, ``write_file``,
       and ``compare`` (called on the expected picture, it counts and prints differing samples of a region)

Picture files are raw planar 4:2:0 frames back to back, Y then Cb then Cr, one byte a sample at 8 bits and a
little-endian 16-bit word at 10 bits. These are ffmpeg's ``yuv420p`` and ``yuv420p10le`` raw formats.

Checkers
--------

The checkers are modules of concurrent assertions with the bus signals as inputs, instantiated next to a model
or bound to the design:

.. code-block:: systemverilog

   bind jv_frame jv_axi4_chk #(.READY_ALWAYS(1'b1)) u_axi_chk (
     .clk(clk), .rst_n(rst_n), .awid(m_axi_awid), .awaddr(m_axi_awaddr), /* every AXI signal */
     .rready(m_axi_rready));

A failing property calls ``$error``, which stops Verilator at the first error. With ``QUIET`` set the checker
only counts. Each property has its own counter (``fail_*``) and ``failures`` is their sum, so a test can check
that a planted fault fired the intended property.

.. list-table:: Properties
   :header-rows: 1

   * - Checker
     - Counter
     - Property
   * - ``jv_axi4_chk``
     - ``fail_aw_hold``, ``fail_w_hold``, ``fail_b_hold``, ``fail_ar_hold``, ``fail_r_hold``
     - A valid stays high with stable payload until ready
   * -
     - ``fail_reset``
     - No valid or ready is high in a cycle with ``rst_n`` low
   * -
     - ``fail_known``
     - No valid or ready is X out of reset
   * -
     - ``fail_aw_legal``, ``fail_ar_legal``
     - INCR, 32-byte size, 1 to 16 beats, 32-byte aligned, no 4 KB crossing, zero attributes, checked while valid
   * -
     - ``fail_w_count``
     - WLAST on exactly the last beat of its AW's length, in AW order, whether data or address comes first
   * -
     - ``fail_r_count``, ``fail_r_orphan``
     - RLAST on exactly the last beat of the oldest outstanding read of its ID; no read data for an ID with
       nothing outstanding
   * -
     - ``fail_b_orphan``
     - No write response for an ID without a completed write burst
   * -
     - ``fail_ready``
     - With ``READY_ALWAYS``: RREADY and BREADY high whenever RVALID or BVALID is
   * - ``jv_apb_chk``
     - ``fail_enable``, ``fail_setup``, ``fail_entry``, ``fail_end``
     - PENABLE only with PSEL; a setup phase is followed by an access phase, which follows a setup phase; PENABLE
       falls after the transfer
   * -
     - ``fail_hold``, ``fail_stable``
     - An access phase holds until PREADY; address, control and write data are stable through the transfer
   * -
     - ``fail_read_strobe``, ``fail_reset``, ``fail_known``
     - PSTRB zero on reads; PSEL, PENABLE and PREADY low in reset; no X on PSEL and PENABLE, or on PREADY and
       PSLVERR in an access phase
   * -
     - ``fail_ready``
     - With ``ALWAYS_READY``: no wait states
   * - ``jv_axis_chk``
     - ``fail_hold``, ``fail_reset``, ``fail_known``, ``fail_ready``
     - TVALID held with stable TDATA, TUSER and TLAST until TREADY; TVALID and TREADY low in reset; no X; with
       ``READY_ALWAYS``, TREADY high whenever TVALID is

The reset properties check the interface specification as written: in every cycle in which ``rst_n`` is low,
including the first, the valid and ready outputs are low. The X properties can fire only in a four-state
simulator, because Verilator is two-state; under Verilator they are present but cannot fail. The burst-count
properties are computed by helper logic and report one cycle after the transfer at fault.

Invariants in the top-level test
--------------------------------

The top-level environment checks the three invariants of the requirements while the pictures run, from taps
inside RECON and on the stage statistics of ``jv_frame``, and ``top_intra`` and ``top_p`` turn the RECON
checks on:

.. list-table::
   :header-rows: 1

   * - Invariant
     - Where it is observed
     - Check
   * - Every prediction uses only samples that a decoder holds at that point in z-order
     - The TU jobs that ``jv_rec_pred`` issues, with the availability of each 4-sample unit of the left and
       above neighbors and of the corner
     - The testbench keeps the 4x4 units of each component that RECON has reconstructed in the picture, and
       whether each came from an intra or an inter TU. For an intra TU, a unit marked available must be inside
       the picture and reconstructed, and a unit inside the picture and reconstructed must be marked available.
       With constrained intra prediction (a P picture with refresh on) the unit must also be intra. Writes of
       the issue cycle count as reconstructed, because the neighbor store forwards them. An inter TU is
       predicted from the reference, so only its kind is kept, and an inter TU in a picture coded as I fails
   * - The same for the motion neighbors of inter CUs
     - Every CU record on ``m_se_*``, in decoding order
     - The testbench decodes the vector of each inter CU from its merge index, or its predictor flag and
       MVD, and the merge and AMVP candidates of the neighbors A1, B1, B0, A0 and B2 that a decoder holds at
       that point: inside the picture, decoded earlier in z-order and inter (H.265 clauses 6.4.1, 6.4.2 and
       8.5.3.2). ``top_p`` compares each decoded vector with the model's vector of that CU
   * - Each chosen TU reconstructs exactly to ``clip(pred + inverse(dequant(quant(forward(residual)))))``
     - Every beat that RECON writes into its neighbor store, which is the TU's final reconstruction
     - Every sample against the model's reconstruction of the picture, which the model computes per TU by that
       formula. The run fails if no TU was seen
   * - A budget assertion holds in every stage
     - ``stat_valid`` and ``stat_cycles`` of every stage at the ``jv_ctl`` inputs
     - Every count against 3,000, and STAGE_LAST and STAGE_MAX against the schedule table of the encoding
       specification: at most the figure plus 64 cycles of fill and drain. The run fails if a stage other than
       REFINE reports nothing. ``top_p`` checks the same on P pictures, with RECON held to 3,000 only. Beyond
       the specification, the runs also hold SEARCH, LOAD of the frame build and, in ``top_p``, REFINE to at
       least their figure. The picture shapes of the suite meet that; a picture of 16x16 CTUs would not (LOAD
       50 against 56)

Self-test of the models
-----------------------

``dv/tests/bfm_selftest`` runs the models against each other and against small drivers and models written in
the testbench. Expected values are computed there independently: register words and record layouts are typed
from the interface specification, picture files are parsed and addressed by the testbench's own code, and AXI
read data is compared with a byte-level shadow of every write. It covers:

* the APB master against a register model with random wait states: read-back, unmapped addresses, partial
  strobes, write-one-to-clear, ``push_frame`` word by word and a refused fifth push, idle cycles, a reset in the
  middle of an access, and accesses in the first cycle after a reset of several cycles and of one cycle;
* the memory against a master with random ready stalls and write data ahead of addresses: data, per-ID order,
  RLAST, interleaving and reordering (or their absence in strict order), latency bounds, long latency, byte and
  burst counts per ID, errors by burst number and by address range, and a reset with transactions outstanding;
* picture loading at 8 and 10 bits read back over AXI, junk upper bits, and captured regions compared with the
  source files;
* the sink: records, packet sizes, the log file, bit counts and their lag, an aborted picture with a cut packet,
  an injected count, and a programmed stall of exactly 10,000 cycles;
* the filter model: report order and delay, error flags, withheld and early reports, an abort after one and a
  half rows, rows inferred without a picture size, and the report event;
* the stream source: samples and line order at 8 and 10 bits, blanking, junk bits, short and long lines, early
  start of frame, line cadence, and a reset in the middle of a picture;
* the package's record helpers against the typed layouts;
* every checker property except the X properties, and the legality checks of the memory and the framing and
  order checks of the sink and filter model, each fired by a deliberately broken driver on a separate bus with
  the checker or model quiet.

The watchdog's failure path is not exercised, because a run that reaches it fails.

Mutants
-------

``make mutants`` runs the deliberate test bugs of ``dv/mutants/mutants.tsv``, and ``python3 dv/mutants/run.py
--only <id>`` runs one row. Each row is a one-line fault: a file and line, the line's text, the faulty text, one
run of a unit testbench and the expected outcome. The runner copies ``rtl`` and ``dv`` to
``build/mutants/<id>``, refuses a row whose line no longer reads as its text, and applies the fault to the copy.

.. list-table:: Expected outcomes
   :header-rows: 1

   * - Expected
     - What the runner does
   * - ``killed``
     - Runs the named run on the copy. A failure counts as a kill only when a check, an assertion or the
       watchdog reported it
   * - ``equivalent``
     - Runs ``dv/mutants/equivalent/<id>.sby`` or ``<id>.eqy`` on the design and the copy. Anything but a pass
       counts as not proved
   * - ``survived``
     - A waiver. The requirements allow two, each with its reason in the README's known issues

The runner ends with a line of counts by outcome (killed, proved equivalent, survived with the waived among them,
and other, which is a time-out, a build error, a failed proof or a changed line), then the number of rows with
and without their expected outcome, and it fails if any row differs. ``make ci`` runs the whole table. No row is
waived.

.. list-table:: Rows proved equivalent
   :header-rows: 1

   * - Row
     - Fault
     - Proof
   * - M006 (``jv_quant_est``)
     - The estimate outputs also load in cycles where ``m_valid`` stays low
     - SymbiYosys k-induction on a miter of the two copies from reset. ``m_valid`` is compared in every cycle
       and the estimates while it is high, which is all that the port table of ``jv_quant`` defines (Transform
       and quantization path, section "jv_quant"). Every consumer in the design reads them only then.
       The pipeline registers without reset or feedback are merged between the copies, so the proof assumes
       that they power up equal in both
   * - M022 (``jv_ctl_seq``)
     - ``>`` turned into ``>=`` in the clip of ``rc_qp_max``
     - eqy. At equality both branches give ``QP_MAX``
   * - M023 (``jv_ctl_seq``)
     - Reset value of ``last_done_reg``
     - SymbiYosys PDR on a miter from reset, every output in every cycle
   * - M073 (``jv_rec_mv_list``)
     - The constant 1 of a compare written two bits wider
     - eqy. The compare gives the same result
   * - M076 (``jv_rec_mv``)
     - ``<`` turned into ``<=`` in the z-order compare
     - eqy. The compare never sees a block against itself

The header of each proof file says what it compares and why.

Changes to the table
~~~~~~~~~~~~~~~~~~~~

Rows move to their new line numbers when their files change. The rows below changed more than that.

.. list-table::
   :header-rows: 1

   * - Row
     - Change
     - Reason
   * - M050, M080 (``jv_stream_src_intake``)
     - Dropped, then added back with their original faults on the lines that now do their jobs. M050 drops the
       negation of the start-of-frame term in the run state of the beat-use decision (``run_state &&
       !head_sof``), where it was on ``ready_next``. M080 turns ``picture_start = head_use && starting`` into
       ``||``, where it was on ``axis_use``. Both are killed by ``stream/square_8bit_s1``
     - The rework of the intake for the fill engine, with its input FIFO, replaced both lines, and the two rows
       were dropped while their logic stayed in the design. M082 and M083, drawn at that time, stay
   * - M010 (``jv_md_close``)
     - Same fault on the same line
     - The line was re-indented
   * - M035 (``jv_fme_fetch``)
     - New fault, twice: ``first_reg <= 1'b1`` to ``1'b0``, then the inverted bit of ``fine_row_b``, then the
       row pair of ``pend_row0``
     - Each earlier line was removed by a rework of the fetch. Every version was expected killed
   * - M041 (``jv_fme_fetch``)
     - The same ``&&`` to ``||`` on ``issue && inside_b``, moved from ``pend_valid`` to ``pend_valid_b``
     - The valid pipe was split into ``pend_valid_a`` and ``pend_valid_b``
   * - M037, M038
     - Same faults, moved from ``jv_win_hold`` to ``jv_rec_win``
     - The window hold moved into RECON
   * - M079 (``jv_ctl``)
     - Redrawn on ``cmd_accept``
     - Its line, the geometry select of the stream count, was removed
   * - M006
     - Waived, then proved equivalent
     - See above
   * - M019, M069, M078
     - Expected ``survived`` for a time, now killed by ``rec_syntax/ip_random_8``, ``rec/inter_abort_short_8``
       and ``ctl/stream_s4``
     - Tests were added that reach them (inter CUs, a four-cycle flush, stream pictures of different
       geometry)
   * - M022, M023
     - Expected ``survived``, now proved equivalent
     - The proofs were written

No other row was redrawn or given a new fault, and no row that survived at the time was redrawn, rewritten or
dropped.

Test plan
---------

Status is the result of the test's runs through ``dv/run_tests.py``, which ``make test`` calls, and of
``make formal`` for the proofs.

.. list-table::
   :header-rows: 1

   * - Area
     - Test and runs
     - What it checks
     - Status
   * - Models and checkers
     - ``bfm_selftest``: 4 runs
     - As listed under Self-test of the models
     - passed
   * - Reference model
     - ``dv/model/tests`` (``make test`` runs them first)
     - Transforms against NumPy products and the SciPy bounds, quantizer, intra prediction, preselection, mode decision and RECON with an independent record decoder
     - passed
   * - Transform engine
     - ``xfm``: 32 runs
     - Every output beat against the model, both directions, all sizes, DST, 8 and 10 bits, extreme inputs, block order and the latency rule, 32 1D points per cycle on all-4x4 streams and random mixes, reset in traffic, random attributes on all beats but a block's first. The same with the direct 8x8 path of engine B, with the timing of every direct block
     - passed
   * - Transpose memory
     - ``tpm``: 8 runs; ``make formal`` (``tpm``)
     - Transposed reads of every size against the testbench's own transpose; the proof that the mapping is conflict-free and a permutation
     - passed
   * - RAM wrapper on macros
     - ``ram``: 2 runs
     - ``jv_ram_1r1w`` and ``jv_ram_sp`` built with ``JV_ASAP7_MACROS`` on the macro models of ``dv/macros``, in shapes that cover every macro shape, multi-row, padded and unpadded tilings and the behavioral array. Every read, the held output and reads of the word being written against a reference array
     - passed
   * - Single-port RAM wrapper on macros
     - ``ram_sp``: 3 runs
     - ``jv_ram_sp`` built with ``JV_ASAP7_MACROS`` on the fakeram7 models of ``dv/macros``, in eight shapes that cover the six macro shapes, padded and unpadded tilings and two macro rows. Every read and the held output in every cycle against a reference array
     - passed
   * - Quantizer
     - ``quant``: 8 runs
     - Levels, dequantized values and estimates against the model for every QP, size, component and bit depth, the 16-bit clips, estimate timing
     - passed
   * - 4x4 path
     - ``x4``: 7 runs
     - Levels, reconstruction and estimates against the model, one block a cycle, fixed latency
     - passed
   * - AXI master
     - ``axi``: 9 runs
     - Data, order and routing per client, write order, errors reported, reads while writes stall, 500-cycle latency, reset in traffic
     - passed
   * - Source load
     - ``src``: 10 runs
     - Every slot block, plane, decimated block and neighbor group against the testbench's picture model, partial CTUs, 8 and 10 bits, errors, abort, slow memory, the source beats of each picture and the LOAD schedule figure of each CTU
     - passed
   * - Slot ownership
     - ``make formal`` (``ring``)
     - No slot given twice or before its release, none lost, flush frees all (k-induction)
     - passed
   * - Registers, queue, reset, abort
     - ``top_regs``: 12 runs
     - Reset values, access types, unmapped offsets, partial strobes, command checks at each boundary, queue full, pushes in the cycle of a pop, reset in traffic and an access in the first cycle after reset, abort with reads outstanding and the sink stalled, the PIC_START and abort PIC_END records, bit-count errors
     - passed. Since the environment gained the shared checkers only ``regs_s1`` was run, and it passed
   * - Control unit alone
     - ``ctl``: 13 runs
     - ``jv_ctl`` of both builds with the APB master, the APB checker and ``jv_ctl_chk``, and a model of the
       stages that takes CTUs and returns their done records and picture-end records. The reset value of every
       register, a write and read of every RW register, RO writes ignored, the MD_BUDGET range, partial
       strobes, unmapped and unaligned offsets, CMD, the error causes with ERR_ADDR and the interrupt, the stage
       statistics with STATS_CLEAR, an idle abort and its record, and a reset in the access phase of a write with
       an access in the first cycle after it. In the stream build, pictures of changing size and bit depth
       with first beats before, in and after the pop cycle, across a reset and an abort in traffic.
       ``stream_width``, ``stream_height`` and ``stream_ten_bit`` are compared in every cycle with the command
       that the next first beat belongs to, whenever that is the running picture or the first, second or third
       queued command. The bit-count check in both builds, with every count taken on ``s_bits_*`` compared with
       the matched counts that ``jv_ctl`` passes to rate control: an abort after the first CTU packet, 255
       one-CTU pictures and a ten-CTU picture with rate control that takes the aborted picture's index again,
       with each count returned as its packet is sent (``bits_wrap``); two pictures aborted after their first
       packet with every count held back, then a count of each and a count of a picture never started
       (``bits_aborted``); counts lagging across an abort while the next picture's counts follow in order, and
       counts of an aborted picture that arrive after a later picture's, which must set ERR_CAUSE[4]
       (``bits_lag``)
     - passed
   * - Intra preselection
     - ``ipre``: 15 runs
     - Every candidate word against the model, edges and partial CTUs, abort and reset, busy cycles against the schedule
     - passed
   * - DECIDE join
     - ``decide_sync``: 6 runs
     - ``jv_decide_sync`` under random accepts, commits, ``jv_fme`` done and window frees, service busy periods,
       and aborts and resets in mid-CTU. Every output in every cycle against a model of the join: the CTU end in
       the first cycle with the commit, the done and an idle service, ``imv_release`` at every end and
       ``win_free`` at the end of a CTU whose window ``jv_fme`` freed, neither during an abort,
       ``fme_rd_grant`` in the odd cycles from the accept, and ``all_lanes`` from the done until the end. The
       cycle of the done and the end cycle are not checked for ``all_lanes``, because the microarchitecture
       document does not fix them
     - passed
   * - Mode decision
     - ``md``: 29 runs, 7 of them known failing
     - Decision words, ``R_ctu``, pass counts and engine-A beats against the model, budgets 1,872 to 2,900, partial CTUs, abort and reset, busy cycles. On P pictures also every CU's merge and AMVP candidates, ``J_satd`` and ``J_skip``, with models of jv_fme's motion results and of the prediction service
     - passed, 7 known failing (README)
   * - RECON
     - ``rec``: 25 runs
     - Reconstruction, records, side data, levels, CU events and busy cycles of the whole stage against the model,
       every CU size, NxN, TU split, QP -12 to 51, partial CTUs, sink stalls, abort, reset, constrained intra, the
       4x4 and 8x8 chain latencies
     - passed
   * - RECON syntax and side data
     - ``rec_syntax``: 18 runs
     - Every record and side-data byte against the model, modular QP deltas, NxN, TU splits, sink stalls, worst-case record rate
     - passed
   * - Reconstruction writer
     - ``recw``: 7 runs
     - Memory contents against the testbench's picture, bytes outside the picture untouched, error bits of done records, abort with writes in flight
     - passed
   * - Syntax packer
     - ``rc``: 6 runs
     - Records in order with picture start and end, 10,000-cycle stall, aborts
     - passed
   * - Top-level intra
     - ``top_intra``: 15 runs; ``long_runs``: 11 runs outside ``make test``
     - ``jv_frame`` intra pictures against the model: records, reconstruction, side data, done records, MD_PASSES
       and the completion registers, at 8 and 10 bits, slice QPs -12 to 51, a width of 200, budget 1,872 with a
       56-line last row, noise with every packet within one stage time, AXI errors, abort and reset under
       traffic. ``long_runs`` adds the clip kinds at QPs between the extremes, a 56-line last row at the default
       budget, AXI stress and a 10,000-cycle sink stall on I pictures, which ``make test`` covers on P pictures
       in ``top_p``. The three invariants are checked inside the run: each TU's
       neighbor availability against the units a decoder holds in z-order, each TU's reconstruction against
       the model as RECON writes it, and every stage's busy count against 3,000 and the schedule table. Rate
       control on, with the QP moving at every CTU from the fourth on (a run of two pictures at 10 bits is in
       ``long_runs``). Two pictures aborted after their first CTU packet with every bit count held back until
       both aborts are done, then the counts of the earlier picture and of the later one, which must set no
       ERR_CAUSE bit, and a picture after them against the model (``abort_counts_8b_q30``, also in
       ``top_stream``). The index wrap: an abort after the first CTU packet, 255 pictures of
       16x16 and a ten-CTU picture with rate control that takes the aborted picture's index again and must
       complete within 50,000 cycles of the picture before it (``index_wrap_8b_q30``)
     - every run passed in ``make test`` of this revision. ``long_runs`` passed on the revision before inter
       decisions
   * - Top-level P pictures
     - ``top_p``: 22 runs, 2 of them known failing; ``long_runs``: 6 runs outside ``make test``, 3 of them
       known failing
     - ``jv_frame`` on an I picture followed by P pictures, each on the reconstruction of the picture before it,
       at 8 and 10 bits: records, reconstruction, side data, done records, MD_PASSES and the completion registers
       against the model's encoder with its full decisions over skip, merge, AMVP and intra candidates. Every
       run prints, per picture, its skip, merge, AMVP and intra CUs from the CU records against the model's, its CTU QPs against
       the model's, and the bits that the sink counted beside those of the picture before it. The pan runs count
       the coded inter CUs whose luma footprint, 3 samples left and 4 right (or above and below) wider on a
       fractional component for the 8-tap filter, leaves the picture across an edge of the run's corner, and
       those that leave across both, and fail when the first count is zero. Every P picture also prints its
       inter CUs (skip, merge and AMVP) as a share of its CUs and of its luma samples, and with
       ``+inter_share_min=50`` the run fails unless more than half of the CUs of every P picture are inter.
       ``pan_inter_br_8b_q30`` codes two consecutive frames of the pan clip, a shift of 6 by 2 samples, and
       its P picture has 48 inter CUs of 68 (70.6 %) with 84.4 % of the luma samples, in 32 skip, 0 merge and 16
       AMVP CUs beside 20 intra CUs, measured by ``make test T=top_p``. The corner runs take clip frames five
       apart, so the shift of 30 by 10 samples uncovers 35 % of a 128x64 picture, most of it coded intra in 8x8
       CUs, and under half of their CUs are inter (41 of 101 in ``pan_br_8b_q22``). At 10 bits the model codes
       the clip of ``pan_inter_br_8b_q30`` with 57 inter CUs of 128 (44.5 %), so no 10-bit run carries the
       check. The ``worst_mix_*`` runs drive the prediction service's worst request mix: a 192x128 picture of
       smooth texture (ffmpeg noise under two passes of a 5-tap binomial filter) followed by a P picture whose
       every 8x8 block moves on its own full-sample vector, at most 2 samples each way and distinct from its
       neighbors', at budget 1,872 at 8 and 10 bits and at budget 2,900 at 8 bits. With ``+mix_report=1``
       every DECIDE CTU of a P picture prints its busy count against ``t_end + T_close + 64``, with ``t_end``
       taken from ``jv_md``'s time counter at the commit, and the run fails when a CTU exceeds it or 3,000,
       when ``t_end`` differs from the model's, or when the score requests (taken on ``jv_pred``'s request
       port) differ from the model's merge candidates or the sample requests from its inter evaluations of
       passes 1 and 3. ``+mix_scores_min=235`` and ``+mix_samples_min=80`` fail the run when a full CTU sends
       fewer, so that content which misses the mix cannot pass. Every full CTU sends 239 to 254 score and 84 or
       85 sample requests, and DECIDE takes 2,686 to 2,859 busy cycles against the bound of 2,920 at budget
       1,872 and of 2,964 at 2,900, at least 61 and 105 cycles inside it. STATUS is read
       at every poll, and FORCED_INTRA must match the picture that STATUS names. The run also compares every
       CTU's 86 integer-motion words (as REFINE commits its slot) and 85 fractional-motion words (as ``jv_fme``
       writes its store) with the encoder's motion search. Panning whose vectors
       leave the picture at each corner, scrolling, noise, a 56-line last row, AXI stress, late reference rows,
       and an abort of a P picture followed by a P command that runs as an I picture. The bytes read on ID 0
       equal the model's fetch plan and stay under 2.6 times the reference, and every reference read must lie
       in a CTU row that ``s_ref_*`` has reported for the reference picture's index. Column intra refresh
       moves one column a picture across two CTU columns and two columns a picture across three (one column
       across three in ``long_runs``). In every clean CTU, each integer and fractional vector is held against
       the clean edge ``Xc`` from the encoding specification alone: the last luma column that the 8-tap filter
       reads (4 right of the integer position for a fractional vector) must lie left of the 4 columns that luma
       deblocking changes and the 1 that SAO adds, and the last chroma column of the 4-tap filter (2 right) left
       of the 1 column of chroma deblocking and the 1 of SAO. Rate control moves the QP at every CTU from the
       fourth on across a refresh column. The review cases: reference rows held back while the rows of the
       picture being coded are reported first, an abort with reference reads, write bursts and bit counts of
       finished CTUs outstanding (also with counts lagging six CTUs and rate control on in the next picture), a
       reset with reads and writes in flight and an APB access in the first cycle after it, SLVERR on reference
       reads and DECERR on a side-data write, a 10,000-cycle sink stall in the middle of a row, and P commands
       after a size change, a bit-depth change, an abort and a reset, each carried out as I. The unit checkers of
       ``jv_refc``,
       ``jv_ime`` and ``jv_fme`` and a checker of the connection (shared block ports, the grant of block port 2,
       stage joins, slot releases, window port 3, the 3,000-cycle bound of every stage) are bound inside the
       shared build, so they also watch ``top_intra`` and ``top_regs``.
       ``long_runs`` holds runs at 576 cycles and at the default read latency that check the CTU period once the
       pipeline is full against 3,137 cycles, the CTU time of 4K60 at 384 MHz
     - every run passed in ``make test T=top_p`` of this revision. ``long_runs``: ``rc_p_512x320_8b_q30`` passed on the
       revision before the fetch charges were raised, the 3 known failing runs (README) and
       ``refresh_w1_wide_8b_q30`` were not run on it
   * - CTU period
     - ``period``: 1 run; ``long_runs``: 4 runs outside ``make test``
     - ``jv_frame`` on the P-picture testbench and its model checks, an I and a P picture of ten CTUs a row, and
       in ``long_runs`` an I picture of two rows of ten CTUs and P pictures at 576 cycles and at the default read
       latency. From the sixth CTU of each picture
       on, the interval between two
       CTUs accepted at each stage boundary (SEARCH, REFINE, DECIDE and RECON) must stay within 3,137 cycles,
       the CTU time of 4K60 at 384 MHz, and so must the mean interval of the done records
     - every run passed in ``make test`` of this revision; ``long_runs`` passed on the revision before inter decisions
   * - Reference window
     - ``refc``: 14 runs
     - Every window read of the four ports and of DECIDE's second lane against the model, requested bytes against
       the model, padding at the four corners, 56-line rows, widths 16 to 200, 4 KB crossings, reference rows
       reported late and after the picture start, the complete flag, an I picture, slow memory with outliers
       and an error response, abort and reset while consumers hold CTUs, the CTU period at 576 cycles of latency
     - passed
   * - Integer motion search
     - ``ime``: 16 runs
     - Every coarse result and integer-motion word against the model, noise and smooth content, panning to each
       corner, cut CTUs, clean CTUs at the refresh limit, stalls and late grants, abort and reset, QP -12 and
       51, busy cycles of SEARCH and REFINE
     - passed
   * - Fractional motion search
     - ``fme``: 14 runs
     - Every fractional-motion word against the model as soon as ``fmv_count`` passes it, the chroma
       interpolation against the model, panning into the padded corners, cut CTUs, clean CTUs, vectors at the
       range limits, abort, reset and a one-cycle reset, an I picture
     - passed
   * - Stream build source
     - ``stream``: 49 runs, 2 more in ``long_runs``; ``make formal`` (``stream``)
     - Every slot block and neighbor group against the model, 8 and 10 bits, cut CTUs, 48-line and 56-line last
       rows, stream faults, abort and reset, and the review cases at unit level: a source that stalls for 500
       cycles before the CbCr line that ends each row, and a back-to-back source with a 12,000-cycle consumer
       stall mid-row and a 48-line last row. The ready rule with a source that never pauses, under 12 one-beat
       lines from line 0, 3, 6 or 9 of pictures 64 to 128 wide and 32 high, 16 lines of 17 of 20 beats at 80x48,
       pictures whose every line is short with random lengths, and chains of pictures each cut by the next
       start of frame
     - passed; ``long_runs`` passed by hand
   * - Stream build
     - ``top_stream``: 12 runs, 4 more in ``long_runs``
     - Every output of ``jv_stream`` against the model on I and P pictures, and the review cases at the top
       level: the row latency of every row on the 4K60 line timing with a 48-line last row, a back-to-back
       source, a 2,000-cycle row-end stall, and 10,000-cycle sink stalls mid-row (random blanking and gaps, and
       P pictures on rows of 64 lines, in ``long_runs``). A size change and
       then a bit-depth change between pictures that follow each other on the stream, each P command carried
       out as I with FORCED_INTRA, and the geometry that ``jv_stream_src`` samples with each picture's first beat
       against the picture's own command. The ready rule, which fails a low ``s_axis_tready`` while fewer than
       three CTU rows are held (rows opened on the stream less rows handed out by LOAD), on a back-to-back source,
       on a store that fills behind a 20,000-cycle sink stall, and under short lines (12 one-beat lines, 16 lines
       of 17 of 20 beats, and pictures whose every line is short), which the model codes padded and which set
       ERR_CAUSE[2]
     - every run passed in ``make test`` of this revision. ``long_runs`` passed by hand before the eight-bank window
   * - Reference progress
     - ``top_p``: runs ``late_rows_10b_q22_three``, ``ref_first_8b_q30`` and ``abort_lag_rc_10b_q30``
     - Review case: a filter-engine model that follows every row report with one for the next picture index,
       back-to-back P pictures with reports 2,000 to 8,000 cycles late, reference rows held back while the rows
       of the picture being coded are reported first, and an abort of a P picture with reference reads in
       flight, compared with the model
     - see ``top_p``
   * - Rate control
     - ``rc_qp``: 13 runs
     - ``QP_n`` of every CTU against the model under two bit-count latencies, a late count that makes CTUs wait,
       both QP limits at 8 and 10 bits, QP moving at every CTU, abort with counts returning late, stray counts,
       rate control off, budgets under 32 bits, 1080p and 2160p grids. The review case also runs at the top
       level in ``top_intra/rc_on_8b_q30``, ``top_p/refresh_rc_8b_q30`` and ``top_p/abort_lag_rc_10b_q30``. In
       ``top_p/long_runs``, ``rc_p_512x320_8b_q30`` runs rate control over an I picture and three P pictures of
       40 CTUs, long enough for the lagging counts to act, and prints each picture's bits against its budget and
       the QP of every CTU against the model
     - passed, and ``rc_p_512x320_8b_q30`` passed in ``make test-long``
   * - Mode decision budget
     - ``md`` runs at budget 1,872
     - Review case: pass 1 and the closing decision complete at the smallest legal budget, on partial CTUs down to
       8 samples
     - passed

The design-review findings and the tests that cover them are listed in the design review document.
