# gatesyn script: synthesizes one top for ASAP7 at the slow corner and writes
# the reports that tools/synth_report.sh checks.
#
#   gatesyn tools/synth.tcl -top T -out DIR -f LIST -sdc FILE
#           [-define NAME]... [-param NAME=VALUE]... [-keep MODULE]...
#           [-threads N] [-effort E]

# ARGUMENTS
set options [dict create top "" out "" f "" sdc "" threads 1 effort medium]
set defines {}
set params {}
set keeps {}
for {set i 0} {$i < [llength $argv]} {incr i 2} {
  set key [string range [lindex $argv $i] 1 end]
  set value [lindex $argv [expr {$i + 1}]]
  switch -- $key {
    define { lappend defines $value }
    param { lappend params $value }
    keep { lappend keeps $value }
    default {
      if {![dict exists $options $key]} {
        error "synth.tcl: unknown option -$key"
      }
      dict set options $key $value
    }
  }
}
foreach key {top out f sdc} {
  if {[dict get $options $key] eq ""} {
    error "synth.tcl: -$key is required"
  }
}
set top [dict get $options top]
set out [dict get $options out]
file mkdir $out

# FILE LIST
# Same reading as tools/flatten_f.sh: -F nests relative to the list, include
# folders are passed separately.
proc read_file_list {list} {
  set dir [file dirname $list]
  set files {}
  set channel [open $list r]
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line "" line
    set line [string trim $line]
    if {$line eq ""} {
      continue
    }
    if {[string match "-F *" $line]} {
      set nested [string trim [string range $line 3 end]]
      lappend files {*}[read_file_list [file join $dir $nested]]
    } elseif {[string match "+incdir+*" $line] || [string match "-I*" $line]} {
      continue
    } else {
      lappend files [file normalize [file join $dir $line]]
    }
  }
  close $channel
  return $files
}
set sources [read_file_list [dict get $options f]]

# LIBRARIES
set platform $::env(PLATFORM_DIR)
set corner SS
set lib_dir $platform/lib/NLDM
foreach name {
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
} {
  read_liberty $lib_dir/$name
}

# The macros have one characterized corner, which stands in for SS.
set macro_names {}
foreach lib [lsort [concat [glob $lib_dir/fakeram7_*.lib] [glob $lib_dir/fakeregfile_*.lib]]] {
  read_liberty $lib
  lappend macro_names [file rootname [file tail $lib]]
}

read_lef -tech $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach name $macro_names {
  read_lef $platform/lef/$name.lef
}

set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count [dict get $options threads]

# DESIGN
set read_args [list -top $top -include [file normalize rtl/include]]
foreach define $defines {
  lappend read_args -define $define
}
foreach param $params {
  lappend read_args -parameter $param
}
read_rtl {*}$read_args {*}$sources

set_design_rules -same_polarity
set_reset_inputs rst_ni
if {[llength $keeps] > 0} {
  set_keep_hierarchy {*}$keeps
}

read_sdc [dict get $options sdc]

synthesize -effort [dict get $options effort]

# REPORTS
report_results > $out/results.rpt
report_cell_usage > $out/cells.rpt
report_memories > $out/memories.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_checks -path_count 10 > $out/paths.rpt
report_checks -path_count 100 -format end > $out/endpoints.rpt
report_check_types > $out/drv.rpt

# Per instance below the top: cells, area, macros and the worst endpoint.
# Cells of the top itself count as (top), output ports as (ports).
proc group_of {name} {
  set cut [string first / $name]
  if {$cut < 0} {
    return "(top)"
  }
  return [string range $name 0 [expr {$cut - 1}]]
}

set counts [dict create]
set areas [dict create]
set macros [dict create]
foreach cell [get_cells *] {
  set group [group_of [get_full_name $cell]]
  dict incr counts $group
  dict incr macros $group 0
  if {[get_property $cell is_macro]} {
    dict incr macros $group
  }
  set area [get_property $cell area]
  if {[dict exists $areas $group]} {
    set area [expr {[dict get $areas $group] + $area}]
  }
  dict set areas $group $area
}

set worst [dict create]
set worst_end [dict create]
proc note_endpoint {group slack name} {
  global worst worst_end
  if {![dict exists $worst $group] || $slack < [dict get $worst $group]} {
    dict set worst $group $slack
    dict set worst_end $group $name
  }
}
foreach pin [all_registers -data_pins] {
  set name [get_full_name $pin]
  note_endpoint [group_of $name] [get_property $pin slack_max] $name
}
foreach port [all_outputs] {
  note_endpoint "(ports)" [get_property $port slack_max] [get_full_name $port]
}

# Worst path of each instance that starts at a register, so that port delays
# of a unit built alone do not hide its own paths.
set launch [all_registers -clock_pins]
set data_names [lmap pin [all_registers -data_pins] {get_full_name $pin}]
set internal [dict create]
foreach group [dict keys $worst_end] {
  if {$group eq "(ports)"} {
    continue
  }
  set ends [lsearch -all -inline -glob $data_names "$group/*"]
  if {[llength $ends] == 0} {
    continue
  }
  report_checks -from $launch -to [get_pins $ends] -path_count 1 -format end > $out/.group.tmp
  set channel [open $out/.group.tmp r]
  set text [read $channel]
  close $channel
  if {[regexp {slack (-?[0-9.]+)} $text -> slack]} {
    dict set internal $group $slack
  }
}
file delete $out/.group.tmp

set channel [open $out/units.rpt w]
puts $channel [format "%-14s %9s %12s %7s %10s %10s  %s" instance cells area macros slack reg2reg \
  "worst endpoint"]
foreach group [lsort [dict keys $counts]] {
  set slack none
  set reg_slack none
  set endpoint "-"
  if {[dict exists $worst $group] && [dict get $worst $group] < 1e29} {
    set slack [format %.1f [dict get $worst $group]]
    set endpoint [dict get $worst_end $group]
  }
  if {[dict exists $internal $group]} {
    set reg_slack [format %.1f [dict get $internal $group]]
  }
  puts $channel [format "%-14s %9d %12.1f %7d %10s %10s  %s" $group [dict get $counts $group] \
    [dict get $areas $group] [dict get $macros $group] $slack $reg_slack $endpoint]
}
if {[dict exists $worst "(ports)"]} {
  puts $channel [format "%-14s %9s %12s %7s %10.1f %10s  %s" "(ports)" - - - \
    [dict get $worst "(ports)"] - [dict get $worst_end "(ports)"]]
}
close $channel

set channel [open $out/unit_paths.rpt w]
close $channel
foreach group [lsort [dict keys $worst_end]] {
  if {[dict get $worst $group] < 1e29} {
    report_checks -to [dict get $worst_end $group] >> $out/unit_paths.rpt
  }
}

write_netlist $out/netlist.v
