# gatesyn tools/synth.tcl BUILD TOP FILELIST SDC TECH_LEF THREADS UNITS LIB..

lassign $argv build top file_list sdc tech_lef threads units
set libs [lrange $argv 7 end]

# File lists, -F relative to the list's own folder
proc list_sources {file_list} {
  set folder [file dirname $file_list]
  set sources {}
  set channel [open $file_list r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^-[Ff]\s+(\S+)$} $line -> nested]} {
      lappend sources {*}[list_sources [file join $folder $nested]]
    } elseif {[file pathtype $line] eq "absolute"} {
      lappend sources $line
    } else {
      lappend sources [file join $folder $line]
    }
  }
  close $channel
  return $sources
}

proc read_text {file} {
  set channel [open $file r]
  set text [read $channel]
  close $channel
  return $text
}

# Libraries, macros last
set_thread_count $threads
foreach lib $libs {
  read_liberty $lib
}
read_lef $tech_lef
set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}
set_tie_cells -high {sg13g2_tiehi L_HI} -low {sg13g2_tielo L_LO} -per_port

# Sources
set_design_rules -same_polarity
read_rtl -top $top -ignore_assertions [list_sources $file_list]

# Each unit stays a module, so its area and paths can be told apart
set_keep_hierarchy $units
read_sdc $sdc

synthesize -stages $build/stages

# Netlist and reports
write_netlist -flat -paths $build/$top.v
report_results > $build/results.rpt
report_checks -path_count 10 > $build/timing.rpt
report_checks -path_count 500 -format end > $build/endpoints.rpt
report_estimate -path_count 4 > $build/estimate.rpt
report_cell_usage > $build/cells.rpt

# Cells and area by unit
set channel [open $build/area.rpt w]
puts $channel [format "%-20s %10s %14s" Module Cells "Area (um2)"]
set module ""
foreach line [split [read_text $build/cells.rpt] "\n"] {
  if {[regexp {^=== (\S+) ===} $line -> name]} {
    set module $name
  } elseif {$module ne "" && [regexp {^\s*(\d+)\s+([0-9.]+)\s+cells$} $line -> count area]} {
    puts $channel [format "%-20s %10d %14.1f" $module $count $area]
    set module ""
  }
}
close $channel

# Worst setup slack, by the layout estimate and by the netlist as written
set estimate none
foreach {match slack} [regexp -all -inline {slack (-?[0-9.]+)} [read_text $build/estimate.rpt]] {
  if {$estimate eq "none" || $slack < $estimate} {
    set estimate $slack
  }
}
set channel [open $build/slack.rpt w]
puts $channel "estimate_setup_slack $estimate"
puts $channel "netlist_setup_slack [format %.4f [worst_slack -max]]"
puts $channel "netlist_total_negative_slack [format %.4f [total_negative_slack -max]]"
close $channel
