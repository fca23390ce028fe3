# Equivalence of mutant M022 (a deliberate test bug) with the design. Run from the repository root after
# `python3 dv/mutants/run.py --only M022` has made the mutated copy: TMPDIR=/tmp eqy -f dv/mutants/equivalent/M022.eqy
# At rc_qp_max == QP_MAX both branches give QP_MAX, so the clip is the same.

[gold]
read_verilog -sv -Irtl/include rtl/ctl/jv_ctl_seq.v
prep -top jv_ctl_seq

[gate]
read_verilog -sv -Irtl/include build/mutants/M022/rtl/ctl/jv_ctl_seq.v
prep -top jv_ctl_seq

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
