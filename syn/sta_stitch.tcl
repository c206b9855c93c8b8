# Static timing of a whole core top stitched from its unit netlists, slow and fast corner.
# Environment: ELM_STA_LIBS and ELM_STA_BC_LIBS (Liberty files of the slow corner WC and of
# the fast corner BC, macros included; both are required),
# ELM_STITCH_GLUE (the glue netlist: the core top with every unit a black box),
# ELM_STITCH_NETLISTS (UNIT=NETLIST pairs, one per unit), ELM_STA_TOP, ELM_STA_SDC,
# ELM_STA_OUT (report directory), ELM_STA_TAG (report name prefix), ELM_STITCH_SCAN (how many
# worst paths to end points of its own unit each start unit has inspected for the crossing
# and inside-unit searches).
# Run by OpenSTA (sta): the netlists as synthesized, the unit instances kept as hierarchy.
# Run by OpenROAD with ELM_STITCH_LEFS (technology, cell and macro LEFs): the design is
# linked flat and repair_design buffers and sizes the nets that synthesis left with slews of
# several ns (those between units included), as syn/sta_synth.tcl does for one unit.
# As syn/sta_synth.tcl: no wire load and ideal clocks; recovery and removal (the release of the
# resets from the reset synchronizers of the glue to every reset pin) are checked with the
# data pins and also reported apart. As synthesized, the core reset is one unbuffered net to
# every unit, so its recovery figure there is that net's slew, not a design figure.
# Reports in ELM_STA_OUT: <tag>_summary.rpt (WNS, TNS, failing end points of setup at WC,
# then setup and hold at each corner (every max and min check), then recovery and removal at
# each corner (the reset pins only)), <tag>.rpt (the corner figures, the worst hold paths per
# corner, and at WC the worst setup paths overall, the worst path per pair of start and end
# unit and the worst path inside each unit), <tag>_paths.rpt (the worst setup paths in full),
# <tag>_hold_paths.rpt (the worst hold, recovery and removal paths of each corner in full),
# <tag>_pairs.rpt (the worst path of every pair with negative slack in full), <tag>_drv.rpt
# (slew, capacitance and fanout violations at WC). Hold is checked with ideal clocks before
# clock-tree synthesis: no clock skew, so it shows only paths shorter than a hold time.
# ELM_STITCH_STUBS names the units that are register stubs (syn/stitch_ports.py --stub), for a
# partial timing: their region is <unit>:stub, and every report says so.
# A unit is the instance of a unit module under the core; "glue" is the logic of the core top
# itself (reset and interrupt synchronizers, clock gate, interconnect logic) and "port" a core
# input or output port.

set sta_recovery_removal_checks_enabled 1

