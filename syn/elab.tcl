# Elaboration check of one build

set top $::env(ELAB_TOP)

# Take the named units as black boxes. The shipped builds name every unit that its own file list checks at the
# same parameters, so that the design is elaborated once in all.
set boxes {}
if {[info exists ::env(ELAB_BLACKBOX)]} {
  foreach unit $::env(ELAB_BLACKBOX) {
    lappend boxes --blackboxed-module $unit
  }
}

# Read and elaborate
yosys read_slang -f rtl/$top.f --top $top {*}$boxes
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean

# Fail on latches, loops, undriven and multiply driven nets
yosys select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr}
yosys check -assert

yosys tee -o build/elab/$top.stat stat
