current_design unv_top

# 600 MHz, shared with the endpoint application interface
set period 1667
create_clock -name clk -period $period [get_ports clk]

# Synthesis may set synthesis_margin to keep that share of the period free for layout
set uncertainty 50
if {[info exists synthesis_margin]} {
  set uncertainty [expr {$uncertainty + $period * $synthesis_margin}]
}
set_clock_uncertainty $uncertainty [get_clocks clk]

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

# Port budgets: the endpoint, FTL and firmware interfaces are registered on their side
set_input_delay -max [expr {$period * 0.30}] -clock clk $inputs
set_input_delay -min 60 -clock clk $inputs
set_output_delay -max [expr {$period * 0.30}] -clock clk $outputs
set_output_delay -min 20 -clock clk $outputs

set_load 2.0 $outputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs

# Design rules, so that synthesis builds the buffer trees its own timing reports then include
set_max_fanout 24 [current_design]
set_max_transition 250 [current_design]
