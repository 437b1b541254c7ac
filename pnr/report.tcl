# DESIGN
# The final database with its extracted wires. Every figure goes to
# PNR_FIGURES, one name and value a line.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# Recovery and removal checks are on by default in the timer, and are set
# here so that the reset figures never rest on that default.
set ::sta_recovery_removal_checks_enabled 1

set figures [open $::env(PNR_FIGURES) w]
proc figure {name value} {
  global figures
  puts $figures "$name $value"
  puts "pnr figure: $name $value"
}

# SIZE

set block [ord::get_db_block]
set cells 0
set macros 0
set area 0.0
set dbu [[$block getTech] getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP" || [$master getType] eq "ENDCAP"} { continue }
  incr cells
  if {[$master isBlock]} { incr macros }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
figure cells $cells
figure macros $macros
figure area_um2 [format %.1f $area]
set die [$block getDieArea]
figure die_um [format %.1fx%.1f [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}]]

# ROUTING
# A signal net with two or more pins is routed when it has wires.

set nets 0
set routed 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} { continue }
  if {[$net getITermCount] + [$net getBTermCount] < 2} { continue }
  incr nets
  if {[$net getWire] ne "NULL"} { incr routed }
}
figure nets $nets
figure routed_nets $routed
figure wiring_faults [check_wiring]

set drc_file $::env(REPORTS_DIR)/6_check_drc.rpt
drt::check_drc -output_file $drc_file
set channel [open $drc_file r]
set text [read $channel]
close $channel
set drc 0
foreach line [split $text "\n"] {
  if {[string match -nocase "*violation type*" $line]} { incr drc }
}
if {$drc == 0 && [string trim $text] ne ""} { set drc unread }
figure drc $drc

# TIMING
# Setup at the slow corner and hold at the fast one decide the sign-off. The
# other two are kept for the record. The timer returns seconds, and a unit
# with no timed path gives a huge slack, which is not a reading.

foreach {corner side name} {WC max setup_wc BC min hold_bc BC max setup_bc WC min hold_wc} {
  set slack [sta::worst_slack_scene [sta::find_corner $corner] $side]
  if {abs($slack) > 1e-6} {
    figure $name unread
  } else {
    figure $name [format %.1f [expr {$slack * 1e12}]]
  }
}
foreach {corner side} {WC max BC min} {
  report_checks -path_delay $side -corner $corner -group_path_count 5 -fields {slew cap fanout} \
    > $::env(REPORTS_DIR)/pnr_${side}_${corner}.rpt
}

# RESET RELEASE
# Recovery and removal of the asynchronous reset pins, at both corners, from
# the timer's asynchronous path group. A job with no timed reset pin reads
# none, which its verdict accepts only where the job's settings declare it.

figure reset_checks $::env(PNR_RESET_CHECKS)
foreach {corner side name} {WC max recovery_wc BC min removal_bc BC max recovery_bc WC min removal_wc} {
  set ends [find_timing_paths -path_group asynchronous -path_delay $side -corner $corner -group_path_count 1]
  if {[llength $ends] == 0} {
    figure $name none
  } else {
    figure $name [format %.1f [expr {[[lindex $ends 0] slack] * 1e12}]]
  }
  report_checks -path_group asynchronous -path_delay $side -corner $corner -group_path_count 5 \
    -fields {slew cap fanout} > $::env(REPORTS_DIR)/pnr_${name}.rpt
}

close $figures
