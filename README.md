# Jacinth-VENC

Jacinth-VENC is the pixel pipeline of a low-latency HEVC Main and Main 10 encoder in Verilog-2005. It takes
4:2:0 pictures of 8 or 10 bits up to 3840x2160, makes every CU, PU and TU decision within a fixed schedule of at
most 3,000 cycles per 64x64 CTU, and hands a syntax-element stream to an external CABAC engine and unfiltered
reconstruction with deblocking side data to an external in-loop filter engine.

```
            APB4                         AXI4 (256-bit, IDs 0-3)
             |                                   |
         +---v---+   descriptors   +-------------v--------------+
         | jv_ctl|---------------->| jv_axi                     |
         +---+---+                 +--+--------+--------+-----+-+
             |                        |ID1     |ID0     |ID2  |ID3
   +---------v--+  +---------+  +-----v--+ +---v----+ +-v-----v--+
   | LOAD       |->| SEARCH  |->| REFINE |->| DECIDE |->| RECON    |--> m_se_* (jv_rc)
   | jv_src     |  | jv_ipre |  | jv_ime |  | jv_fme |  | jv_rec   |--> m_done_*
   |            |  | jv_ime  |  |        |  | jv_md  |  | jv_recw  |
   +------------+  +---------+  +--------+  +---+----+  +----+-----+
                                                 |            |
                                          engine A (jv_xfm,  engine B (jv_xfm, jv_quant)
                                          jv_quant)          and the 4x4 path (jv_x4)
```

The documents in `doc/` are the specification:

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | Ports, registers, frame commands, memory formats, records, errors, abort and reset |
| `doc/encoding.rst` | Coding choices, stage schedules and every decision as integer arithmetic |
| `doc/transform.rst` | Transform, quantization, the 4x4 path, their interfaces and accuracy |
| `doc/microarchitecture.rst` | Stages and the interfaces between units |
| `doc/design_review.rst` | Review findings, their fixes and the tests that cover them |
| `doc/verification.rst` | Testbench, bus-functional models and test plan |
| `doc/*_design.rst` | Design notes of the units |

`sw/jv_regs.h` is the register header for software.

## Status

The frame build `jv_frame` runs I and P pictures end to end, from source frames and the reference picture in
memory to syntax-element records, reconstruction, side data and done records. `jv_ctl` issues the CTUs, and these
units carry them:

| Unit | Stage | Contents |
| --- | --- | --- |
| `jv_src` | LOAD | Source CTUs over AXI4 (ID 1) into six source slots, with neighbor lines and decimated luma |
| `jv_ipre` | SEARCH | 35-mode intra preselection with the NxN phase and the intra-candidate ring |
| `jv_ime` | SEARCH, REFINE | Decimated full search and full-pel refinement of all 85 partitions, with the coarse and integer-motion rings |
| `jv_fme` | DECIDE | Half- and quarter-pel refinement of every PU into its result store, from footprints read on window lanes 0, 2 and 4 |
| `jv_md` | DECIDE | Mode decision over skip, merge, AMVP and intra candidates on transform engine A, with the decision ring: merge and AMVP candidates of every P-picture CU, their scores and prediction samples from `jv_pred`, ranking, the three RDO passes with the prediction fetch charged in the time counter, and the closing decision |
| `jv_pred` | DECIDE | Prediction service of mode decision: luma SATD and the SSE of each plane, or the prediction samples in two slots, for a CU and a quarter-sample vector, read on window lanes 1, 3 and 5 and on all six once `jv_fme` is done with the CTU. `jv_decide_pred` in `jv_core` writes its source store from the reads of block port 2 |
| `jv_rec` | RECON | Exact intra and inter reconstruction in z-order on engine B and the 4x4 path, with its neighbor buffers and motion compensation from window port 3 |
| `jv_rec_syntax`, `jv_rec_side`, `jv_rec_mv` | RECON | Syntax records, QpY per CU with the modular QP delta, exact merge and AMVP coding of inter CUs, deblocking side data with the vector rule |
| `jv_recw` | RECON | Recon-out ring, reconstruction (ID 2) and side-data (ID 3) writes, done records |
| `jv_rc` | LOAD to SEARCH, RECON | CTU rate control, which sets each CTU's QP before SEARCH, and the syntax-element FIFO and packer with the picture records |
| `jv_refc` | SEARCH to RECON | Reference window of twelve column slots in eight banks of row-pair words over AXI4 (ID 0), edge padding, decimated luma, reference progress, four consumer ports and six DECIDE lanes |
| `jv_xfm`, `jv_quant`, `jv_x4` | DECIDE, RECON | Transform engines, quantizers and the dedicated 4x4 path |
| `jv_axi` | | The AXI4 master shared by the clients |

In a P picture the reference window fetches every column once per CTU row as the reference rows are reported,
and `jv_ime` and `jv_fme` search every CTU into the integer-motion ring and the fractional-motion store. Mode
decision forms the merge and AMVP candidates of every CU from the motion results, scores the merge candidates
on the prediction service, ranks them with the intra candidates, evaluates the inter candidates that its
passes pick against the service's prediction samples, and decides skip, merge, AMVP and intra CUs. RECON
reconstructs and codes them exactly, with motion compensation from window port 3.

Each unit has its own testbench. `top_intra` compares every output of `jv_frame` with the reference model on I
pictures, and `top_p` does the same on P pictures and also compares every motion word at the rings. `top_p` also
sweeps the column intra refresh across narrow pictures, holds every vector of a clean CTU against the clean
edge, and runs the design-review cases of P pictures (abort, reset, AXI errors, a sink stall, reference rows
reported late and out of order, and P commands carried out as I). Every `top_p` picture prints its skip, merge,
AMVP and intra CUs and its CTU QPs against the model's, and its bits beside those of the picture before. The
shared top-level environment checks the availability of every TU's neighbors with constrained intra prediction,
the motion neighbors of every inter CU in z-order, the reconstruction of every TU and every stage's busy bound.
The reference model in `dv/model` covers transforms, quantization, intra preselection, motion search, mode
decision with inter candidates, and RECON with inter CUs, and writes the expected files of the top-level tests,
whose P pictures it decides over every candidate as `jv_md` does.

