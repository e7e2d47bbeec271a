# The platform's Liberty files draw this warning on every output timing group.
# The BC files come from a later release than the WC files and draw the
# other two, which are described in the Layout notes.
suppress_msg 1212 1111 1140

set clk_period 2222
set block_input_max 600
set block_output_max 600
set hold_assumption 50
set wire_cap 17.3 ;# fF, 100 um of signal wire
set port_load 18 ;# fF, that wire and one gate input
set wire_delay 28 ;# ps, Elmore delay of that wire
set unit_skew 50 ;# ps, between the clock trees of two units
set budget_floor 130 ;# ps, clock to output plus wire and skew
set units {addr_map apb_regs axi_front error_unit fabric_port maint_atomic order_table
  read_tracker resp_rob snoop_engine write_tracker}
set clockless_units {addr_map}

# NETLIST
foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design iocb_top

# BLOCK CONSTRAINTS
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup $unit_skew [all_clocks]
set_clock_uncertainty -hold $unit_skew [all_clocks]
set block_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $block_input_max $block_inputs
set_input_delay -clock clk -min $hold_assumption -add_delay $block_inputs
set_output_delay -clock clk -max $block_output_max [all_outputs]
set_output_delay -clock clk -min -$hold_assumption -add_delay [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $block_inputs
set_load $port_load [all_outputs]

# The reset net has no buffer before layout, and every unit takes rst_n
# straight from the block pin with the block budget, so it is left out here.
set_false_path -from [get_ports rst_n]

# UNIT OF A PIN
# The reorder unit's own module falls below the keep size and is flattened
# into the top, so its cells are named u_resp_rob.<name> there. Yosys also
# leaves a few unnamed cells in the top, which belong to the unit they drive.
proc name_unit {name} {
  set first [lindex [split $name /.] 0]
  if {[string match u_* $first]} {
    return [string range $first 2 end]
  }
  return ""
}

proc pin_unit {pin} {
  if {[$pin is_top_level_port]} {
    return block
  }
  set unit [name_unit [get_full_name $pin]]
  if {$unit ne ""} {
    return $unit
  }
  foreach output [get_pins -quiet -of_objects [$pin instance] -filter "direction == output"] {
    foreach load [sta::net_load_pins [get_nets -of_objects $output]] {
      set unit [pin_unit $load]
      if {$unit ne ""} {
        return $unit
      }
    }
  }
  return ""
}

# PORTS OF FLATTENED UNITS
# A unit that has no instance in the netlist has its ports found from the
# named connections of its instance in the RTL top.
set rtl_ports [dict create]
set file [open $::env(RTL_TOP)]
set instance ""
foreach line [split [read $file] "\n"] {
  if {[regexp {^\s*(?:iocb_\w+\s+)?\)?\s*u_(\w+)\s*\($} $line -> name]} {
    set instance $name
  } elseif {$instance ne "" && [regexp {^\s*\.(\w+)\((\w+)\)} $line -> port net]} {
    dict set rtl_ports $instance $net $port
  } elseif {[regexp {^\s*\);} $line]} {
    set instance ""
  }
}
close $file

