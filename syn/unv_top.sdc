# 600 MHz, shared with the endpoint application interface
set period 1667
create_clock -name clk -period $period [get_ports clk]

# Synthesis may set synthesis_margin to keep that share of the period free for layout
set uncertainty 50
if {[info exists synthesis_margin]} {
  set uncertainty [expr {$uncertainty + $period * $synthesis_margin}]
}

# The top's port timing is given against clk_io, a copy of clk that reaches the neighbouring
# registers through the rest of the clock tree. Its source latency is the insertion delay that
# the tree of one unit was seen to have (240 ps on unv_fetch), and clk carries the same ideal
# latency until the flow builds its tree. Without it, the tree's delay shows up as a hold miss
# on every input path.
set clock_latency 250
create_clock -name clk_io -period $period
set_clock_latency -source $clock_latency [get_clocks clk_io]
set_clock_latency $clock_latency [get_clocks clk]
set_clock_uncertainty $uncertainty [get_clocks {clk clk_io}]

# Budgets by port name, the first match only. Every input and output but the clock must get one.
set budgeted {}
array set given {}
set reference {}
proc port_delays {patterns max_in min_in max_out min_out} {
  upvar budgeted budgeted
  upvar given given
  upvar reference reference
  set inputs {}
  set outputs {}
  foreach port [all_inputs -no_clocks] {
    set name [get_full_name $port]
    if {[info exists given($name)]} {
      continue
    }
    foreach pattern $patterns {
      if {[string match $pattern $name] || [string match "$pattern\\\[*" $name]} {
        lappend inputs $port
        lappend budgeted $name
        set given($name) 1
        break
      }
    }
  }
  foreach port [all_outputs] {
    set name [get_full_name $port]
    if {[info exists given($name)]} {
      continue
    }
    foreach pattern $patterns {
      if {[string match $pattern $name] || [string match "$pattern\\\[*" $name]} {
        lappend outputs $port
        lappend budgeted $name
        set given($name) 1
        break
      }
    }
  }
  set clock {-clock clk_io}
  if {$reference ne ""} {
    set clock [list -clock clk -reference_pin $reference]
  }
  if {[llength $inputs] > 0} {
    set_input_delay -max $max_in {*}$clock $inputs
    set_input_delay -min $min_in {*}$clock $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -max $max_out {*}$clock $outputs
    set_output_delay -min $min_out {*}$clock $outputs
  }
}

# The top and a unit laid out alone share this file; the flow names the design it lays out
set design unv_top
if {[info exists ::env(DESIGN_NAME)]} {
  set design $::env(DESIGN_NAME)
}

# TOP-LEVEL PORT BUDGETS
# A unit that holds one of the top's ports keeps the top's budget for it
proc top_port_delays {} {
  uplevel {
    # The endpoint's BAR0 and host AXI4 ports and its control ports are budgeted as
    # registered on the endpoint side. On the way in, a third of the period covers that
    # register's clock-to-output and the wire across the die, and the minimum is the same
    # register's fast-corner clock-to-output with a short wire. On the way out, a third of the
    # period covers the wire and the setup time of the endpoint's input register, and the
    # minimum of -10 ps is that register's hold time at the fast corner.
    port_delays {s_bar0_* m_host_* ep_*} [expr {$period / 3.0}] 15 [expr {$period / 3.0}] -10

    # The FTL's command, completion and stream ports are budgeted as meeting register slices,
    # like the endpoint's
    port_delays {ftl_*} [expr {$period / 3.0}] 15 [expr {$period / 3.0}] -10

    # The firmware bus is budgeted for a bridge on the same clock with one gate level after
    # its output register, so its inputs take two fifths of the period
    port_delays {s_fw_* fw_irq} [expr {$period * 0.40}] 15 [expr {$period * 0.30}] -10
  }
}

# rst_n is budgeted as coming from a reset synchronizer beside the block, in the top and in
# every unit. Its input delay is kept to a tenth of the period, because the flow builds a
# buffer tree from it to every register. Its minimum is that flip-flop's clock-to-output at
# the fast corner.
if {[string match unv_top* $design]} {
  port_delays rst_n [expr {$period * 0.10}] 15 0 0
  top_port_delays
} else {
  # UNIT PORT BUDGETS
  # A unit's ports meet registers of other units, whose clock comes from the same tree as
  # its own. Every budget is therefore given against the clock pin of one of the unit's own
  # flip-flops, which follows the built tree at each corner. The tree's insertion delay
  # differs by corner and by unit (66 to 81 ps at WC and 38 to 47 ps at BC on unv_regs, 94 to
  # 125 ps and 56 to 74 ps on unv_irq), so no one latency on clk_io fits them all.
  foreach pin [all_registers -edge_triggered -clock_pins] {
    if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
      set reference $pin
      break
    }
  }
  if {$reference eq ""} {
    error "unit port budgets: $design has no flip-flop to time its ports against"
  }

  port_delays rst_n [expr {$period * 0.10}] 15 0 0
  top_port_delays

  # Every unit output leaves a flop (Interface specification, Parameters), so an input has a
  # fifth of the period behind it for the sending flop's clock-to-output and the wire from the
  # other unit, and an output must leave within that same fifth, which the receiving unit's
  # input budget assumes. The first stage after an input keeps four fifths of the period, room
  # for a 32-bit add. For hold, a unit's input changes no earlier than the sending register's
  # fast-corner clock-to-output (15 ps), and its outputs must hold for the receiving register's
  # hold time (10 ps).
  port_delays * [expr {$period * 0.20}] 15 [expr {$period * 0.80}] -10
}

# A port left without a budget stops the run
set ports {}
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  lappend ports [get_full_name $port]
}
if {[lsort $ports] ne [lsort $budgeted]} {
  error "port budgets: [llength $ports] ports, [llength $budgeted] budgets given"
}

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]

# Design rules, so that synthesis builds the buffer trees its own timing reports then include
set_max_fanout 24 [current_design]
set_max_transition 250 [current_design]
