# Equivalence of mutant M076 (a deliberate test bug) with the design. Run from the repository root after
# `python3 dv/mutants/run.py --only M076` has made the mutated copy, which that command also proves:
# TMPDIR=/tmp eqy -f dv/mutants/equivalent/M076.eqy
# z_before never compares a block with itself: the A0 block is one column left of the CU and the B0 block one
# row above it, so less-than and less-or-equal agree.

# The RAMs are read as black boxes, the same in both designs, so their outputs are free. The neighbor
# coordinates are renamed away, so that no partition cuts them off from the CU position they come from.

[gold]
read_verilog -sv -lib -Irtl/include rtl/common/jv_ram_1r1w.v
read_verilog -sv -Irtl/include rtl/rec/jv_rec_mv_list.v rtl/rec/jv_rec_mv.v
prep -flatten -top jv_rec_mv
rename -hide w:x_left w:y_up w:x_end w:y_end w:x_last w:y_last w:span

[gate]
read_verilog -sv -lib -Irtl/include rtl/common/jv_ram_1r1w.v
read_verilog -sv -Irtl/include build/mutants/M076/rtl/rec/jv_rec_mv_list.v build/mutants/M076/rtl/rec/jv_rec_mv.v
prep -flatten -top jv_rec_mv
rename -hide w:x_left w:y_up w:x_end w:y_end w:x_last w:y_last w:span

[strategy sat]
use sat
depth 10

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
