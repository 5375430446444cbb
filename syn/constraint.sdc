current_design $::env(DESIGN_NAME)

set clk_period 1875

# Every unit but route computation has a clock pin. Route computation is
# timed against a virtual clock of the same period, because its ports are
# register to register through the units around it.
if {[llength [get_ports -quiet clk_i]] > 0} {
  create_clock -name core_clock -period $clk_period [get_ports clk_i]
} else {
  create_clock -name core_clock -period $clk_period
}

# CLOCK INSERTION
# The router's clock tree brings every register to about the same insertion
# delay, so a path between two units starts and ends at clocks of that
# latency. Port budgets are therefore taken against a virtual clock with
# that latency as its source latency, and the unit's own registers see the
# same value as ideal latency until the flow propagates its tree. The value
# lies between the register block's tree after CTS at the fast and the slow
# corner, because one latency serves both and the fast tree sets the hold
# margin at the unit's outputs.
set clock_insertion 120
set_clock_latency $clock_insertion [get_clocks core_clock]
create_clock -name port_clock -period $clk_period
set_clock_latency -source $clock_insertion [get_clocks port_clock]

# ARRIVAL TIMES
# Each signal between two units is given one arrival time, as a fraction of
# the period. The receiving unit sees it as its input delay and the sending
# unit gets the rest of the period as its output delay, so the two budgets
# of a path add up to exactly one cycle.
set arrival(register) 0.15 ;# a register and a wire across the router
set arrival(free)     0.20 ;# output VC state registers ANDed with the allocation register
set arrival(gated)    0.25 ;# a register through a few gates
set arrival(label)    0.30 ;# label engine word registers through the shadow and look-ahead selects
set arrival(credit)   0.35 ;# credit counter next-state select, with the credit pins among its inputs
set arrival(record)   0.40 ;# record offers and drain state through the ports' record muxes
set arrival(read)     0.50 ;# input buffer grant decode, storage read and route merge
set arrival(grant)    0.60 ;# reconfiguration record arbiter, or VC allocation winners
set arrival(crossbar) 0.75 ;# crossbar AND-OR mux on top of the buffer read

# Router pins are driven by, and drive, a register of the network interface,
# the bus master or the neighbor router, with a quarter period for the pad
# and package wiring. The shortest external delay is a fast-corner
# clock-to-output for inputs and no margin for outputs.
set pin_delay      0.25
set input_min      20
set pin_output_min 0

# A signal between two units has one earliest arrival as well. The receiving
# unit takes it as its input minimum, so the sending unit must hold its
# output at least that long, which is an output minimum of minus the same
# value. The two hold checks of a path then add up as the setup budgets do.
set unit_output_min [expr {-$input_min}]

set constrained_ports {}

proc unit_ports {name} {
  set ports [get_ports -quiet $name]
  if {[llength $ports] == 0} {
    set ports [get_ports -quiet "${name}\[*\]"]
  }
  if {[llength $ports] == 0} {
    error "constraint.sdc: no port $name on $::env(DESIGN_NAME)"
  }
  lappend ::constrained_ports $name
  return $ports
}

proc input_at {fraction names} {
  foreach name $names {
    set ports [unit_ports $name]
    set_input_delay -max [expr {$::clk_period * $fraction}] -clock port_clock $ports
    set_input_delay -min $::input_min -clock port_clock $ports
  }
}

proc output_by {fraction names {min_delay {}}} {
  if {$min_delay eq {}} {
    set min_delay $::unit_output_min
  }
  foreach name $names {
    set ports [unit_ports $name]
    set_output_delay -max [expr {$::clk_period * $fraction}] -clock port_clock $ports
    set_output_delay -min $min_delay -clock port_clock $ports
  }
}

# Inputs take their arrival time and outputs leave the rest of the period
proc arrives {kind names} {
  input_at $::arrival($kind) $names
}

proc departs {kind names} {
  output_by [expr {1.0 - $::arrival($kind)}] $names
}

proc pin_inputs {names} {
  input_at $::pin_delay $names
}

proc pin_outputs {names} {
  output_by $::pin_delay $names $::pin_output_min
}

proc data_ports {ports} {
  set names {}
  foreach port $ports {
    regsub {\[[0-9]+\]$} [get_name $port] {} base
    if {$base ni {clk_i rst_ni} && $base ni $names} {
      lappend names $base
    }
  }
  return $names
}

