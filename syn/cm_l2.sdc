set unit $::env(SYN_UNIT)
set period 3000
create_clock -name clk -period $period [get_ports clk_i]

# Port delays are taken from the clock pin of one register of the unit, not from the clock port.
# The register on the far side of a port sits on the same clock tree, so once the tree is built it
# sees about the same insertion delay. From the clock port, every input would miss hold by the
# whole insertion delay (about 260 ps at WC) and every output would lose it from its setup slack.
set reference [lindex [all_registers -clock_pins] 0]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]
set_load 3.898 [all_outputs]

# port budgets, as the share of the cycle spent outside the unit
proc budget {share patterns} {
  set delay [expr {round($share * $::period)}]
  foreach pattern $patterns {
    set inputs [get_ports -quiet $pattern -filter "direction == input"]
    set outputs [get_ports -quiet $pattern -filter "direction == output"]
    if {[llength $inputs] == 0 && [llength $outputs] == 0} {
      error "no port matches $pattern in $::unit"
    }
    if {[llength $inputs] > 0} {
      set_input_delay -max $delay -clock clk -reference_pin $::reference $inputs
    }
    if {[llength $outputs] > 0} {
      set_output_delay -max $delay -clock clk -reference_pin $::reference $outputs
    }
  }
}

# Ports launched or captured by a register on the other side (mesh links, credits, the core, AXI
# and APB interfaces) leave a fifth of the cycle for the wire and the flop. An endpoint channel
# passes a client, the fabric and another client in one cycle, so each gets a third. A sideband
# between two units is split in half.
set registered 0.2
set client 0.67
set fabric 0.33
set sideband 0.5

# the reset leaves a synchronizer flop
set_input_delay -max [expr {round($registered * $period)}] -clock clk -reference_pin $reference \
  [all_inputs -no_clocks]
set_output_delay -max [expr {round($registered * $period)}] -clock clk -reference_pin $reference \
  [all_outputs]

# For hold, an input may change right at the clock edge of the far register and an output is
# captured by a register with no hold requirement, so every port has a minimum delay of zero.
set_input_delay -min 0 -clock clk -reference_pin $reference [all_inputs -no_clocks]
set_output_delay -min 0 -clock clk -reference_pin $reference [all_outputs]

# Identity inputs are tied to constants at the top. They are timed as if launched by a register
# at the clock edge, because some outputs only copy them and every output must be timed.
set straps [get_ports -quiet {core_i* bankset_i* bank_i* subbank_i* router_id_i* endpoint_i* center_i*}]
if {[llength $straps] > 0} {
  set_input_delay -max 0 -clock clk -reference_pin $reference $straps
}

switch $unit {
  core_port {
    budget $client {ep_*}
    budget $sideband {event_o*}
  }
  bank_yard {
    budget $client {ep_*}
    budget $sideband {init_done_o ecc_* parity_* inject_i*}
  }
  bank_data {
    # The write data comes from the payload multiplexer of the sub-bank and the injected flip
    # from the armed injection register and the write match. The read data goes on through the
    # payload multiplexer into the queues of the sub-bank. The address and command come straight
    # from the stage register and keep the registered budget.
    budget $sideband {wdata_i* wpoison_i* flip_* rdata_o* rpoison_o* correctable_o uncorrectable_o}
  }
  hub_subbank {
    # The other ports meet a few gates of the bank around the sub-banks: the event merger, the
    # init-done register and the injection arbiter, which is fed by the armed injection register
    # and the registered write strobes. They keep the registered budget.
    budget $client {tx_* rx_*}
  }
  locator {
    budget $client {ep_*}
    budget $sideband {fill_sent_i* wb_credit_i* init_done_o parity_fatal_*}
    # every port to the migration engine but the cancel mask is a sideband
    budget $sideband {mig_start_* mig_answer_* mig_locked_* mig_done_* mig_read_*}
    # The cancel mask is decoded late, from the lookup result and the slot choice of the same
    # cycle. The engine only ORs it into its cancel register, so it keeps the registered share.
    budget $registered {mig_cancel_o*}
  }
  migration {
    budget $client {ep_*}
    budget $sideband {start_* answer_* locked_* done_* read_* drop_o}
    # the locator takes the rest of the cycle for the cancel mask
    budget [expr {1 - $registered}] {cancel_i*}
  }
  mem_if {
    budget $client {ep_*}
    budget $sideband {fill_sent_o* wb_credit_o* axi_error_*}
  }
  maint {
    budget $client {ep_*}
    budget $sideband {config_o* inject_o* bank_* locator_* axi_error_* event_i*}
  }
  edge_node {
    budget $fabric {core_tx_* core_rx_* yard_* router_valid_o router_flit_o*}
  }
  mesh_endpoint {
    budget $fabric {tx_* rx_* router_valid_o router_flit_o*}
  }
  hub_switch {
    budget $fabric {hub_* locator_* migration_* center_valid_o* center_flit_o*}
  }
  router_edge -
  router_center -
  router_corner {
    # Local inputs arrive from the fabric after a client and the fabric have used their shares.
    # The local ports come last in the port arrays, so they hold the lowest bits of each bus.
    set locals [expr {$unit eq "router_edge" ? 1 : 2}]
    set ports [llength [get_ports {in_valid_i[*]}]]
    set flit_bits [expr {[llength [get_ports {in_flit_i[*]}]] / $ports}]
    set local_inputs {}
    for {set bit 0} {$bit < $locals} {incr bit} {
      lappend local_inputs [get_ports [format {in_valid_i[%d]} $bit]]
    }
    for {set bit 0} {$bit < $locals * $flit_bits} {incr bit} {
      lappend local_inputs [get_ports [format {in_flit_i[%d]} $bit]]
    }
    set_input_delay -max [expr {round($client * $period)}] -clock clk -reference_pin $reference \
      $local_inputs
  }
  default {
    error "no port budgets for unit $unit"
  }
}
