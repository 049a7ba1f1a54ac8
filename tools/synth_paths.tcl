# Paths between the units of the block

# Take the words of tools.mk, where MACROS and UNITS are lists
if {[llength $argv] != 6} {
  puts "synth_paths: expected 6 words, got [llength $argv]"
  exit 1
}
lassign $argv build top sdc threads macros units

# Read the libraries, the macros last
set macro_libs {}
foreach macro $macros {
  lappend macro_libs $build/lib/$macro.lib
}
foreach lib [lsort [glob $build/lib/*.lib]] {
  if {[lsearch -exact $macro_libs $lib] < 0} {
    read_liberty $lib
  }
}
foreach lib $macro_libs {
  read_liberty $lib
}

# Time the netlist of make synth as it stands
# Synthesis leaves the buffers of wide nets to layout, so such a net is
# timed here with all its pins on one driver.
set_thread_count $threads
read_verilog $build/$top.v
link_design -as_written $top
read_sdc $sdc
puts "synth_paths: $build/$top.v read"
report_worst_slack

# Collect the cells of each unit
array set unit_cells {}
foreach unit $units {
  set unit_cells($unit) [get_cells -quiet "$unit.*"]
  puts "synth_paths: unit $unit has [llength $unit_cells($unit)] cells"
  if {[llength $unit_cells($unit)] == 0} {
    puts "synth_paths: no cell of $unit found"
    exit 1
  }
}

# Give each clock gate to the unit of the registers that it clocks
# The gates of a flat netlist carry no unit name, so a path into the enable
# of a gate is only seen through the registers behind the gate.
set unit_gate_count [dict create]
set gate_count 0
set other_gates 0
set mixed_gates 0
foreach gate [get_cells -quiet clockgate*] {
  incr gate_count
  set owners {}
  foreach cell [get_fanout -from [get_pins "[get_full_name $gate]/GCLK"] -endpoints_only -only_cells] {
    set name [get_full_name $cell]
    foreach unit $units {
      if {[string first "$unit." $name] == 0} {
        if {[lsearch -exact $owners $unit] < 0} {
          lappend owners $unit
        }
        break
      }
    }
  }
  if {[llength $owners] == 0} {
    incr other_gates
    continue
  }
  if {[llength $owners] > 1} {
    incr mixed_gates
  }
  foreach unit $owners {
    lappend unit_cells($unit) $gate
    dict incr unit_gate_count $unit
  }
}
puts "synth_paths: $gate_count clock gates, $other_gates outside the units, $mixed_gates shared by units"
foreach unit $units {
  set count 0
  if {[dict exists $unit_gate_count $unit]} {
    set count [dict get $unit_gate_count $unit]
  }
  puts "synth_paths: unit $unit has $count clock gates"
}

# Report the worst path of every ordered pair in full
foreach from $units {
  foreach to $units {
    if {$from eq $to} {
      continue
    }
    puts "pair $from $to"
    report_checks -from $unit_cells($from) -to $unit_cells($to) -path_count 1
  }
}
puts "synth_paths: done"
