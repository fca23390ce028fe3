# Equivalence of mutant M006 (a deliberate test bug) with the design at the outputs that carry meaning, from
# reset. Run from the repository root after `python3 dv/mutants/run.py --only M006` has made the mutated copy,
# which that command also proves:
# TMPDIR=/tmp sby -f dv/mutants/equivalent/M006.sby
# The mutant loads m_rate, m_dist, m_nonzero and m_user of jv_quant_est whenever sum_last is set, also in cycles
# where sum_valid_reg is low and m_valid stays low. m_valid and every other register keep the design's logic.
# What is compared: the miter holds reset in the first cycle, then asserts in every later cycle that m_valid is
# equal, and that m_rate, m_dist, m_nonzero and m_user are equal whenever m_valid is high. They are not compared
# while m_valid is low. This is the meaning that the port table of jv_quant in "Transform and quantization path",
# section jv_quant, gives them: m_est_valid marks the estimates of a block, once per block, and the other
# m_est_* ports carry those estimates. No document defines the estimate outputs while m_est_valid is low, and
# none says that they hold their value. Every consumer in the design samples them only with m_est_valid high:
# jv_md_eval adds them into its sums only on est_valid (its take and finish), jv_md leaves est_nonzero unused,
# and jv_rec_feed passes est_nonzero and est_user on only as the payload of result_valid, which jv_rec_core and
# jv_rec_ctl read only with that valid. A testbench that sampled the outputs with m_est_valid low would tell the
# mutant apart.
# How: the copies are flattened and opt_merge merges the cells that are identical in both. This merges the
# pipeline registers that have neither reset nor feedback (error_*, cost_reg, square_* and sum_*, which are
# loaded from the inputs in every cycle), so the proof assumes that these power up equal in both copies. The
# registers with feedback (first_reg and acc_*) and the four output registers stay separate, with free power-up
# values. expose makes first_reg and acc_* ports of each copy, and the miter asserts that the copies agree on
# them while a block is open, which makes the comparison inductive. The inputs are free, so the proof does not
# use the rule that s_valid never rises in two consecutive cycles. USER_W is the default of 8, and the tag bits
# only pass through. Both copies use the design's jv_quant_square, which the mutant does not change.
# k-induction proves this for all depths.

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_verilog -sv -formal -I. gold.v
rename jv_quant_est jv_quant_est_gold
read_verilog -sv -formal -I. gate.v
rename jv_quant_est jv_quant_est_gate
read_verilog -sv -formal -I. jv_quant_square.v
proc
expose jv_quant_est_gold/w:first_reg jv_quant_est_gold/w:acc_* jv_quant_est_gate/w:first_reg jv_quant_est_gate/w:acc_*
read_verilog -sv -formal -I. jv_quant_est_miter.sv
prep -top jv_quant_est_miter
flatten
opt_merge
opt_clean
stat

[files]
gold.v rtl/quant/jv_quant_est.v
gate.v build/mutants/M006/rtl/quant/jv_quant_est.v
jv_quant_square.v rtl/quant/jv_quant_square.v
jv_quant_est_miter.sv dv/mutants/equivalent/jv_quant_est_miter.sv
jv_defs.vh rtl/include/jv_defs.vh
