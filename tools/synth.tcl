set file_list [lindex $argv 0]
set out_dir [lindex $argv 1]
set overrides [lrange $argv 2 end]
file mkdir $out_dir

set platform $::env(FLOW_HOME)/platforms/asap7
if {[info exists ::env(NUM_CORES)]} {
  set_thread_count $::env(NUM_CORES)
}
set lib_dir $platform/lib/NLDM

# Standard cells at the slow corner come first, because the first library sets the time unit
foreach group {AO INVBUF OA SIMPLE} {
  read_liberty [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib.gz]
}
read_liberty [glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]

# Macros, in nanoseconds
foreach macro {fakeram7_256x256 fakeram7_64x256 fakeram_256x128 fakeram_256x64 fakeram7_256x32
               fakeram7_128x64 fakeram7_2048x39 fakeram_512x8 fakeregfile_128x64
               fakeregfile_64x64 fakeregfile_32x46} {
  read_liberty $lib_dir/$macro.lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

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
link_design unv_top
read_sdc syn/unv_top.sdc

synthesize -effort medium
write_verilog $out_dir/unv_top.v
report_results > $out_dir/results.txt
report_design_area > $out_dir/area.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_checks -path_delay min_max -path_count 20 > $out_dir/timing.txt
report_wns > $out_dir/wns.txt
