# Sign-off figures of the routed layout, one "name value" line each

set signoff_file [file join $::env(REPORTS_DIR) signoff.txt]
set figures [open $signoff_file w]
proc figure {name value} {
  upvar 1 figures out
  puts $out "$name $value"
}

# Timing per corner
foreach corner $::env(CORNERS) {
  figure "setup_ws_$corner" [format %.1f [worst_slack -max -corner $corner]]
  figure "setup_tns_$corner" [format %.1f [total_negative_slack -max -corner $corner]]
  figure "hold_ws_$corner" [format %.1f [worst_slack -min -corner $corner]]
  figure "hold_tns_$corner" [format %.1f [total_negative_slack -min -corner $corner]]
}

# Recovery and removal at the reset pins, also counted in the figures above
set async_pins [all_registers -async_pins]
foreach corner $::env(CORNERS) {
  foreach {check delay} {recovery max removal min} {
    set path [find_timing_paths -to $async_pins -path_delay $delay -corner $corner -group_path_count 1]
    if {[llength $path] != 1} {
      error "signoff: no $check path at corner $corner"
    }
    figure "${check}_ws_$corner" [format %.1f [get_property $path slack]]
  }
}
figure clock_period [format %.1f [get_property [get_clocks clk] period]]

# Cells and area
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set cell_count 0
set cell_area 0.0
set register_count 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] ne "CORE"} {
    continue
  }
  incr cell_count
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isSequential]} {
    incr register_count
  }
}
figure cells $cell_count
figure registers $register_count
figure cell_area_um2 [format %.1f $cell_area]
figure core_area_um2 [format %.1f $core_area]
figure utilisation_pct [format %.1f [expr {100.0 * $cell_area / $core_area}]]

# Routing
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
figure signal_nets $signal_nets
figure unrouted_nets $unrouted_nets

# Design rules
# A report line that is not counted as a violation still fails the layout,
# because the sign-off reads every non-blank line as a finding.
proc report_lines {path} {
  set report [open $path r]
  set lines [lsearch -all -inline -not -regexp [split [read $report] "\n"] {^\s*$}]
  close $report
  return $lines
}

set router_lines [report_lines [file join $::env(REPORTS_DIR) 5_route_drc.rpt]]
figure router_drc_lines [llength $router_lines]
figure router_drc_violations [llength [lsearch -all -regexp $router_lines {^\s*violation type}]]

set drc_file [file join $::env(REPORTS_DIR) signoff_drc.rpt]
drt::check_drc -output_file $drc_file
set drc_lines [report_lines $drc_file]
figure drc_lines [llength $drc_lines]
figure drc_violations [llength [lsearch -all -regexp $drc_lines {^\s*violation type}]]

close $figures
puts "signoff: figures in $signoff_file"
