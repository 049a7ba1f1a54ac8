# Per-corner slack and open nets of a finished layout

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# Worst setup and hold slack at each corner
foreach corner [sta::corners] {
  set name [$corner name]
  set setup [worst_slack -max -corner $name]
  set hold [worst_slack -min -corner $name]
  puts [format "corner %s setup %.2f hold %.2f" $name $setup $hold]
}

# Count signal nets with two or more pins and no wire
set open 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] eq "POWER" || [$net getSigType] eq "GROUND"} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr open
  }
}
puts "open nets $open"
