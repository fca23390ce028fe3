# Equivalence of mutant M073 (a deliberate test bug) with the design. Run from the repository root after
# `python3 dv/mutants/run.py --only M073` has made the mutated copy, which that command also proves:
# TMPDIR=/tmp eqy -f dv/mutants/equivalent/M073.eqy
# The mutant widens the constant 1 to 18 bits, and the 17-bit magnitude compares equal to it exactly when it
# equals the 17-bit constant.

[gold]
read_verilog -sv -Irtl/include rtl/rec/jv_rec_mv_list.v
prep -top jv_rec_mv_list

[gate]
read_verilog -sv -Irtl/include build/mutants/M073/rtl/rec/jv_rec_mv_list.v
prep -top jv_rec_mv_list

[strategy sat]
use sat
depth 10

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
