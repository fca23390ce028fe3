# Merge module copies

set dedup_script [file join [file dirname [info script]] dedup.py]
set dedup_base $::env(OBJECTS_DIR)/jv_dedup
design -save jv_original

# Map every copy onto its kept module and drop the copies
write_rtlil $dedup_base.il
set pairs [exec python3 $dedup_script $dedup_base.il 2>@stderr]
foreach line [split $pairs "\n"] {
  lassign [split $line " "] copy kept
  chtype -map $copy $kept
}
hierarchy -top $::env(DESIGN_NAME)
design -save jv_merged

# Check that both designs flatten to the same netlist
flatten
write_rtlil $dedup_base.merged.il
design -load jv_original
flatten
write_rtlil $dedup_base.original.il
exec python3 $dedup_script --compare $dedup_base.merged.il $dedup_base.original.il $::env(DESIGN_NAME) 2>@stderr
design -load jv_merged
file delete $dedup_base.il $dedup_base.merged.il $dedup_base.original.il
