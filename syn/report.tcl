# The platform's Liberty files draw this warning on every output timing group.
suppress_msg 1212

foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(DESIGN)
read_sdc $::env(SDC_FILE)

puts "== SETUP CHECKS"
check_setup -verbose -unconstrained_endpoints -multiple_clock -no_clock -loops

puts "== WORST SLACK"
report_worst_slack -max -digits 1

# ENDPOINTS BY UNIT
# Flops that Yosys left without a hierarchical name are kept together. The
# register-file macros are no registers to OpenSTA, so their inputs are added.
set macro_inputs [get_pins -of_objects [get_cells -hierarchical -filter "ref_name =~ fakeregfile*"] \
  -filter "direction == input"]
set units [dict create]
foreach pin [concat [all_registers -data_pins] $macro_inputs] {
  set unit [lindex [split [get_full_name $pin] ./] 0]
  if {![string match u_* $unit]} {
    set unit unnamed
  }
  dict lappend units $unit $pin
}
dict set units ports [all_outputs]

puts "== WORST PATH OF EACH UNIT"
dict for {unit pins} $units {
  puts "-- $unit ([llength $pins] endpoints)"
  report_checks -path_delay max -to $pins -format summary -digits 1
}

puts "== TWENTY WORST PATHS"
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -format summary -digits 1

puts "== WORST PATH"
report_checks -path_delay max -format full -digits 1