set repaired [expr {[info exists ::env(ELM_STITCH_LEFS)] && $::env(ELM_STITCH_LEFS) ne ""}]
if {$repaired} {
  foreach lef $::env(ELM_STITCH_LEFS) {
    read_lef $lef
  }
}
if {![info exists ::env(ELM_STA_BC_LIBS)] || $::env(ELM_STA_BC_LIBS) eq ""} {
  error "stitch: ELM_STA_BC_LIBS must name the fast corner's Liberty files"
}
set corners {WC BC}
define_corners {*}$corners
foreach lib $::env(ELM_STA_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(ELM_STA_BC_LIBS) {
  read_liberty -corner BC $lib
}
set unit_files {}
foreach pair $::env(ELM_STITCH_NETLISTS) {
  lassign [split $pair "="] unit file
  if {![file exists $file]} {
    error "stitch: netlist of $unit missing: $file"
  }
  read_verilog $file
  lappend unit_files $unit $file
}
set glue $::env(ELM_STITCH_GLUE)
read_verilog $glue
link_design $::env(ELM_STA_TOP)
read_sdc $::env(ELM_STA_SDC)
if {$repaired} {
  repair_design
}

set stubs {}
if {[info exists ::env(ELM_STITCH_STUBS)]} {
  set stubs $::env(ELM_STITCH_STUBS)
}
set out $::env(ELM_STA_OUT)
set tag $::env(ELM_STA_TAG)
set scan_limit $::env(ELM_STITCH_SCAN)

# -------------------------------------------------------------------------------------------
# Unit instances: one instance per unit module in the glue netlist, filled by its netlist
# -------------------------------------------------------------------------------------------
array set inst_unit {}
set unit_inst {}
set fh [open $glue r]
while {[gets $fh line] >= 0} {
  if {[regexp {^\s*(\S+)\s+\\?(\S+)\s*\(} $line -> ref name] && [dict exists $unit_files $ref]} {
    if {[dict exists $unit_inst $ref]} {
      error "stitch: unit $ref has more than one instance in $glue"
    }
    dict set unit_inst $ref $name
    if {[lsearch -exact $stubs $ref] >= 0} {
      set inst_unit($name) "$ref:stub"
    } else {
      set inst_unit($name) $ref
    }
  }
}
close $fh
foreach {unit file} $unit_files {
  if {![dict exists $unit_inst $unit]} {
    error "stitch: unit $unit has no instance in $glue"
  }
  set name [dict get $unit_inst $unit]
  if {[llength [get_cells -quiet $name/*]] == 0} {
    error "stitch: unit instance $name ($unit) is empty: its netlist did not link"
  }
}
set unit_names {}
foreach unit [dict keys $unit_files] {
  lappend unit_names $inst_unit([dict get $unit_inst $unit])
}

# Region of a pin: the unit whose instance holds it, glue (a cell of the top) or port.
proc pin_region {pin_name} {
  global inst_unit
  set slash [string first "/" $pin_name]
  if {$slash < 0} {
    return port
  }
  set head [string range $pin_name 0 [expr {$slash - 1}]]
  if {[info exists inst_unit($head)]} {
    return $inst_unit($head)
  }
  return glue
}

# Instance of a pin name ("" for a port).
proc pin_inst {pin_name} {
  set slash [string last "/" $pin_name]
  if {$slash < 0} {
    return ""
  }
  return [string range $pin_name 0 [expr {$slash - 1}]]
}

# Name of the net on a pin (a top-level port: the port's name).
proc pin_net {pin} {
  set net [get_nets -quiet -of_objects $pin]
  if {$net eq "" || $net eq "NULL"} {
    return [get_full_name $pin]
  }
  return [get_full_name $net]
}

# Summary of one path: {slack levels start end regions crossings end_pin}. Levels count the cells
# between the start point and the end point (as syn/sta_levels.py); regions is the sequence
# of regions the path goes through; crossings the nets at each change of region (driver net,
# load net: a unit's port nets are named after the port).
proc path_summary {path_end} {
  set path [$path_end path]
  set pins [lreverse [$path pins]]
  set names {}
  foreach pin $pins {
    lappend names [get_full_name $pin]
  }
  # The path's pins begin with the clock network up to the launching register; the data path
  # begins at the start point's output (or at the input port).
  set first [lsearch -exact $names [get_full_name [[$path start_path] pin]]]
  if {$first < 0} {
    error "stitch: start point of a path to [lindex $names end] not among its pins"
  }
  set pins [lrange $pins $first end]
  set names [lrange $names $first end]
  set insts {}
  foreach name $names {
    set inst [pin_inst $name]
    if {$inst ne "" && ([llength $insts] == 0 || [lindex $insts end] ne $inst)} {
      lappend insts $inst
    }
  }
  set levels [llength $insts]
  set start [lindex $names 0]
  set end [lindex $names end]
  if {[pin_inst $start] ne ""} {
    incr levels -1
  }
  if {[pin_inst $end] ne ""} {
    incr levels -1
  }
  set regions {}
  set crossings {}
  set prev_region ""
  set prev_pin ""
  foreach pin $pins name $names {
    set region [pin_region $name]
    if {$prev_region ne "" && $region ne $prev_region} {
      set from_net [pin_net $prev_pin]
      set to_net [pin_net $pin]
      lappend crossings "$from_net -> $to_net"
    }
    if {[llength $regions] == 0 || [lindex $regions end] ne $region} {
      lappend regions $region
    }
    set prev_region $region
    set prev_pin $pin
  }
  set slack [format %.1f [sta::time_sta_ui [$path_end slack]]]
  return [list $slack $levels $start $end $regions $crossings [$path_end pin]]
}

# -------------------------------------------------------------------------------------------
# Totals and worst paths overall
# -------------------------------------------------------------------------------------------
# WNS, TNS and failing end points of one corner and check (setup: max, hold: min).
proc corner_figures {corner min_max} {
  set wns [format %.1f [sta::worst_slack -$min_max -corner $corner]]
  set tns [format %.1f [sta::total_negative_slack -$min_max -corner $corner]]
  set viol [llength [find_timing_paths -path_delay $min_max -scenes $corner \
      -group_path_count 10000000 -endpoint_path_count 1 -slack_max 0.0]]
  return [list $wns $tns $viol]
}
# The same for the checks at the reset pins (recovery: max, removal: min).
set reset_pins [all_registers -async_pins]
proc reset_figures {corner min_max} {
  global reset_pins
  if {[llength $reset_pins] == 0} {
    error "stitch: no reset pins: recovery and removal cannot be checked"
  }
  set wns ""
  set viol 0
  foreach path_end [find_timing_paths -path_delay $min_max -scenes $corner -to $reset_pins \
      -group_path_count 10000000 -endpoint_path_count 1 -slack_max 0.0] {
    incr viol
  }
  foreach path_end [find_timing_paths -path_delay $min_max -scenes $corner -to $reset_pins \
      -group_path_count 1 -endpoint_path_count 1] {
    set slack [sta::time_sta_ui [$path_end slack]]
    if {$wns eq "" || $slack < $wns} {
      set wns $slack
    }
  }
  if {$wns eq ""} {
    error "stitch: no path to the [llength $reset_pins] reset pins at $corner ($min_max)"
  }
  return [list [format %.1f $wns] - $viol]
}
set figures [dict create]
foreach corner $corners {
  foreach {check min_max} {setup max hold min} {
    dict set figures "$corner $check" [corner_figures $corner $min_max]
  }
}
foreach corner $corners {
  foreach {check min_max} {recovery max removal min} {
    dict set figures "$corner $check" [reset_figures $corner $min_max]
  }
}
lassign [dict get $figures "WC setup"] wns tns viol
set fh [open $out/${tag}_summary.rpt w]
puts $fh "top $::env(ELM_STA_TOP)"
puts $fh "clock_period_ps $clk_period"
puts $fh "wns_ps $wns"
puts $fh "tns_ps $tns"
puts $fh "failing_endpoints $viol"
puts $fh "stub_units [expr {[llength $stubs] ? [join $stubs ,] : {none}}]"
dict for {key fig} $figures {
  set name [string tolower [join $key _]]
  lassign $fig c_wns c_tns c_viol
  puts $fh "${name}_wns_ps $c_wns"
  puts $fh "${name}_tns_ps $c_tns"
  puts $fh "${name}_failing_endpoints $c_viol"
}
close $fh

# Worst hold paths of each corner (one per end point), in full and as summaries.
set hold_paths [dict create]
sta::redirect_file_begin $out/${tag}_hold_paths.rpt
foreach corner $corners {
  puts "==== hold, corner $corner"
  report_checks -path_delay min -scenes $corner -group_path_count 20 -endpoint_path_count 1 \
      -unique_paths_to_endpoint -sort_by_slack -fields {fanout} -digits 1
  set hold_rows {}
  foreach path_end [find_timing_paths -path_delay min -scenes $corner -group_path_count 20 \
      -endpoint_path_count 1 -unique_paths_to_endpoint -sort_by_slack] {
    lappend hold_rows [path_summary $path_end]
  }
  dict set hold_paths $corner [lrange [lsort -real -index 0 $hold_rows] 0 19]
  foreach {check min_max} {recovery max removal min} {
    puts "==== $check (reset pins), corner $corner"
    report_checks -path_delay $min_max -scenes $corner -to $reset_pins -group_path_count 3 \
        -endpoint_path_count 1 -unique_paths_to_endpoint -sort_by_slack -fields {fanout} \
        -digits 1
  }
}
sta::redirect_file_end

# Setup from here on: the slow corner.
report_checks -path_delay max -scenes WC -group_path_count 20 -endpoint_path_count 1 \
    -unique_paths_to_endpoint -sort_by_slack -fields {fanout} -digits 1 \
    > $out/${tag}_paths.rpt
set overall {}
foreach path_end [find_timing_paths -path_delay max -scenes WC -group_path_count 20 \
    -endpoint_path_count 1 -unique_paths_to_endpoint -sort_by_slack] {
  lappend overall [path_summary $path_end]
}
set overall [lrange [lsort -real -index 0 $overall] 0 19]

# -------------------------------------------------------------------------------------------
# Start points by region: registers and macros of each unit, registers of the glue, inputs
# -------------------------------------------------------------------------------------------
set starts [dict create]
foreach region [concat $unit_names glue port] {
  dict set starts $region {}
}
# Registers and latches (flip-flop and latch cells of the library)
foreach cell [all_registers -cells] {
  dict lappend starts [pin_region [get_full_name $cell]/x] $cell
}
# Macros (the fakeram and fakeregfile views, which the library gives no flip-flop group)
set macro_refs {}
foreach lib_cell [get_lib_cells -quiet */fake*] {
  lappend macro_refs [get_name $lib_cell]
}
set macros 0
foreach ref [lsort -unique $macro_refs] {
  foreach cell [get_cells -quiet -hierarchical -filter "ref_name == $ref" *] {
    dict lappend starts [pin_region [get_full_name $cell]/x] $cell
    incr macros
  }
}
dict set starts port [all_inputs -no_clocks]

# -------------------------------------------------------------------------------------------
# Worst path per pair of start and end region, and inside each unit
# -------------------------------------------------------------------------------------------
# One path group per start region, so that each end point keeps the worst path from every
# region that reaches it (one timing search for all regions). The first path (by slack) from
# a region to an end point of another region is that pair's worst path. For end points of
# its own region the worst path to an end point either stays inside the region or leaves it
# and comes back; the scan_limit worst of them per region are inspected.
foreach region [dict keys $starts] {
  set from [dict get $starts $region]
  if {[llength $from] > 0} {
    group_path -name "from_$region" -from $from
  }
}
set pairs [dict create]
set pair_ends [dict create]
set inside [dict create]
set scanned [dict create]
foreach region [dict keys $starts] {
  dict set scanned $region 0
}
set path_ends 0
foreach path_end [find_timing_paths -path_delay max -scenes WC -group_path_count 100000000 \
    -endpoint_path_count 1 -sort_by_slack] {
  incr path_ends
  set start [pin_region [get_full_name [[[$path_end path] start_path] pin]]]
  set end [pin_region [get_full_name [$path_end pin]]]
  if {$end ne $start} {
    if {![dict exists $pairs "$start $end"]} {
      dict set pairs "$start $end" [path_summary $path_end]
      dict set pair_ends "$start $end" $path_end
    }
    continue
  }
  if {[dict get $scanned $start] >= $scan_limit} {
    continue
  }
  if {[dict exists $pairs "$start $end"] && [dict exists $inside $start]} {
    continue
  }
  dict incr scanned $start
  set summary [path_summary $path_end]
  if {[llength [lindex $summary 4]] > 1} {
    if {![dict exists $pairs "$start $end"]} {
      dict set pairs "$start $end" $summary
      dict set pair_ends "$start $end" $path_end
    }
  } elseif {![dict exists $inside $start]} {
    dict set inside $start $summary
  }
}

# -------------------------------------------------------------------------------------------
# Report
# -------------------------------------------------------------------------------------------
proc by_slack {a b} {
  return [expr {[lindex $a 1 0] < [lindex $b 1 0] ? -1 : 1}]
}
set rows {}
dict for {key summary} $pairs {
  lappend rows [list $key $summary]
}
set rows [lsort -command by_slack $rows]

# Full paths of the pairs with negative slack, worst first (before any other timing search,
# which would free the path ends)
set failing_pairs 0
sta::redirect_file_begin $out/${tag}_pairs.rpt
foreach row $rows {
  lassign $row key summary
  if {[lindex $summary 0] >= 0} {
    continue
  }
  incr failing_pairs
  puts "==== [lindex $key 0] -> [lindex $key 1]"
  sta::report_path_end [dict get $pair_ends $key]
  puts ""
}
sta::redirect_file_end

set fh [open $out/${tag}.rpt w]
puts $fh "Stitched static timing of $::env(ELM_STA_TOP), clk_i period $clk_period ps,"
if {$repaired} {
  puts $fh "after repair_design (OpenROAD, linked flat: a boundary net has the glue's name)"
} else {
  puts $fh "netlists as synthesized (OpenSTA)"
}
puts $fh "(glue netlist and [llength $unit_names] unit netlists, [dict size $unit_inst] unit instances,"
puts $fh " $macros macros; no wire load, ideal clocks, data pins only)"
puts $fh ""
if {[llength $stubs] > 0} {
  puts $fh "PARTIAL: [llength $stubs] units are register stubs, not their netlists (a flip-flop"
  puts $fh "on every port bit): [join $stubs {, }]. Paths into or out of them have none of"
  puts $fh "their logic; only paths between the other units are timed whole."
  puts $fh ""
}
puts $fh "== Corners (slow WC, fast BC; hold with ideal clocks, before clock-tree synthesis)"
dict for {key fig} $figures {
  lassign $fig c_wns c_tns c_viol
  puts $fh [format "  %-9s WNS %10s ps, TNS %13s ps, failing end points %s" $key $c_wns \
      $c_tns $c_viol]
}
puts $fh ""
puts $fh "== Worst hold paths per corner (one per end point; full paths in ${tag}_hold_paths.rpt)"
dict for {corner hold_rows} $hold_paths {
  puts $fh "  corner $corner"
  puts $fh [format "  %9s %6s  %-40s %s" slack_ps levels "regions" "start -> end"]
  foreach summary $hold_rows {
    lassign $summary slack levels start end regions
    puts $fh [format "  %9s %6s  %-40s %s -> %s" $slack $levels [join $regions >] $start $end]
  }
}
puts $fh ""
puts $fh "Setup at the slow corner WC from here on."
puts $fh "WNS $wns ps, TNS $tns ps, failing end points $viol"
puts $fh ""
puts $fh "== Unit instances"
foreach unit [dict keys $unit_files] {
  set name [dict get $unit_inst $unit]
  puts $fh [format "  %-19s %-22s %s" $inst_unit($name) $name [dict get $unit_files $unit]]
}
puts $fh ""
puts $fh "== Worst paths overall (one per end point; full paths in ${tag}_paths.rpt)"
puts $fh [format "  %9s %6s  %-40s %s" slack_ps levels "regions" "start -> end"]
foreach summary $overall {
  lassign $summary slack levels start end regions crossings
  puts $fh [format "  %9s %6s  %-40s %s -> %s" $slack $levels [join $regions >] $start $end]
}
puts $fh ""
puts $fh "== Worst path per pair of start and end region that crosses a unit boundary"
puts $fh "   ($failing_pairs pairs with negative slack, in full in ${tag}_pairs.rpt)"
puts $fh "   (start region, end region, slack, logic levels, regions passed, nets at each"
puts $fh "   boundary: driver net -> load net, a unit's port net named after its port)"
foreach row $rows {
  lassign $row key summary
  lassign $key start end
  lassign $summary slack levels start_pin end_pin regions crossings
  puts $fh [format "  %-13s -> %-13s %9s ps %4s levels  %s" $start $end $slack $levels \
      [join $regions >]]
  puts $fh "      start $start_pin"
  puts $fh "      end   $end_pin"
  foreach crossing $crossings {
    puts $fh "      cross $crossing"
  }
}
puts $fh ""
puts $fh "== Worst path inside each unit (start and end in the unit, no boundary crossed)"
foreach unit [concat $unit_names glue] {
  if {[dict exists $inside $unit]} {
    lassign [dict get $inside $unit] slack levels start_pin end_pin
    puts $fh [format "  %-13s %9s ps %4s levels  %s -> %s" $unit $slack $levels $start_pin \
        $end_pin]
  } elseif {[dict exists $scanned $unit]} {
    puts $fh [format "  %-13s none among the %s worst paths to its own end points" $unit \
        [dict get $scanned $unit]]
  } else {
    puts $fh [format "  %-13s no start points" $unit]
  }
}
puts $fh ""
puts $fh "== Search: $path_ends path ends (the worst per end point and start region); per start"
puts $fh "   region, its start points and the paths to its own end points inspected (limit $scan_limit)"
dict for {start count} $scanned {
  puts $fh [format "  %-13s %6d start points %6d inspected" $start \
      [llength [dict get $starts $start]] $count]
}
close $fh

report_check_types -scenes WC -max_slew -max_capacitance -max_fanout -violators \
    > $out/${tag}_drv.rpt
puts "stitch: WNS $wns ps, TNS $tns ps, failing end points $viol, reports in $out"
dict for {key fig} $figures {
  lassign $fig c_wns c_tns c_viol
  puts "stitch: $key WNS $c_wns ps, TNS $c_tns ps, failing end points $c_viol"
}
