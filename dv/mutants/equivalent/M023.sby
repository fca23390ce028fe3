# Equivalence of mutant M023 (a deliberate test bug) with the design, from reset. Run from the repository root
# after `python3 dv/mutants/run.py --only M023` has made the mutated copy, which that command also proves:
# TMPDIR=/tmp sby -f dv/mutants/equivalent/M023.sby
# The mutant resets last_done_reg to 1. The register is read only through complete, which needs running_reg,
# and the pop that sets running_reg clears last_done_reg in the same cycle, so the reset value never shows.
# Reset is held in the first cycle and every output of the two copies is compared in every later cycle.
# PDR proves this for all depths.

[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -sv -formal -I. gold.v
rename jv_ctl_seq jv_ctl_seq_gold
read_verilog -sv -formal -I. gate.v
rename jv_ctl_seq jv_ctl_seq_gate
read_verilog -sv -formal -I. jv_ctl_seq_miter.sv
prep -top jv_ctl_seq_miter

[files]
gold.v rtl/ctl/jv_ctl_seq.v
gate.v build/mutants/M023/rtl/ctl/jv_ctl_seq.v
jv_ctl_seq_miter.sv dv/mutants/equivalent/jv_ctl_seq_miter.sv
jv_defs.vh rtl/include/jv_defs.vh
