# ARGUMENTS
set options [dict create top "" out "" f "" sdc "" threads 1 effort medium equivalence 0]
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
# The RAM wrapper keeps an array of up to 4096 bits in registers and gives it
# a row for every address code, which can almost double the declared rows
# (34 rows of 96 bits are declared as 64). The limit is twice the wrapper's,
# so that such an array is built and every larger one still goes to macros.
set_memory_limit 8192

set read_args [list -top $top -include [file normalize rtl/include]]
foreach define $defines {
  lappend read_args -define $define
}
foreach param $params {
  lappend read_args -parameter $param
}
read_rtl {*}$read_args {*}$sources

# A build for the equivalence check keeps macros that nothing reads, because
# the reference keeps every box of the text and pairs them by name.
if {[dict get $options equivalence]} {
  set_design_rules -same_polarity -keep_macros
} else {
  set_design_rules -same_polarity
}
set_reset_inputs rst_ni
if {[llength $keeps] > 0} {
  set_keep_hierarchy {*}$keeps
}

read_sdc [dict get $options sdc]

# RECIPE
# Build for 0.9 of the period. At the full period the tool spends all the time
# its layout estimate leaves on area, and the mapped netlist then missed by
# up to 100 ps in the plain timing of report_checks. Buffer trees, also those
# of a signal that feeds four or more register or macro data pins, are built
# here instead of being left to placement, so that this timing counts them.
# At eight, one check bit of the adder's slot metadata drove the write data
# pins of six register-file macros from a single full-adder cell, and that
# net alone missed the clock by 1,099 ps.
set_layout_estimate -figures {aim 0.9 hand_over 0 pin_trees 4}

# The stages and the reference are what the equivalence check reads. The
# stages do not change the netlist.
set synth_args [list -effort [dict get $options effort]]
if {[dict get $options equivalence]} {
  lappend synth_args -stages $out/stages
}
synthesize {*}$synth_args
if {[dict get $options equivalence]} {
  write_reference -findings $out/ref_findings.txt $out/ref.v
}

# REPORTS
report_results > $out/results.rpt
report_cell_usage > $out/cells.rpt
report_memories > $out/memories.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_checks -path_count 10 > $out/paths.rpt
report_checks -path_count 100 -format end > $out/endpoints.rpt
report_check_types > $out/drv.rpt

# PER INSTANCE
# A group is the first instance below the top, whether it was kept (u_fmul/)
# or flattened (u_fmul.). Cells of the top itself count as (top), output
# ports as (ports).
proc group_of {name} {
  if {[regexp {^([^/]+)/} $name -> group] || [regexp {^([^/.]+)\.} $name -> group]} {
    return $group
  }
  return "(top)"
}

set counts [dict create]
set areas [dict create]
set macros [dict create]
set macro_kinds [dict create]
foreach cell [get_cells *] {
  set group [group_of [get_full_name $cell]]
  dict incr counts $group
  dict incr macros $group 0
  if {[get_property $cell is_macro]} {
    dict incr macros $group
    dict incr macro_kinds "$group [get_property $cell ref_name]"
  }
  set area [get_property $cell area]
  if {[dict exists $areas $group]} {
    set area [expr {[dict get $areas $group] + $area}]
  }
  dict set areas $group $area
}

# Worst slack and endpoint of each group, read pin by pin. One report_checks
# per group retimes the whole netlist and took hours at full size.
proc worst_of_groups {pins} {
  set worst [dict create]
  foreach pin $pins {
    set slack [get_property $pin slack_max]
    if {$slack >= 1e29} {
      continue
    }
    set name [get_full_name $pin]
    set group [group_of [string range $name 0 [expr {[string last / $name] - 1}]]]
    if {![dict exists $worst $group] || $slack < [lindex [dict get $worst $group] 0]} {
      dict set worst $group [list $slack $name]
    }
  }
  return $worst
}

set data_pins [all_registers -data_pins]
set worst [worst_of_groups $data_pins]
foreach port [all_outputs] {
  set slack [get_property $port slack_max]
  if {$slack < 1e29 && (![dict exists $worst "(ports)"] ||
      $slack < [lindex [dict get $worst "(ports)"] 0])} {
    dict set worst "(ports)" [list $slack [get_full_name $port]]
  }
}

set ends {}
dict for {group entry} $worst {
  if {$group ne "(ports)"} {
    lappend ends [lindex $entry 1]
  }
}
set channel [open $out/unit_paths.rpt w]
close $channel
if {[llength $ends] > 0} {
  report_checks -to [get_pins $ends] -path_count [llength $ends] > $out/unit_paths.rpt
}
if {[dict exists $worst "(ports)"]} {
  report_checks -to [get_ports [lindex [dict get $worst "(ports)"] 1]] >> $out/unit_paths.rpt
}

write_netlist $out/netlist.v

# Paths from input ports are cut for the rest of the run, so that the port
# delays of a unit built alone do not hide its register to register paths.
set_false_path -from [all_inputs -no_clocks]
set internal [worst_of_groups $data_pins]

set channel [open $out/units.rpt w]
puts $channel [format "%-22s %9s %12s %7s %10s %10s  %s" instance cells area macros slack reg2reg \
  "worst endpoint"]
foreach group [lsort [dict keys $counts]] {
  set slack none
  set reg_slack none
  set endpoint "-"
  if {[dict exists $worst $group]} {
    lassign [dict get $worst $group] value endpoint
    set slack [format %.1f $value]
  }
  if {[dict exists $internal $group]} {
    set reg_slack [format %.1f [lindex [dict get $internal $group] 0]]
  }
  puts $channel [format "%-22s %9d %12.1f %7d %10s %10s  %s" $group [dict get $counts $group] \
    [dict get $areas $group] [dict get $macros $group] $slack $reg_slack $endpoint]
}
if {[dict exists $worst "(ports)"]} {
  lassign [dict get $worst "(ports)"] value endpoint
  puts $channel [format "%-22s %9s %12s %7s %10.1f %10s  %s" "(ports)" - - - $value - $endpoint]
}
close $channel

set channel [open $out/macros.rpt w]
puts $channel [format "%-22s %-22s %7s" instance macro count]
foreach key [lsort [dict keys $macro_kinds]] {
  lassign $key group kind
  puts $channel [format "%-22s %-22s %7d" $group $kind [dict get $macro_kinds $key]]
}
close $channel
