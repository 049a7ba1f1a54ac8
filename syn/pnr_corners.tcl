# Per-corner slack and open nets of a finished layout

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]
set ::sta_recovery_removal_checks_enabled 1

# Worst setup and hold slack at each corner
foreach corner [sta::corners] {
  set name [$corner name]
  set setup [worst_slack -max -corner $name]
  set hold [worst_slack -min -corner $name]
  puts [format "corner %s setup %.2f hold %.2f" $name $setup $hold]
}

# Worst recovery and removal slack at each corner, and the reset pins checked
puts "reset pins [llength [all_registers -async_pins]]"
foreach corner [sta::corners] {
  set name [$corner name]
  set line "corner $name"
  foreach {delay check} {max recovery min removal} {
    set ends [find_timing_paths -path_group asynchronous -path_delay $delay -corner $name \
      -group_path_count 1000000 -endpoint_path_count 1]
    set worst ""
    foreach end $ends {
      set slack [expr {[$end slack] * 1e12}]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    if {$worst eq ""} {
      append line " $check none pins 0"
    } else {
      append line [format " %s %.2f pins %d" $check $worst [llength $ends]]
    }
  }
  puts $line
}
report_checks -path_group asynchronous -path_delay max -corner WC
report_checks -path_group asynchronous -path_delay min -corner BC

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
