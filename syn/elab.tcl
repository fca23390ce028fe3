# Elaboration check of one build

set top $::env(ELAB_TOP)

# Read and elaborate
yosys read_slang -f rtl/$top.f --top $top
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean

# Fail on latches, loops, undriven and multiply driven nets
yosys select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr}
yosys check -assert

yosys tee -o build/elab/$top.stat stat