# UNIT BUDGETS
switch $::env(DESIGN_NAME) {
  sr_router_3d -
  sr_router_4d {
    # Whole router for synthesis, with every port on a pin
    pin_inputs [data_ports [all_inputs]]
    pin_outputs [data_ports [all_outputs]]
  }
  sr_pnr_regs {
    pin_inputs {apb_req_i node_i extent_i link_up_i}
    pin_outputs {apb_rsp_o irq_o}
    # Flit counts are the valid of the input pins or of the output
    # register, ANDed with the link state
    input_at [expr {$pin_delay + 0.05}] {flit_in_i}
    input_at [expr {$arrival(register) + 0.05}] {flit_out_i}
    arrives record {status_i}
    departs register {cmd_o}
  }
  sr_pnr_label_engine {
    pin_inputs {node_i extent_i link_up_i sideband_i}
    pin_outputs {sideband_o}
    arrives register {override_i removal_i epoch_i start_i run_i}
    arrives gated {toward_i}
    departs register {newer_valid_o newer_epoch_o settled_o peers_clear_o}
    departs gated {stable_o label_o}
    departs label {own_word_o neighbor_word_o port_up_o}
    # The controller reads the run hold only in its run decision, a short
    # path, so the hold may arrive 0.20 of the period after a gated signal.
    # The controller's input takes the same arrival.
    output_by [expr {1.0 - ($arrival(gated) + 0.20)}] {run_hold_o}
  }
  sr_pnr_reconfig {
    pin_inputs {extent_i link_up_i}
    pin_outputs {epoch_change_o}
    arrives register {newer_valid_i newer_epoch_i settled_i peers_clear_i cmd_i}
    arrives gated {stable_i label_i toward_i eject_empty_i}
    # Run hold arrival, given with the label engine's output above
    input_at [expr {$arrival(gated) + 0.20}] {run_hold_i}
    arrives record {drain_i empty_i in_record_i out_record_i}
    departs register {epoch_o start_o run_o inject_enable_o ordered_hold_o}
    departs grant {in_record_ready_o out_record_ready_o}
    departs record {status_o}
  }
  sr_pnr_input_port {
    # Stage 1 registers the flit at the pins
    pin_inputs {node_i extent_i link_up_i flit_i}
    pin_outputs {credit_o}
    arrives label {own_word_i neighbor_word_i port_up_i}
    arrives register {epoch_i va_grant_i st_grant_i}
    arrives free {ovc_free_i}
    arrives credit {ovc_credit_i}
    arrives grant {record_ready_i}
    departs gated {va_req_o sa_req_o}
    departs read {st_flit_o}
    departs record {drain_o empty_o record_o}
  }
  sr_pnr_local_input {
    # No pin register here, since the network interface drives the
    # injection pins from its own register
    pin_inputs {node_i extent_i inject_valid_i inject_flit_i}
    pin_outputs {inject_ready_o}
    arrives label {own_word_i neighbor_word_i port_up_i}
    arrives register {epoch_i inject_enable_i ordered_hold_i va_grant_i st_grant_i}
    arrives free {ovc_free_i}
    arrives credit {ovc_credit_i}
    arrives grant {record_ready_i}
    departs gated {va_req_o sa_req_o}
    departs read {st_flit_o}
    departs record {drain_o empty_o record_o}
  }
  sr_pnr_route_compute {
    # Combinational, inside an input buffer or the local input. Its worst
    # use is the injection route of stage 1, with the destination straight
    # from the injection pins and the masks from the label engine's words.
    # In the input buffer its node comes from the candidate register
    # through the port decode and coordinate step, a similar delay.
    input_at $arrival(gated) {node_i extent_i arrive_port_i arrival_vc_i fresh_i dst_i
      plane_i net_i ordered_i suspect_i usable_i alive_i}
    # The route is merged into the head and written to the stage register
    # or the buffer
    output_by $arrival(gated) {route_o}
  }
  sr_pnr_vc_alloc {
    arrives gated {req_i}
    arrives free {ovc_free_i}
    # Winners go on to the switch allocator in the same cycle
    departs grant {win_o}
    departs register {grant_o alloc_o}
  }
  sr_pnr_sw_alloc {
    arrives gated {req_i}
    arrives free {ovc_free_i}
    arrives credit {ovc_credit_i}
    arrives grant {va_win_i}
    # Stage 4 starts at the grant registers
    departs register {st_grant_o xbar_sel_o}
  }
  sr_pnr_crossbar {
    arrives register {sel_i}
    arrives read {in_flit_i}
    departs crossbar {out_flit_o}
  }
  sr_pnr_output_port {
    # Stage 4 ends at the flit register on the pins, and the credit pins
    # are registered on arrival
    pin_inputs {link_up_i credit_i}
    pin_outputs {flit_o}
    arrives crossbar {xbar_flit_i}
    arrives register {sel_i alloc_i}
    arrives grant {record_ready_i}
    departs free {ovc_free_o}
    departs gated {toward_o}
    departs credit {ovc_credit_o}
    departs record {record_o}
  }
  sr_pnr_local_output {
    pin_inputs {eject_ready_i}
    pin_outputs {eject_valid_o eject_flit_o}
    arrives crossbar {xbar_flit_i}
    arrives register {sel_i alloc_i}
    departs free {ovc_free_o}
    departs credit {ovc_credit_o}
  }
  default {
    error "constraint.sdc: no port budgets for $::env(DESIGN_NAME)"
  }
}

# EXCEPTIONS
# The asynchronous reset is unbuffered until placement, so its recovery
# and removal checks are left out here and added at the clock tree step.
if {[llength [get_ports -quiet rst_ni]] > 0} {
  set_false_path -from [get_ports rst_ni]
}

# PORT CHECK
# Stop on any data port without a budget, so none is left untimed
foreach name [data_ports [concat [all_inputs] [all_outputs]]] {
  if {$name ni $constrained_ports} {
    error "constraint.sdc: port $name of $::env(DESIGN_NAME) has no budget"
  }
}
