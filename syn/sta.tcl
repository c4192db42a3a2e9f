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

# An input shared by several macros gets one strong buffer in front of them, as placement would
# give it. ABC sees such a net as a single output and leaves a small cell driving all the pins.
set macro_loads {}
foreach macro [get_cells -quiet -filter "ref_name =~ fake*" *] {
  foreach pin [get_pins -of_objects $macro -filter "direction == input"] {
    if {![string match *clk [get_property $pin lib_pin_name]]} {
      dict lappend macro_loads [get_nets -of_objects $pin] $pin
    }
  }
}
set buffers 0
dict for {net pins} $macro_loads {
  if {[llength $pins] > 1} {
    make_net macro_net_$buffers
    make_instance macro_buffer_$buffers BUFx12f_ASAP7_75t_R
    connect_pin $net macro_buffer_$buffers/A
    connect_pin macro_net_$buffers macro_buffer_$buffers/Y
    foreach pin $pins {
      disconnect_pin $net $pin
      connect_pin macro_net_$buffers $pin
    }
    incr buffers
  }
}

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
