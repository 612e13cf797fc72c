# =============================================================================
# pnr_figures.tcl : per-corner slack, area and wiring figures
# =============================================================================

set figures_file $::env(REPORTS_DIR)/6_figures.rpt
set figures [open $figures_file w]

proc section { channel name } {
  puts $channel "== $name"
}

# Timing per corner
section $figures timing
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1]
    if { [llength $paths] == 0 } {
      error "no $check path at corner $corner"
    }
    set slack [sta::format_time [[lindex $paths 0] slack] 1]
    puts $figures [format "%-24s %s" "${check}_slack_$corner" $slack]
  }
}

# Cells and area
set block [ord::get_db_block]
set logic_cells 0
set physical_cells 0
set hold_buffers 0
set cell_area 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master getType] in {CORE_SPACER CORE_WELLTAP CORE_ANTENNACELL ENDCAP} } {
    incr physical_cells
    continue
  }
  incr logic_cells
  if { [string match hold* [$inst getName]] } {
    incr hold_buffers
  }
  set cell_area [expr { $cell_area + [$master getWidth] * [$master getHeight] }]
}
set dbu [$block getDbUnitsPerMicron]
set cell_area [expr { double($cell_area) / ($dbu * $dbu) }]
set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] / ($dbu * $dbu) }]
set die [$block getDieArea]
set die_area [expr { double([$die dx]) * [$die dy] / ($dbu * $dbu) }]

section $figures area
puts $figures [format "%-24s %d" logic_cells $logic_cells]
puts $figures [format "%-24s %d" physical_cells $physical_cells]
puts $figures [format "%-24s %d" hold_buffers $hold_buffers]
puts $figures [format "%-24s %.1f" cell_area_um2 $cell_area]
puts $figures [format "%-24s %.1f" core_area_um2 $core_area]
puts $figures [format "%-24s %.1f" die_area_um2 $die_area]
puts $figures [format "%-24s %.1f" utilization_percent [expr { 100.0 * $cell_area / $core_area }]]

# Wiring
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted_nets
  }
}

section $figures wiring
puts $figures [format "%-24s %d" signal_nets $signal_nets]
puts $figures [format "%-24s %d" unrouted_nets $unrouted_nets]

close $figures
