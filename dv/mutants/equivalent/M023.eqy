# Equivalence of mutant M023 (a deliberate test bug) with the design. Run from the repository root after
# `python3 dv/mutants/run.py --only M023` has made the mutated copy: TMPDIR=/tmp eqy -f dv/mutants/equivalent/M023.eqy
# The register is cleared by every picture start and read only while a picture runs, so its reset value is
# never seen.

[gold]
read_verilog -sv -Irtl/include rtl/ctl/jv_ctl_seq.v
prep -top jv_ctl_seq

[gate]
read_verilog -sv -Irtl/include build/mutants/M023/rtl/ctl/jv_ctl_seq.v
prep -top jv_ctl_seq

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
