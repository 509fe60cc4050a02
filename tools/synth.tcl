set file_list [lindex $argv 0]
set out_dir [lindex $argv 1]
set overrides [lrange $argv 2 end]
file mkdir $out_dir

set platform $::env(FLOW_HOME)/platforms/asap7
if {[info exists ::env(NUM_CORES)]} {
  set_thread_count $::env(NUM_CORES)
}
set lib_dir $platform/lib/NLDM

# Units by module and instance; each is synthesized as its own module and reported alone
set units {
  unv_regs u_regs  unv_doorbell u_doorbell  unv_arb u_arb  unv_fetch u_fetch
  unv_cmd u_cmd  unv_xlat u_xlat  unv_dma u_dma  unv_buf u_buf
  unv_pi u_pi  unv_cpl u_cpl  unv_irq u_irq  unv_fw u_fw
}
set macros {fakeram7_256x256 fakeram7_64x256 fakeram_256x128 fakeram_256x64 fakeram7_256x32
            fakeram7_128x64 fakeram7_2048x39 fakeram_512x8 fakeregfile_128x64
            fakeregfile_64x64 fakeregfile_32x46}

# Standard cells at the slow corner come first, because the first library sets the time unit
foreach group {AO INVBUF OA SIMPLE} {
  read_liberty [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib.gz]
}
read_liberty [glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]

# Macros, in nanoseconds
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Technology, cell and macro views give the wire estimate the layers of the process
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef $platform/lef/$macro.lef
}

# File list: sources, nested lists and top parameters
proc read_list {path} {
  set sources {}
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq ""} {
      continue
    } elseif {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      lappend sources {*}[read_list $nested]
    } elseif {[regexp {^-G(\S+)$} $line -> assignment]} {
      read_rtl -parameter $assignment
    } elseif {[string index $line 0] eq "-"} {
      error "$path: cannot read '$line'"
    } else {
      lappend sources $line
    }
  }
  close $handle
  return $sources
}

read_rtl -top unv_top -define UNV_RAM_MACROS=1 {*}[read_list $file_list]
foreach assignment $overrides {
  read_rtl -parameter $assignment
}
set_reset_inputs rst_n
set by_unit [expr {[info exists ::env(SYNTH_BY_UNIT)] && $::env(SYNTH_BY_UNIT)}]
set keep_units [expr {$by_unit || ([info exists ::env(SYNTH_KEEP_UNITS)] && $::env(SYNTH_KEEP_UNITS))}]
if {$keep_units} {
  set_keep_hierarchy -ports [dict keys $units]
}

# Registers keep the polarity of the text, so that eqcheck pairs them with the reference
set_design_rules -same_polarity
link_design unv_top

# A tenth of the period is held back for layout, so a slack of zero here leaves that margin
set synthesis_margin 0.10
read_sdc syn/unv_top.sdc

# By unit, buffer trees are built and kept wherever one signal reaches four or more register
# or macro data pins, so that report_checks times them. Left at 0, those nets reach the report
# unbuffered. The flat run for layout leaves them to the flow, which rebuilds its own.
#
# report_checks also times every net with a wire by its fan-out, longer than the estimate that
# synthesis sizes gates for, so by unit synthesis aims at 80 % of the period and keeps nets to
# ten readers and slews of 100 ps. The report gives the aim's unused share back to the
# estimate's slack, so both figures are still taken at the full period.
set pin_trees 0
set synthesis_aim 1.0
if {$by_unit} {
  set pin_trees 4
  set synthesis_aim 0.8
  set_layout_estimate -figures [list pin_trees $pin_trees hand_over 0 aim $synthesis_aim]
  set_max_fanout 10 [current_design]
  set_max_transition 100 [current_design]
}

# Checks before synthesis: units present and every register on the clock
set separator [expr {$keep_units ? "/" : "."}]
set checks [open $out_dir/checks.txt w]
puts $checks "margin $synthesis_margin"
puts $checks "pin_trees $pin_trees"
puts $checks "aim $synthesis_aim"
puts $checks "registers [llength [all_registers]]"
puts $checks "registers_clocked [llength [all_registers -clock clk]]"
dict for {module instance} $units {
  puts $checks "unit $module $instance [llength [get_cells -quiet $instance$separator*]]"
}

synthesize -effort medium -stages $out_dir/stages

# Checks after synthesis: every port timed, or listed with the paths behind it
foreach port [all_inputs -no_clocks] {
  if {[get_property $port slack_max] >= 1e29} {
    set ends [llength [get_fanout -from $port -endpoints_only]]
    puts $checks "untimed_port [get_full_name $port] input $ends"
  }
}
foreach port [all_outputs] {
  if {[get_property $port slack_max] >= 1e29} {
    set starts [llength [get_fanin -to $port -startpoints_only]]
    puts $checks "untimed_port [get_full_name $port] output $starts"
  }
}
close $checks

set listing [open $out_dir/macros.txt w]
foreach cell [get_cells -filter "is_macro"] {
  puts $listing "[get_full_name $cell] [get_property $cell ref_name]"
}
close $listing

write_verilog $out_dir/unv_top.v
report_results > $out_dir/results.txt
report_design_area > $out_dir/area.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_estimate > $out_dir/estimate.txt
report_checks -path_count 20 > $out_dir/timing.txt
report_wns > $out_dir/wns.txt
dict for {module instance} $units {
  report_checks -to [get_cells $instance$separator*] -path_count 1 > $out_dir/timing_$instance.txt
}

# Paths that enter a kept unit and leave it again without a register. The timing graph is
# flat, so such a path starts at a register, macro or input outside the unit, passes a cell
# inside it and ends outside it again. One line for each endpoint, its worst such path.
if {$keep_units && !$by_unit} {
  set starts_all [concat [all_registers] [get_cells -quiet -filter "is_macro"]]
  set summary [open $out_dir/unit_paths.txt w]
  dict for {module instance} $units {
    set outside {}
    foreach cell $starts_all {
      if {![string match "$instance/*" [get_full_name $cell]]} {
        lappend outside $cell
      }
    }
    set inside [get_pins -quiet $instance/*/*]
    set listing $out_dir/unit_paths_$instance.txt
    if {[llength $inside] == 0} {
      error "unit paths: no cells found in $instance"
    }
    report_checks -from [concat $outside [all_inputs -no_clocks]] -through $inside \
      -to [concat $outside [all_outputs]] -path_count 5000 -format end > $listing
    set handle [open $listing]
    set count [llength [regexp -all -inline -line {^Endpoint } [read $handle]]]
    close $handle
    puts $summary "$module $count"
  }
  close $summary
}
