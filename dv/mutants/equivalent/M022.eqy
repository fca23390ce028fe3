# Equivalence of mutant M022 (a deliberate test bug) with the design. Run from the repository root after
# `python3 dv/mutants/run.py --only M022` has made the mutated copy, which that command also proves:
# TMPDIR=/tmp eqy -f dv/mutants/equivalent/M022.eqy
# At rc_qp_max == QP_MAX both branches give QP_MAX, so the clip is the same.
# Induction in Yosys (the sat strategy) proves every partition, far faster than SymbiYosys, which stays as the
# fallback.

[gold]
read_verilog -sv -Irtl/include rtl/ctl/jv_ctl_seq.v
prep -top jv_ctl_seq

[gate]
read_verilog -sv -Irtl/include build/mutants/M022/rtl/ctl/jv_ctl_seq.v
prep -top jv_ctl_seq

[strategy sat]
use sat
depth 10

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
