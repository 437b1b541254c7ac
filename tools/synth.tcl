proc usage {message} {
  puts stderr "synth.tcl: $message"
  puts stderr "usage: gatesyn tools/synth.tcl -platform DIR -top T -out DIR -sdc FILE\
    \[-param NAME=VALUE\].. \[-define NAME\].. \[-f LIST\].. \[-threads N\] \[-effort E\] \[-goal G\] \[-aim SHARE\]\
    \[-stages DIR\] \[-reference FILE\] \[-blackbox MODULE\].. \[-boxes_by_parameters\] \[FILE..\]"
  exit 2
}

# ARGUMENTS

set platform ""
set top ""
set out_dir ""
set sdc_file ""
set params {}
set defines {WG_FAKERAM SYNTHESIS}
set lists {}
set sources {}
set threads 2
set effort medium
set goal balanced
set aim 1
set stages_dir ""
set reference ""
set blackboxes {}
set boxes_by_parameters 0

for {set i 0} {$i < [llength $argv]} {incr i} {
  set word [lindex $argv $i]
  switch -- $word {
    -platform { set platform [lindex $argv [incr i]] }
    -top      { set top [lindex $argv [incr i]] }
    -out      { set out_dir [lindex $argv [incr i]] }
    -sdc      { set sdc_file [lindex $argv [incr i]] }
    -param    { lappend params [lindex $argv [incr i]] }
    -define   { lappend defines [lindex $argv [incr i]] }
    -f        { lappend lists [lindex $argv [incr i]] }
    -threads  { set threads [lindex $argv [incr i]] }
    -effort   { set effort [lindex $argv [incr i]] }
    -goal     { set goal [lindex $argv [incr i]] }
    -aim      { set aim [lindex $argv [incr i]] }
    -stages   { set stages_dir [lindex $argv [incr i]] }
    -reference { set reference [lindex $argv [incr i]] }
    -blackbox { lappend blackboxes [lindex $argv [incr i]] }
    -boxes_by_parameters { set boxes_by_parameters 1 }
    default {
      if {[string match -* $word]} { usage "unknown option $word" }
      lappend sources $word
    }
  }
}

foreach {name value} [list platform $platform top $top out $out_dir sdc $sdc_file] {
  if {$value eq ""} { usage "-$name is required" }
}
file mkdir $out_dir

# FILE LISTS
# A list holds +incdir+DIR lines, comments and one source a line, with paths
# relative to the folder make runs in.

set include_dirs {}
set files {}
foreach list_file $lists {
  set channel [open $list_file r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match #* $line] || [string match //* $line]} { continue }
    if {[string match +incdir+* $line]} {
      foreach dir [split [string range $line 8 end] +] {
        if {$dir ne ""} { lappend include_dirs $dir }
      }
      continue
    }
    lappend files $line
  }
  close $channel
}
foreach source $sources {
  if {[lsearch -exact $files $source] < 0} { lappend files $source }
}

# LIBRARIES
# RVT cells at the slow corner first, because the first file sets the time
# unit, then the fakeram macros, whose files are in nanoseconds.

set lib_dir $platform/lib/NLDM
set cell_libs {}
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  lappend cell_libs $lib_dir/asap7sc7p5t_$group
}
set macro_libs [lsort [concat [glob $lib_dir/fakeram*.lib] [glob $lib_dir/fakeregfile*.lib]]]

read_liberty {*}$cell_libs
read_liberty {*}$macro_libs
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}

set macro_lefs [lsort [concat [glob $platform/lef/fakeram*.lef] [glob $platform/lef/fakeregfile*.lef]]]
read_lef $platform/lef/asap7_tech_1x_201209.lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef {*}$macro_lefs

# DESIGN
# Registers keep the polarity of the source, so an equivalence check can
# pair them by name.

set_design_rules -same_polarity
set_thread_count $threads

set read_options [list -top $top -ignore_assertions]
foreach dir $include_dirs { lappend read_options -include $dir }
foreach name $defines { lappend read_options -define $name }
foreach param $params { lappend read_options -parameter $param }
foreach module $blackboxes { lappend read_options -blackbox $module }
if {$boxes_by_parameters} { lappend read_options -boxes_by_parameters }
read_rtl {*}$read_options {*}$files

read_sdc $sdc_file

# EQUIVALENCE REFERENCE
# The reference is written from the same reading of the sources, with the
# macros as black boxes whose pins eqcheck compares.

if {$reference ne ""} {
  file mkdir [file dirname $reference]
  write_reference -findings $reference.findings $reference
}

# AIM
# Synthesis trades every picosecond it is given for area, so with the whole
# period as its aim the estimate shows little spare time whatever the logic
# depth. An aim below 1 builds for that share of the period and keeps the rest
# free for placement and repair. The estimate's slack then counts from it.

set_layout_estimate -figures [list aim $aim]

# SYNTHESIS

set start [clock milliseconds]
set synth_options [list -effort $effort -goal $goal]
if {$stages_dir ne ""} { lappend synth_options -stages $stages_dir }
synthesize {*}$synth_options
set seconds [expr {([clock milliseconds] - $start) / 1000.0}]

# REPORTS

write_netlist $out_dir/$top.v
report_results > $out_dir/results.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 1 > $out_dir/worst_path.txt
report_checks -path_count 200 -format end > $out_dir/endpoints.txt
report_checks -path_count 200 -slack_max 0 > $out_dir/failing_paths.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt

# SUMMARY
# One row a run for the make fragment's table. The estimate's slack is the
# one synthesis aims at (wires, clock tree and port buffers of the layout),
# and the timing of the netlist takes ideal clocks and wires by fan-out.
# The estimate counts its slack from the aim, so the time that the aim keeps
# free is added back for the slack at the full period.

set period ""
set unused ""
set estimate_slack ""
set estimate_from ""
set estimate_to ""
set channel [open $out_dir/estimate.txt r]
foreach line [split [read $channel] "\n"] {
  if {$period eq ""} {
    regexp {^Module \S+: period ([0-9.]+), of which the aim leaves ([0-9.]+) unused} $line -> period unused
  }
  if {[regexp {^Path from (\S+) to (\S+): .* slack (\S+)$} $line -> from to path_slack]} {
    if {$estimate_slack eq "" || $path_slack < $estimate_slack} {
      set estimate_slack $path_slack
      set estimate_from $from
      set estimate_to $to
    }
  }
}
close $channel
if {$period eq "" || $estimate_slack eq ""} {
  puts stderr "synth.tcl: no period or path in $out_dir/estimate.txt"
  exit 1
}
set period_slack [format %.3f [expr {$estimate_slack + $unused}]]

set cells [get_cells *]
set macro_count 0
set area 0.0
foreach cell $cells {
  if {[get_property $cell is_macro]} { incr macro_count }
  # A black box has no area
  set cell_area [get_property $cell area]
  if {$cell_area ne ""} { set area [expr {$area + $cell_area}] }
}

set channel [open $out_dir/summary.tsv w]
puts $channel [join {top period estimate_slack netlist_slack from to cells macros area synth_seconds aim_unused period_slack} "\t"]
puts $channel [join [list $top $period $estimate_slack [format %.1f [worst_slack -max]] $estimate_from $estimate_to \
  [llength $cells] $macro_count [format %.1f $area] [format %.1f $seconds] $unused $period_slack] "\t"]
close $channel
