# run by the synth target of the Makefile, with these settings in the environment
foreach name {SYN_UNIT SYN_TOP SYN_OUT LIB_DIR SDC} {
  if {![info exists ::env($name)]} {
    error "$name is not set"
  }
}
set unit $::env(SYN_UNIT)
set out $::env(SYN_OUT)

suppress_msg 1212
foreach lib [lsort [glob $::env(LIB_DIR)/*.lib]] {
  read_liberty $lib
}
read_verilog $out.v
link_design $::env(SYN_TOP)

# the reset tree is built at placement, so only data pins are timed before it
set sta_recovery_removal_checks_enabled 0
read_sdc $::env(SDC)

# every endpoint must be timed
set timed [check_setup -no_clock -unconstrained_endpoints -loops -generated_clocks]
if {!$timed} {
  check_setup -verbose -no_clock -unconstrained_endpoints -loops -generated_clocks
  error "$unit has untimed endpoints or loops"
}

report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $out.paths.txt

# cells, macros and area of the netlist as linked
set cells 0
set macros 0
set area 0.0
foreach instance [get_cells *] {
  set lib_cell [get_lib_cells -of_objects $instance]
  set name [get_property $lib_cell name]
  if {[string match fake* $name]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + [get_property $lib_cell area]}]
}

set summary [open $out.summary w]
puts $summary [format "unit %s cells %d macros %d area %.1f slack %.1f tns %.1f" $unit $cells \
  $macros $area [worst_slack -max] [total_negative_slack -max]]
foreach path [find_timing_paths -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -sort_by_slack] {
  puts $summary [format "path %s %.1f %s %s" $unit [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}
close $summary