proc unit_port {unit net_name hier_pins direction} {
  foreach pin $hier_pins {
    if {[get_full_name [$pin instance]] eq "u_$unit" && [get_property $pin direction] eq $direction} {
      return [$pin port_name]
    }
  }
  if {[llength [get_cells -quiet u_$unit]] == 0 && [regexp {^([^\[]+)(\[\d+\])?$} $net_name -> base bit]} {
    if {[dict exists $::rtl_ports $unit $base]} {
      return [dict get $::rtl_ports $unit $base]$bit
    }
    if {[string match u_$unit.* $base]} {
      return [string range $base [string length u_$unit.] end]$bit
    }
  }
  return ""
}

# CROSSINGS
# A crossing is a top-level net whose driver and loads lie in different
# units. Its wire is given the load and delay of a typical net between units.
set crossings {}
foreach net [get_nets *] {
  set drivers [sta::net_driver_pins $net]
  if {[llength $drivers] != 1} {
    continue
  }
  set driver [lindex $drivers 0]
  set driver_unit [pin_unit $driver]
  set loads_by_unit [dict create]
  foreach load [sta::net_load_pins $net] {
    set unit [pin_unit $load]
    if {$unit ne $driver_unit && $unit ne ""} {
      dict lappend loads_by_unit $unit $load
    }
  }
  if {[dict size $loads_by_unit] == 0} {
    continue
  }
  dict for {unit loads} $loads_by_unit {
    if {$unit ne "block" && $driver_unit ne "block"} {
      set_load $wire_cap $net
      set_assigned_delay -net -max -from $driver -to $loads $wire_delay
    }
  }
  lappend crossings [list $net $driver $driver_unit $loads_by_unit]
}
puts "crossings [llength $crossings] ([format %.0f [elapsed_run_time]] s)"

# WORST SLACK BETWEEN UNITS
proc pin_slack {pin check} {
  set slack [get_property $pin slack_$check]
  if {![string is double -strict $slack] || abs($slack) > 1e6} {
    return ""
  }
  return $slack
}

set check $::env(CHECK)
set pair_slack [dict create]
set through_pins {}
foreach crossing $crossings {
  lassign $crossing net driver driver_unit loads_by_unit
  dict for {unit loads} $loads_by_unit {
    if {$unit eq "block" || $driver_unit eq "block"} {
      continue
    }
    foreach load $loads {
      lappend through_pins $load
      set slack [pin_slack $load $check]
      set pair "$driver_unit $unit"
      if {$slack ne "" && (![dict exists $pair_slack $pair] || $slack < [dict get $pair_slack $pair])} {
        dict set pair_slack $pair $slack
      }
    }
  }
}

puts "== WORST SLACK BETWEEN UNITS ($check)"
puts [format "%-14s %-14s %10s" from to slack_ps]
foreach pair [lsort -real -index 2 [lmap {pair slack} $pair_slack {list {*}$pair $slack}]] {
  puts [format "%-14s %-14s %10.1f" {*}$pair]
}

puts "== TWENTY WORST PATHS BETWEEN UNITS ($check)"
report_checks -path_delay $check -through $through_pins -group_path_count 20 \
  -endpoint_path_count 1 -format end -digits 1

puts "== WORST PATH BETWEEN UNITS ($check)"
report_checks -path_delay $check -through $through_pins -format full -digits 1

# UNIT BUDGETS
# Each crossing's slack is shared equally by the units on its worst path,
# and the allowance for the wire and the skew between the trees is added on
# the receiving side. Most such paths run from a flop of one unit to a flop
# of the next, and each unit gets half. Every input of a unit with flops
# takes the skew, because it may also reach a flop, so a path that passes
# through such a unit without a flop is charged the skew again there, and
# that is taken from the path's slack before it is shared. The address map
# has no flops at all, so its inputs take no skew.
#
# One budget serves every path through a port. Where the driving unit
# passes a path on, its worst path through both the unit's inputs and the
# crossing may ask for a larger share, and where the receiving unit passes
# one on, its worst such path may ask for a smaller one. Either is held
# within half of the worst path's own split. No budget goes below the floor.
proc passes_on {unit loads} {
  foreach endpoint [get_fanout -from $loads -endpoints_only -flat] {
    set end_unit [pin_unit $endpoint]
    if {$end_unit ne $unit && $end_unit ne "block"} {
      return 1
    }
  }
  return 0
}

proc passed_on {unit driver} {
  foreach startpoint [get_fanin -to $driver -startpoints_only -flat] {
    set start_unit [pin_unit $startpoint]
    if {$start_unit ne $unit && $start_unit ne "block"} {
      return 1
    }
  }
  return 0
}

# Returns the slack that the worst path through every group of pins leaves
# to the units before the crossing at the loads, or nothing when there is
# no such path.
proc kept_slack {loads args} {
  global unit_skew clockless_units
  set through {}
  foreach group $args {
    lappend through -through $group
  }
  set ends [find_timing_paths -path_delay max {*}$through -through $loads]
  if {[llength $ends] == 0} {
    return ""
  }
  set end [lindex $ends 0]
  set load_names [lmap load $loads {get_full_name $load}]
  set sequence {}
  set before 0
  foreach pin [lreverse [[$end path] pins]] {
    set unit [pin_unit $pin]
    if {$unit eq "block" || $unit eq ""} {
      continue
    }
    if {$unit ne [lindex $sequence end]} {
      lappend sequence $unit
    }
    if {$before == 0 && [get_full_name $pin] in $load_names} {
      set before [expr {[llength $sequence] - 1}]
    }
  }
  set count [llength $sequence]
  if {$before == 0 || $count < 2} {
    return ""
  }
  set path_slack [expr {[$end slack] * 1e12}]
  set charged [lmap unit [lrange $sequence 1 end-1] {expr {$unit in $clockless_units ? 0 : 1}}]
  set share [expr {($path_slack - [tcl::mathop::+ 0 {*}$charged] * $unit_skew) / double($count)}]
  return [expr {$before * $share + [tcl::mathop::+ 0 {*}[lrange $charged 0 $before-2]] * $unit_skew}]
}

proc pin_arrival {pin} {
  set arrival {}
  foreach edge {rise fall} {
    set value [get_property $pin arrival_max_$edge]
    if {[string is double -strict $value] && abs($value) < 1e6} {
      lappend arrival $value
    }
  }
  if {[llength $arrival] == 0} {
    return ""
  }
  return [tcl::mathfunc::max {*}$arrival]
}

proc raise_budget {name unit port delay} {
  upvar #0 $name budgets
  set delay [expr {max(int(ceil($delay)), $::budget_floor)}]
  if {![dict exists $budgets $unit $port] || [dict get $budgets $unit $port] < $delay} {
    dict set budgets $unit $port $delay
  }
}

proc budget_groups {name unit} {
  upvar #0 $name budgets
  set groups [dict create]
  if {[dict exists $budgets $unit]} {
    dict for {port delay} [dict get $budgets $unit] {
      dict lappend groups $delay $port
    }
  }
  set lines {}
  foreach delay [lsort -integer [dict keys $groups]] {
    lappend lines "  $delay {[lsort -dictionary [dict get $groups $delay]]}"
  }
  return [join $lines "\n"]
}

proc write_budgets {directory} {
  global crossings units clockless_units unit_skew wire_delay clk_period block_output_max
  global input_budgets output_budgets
  set input_budgets [dict create]
  set output_budgets [dict create]
  set missing {}
  set receiving_pins [dict create]
  set driving_pins [dict create]
  foreach crossing $crossings {
    lassign $crossing net driver driver_unit loads_by_unit
    dict for {unit loads} $loads_by_unit {
      if {$unit ne "block" && $driver_unit ne "block"} {
        dict lappend receiving_pins $unit {*}$loads
        dict lappend driving_pins $driver_unit $driver
      }
    }
  }
  foreach crossing $crossings {
    lassign $crossing net driver driver_unit loads_by_unit
    set net_name [get_full_name $net]
    set hier_pins [get_pins -quiet -of_objects $net -filter "is_hierarchical == 1"]
    set arrival [pin_arrival $driver]
    set driver_passes [expr {$driver_unit ne "block" && [passed_on $driver_unit $driver]}]
    set worst ""
    dict for {unit loads} $loads_by_unit {
      if {$unit eq "block"} {
        set worst [expr {$worst eq "" ? $block_output_max : max($worst, $block_output_max)}]
        continue
      }
      set port [unit_port $unit $net_name $hier_pins input]
      if {$port eq ""} {
        lappend missing "$unit $net_name"
        continue
      }
      if {$driver_unit eq "block"} {
        continue
      }
      set skew [expr {$unit in $clockless_units ? 0 : $unit_skew}]
      set slack [tcl::mathfunc::min {*}[lmap load $loads {
        set value [pin_slack $load max]
        expr {$value eq "" ? 1e6 : $value}
      }]]

      # A net with no timed path, such as a constant bit, is split evenly.
      if {$arrival eq "" || $slack >= 1e6} {
        set even [expr {($clk_period + $wire_delay + $skew) / 2.0}]
        raise_budget input_budgets $unit $port $even
        set worst [expr {$worst eq "" ? $even : max($worst, $even)}]
        continue
      }

      set kept [expr {$slack / 2.0}]
      set receiver_passes [passes_on $unit $loads]
      if {$driver_passes || $receiver_passes} {
        set worst_kept [kept_slack $loads]
        if {$worst_kept ne ""} {
          set kept $worst_kept
        }
      }
      if {$driver_passes && [dict exists $receiving_pins $driver_unit]} {
        set through [kept_slack $loads [dict get $receiving_pins $driver_unit]]
        if {$through ne ""} {
          set kept [expr {max($kept, min($through, ($kept + $slack) / 2.0))}]
        }
      } elseif {$receiver_passes && [dict exists $driving_pins $unit]} {
        set through [kept_slack $loads [dict get $driving_pins $unit]]
        if {$through ne ""} {
          set kept [expr {min($kept, max($through, $kept / 2.0))}]
        }
      }
      raise_budget input_budgets $unit $port [expr {$arrival + $wire_delay + $skew + $kept}]
      set output_delay [expr {$clk_period - $arrival - $kept}]
      set worst [expr {$worst eq "" ? $output_delay : max($worst, $output_delay)}]
    }
    if {$driver_unit ne "block" && $worst ne ""} {
      set port [unit_port $driver_unit $net_name $hier_pins output]
      if {$port eq ""} {
        lappend missing "$driver_unit $net_name"
      } else {
        raise_budget output_budgets $driver_unit $port $worst
      }
    }
  }
  if {[llength $missing] > 0} {
    puts "Error: no unit port found for [llength $missing] crossings, first [lindex $missing 0]"
  }

  # COMPOSITION CHECK
  foreach crossing $crossings {
    lassign $crossing net driver driver_unit loads_by_unit
    set hier_pins [get_pins -quiet -of_objects $net -filter "is_hierarchical == 1"]
    set output_port [unit_port $driver_unit [get_full_name $net] $hier_pins output]
    dict for {unit loads} $loads_by_unit {
      set input_port [unit_port $unit [get_full_name $net] $hier_pins input]
      if {$unit eq "block" || $driver_unit eq "block" || $input_port eq "" || $output_port eq ""} {
        continue
      }
      set skew [expr {$unit in $clockless_units ? 0 : $unit_skew}]
      set sum [expr {[dict get $output_budgets $driver_unit $output_port] + [dict get $input_budgets $unit $input_port]}]
      if {$sum < $clk_period + $wire_delay + $skew} {
        puts "Error: budgets of $driver_unit $output_port and $unit $input_port leave no allowance"
      }
    }
  }

  foreach unit $units {
    set file [open $directory/iocb_$unit.sdc w]
    puts $file "# Generated by syn/interunit.tcl from the units-kept mid netlist, do not edit."
    puts $file "set input_budgets {\n[budget_groups input_budgets $unit]\n}"
    puts $file "set output_budgets {\n[budget_groups output_budgets $unit]\n}"
    close $file
    set counts [lmap name {input_budgets output_budgets} {
      expr {[dict exists [set $name] $unit] ? [dict size [dict get [set $name] $unit]] : 0}
    }]
    puts [format "%-14s %5d inputs %5d outputs budgeted" $unit {*}$counts]
  }
}

if {$check eq "max" && [info exists ::env(BUDGET_DIR)]} {
  write_budgets $::env(BUDGET_DIR)
}
