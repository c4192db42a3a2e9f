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

# Every endpoint must be timed. The only exception is an output fed by nothing but identity
# straps, which the constraints exclude because they never change after reset.
sta::redirect_string_begin
check_setup -verbose -no_clock -loops -generated_clocks
set setup_problems [string trim [sta::redirect_string_end]]
if {$setup_problems ne ""} {
  puts $setup_problems
  error "$unit has unclocked registers, generated clocks or loops"
}
sta::redirect_string_begin
check_setup -verbose -unconstrained_endpoints
set untimed [sta::redirect_string_end]
set strap_names {}
foreach strap $straps {
  lappend strap_names [get_full_name $strap]
}
set static_outputs 0
foreach line [split $untimed "\n"] {
  set name [string trim $line]
  if {$name eq "" || [string match "Warning: There are * unconstrained endpoints." $name]} {
    continue
  }
  set port [get_ports -quiet $name]
  if {[llength $port] == 0 || [get_property $port direction] ne "output"} {
    error "$unit has an untimed endpoint $name"
  }
  set sources {}
  foreach path [find_timing_paths -unconstrained -to $port -group_path_count 1000 \
      -endpoint_path_count 1000] {
    lappend sources [get_property $path startpoint]
  }
  if {[llength $sources] == 0} {
    error "$unit has an untimed output $name with no path to it"
  }
  foreach source $sources {
    if {[lsearch -exact $strap_names [get_full_name $source]] < 0} {
      error "$unit has an untimed output $name fed by [get_full_name $source]"
    }
  }
  incr static_outputs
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
puts $summary [format "static %s %d" $unit $static_outputs]
foreach path [find_timing_paths -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -sort_by_slack] {
  puts $summary [format "path %s %.1f %s %s" $unit [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}
close $summary