The stream build `jv_stream` is built from the same `jv_core` as `jv_frame` (`jv_ctl`, `jv_axi` and every stage
after LOAD), with this unit as its LOAD stage:

| Unit | Stage | Contents |
| --- | --- | --- |
| `jv_stream_src` | LOAD | The stream build's source: `s_axis_*` intake, two-CTU-row store, a line table from which short lines are padded as they are read, a fill engine that pads cut pictures beside the stream, above-line ring of three pairs, and LOAD into the same source slots as `jv_src` |

`top_stream` runs the picture checks of `top_intra` and `top_p` on `jv_stream` with the source on `s_axis_*`,
and measures the latency of every CTU row. Its runs also send short lines, which the model pads before it codes
the picture, and check that `s_axis_tready` stays high while the store cannot be full.

Every unit that the requirements name is built. `make pnr` lays out every unit of up to 40,000 cells and fails
on the larger ones, which have no reduced-size build (see the known issues). Coverage and the formal proof of
reference-row progress are not in place yet.

## Running the checks

The test command is `make ci`, which runs `make lint`, then `make test` with `make elab` beside it at low
priority, then `make mutants`, and prints the wall time and CPU seconds of each. The top-level tests of the frame
build share one testbench build, `dv/tests/top`, and `top_stream` has its own.
`.ci/run` installs what the checks use (ffmpeg from Debian, NumPy and SciPy from PyPI) and then runs `make ci`.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang (Verilog-2005, warnings as errors) on every file list `rtl/<top>.f` |
| `make test` | The reference model's unit tests (one process per test class, two at a time) beside every testbench in `dv/tests/` on its fixed seeds, with assertions on and random initial state. Unit testbenches compile at -O0, and the two top-level testbenches and those of `ime`, `rec`, `rec_syntax`, `refc`, `stream` and `xfm`, whose runs are long, at -O1. A build recompiles only changed generated files. The top-level builds fail on a combinational loop. `make test T=name` runs one |
| `make elab` | Yosys reads each file list and fails on a latch, a combinational loop, an undriven or a multiply driven net. In `jv_frame`, `jv_stream` and `jv_rec`, the units that their own file lists check are black boxes. Lint and elab run the builds in parallel |
| `make test-long` | The runs of each test's `long_runs` file, outside CI (`make test-long T=name` for one test) |
| `make formal` | The SymbiYosys proofs in `dv/formal/` (outside CI) |
| `make synth` | Synthesis and pre-placement timing of the whole design with the OpenROAD flow on ASAP7 at 384 MHz, from `syn/config.mk` and `syn/jv.sdc`: every unit with hierarchical mapping and ABC's area script, two at a time (`SYNTH_J`), then `jv_rec`, `jv_frame` and `jv_stream` timed at both corners from the glue netlist and the timing models of their units (outside CI, `TOP=<unit>` for one) |
| `make synth-top` | The assembled timing of `jv_rec`, `jv_frame` or `jv_stream` alone (`TOP=`), from the unit timing models that `make synth` wrote (outside CI) |
| `make pnr` | Layout of every unit with the stock OpenROAD flow on ASAP7 from the same `syn/config.mk` and `syn/jv.sdc`, after `make synth`, two blocks at a time (`PNR_JOBS`, `BLOCK=<unit>` for one). A unit that `make synth` found past 40,000 cells fails at once. Each layout fails unless every net is routed, the router reports no DRC violation and the global route no overflow, the setup and hold slacks at WC and BC after extraction are not negative, no endpoint is unconstrained, the synthesized netlist started from X in Icarus leaves reset with every control output known, and the unit's listed testbench run (`dv/gate/runs`) passes on that netlist (outside CI) |
| `make gate` | Gate-level checks of one unit's synthesized netlist (`TOP=<unit>`, and `NETLIST=<file>` for another netlist such as a routed one): the X-start reset check in Icarus and the unit's listed testbench run in Verilator with the ASAP7 cell models (outside CI) |
| `make mutants` | The planted one-line faults of `dv/mutants/mutants.tsv`, each on a copy of the tree. A row expected as killed runs the one named run of its test, built from the unmutated test's objects. The mutants share the CPUs, so a compile runs on several, and the longest of the last run start first. A row counts as killed only when a check, an assertion or the watchdog fails the run. A row expected as equivalent runs its proof in `dv/mutants/equivalent`. The run ends with the counts by outcome |

Each fault that the structural checks reject is found by the tool and build below. A unit build is the file
list `rtl/<unit>.f` of a unit. In `jv_frame` and `jv_stream` the units `jv_axi`, `jv_fme`, `jv_ime`, `jv_ipre`,
`jv_md`, `jv_pred`, `jv_rc`, `jv_rec`, `jv_recw`, `jv_refc`, `jv_src` and `jv_stream_src` are black boxes,
because their own lists check them at the parameters that the builds use. The rest is elaborated in full
there: `jv_ctl`, `jv_core` and its glue (`jv_decide_pred`, `jv_decide_sync` and the stage joins). In the same
way `jv_rec` takes `jv_rec_core` and `jv_rec_syntax` as black boxes and checks the connections between them.

| Fault | Inside a unit | In `jv_ctl` and the glue of `jv_core` | Between units |
| --- | --- | --- | --- |
| Latch | Yosys on the unit build (`make elab`) | Yosys on `jv_frame` and `jv_stream` (`make elab`) | Yosys on `jv_frame` and `jv_stream`, which elaborate the connections in full |
| Combinational loop | Yosys on the unit build | Yosys on `jv_frame` and `jv_stream` | Verilator, with `UNOPTFLAT` as an error, in the builds of `dv/tests/top` (`jv_frame`) and `dv/tests/top_stream` (`jv_stream`) in `make test` |
| Undriven net | Yosys on the unit build | Yosys on `jv_frame` and `jv_stream` | Yosys on `jv_frame` and `jv_stream`, from the port directions of the black boxes |
| Multiply driven net | Yosys on the unit build | Yosys on `jv_frame` and `jv_stream` | Yosys on `jv_frame` and `jv_stream`, from the port directions of the black boxes |

