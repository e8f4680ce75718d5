# Synthesis with timing at one corner: gatesyn tools/synth.tcl TOP FILELIST SDC OUTDIR THREADS RESET LIB..

lassign $argv top filelist sdc outdir threads reset
set libs [lrange $argv 6 end]

# File list
set sources {}
set includes {}
set list_file [open $filelist r]
foreach line [split [read $list_file] "\n"] {
  set word [string trim $line]
  if {$word eq "" || [string match "//*" $word] || [string match "#*" $word]} {
    continue
  }
  if {[string match "+incdir+*" $word]} {
    foreach folder [split [string range $word 8 end] "+"] {
      if {$folder ne ""} {
        lappend includes $folder
      }
    }
  } elseif {[string match "+*" $word] || [string match "-*" $word]} {
    error "file list option not handled: $word"
  } else {
    lappend sources $word
  }
}
close $list_file

# Libraries, first one sets the units
foreach lib $libs {
  read_liberty $lib
}

# Design
set read_options [list -top $top -language 1364-2005]
foreach folder $includes {
  lappend read_options -include $folder
}
read_rtl {*}$read_options {*}$sources
set_thread_count $threads
set_reset_inputs $reset
set_design_rules -same_polarity
set_keep_hierarchy -all -across
link_design $top
read_sdc $sdc

# Build
# The reports time ideal clocks, so the estimate of the clock tree is turned
# off. With it, paths from ports get the tree's delay as spare time and are
# built slower than the reports allow. MMS_SYN_AIM is the share of the period
# that the build aims at (tools/synth.mk).
set aim 1
if {[info exists ::env(MMS_SYN_AIM)]} {
  set aim $::env(MMS_SYN_AIM)
}
set_layout_estimate -figures [list latency 0 aim $aim]
synthesize -effort high
write_netlist $outdir/$top.v

# Reports, each between markers for the report reader
proc section {name body} {
  puts "=== begin $name"
  uplevel 1 $body
  puts "=== end $name"
}
section worst_slack { report_worst_slack -max -digits 1 }
section tns { report_tns -max -digits 1 }
section paths { report_checks -path_count 10 -format full -digits 1 }
section core_paths { report_checks -path_count 10 -from [all_registers -clock_pins] -to [all_registers -data_pins] -format full -digits 1 }
section endpoints { report_checks -path_count 40 -format end -digits 1 }
section cells { report_cell_usage -flat }
section area { report_design_area }