Each check was shown to find its fault on a scratch copy outside the repository, one planted fault a copy: a
latch, a loop, an undriven and a multiply driven net in `jv_rc` and in `jv_ctl` (found by `make elab` on the
unit and on both shipped builds), an open and a doubly connected output of `jv_rc` in `jv_core` (found by
`make elab` on both shipped builds), and a loop through `jv_rec_syntax` and `jv_rc` (found only by the builds of
both top-level testbenches, as `%Error-UNOPTFLAT`).

`.ci/run` on a clean clone of this revision on two CPUs (`taskset -c 0,1`, `J=2`, an empty `HOME`) passed in 3,800
s: `make lint` in 117 s (181 CPU seconds), `make test` in 2,462 s (4,616 CPU seconds, 443 runs passed and 1 known
failing) with `make elab` beside it (1,194 s, 207 CPU seconds), and `make mutants` in 1,221 s (1,759 CPU seconds,
all 82 rows as expected). That is past the aim of 60 minutes. The machine was shared throughout with two layouts
and other synthesis work (load average about 15 on 8 cores), and the revision before, on a quieter machine,
passed in 2,645 s with 72 % of these CPU seconds. No six-CPU run was made of this revision.

The runs of `make test` are kept to small pictures of a few CTUs. A run that measures over many CTUs or many
pictures is in its test's `long_runs` file, and every requirement that a long run measures also has a short run
in `make test`:

| Long runs (`make test-long`) | What they measure | Short run in `make test` |
| --- | --- | --- |
| `refc`: `uhd_10bit_s11`, `uhd_8bit_s12` | Reference reads of 3840x2160 pictures | `refc/fast_1080p_s9` |
| `stream`: `uhd_10bit_s21`, `uhd_8bit_s22` | 3840-wide stream input | `stream/wide_s15` |
| `top_intra`: `rc_on_10b_q22` | Rate control over two pictures of eight CTUs at 10 bits | `top_intra/rc_on_8b_q30` |
| `top_intra`: 8 clip-kind runs at QPs 0 to 37, `lines120_8b_q22`, `axi_stress_8b_q22`, `sink_stall_8b_q22` | I pictures of every clip kind, a 56-line last row, AXI stress and a sink stall | `top_intra` runs at QPs -12, 0 and 51, `top_intra/budget1872_8b_q37`, `top_p/axi_stress_10b_q30`, `top_p/sink_stall_8b_q22` |
| `top_stream`: `p_flow_8b_q30`, `blanking_8b_q22` | P pictures on rows of 64 lines, random blanking and gaps | `top_stream/uhd_timing_p_10b_q30` |
| `top_stream`: `sink_stall_uhd_8b_q30` | Row latency with a 10,000-cycle sink stall on the 4K60 line timing (reported, not checked) | `top_stream/sink_stall_10b_q30` |
| `top_p`: `abort_8b_q30` | Abort of a P picture with reads, writes and bit counts outstanding | `top_p/abort_lag_rc_10b_q30` |
| `period`: `intra_640_8b_q30` | CTU period of an I picture of two rows of ten CTUs | `period/pan_640_8b_q30` |
| `top_p`: `lat576_8b_q30`, `lat576_reads32_8b_q30`, `lat_default_8b_q30` | Gap between done records over 42 CTUs | `period/pan_640_8b_q30`, `refc/period_576_s10` |
| `top_stream`: `uhd_3840x176_8b_q30` | Row latency of a 3840-wide stream picture on the 4K60 line timing, with a 48-line last row | `top_stream/uhd_timing_48_8b_q30`, `top_stream/uhd_timing_p_10b_q30` |
| `top_p`: `refresh_w1_wide_8b_q30` | Refresh column swept one column a picture across three CTU columns | `top_p/refresh_w1_8b_q30` (two columns) |
| `period`: `lat_default_8b_q30`, `lat576_8b_q30`, `pan_lat576_8b_q30` | CTU period of P pictures at the default and at 576 cycles of read latency | `period/pan_640_8b_q30`, `refc/period_576_s10` |
| `top_p`: `rc_p_512x320_8b_q30` | Rate control over an I picture and three P pictures of 40 CTUs: bits of each picture against PIC_BITS and the QP of every CTU | `top_p/refresh_rc_8b_q30`, `top_p/abort_lag_rc_10b_q30` |

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, Python 3 with NumPy and SciPy, and
ffmpeg.

## Measured results

Every figure below was measured by `make test` (the testbench named in parentheses, `make test T=<name>`),
`make formal` or `make synth` (`make synth TOP=<unit>`, synthesis and pre-placement timing on ASAP7 at 2.6 ns,
slow corner for setup and fast corner for hold).

| Figure | Requirement | Measured |
| --- | --- | --- |
| Transform engine throughput, all-4x4 stream (`xfm`) | 32 points per cycle | 32.0 (one 32-lane beat every 2.000 cycles) |
| Transform engine throughput, random size mixes (`xfm`) | 32 points per cycle | 32.0 |
| Transform engine latency, last input beat to first output beat, engine idle (`xfm`) | | 16 cycles |
| 4x4 path latency, one block per cycle (`x4`) | 8 cycles, so 10 from neighbors ready | 8 cycles |
| Quantizer latency and estimates (`quant`) | estimates within 4 cycles of the last beat | 6 cycles, estimates 4 cycles after |
| LOAD busy cycles per CTU, frame build (`src`) | 3,000 | 230 at 8 bits, 430 at 10 bits for a full CTU; every CTU within its schedule figure plus 64 |
| LOAD busy cycles of the 8x8 CTU of a 200x72 picture at 10 bits (`top_intra`, run `width200_10b_q37`) | schedule 44 | 44 |
| SEARCH busy cycles, full CTU (`ipre`) | 3,000 (schedule 1,728) | 1,759 |
| DECIDE busy cycles, worst CTU at budget 2,900 (`md`) | 3,000 | 2,733 on intra CTUs, 2,453 on CTUs with motion (`p_pan8_s21`) |
| RECON busy cycles, noise at QP 0 with every TU 4x4 (`rec`) | 3,000 (schedule 2,560) | 2,585 |
| RECON busy cycles, noise at QP 0 with every TU 8x8, 10 bits (`rec`) | 3,000 (schedule 2,560) | 2,589 |
| Busy cycles per stage in `jv_frame`, noise at QP 0, 8 bits (`top_intra`, run `worst_noise_8b_q0`) | 3,000 each | LOAD 226, SEARCH 1,759, DECIDE 2,733, RECON 1,981 |
| Busy cycles per stage in `jv_frame`, noise at QP -12, 10 bits (`top_intra`, run `worst_noise_10b_qm12`) | 3,000 each | LOAD 424, SEARCH 1,759, DECIDE 2,733, RECON 2,587 |
| Largest RECON busy count in `jv_frame` over every run (`top_intra`, run `pan_8b_q0_two`) | 3,000 (schedule 2,560) | 2,593 |
| Syntax beats of a noise CTU in `jv_frame` with a ready sink (`top_intra`, runs `worst_noise_*`) | one stage time | 1,163 beats in 2,013 cycles at QP 0, 8 bits; 1,615 beats in 2,600 cycles at QP -12, 10 bits |
| Intra 4x4 TU, issue to reconstruction (`rec`) | 10 cycles | 10 cycles |
| Intra 8x8 TU, issue to reconstruction, every TU 8x8 (`rec`, runs `chain8x8_8`, `worst8x8_10`) | 40 cycles | 40 cycles |
| Syntax records of a noise CTU at QP 0 with every TU 4x4 (`rec_syntax`) | one stage time | 1,622 records in 1,628 cycles |
| Read bandwidth at 500-cycle read latency (`axi`) | 0.47 beats per cycle | 1.00 beats per cycle |
| Reconstruction writer, commit to done record at 200 to 400 cycles write latency (`recw`) | | at most 1,926 cycles |
| Forward transform against SciPy's orthonormal DCT (model tests) | epsilon 0.034 | 0.0182 |
| Transpose mapping conflict-free and a permutation (`make formal`, `tpm`) | proof | pass, bounded at depth 3 with every index free |
| Ring slot ownership (`make formal`, `ring`) | proof | pass, k-induction |
| Row half and above-line pair ownership of the stream source with its fill engine (`make formal`, `stream`) | proof | pass, k-induction at depth 12 |
| Cycles with `s_axis_tready` low while the store is not full, a source that never pauses, short lines and early starts of frame (`stream`, every run with `+ready_check=1`) | 0 | 0 |
| LOAD busy cycles per CTU, stream build (`stream`) | `3 * n8 + 32` plus 64, and 3,000 | 223 on a full CTU, 37 on an 8x8 CTU, at most 63 over the figure (32x64 CTU) |
| Reference reads per P picture, 3840x2160 and 1920x1080 at 8 and 10 bits (model test `test_read_ratio`) | under 2.6 times the reference | 2.547 and 2.501 |
| Reference reads of `jv_refc` on a 1920x1080 picture at 10 bits (`refc`, run `fast_1080p_s9`) | under 2.6 times the reference | 2.501, equal to the model's bytes |
| Largest window grant wait once the pipeline is full, 576-cycle read latency (`refc`, run `period_576_s10`) | | 2 cycles, RECON period 3,006 cycles for 3,000 of work |
| Busy cycles per stage in `jv_frame` on I and P pictures with inter decisions, worst of every run (`top_p`) | 3,000 each | LOAD 430, SEARCH 1,759, REFINE 2,406, DECIDE 2,733, RECON 2,615 |
| CUs of each P picture coded as skip, merge, AMVP and intra, equal to the model's, and its bits beside the I picture's (`top_p`, runs `pan_br_8b_q22`, `pan_tl_10b_q22` and `scroll_8b_q30_three`) | | pan, QP 22, 8 bits: 25, 1, 15 and 60 CUs, 25,344 bits against 47,968; pan, QP 22, 10 bits: 22, 5, 28 and 61, 34,656 against 48,288; scroll, QP 30, second P picture: 12, 7, 31 and 45, 35,360 against 49,056 |
| Inter CUs of the P picture of a pan run on consecutive clip frames, a shift of 6 by 2 samples (`top_p`, run `pan_inter_br_8b_q30`, which fails unless more than half are inter) | most CUs inter | 48 of 68 CUs (70.6 %) and 84.4 % of the luma samples, in 32 skip, 0 merge and 16 AMVP CUs beside 20 intra |
| Coded inter CUs whose luma footprint leaves the picture across an edge of the run's corner (`top_p`, runs `pan_br_8b_q22`, `pan_bl_10b_q30`, `pan_tr_8b_q37`, `pan_tl_10b_q22`) | at least one at each corner | 7, 6, 7 and 9 (1, 0, 1 and 0 across both edges) |
| Bits of each picture with rate control on, against its budget, with a sink that counts 32 bits a record (`top_intra`, run `rc_on_8b_q30`, and `make test-long T=top_intra`, run `rc_on_10b_q22`; counts from the reference model, which the records match) | PIC_BITS | 91,264 against 20,000 (6 CTUs); 111,008 and 111,648 against 30,000 (8 CTUs). These pictures are too short for the QP, which moves at most 2 a CTU and reacts after 3 CTUs, to reach the budget |
| CTU period of `jv_frame` once the pipeline is full, I picture of ten CTUs a row: interval between CTUs at every stage boundary and mean interval of the done records (`make test-long T=period`, run `intra_640_8b_q30`) | 3,137 cycles | DECIDE 2,730 to 2,734, done records 2,434 to 2,974 |
| CTU period of P pictures once the pipeline is full, 42 CTUs, default and 576-cycle read latency (`make test-long T=period`, runs `lat_default_8b_q30`, `lat576_8b_q30`), and two pictures of 28 CTUs at 576 cycles (run `pan_lat576_8b_q30`) | 3,137 cycles | every stage boundary 2,730 to 2,734 cycles (mean 2,731), done records mean 2,746, 2,746 and 2,755, window grant wait at most 1 cycle |
| Integer-motion and fractional-motion words of every CTU in `jv_frame` against the model (`top_p`, every run) | equal | equal, 0 differing words |
| Reference reads of `jv_frame` on a P picture (`top_p`, runs `lines120_8b_q30` and `late_rows_10b_q22_three`) | under 2.6 times the reference, equal to the model's bytes | 1.844 (128x120) and 1.792 (128x128), equal to the model's bytes |
| Integer and fractional vectors of clean CTUs past the clean edge of the encoding specification, luma 8-tap and chroma 4-tap footprints (`top_p`, runs `refresh_w1_8b_q30`, `refresh_w2_10b_q22` and `refresh_rc_8b_q30`) | none | 0 of 934, 436 of them within 8 samples of the edge |
| Reference reads in a CTU row not yet reported for the reference on `s_ref_*` (`top_p`, runs `ref_first_8b_q30`, which holds the reference rows back 15,000 to 20,000 cycles, `late_rows_10b_q22_three`, `refresh_*`, `geometry_8b_q30`, `axi_error_8b_q30`, `abort_lag_rc_10b_q30`, `reset_10b_q37`, `sink_stall_8b_q22`, `axi_stress_10b_q30` and the `pan_*` runs) | none | none |
| RECON busy cycles with inter CUs, every CU of one size and TU split, noise at QP 0 (`rec`, runs `inter_cu*`) | 3,000 (schedule 2,560) | 8x8: 2,602 and 2,599 (4x4 TUs); 16x16: 1,416 and 2,609 (8x8 TUs); 32x32: 1,073 and 1,434; 64x64: 1,073 and 1,440 |
| SEARCH busy cycles of `jv_ime`, full, 56-line and 8-line CTUs (`ime`) | 3,000 (schedule 1,694 + 64) | 1,699, 1,694, 1,697 |
| REFINE busy cycles of `jv_ime`, full and 56-line CTUs (`ime`) | 3,000 (schedule 2,376 + 64) | 2,406 |
| DECIDE busy cycles of `jv_fme`, full, 56-line, 48-line and 8-wide CTUs (`fme`) | 3,000 (schedule 1,408, 792, 704 and 88, each + 64) | 1,350, 781, 706, 136 |
| DECIDE busy cycles of `jv_fme`, 56x40, 40x64, 40x48, 64x24, 24x32 and 16x16 CTUs (`fme`, the smallest also at every window phase in the `*_grant*` runs) | 3,000 (schedule 484, 616, 418, 264, 132 and 44, each + 64) | 498, 642, 459, 287, 183 to 185, 98 to 104 |
| Worst prediction request mix of a full CTU, three merge scores for each of the 85 CUs and then the pass 1 and pass 2 sample requests (`pred`, runs `mix_s17` and `mix_share_s22`) | within DECIDE's 2,900 cycles beside `jv_fme` and the closing decision | 2,971 cycles on lanes 1, 3 and 5 alone; 2,600 with `jv_fme`'s lanes lent from 1,430 cycles after the first request |
| DECIDE busy cycles of the full CTUs of a P picture under the worst request mix in `jv_frame`, 239 to 254 score and 84 or 85 sample requests a CTU (`top_p`, runs `worst_mix_8b_q30` and `worst_mix_10b_q30` at budget 1,872, `worst_mix_b2900_8b_q30` at 2,900) | `t_end + T_close + 64`: 2,920 at budget 1,872 and 2,964 at 2,900; 3,000 | 2,686 to 2,859 at both budgets, at least 61 under the bound at 1,872 and 105 under it at 2,900 |
| CTU row latency of `jv_stream` on the 4K60 line timing, 256x112 with a 48-line last row, two I pictures (`top_stream`, run `uhd_timing_48_8b_q30`) | (CTUs per row + 4) x 3,000 = 24,000 cycles | 14,768 at most, 13,433 on the 48-line row |
| The same with a 10,000-cycle sink stall in the second row (`make test-long T=top_stream`, run `sink_stall_uhd_8b_q30`) | 24,000 cycles | 20,089 |
| CTU row latency of `jv_stream` on the 4K60 line timing, I then P picture of 256x112 at 10 bits with inter decisions (`top_stream`, run `uhd_timing_p_10b_q30`) | 24,000 cycles | P picture 16,813 at most, 15,531 on the 48-line row; I picture 15,503 and 14,567 |
| CTU row latency of a 3840x176 stream picture on the 4K60 line timing (`make test-long T=top_stream`, run `uhd_3840x176_8b_q30`) | 192,000 cycles | 167,208 at most, 151,637 on the 48-line row |
| Bits of each picture with rate control on over an I picture and three P pictures of 40 CTUs, with inter decisions, against PIC_BITS, and the QP path (`make test-long T=top_p`, run `rc_p_512x320_8b_q30`; records equal to the model's) | 600,000 bits | I picture 744,608; P pictures 488,352, 353,536 and 286,784. The QP starts every picture at 30 and ends it at 32 (I), then 26, 22 and 20 |

Synthesis and pre-placement timing of each unit (`make synth TOP=<unit>`, 2.6 ns, slow corner for setup and
fast corner for hold, area including macros). Each row names the sources and mapping it was taken on: this
revision, or the sources before the write-data gate of the RAM wrappers (gate) or before the resets of the `last`
and error outputs (resets), which change the figures of the units that they touch. Hierarchical rows used ABC's
area script, the default of this revision. The flat rows used the speed script, which was the default before.
The rows with a negative slack are listed in the known issues. No full `make synth` ran on this revision.

| Unit | Sources, mapping | Cells (flops) | Area (um2) | Macros | WC setup slack (ps) | BC hold slack (ps) | Run time, peak memory |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `jv_ring` | this revision, hierarchical | 27 (4) | 4 | 0 | +1658.7 | +20.1 | 21 s |
| `jv_ctl` | this revision, hierarchical | 21,884 (3,547) | 3,026 | 0 | +838.5 | +19.2 | 85 s, 0.35 GB |
| `jv_rc` | this revision, flat | 11,255 (1,574) | 2,193 | 3 | +612.6 | +4.5 | 71 s, 0.32 GB |
| `jv_recw` | this revision, flat | 25,057 (4,177) | 8,366 | 18 | +102.6 | +12.7 | 70 s, 0.35 GB |
| `jv_axi` | before the resets, hierarchical | 48,779 (8,948) | 6,987 | 0 | +834.0 | +19.2 | 87 s, 0.47 GB |
| `jv_rec_syntax` | before the resets, flat | 72,395 | 17,171 | 29 | +764.7 | +7.4 | 280 s, 0.46 GB |
| `jv_quant` | before the resets, hierarchical | 234,772 (7,995) | 26,440 | 0 | +597.7 | +19.2 | 257 s, 1.2 GB |
| `jv_x4` | before the resets, hierarchical | 313,767 (7,269) | 34,118 | 0 | +572.8 | +19.2 | 489 s, 1.5 GB |
| `jv_xfm` | before the resets, hierarchical | 590,049 (50,060) | 71,386 | 0 | +1380.5 | +19.6 | 672 s, 2.7 GB |
| `jv_src` | before the resets, hierarchical | 180,994 (9,841) | 77,867 | 240 | +120.4 | +14.7 | 570 s, 3.0 GB |
| `jv_stream_src` | before the resets, hierarchical, speed script | 220,185 (10,831) | 572,986 | 416 | +152.4 | +1.4 | 872 s, 3.4 GB |
| `jv_refc` | before the resets, flat | 726,325 (22,294) | 297,292 | 175 | +108.3 | +14.4 | 3,074 s, 2.5 GB |
| `jv_ipre` | before the resets, hierarchical, speed script | 790,637 (77,997) | 115,454 | 96 | +849.4 | +3.2 | 1,343 s, 2.0 GB |
| `jv_ime` | this revision, hierarchical | 1,459,474 (227,875) | 203,218 | 0 | +790.8 | +19.2 | 3,754 s, 7.2 GB |
| `jv_md` | before the gate, hierarchical | 1,262,136 (108,760) | 167,337 | 78 | -1096.2 | -2.3 | 2,522 s, 5.5 GB |
| `jv_rec_core` | before the gate, hierarchical | 2,112,800 (96,347) | 265,311 | 107 | -2547.7 | -1.7 | 4,470 s, 9.2 GB |
| `jv_pred` | before the gate, hierarchical | 1,949,576 (59,937) | | 244 | -529.2 | -10.6 | synthesis 3,346 s, timing stopped at 5,400 s |
| `jv_fme` | before the gate and the filter modules of `jv_fme_chroma`, hierarchical | 3,023,051 (117,225) | 369,024 | 141 | -2986.0 | -16.2 | 4,691 s, 12.2 GB |

`jv_rec`, `jv_frame` and `jv_stream` have no assembled figure: their timing needs the models of every unit from
one run, and no full `make synth` has run.

Layout of each unit (`make pnr BLOCK=<unit>`, after route, with extracted parasitics). The first two layouts ran
before the gate-level checks joined `make pnr`, so their netlists were checked by `make gate` only, on later
sources (section "Known issues"):

| Unit | Sources | Cells | Die (um) | WC setup / hold slack (ps) | BC setup / hold slack (ps) | DRC | Run time |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `jv_ring` | before the gate and the resets | 39 | 7.2 x 7.2 | +1569.9 / +12.4 | +1704.7 / +19.0 | 0 | 950 s |
| `jv_rc` | before the gate and the resets | 13,853 | 78.6 x 78.6 | +464.1 / +6.6 | +940.1 / +2.0 | 0 | 4,115 s |
| `jv_rc` | this revision, before the last fix of `syn/pnr.sh` | 14,620 | | +621.6 / +6.7 | +853.5 / +3.2 | 0 | about 3,000 s |
| `jv_ctl` | this revision, before the last fix of `syn/pnr.sh` | 22,776 | | +517.0 / +79.6 | +792.1 / +30.1 | 0 | about 4,200 s |

## Known issues

Each line is a feature not built yet, a missed target, a known failing test run (marked `xfail:` in its
`runs` file) or a waived mutant, with its reason.

Features not built yet and checks not run:

- Coverage and the formal proof of reference-row progress are not in place.
- `make pnr` fails. It lays out only units of up to 40,000 cells after `make synth`: `jv_ring`, `jv_ctl`,
  `jv_rc` and `jv_recw`. Every other unit, from `jv_axi` (48,779 cells) to `jv_fme` (3,023,051), fails at once,
  because the units have no reduced-size build (no parameter sets their lane counts or array sizes) and their
  layout at full size does not fit the machine (the flow took 4,115 s for the 13,853 cells of `jv_rc`). The
  requirement that every unit is laid out is therefore not met, and neither is the layout of `jv_frame` and
  `jv_stream` unit by unit.
- Of the small units, only `jv_ring` and `jv_rc` have passed a layout, on the sources before the write-data gate
  of the RAM wrappers and the resets of the `last` and error outputs (table above). `jv_recw` stopped in clock
  tree synthesis on those sources with `RSZ-0060 Max buffer count reached`, and has not been laid out again. On
  this revision `jv_rc` and `jv_ctl` were routed with every net routed, no router violation and no negative
  slack at either corner (table above), but `syn/pnr.sh` then stopped on an unset variable in its gate-level
  step, so neither has a summary or a pass. The script was fixed afterwards and the layouts were not run again.
- The gate-level checks ran on unit netlists only. `make gate` (X-start reset check in Icarus and one unit
  testbench run in Verilator) passes on the netlists of `jv_rc` and `jv_recw`. `dv/gate/runs` lists no
  testbench run for any other unit, so `make pnr` checks those units' netlists with the X-start check alone. The
  synthesized netlist of `jv_frame` has run no top-level test and no X-start check. It exists only as unit
  netlists of several million cells each, and a simulation of them together was not tried.
- The stream source's word FIFO never holds more than four entries by an exhaustive search of its states made
  outside the repository, which assumes that two cuts of a picture by a start of frame are at least three cycles
  apart (the design note gives why they are at least 37). The checker asserts the level in every `stream` and
  `top_stream` run, but the formal proof of the stream source assumes the FIFO never overflows, and the intake
  has no wait on a full FIFO.
- The ready check of the `stream` unit testbench judges a full store from internal signals of the intake. The
  one of `top_stream` sees only the ports and the LOAD handshakes, so it counts a low `s_axis_tready` as an
  error only while fewer than three CTU rows are held, and it is off in runs with an abort or reset mid-picture.
- `make synth` fails, and no full run of it has finished on this revision. Each unit was run on its own, on the
  sources given in the table. `jv_md`, `jv_rec_core`, `jv_pred` and `jv_fme` miss WC setup before placement, by
  1,096, 2,548, 529 and 2,986 ps, and `jv_md`, `jv_rec_core`, `jv_pred` and `jv_fme` miss BC hold by 2.3, 1.7,
  10.6 and 16.2 ps. The setup misses are on nets that leave a kept module of the hierarchical netlist and drive
  many loads in others: ABC maps each module against a default output load, so such a net has no buffer before
  placement (in `jv_md`, one AND4 drives 81 loads of 401 fF, among them the write enables of 11 register-file
  macros; in `jv_fme`, one AO21 drives 129 loads of 641 fF). `jv_rec_core`'s worst path also has 98 levels, from
  the prediction of `u_pred` into the transform engine's input register, and has not been read further. The hold
  misses of `jv_md` and `jv_rec_core` are flops into macro data pins, taken before the write-data gate that fixed
  the same miss in `jv_ipre` and `jv_rec_syntax`. Those of `jv_pred` and `jv_fme` are inputs that drive a macro
  pin with no logic, against the flat 50 ps hold time of the fake macros. The timing of `jv_pred` stopped at
  the limit of 5,400 s after its figures were printed. None of these units was run again on this revision.
- `jv_rec`, `jv_frame` and `jv_stream` are timed from the glue netlist and the timing models of their units
  (`make synth-top`), which has not run, because no single run has produced the models of every unit. The
  largest units need about 12 GB in OpenSTA (`jv_fme`), so `make synth` with two units at a time is near the
  limit of a machine of 24 GB. The `jv_xfm` figures are those of engine A, so engine B's direct 8x8 path has not
  been timed.
- Some select rewrites made for synthesis rest partly on tests. `jv_refc_read` and `jv_refc_store` were proved
  equal to their earlier sources with Yosys only at reduced widths (2-bit samples, 4-bit bank pairs), and the
  full-width proofs ran out of time or memory. `jv_ime_strip` was proved at 64 rows of 4 bits and at 4 rows of
  800 bits, and `jv_ime_coarse`, which has no size parameter, was not proved. `jv_rec_mc_buf` now keeps its rows
  in two RAMs and forms a beat one cycle later, and the proof of `jv_rec_mc_filter` did not finish, so both rest
  on the `rec`, `rec_syntax` and `top_p` runs. The tiles and SATD blocks of `jv_ipre` and `jv_refc_port` were
  proved at full size. The split of `jv_rec_mc_filter` into 32 `jv_rec_mc_lane` modules was proved equal to the
  filter before it at full size (Yosys `sat` on a miter with every register cut, one case for each of the 8
  horizontal fractions), taking the 134 undefined constants left in the miter as 0 in both. The split of
  `jv_fme_chroma` into `jv_fme_chroma_filter` modules was proved with `equiv_induct`. Every proof ran outside the
  repository.
- The 3840x2160 runs of `jv_refc`, the stream source's 3840-wide runs and the 3840x176 run of `top_stream` are
  outside `make test` and run by `make test-long`.
- The `top_p` long runs of 42 CTUs were not run on this revision. The `period` long runs of the same clip,
  `period/pan_lat576_8b_q30` and `top_intra/rc_on_10b_q22` passed on the revision before inter decisions and
  were not run again after it.
- The read-ahead of the intra cost table of `jv_md_rank` has a bypass for a PU written in the cycle of its read.
  No `md` run reaches it, because the inter costs arrive long after the intra ranking, and no other test
  covers it. A comparison with the packed-vector table that it replaced, outside the repository under random
  stimulus, matched over 3,565 bypass reads.

Missed targets:

- `.ci/run` on two CPUs took 3,800 s on a shared machine, past the aim of 60 minutes (section "Running the
  checks"). The largest items are the two top-level testbench builds and runs of `make test` and the unit rebuild
  of each mutant.
- Three stores keep more than 4,096 bits in flops although their access would allow RAM macros, against the rule
  that such a structure is built from macros behind the RAM wrappers (section "Storage" of each unit's design
  note). They and the change that each would need are:
  - `jv_xfm`, the transpose banks of each engine (engine A in `jv_md`, engine B in `jv_rec_core`), 32,768 bits in
    32 banks of 64 x 16 with one access a bank a cycle. They would need 32 single-port macros an engine of a
    64-row shape such as `fakeram7_64x21`, which `jv_ram_sp` does not place, and placement below 4,096 bits in
    `jv_ram_sp`.
  - `jv_fme`, the source of the three lane sets, 7,680 bits with one set written and one read a cycle. A
    `jv_ram_1r1w` of 3 x 2,560 (56 `fakeregfile_32x46`) would be read a cycle early.
  - `jv_ime`, the refinement source of `jv_ime_sad`, 40,960 bits with one 8x8 block written and one quarter of
    10,240 bits read a cycle. A `jv_ram_1r1w` of 4 x 10,240 with 128 write lanes would place 223
    `fakeregfile_32x46`, each using 4 of its 32 rows.
- A P picture whose last CTU column is narrow reads a whole 32-byte beat a row for it, so the reference reads
  exceed 2.6 times the reference: 3.40 for 72x2160 at 8 bits, 2.83 at 10 bits and 2.85 for 200x2160 at 8 bits
  (the reference model's `window_fetch_bytes`, which `refc` matches byte for byte). The sizes that the
  requirements name stay under the target.
- Engine B, built with the direct 8x8 path, runs a back-to-back stream of 8x8 blocks at 2.213 cycles per beat
  (28.9 1D points per cycle, `make test T=xfm`, run `direct_size8_back_to_back`), because every block stays
  direct and each forward one closes the input for two cycles. Streams of 4x4 pairs and random mixes keep 32.
  RECON never sends such a stream, because each component has one TU in flight. Engine A has no direct path.
- The fetch charges of mode decision's time counter pay for the prediction service's merge scores as well as its
  samples, so a CTU with motion has little room for pass 2. The 8x8 and 16x16 charges are 11 cycles, above the
  service's sample stream figures of 6 and 8 on lanes 1, 3 and 5, because `make test T=top_p`, runs
  `worst_mix_8b_q30` and `worst_mix_10b_q30`, showed the service's worst request mix overrunning the bound by up
  to 307 cycles with the stream figures alone. These runs code a P picture of 192x128 at budget 1,872 whose every
  8x8 block moves on its own vector, so that every full CTU sends 239 to 254 score requests and 84 or 85 sample
  requests. The last sample request is taken 1,972 to 2,145 cycles after the accept, the commit follows 713 cycles
  after it, and DECIDE takes 2,686 to 2,859 busy cycles. With the raised charges the time counter ends at 2,760,
  and the bound `t_end + T_close + 64` of 2,920 holds with a margin of 61 cycles. The same picture at budget 2,900
  (`worst_mix_b2900_8b_q30`) takes the same cycles against a bound of 2,964, so the service, not the budget, sets
  DECIDE's time on this mix. The cost is that a full CTU with motion ends pass 1 at `t = 2,760` and gets only 44
  cycles of pass 2 at budget 2,900 (8 pass 2 evaluations in that run), and none below 2,860. A better fix, not
  built, would have the service answer the 64x64 CU's merge scores first or lend it more lanes, so that the fetch
  charges could return to the stream figures. A service slower than its figures overruns the bound (`md`, run
  `p_qp10_s26`, below).
- Mode decision weighs rate too lightly at 10 bits. The encoding specification (section "Lambda") keeps one
  lambda table for both bit depths, but a residual scaled to 10 bits has 16 times the distortion of the same
  residual at 8 bits for the same rate, so J favors intra and fewer inter CUs are coded: the consecutive-frame
  pan of `top_p/pan_inter_br_8b_q30` codes 70.6 % of its CUs as inter at 8 bits and 44.5 % at 10 bits in the
  reference model, and 62.9 % with the lambda of QP + 12 at 10 bits. The specification, model and RTL keep the
  single table, and no 10-bit run checks the inter share.
- Rate control moves the QP too slowly for a picture of 40 CTUs to meet its budget, because the QP restarts
  from the slice QP at every picture and follows the lagging counts by at most 2 a CTU: in
  `top_p/rc_p_512x320_8b_q30` the I picture ends 24 % over PIC_BITS and the P pictures 19 to 52 % under it.
- `top_stream` runs that send their pictures back to back, without the vertical blanking of a frame
  (`back_to_back_10b_q22`, `geometry_8b_q30`, `sink_stall_10b_q30`, and `p_flow_8b_q30` in `long_runs`), print row latencies above
  (CTUs per row + 4) x 3,000 cycles for the first row of a later picture, up to 29,374 against 18,000 cycles,
  because pictures do not overlap in the pipeline and the row's input lands while the picture before it still
  drains. These runs do not check the latency. The runs on the 4K60 line timing, which keep the blanking of a
  2,250-line frame, check it on every row and pass.

Known failing runs:

- `md`: `p_qp10_s26` runs the prediction service at twice its figures, and a CTU ends after 3,871 busy cycles,
  past the DECIDE bound and the 3,000-cycle bound, because the fetch charges hold only for the service at its
  own figures. At twice the figures the scores and pass 1 samples of a full CTU take about 4,000 cycles of service
  (twice the figure of the encoding specification), and pass 1, which needs all of them, always completes, so
  the bound cannot be met at that speed. Every word and pass count
  it compares matches the model.
- `top_p` `long_runs`, `lat576_8b_q30` and `lat_default_8b_q30`: these runs check the largest single gap between
  done records, which the `period` long runs of the same clip measured at 3,306 and 3,333 cycles against 3,137
  (one CTU time of 4K60 at 384 MHz) on the revision before inter decisions, although every stage boundary takes
  a CTU every 2,730 to 2,734 cycles. DECIDE sets that interval, and a gap between two done records is DECIDE's
  interval plus the difference of two RECON busy counts. The `period` test checks the interval at each stage
  boundary and the mean interval of the done records instead.
- `top_p` `long_runs`, `lat576_reads32_8b_q30`: with 576 cycles of read latency and a memory that accepts only 32
  outstanding reads, the window columns arrive too slowly, and the gap between done records reached 9,461 cycles
  against 3,137 when it was last run. The window reads one short burst per row of a column, so it needs the 48
  outstanding reads that the interface specification states.

Waived mutants (deliberate test bugs of `dv/mutants/mutants.tsv` whose expected outcome is `survived`): none.
All 82 rows are expected killed or proved equivalent. M006 (`jv_quant_est`), waived before, is proved equivalent
at the estimate outputs while `m_est_valid` is high, assuming that the pipeline registers without reset power up
equal in both copies. M050 and M080 (`jv_stream_src_intake`), dropped when the intake was reworked, are back on
the lines that now do their jobs and are killed. The verification document, section "Mutants", lists the proofs
and every row that was redrawn or given a new fault.
