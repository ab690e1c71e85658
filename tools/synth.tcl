# =============================================================================
# synth.tcl : gatesyn script, full design at the slow corner
# =============================================================================
# Run by tools/synth.mk. Settings come from the environment:
#   SYN_TOP, SYN_FLIST, SYN_SDC, SYN_OUT, SYN_LIBS, SYN_MACRO_LIBS,
#   SYN_MACROS, SYN_KEEP, SYN_RESET, SYN_DONT_USE, SYN_THREADS, SYN_PATHS

# -----------------------------------------------------------------------------
# File list
# -----------------------------------------------------------------------------
# Reads a source list in the simulator form (+incdir+, +define+, -f, //).
proc read_file_list {path sources_name incdirs_name defines_name} {
  upvar $sources_name sources
  upvar $incdirs_name incdirs
  upvar $defines_name defines
  set channel [open $path r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    set line [string trim $line]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^\+incdir\+(.+)$} $line -> dirs]} {
      foreach dir [split [string trimright $dirs +] +] {
        lappend incdirs $dir
      }
    } elseif {[regexp {^\+define\+(.+)$} $line -> defs]} {
      foreach def [split [string trimright $defs +] +] {
        dict set defines {*}[split $def =]
      }
    } elseif {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      read_file_list $nested sources incdirs defines
    } else {
      lappend sources $line
    }
  }
}

set top        $env(SYN_TOP)
set out_dir    $env(SYN_OUT)
set path_count $env(SYN_PATHS)

set listed {}
set incdirs {}
set defines [dict create]
read_file_list $env(SYN_FLIST) listed incdirs defines

# The simulation models of the macros stay out, so that the Liberty cells
# of the same name are instantiated as black boxes.
set sources {}
foreach source $listed {
  if {[file rootname [file tail $source]] ni $env(SYN_MACROS)} {
    lappend sources $source
  }
}

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------
# The cell libraries go first, since the first one sets the units (ps, fF).
# The macro libraries are in ns and are scaled on reading.
set_thread_count $env(SYN_THREADS)
foreach lib $env(SYN_LIBS) {
  read_liberty $lib
}
foreach lib $env(SYN_MACRO_LIBS) {
  read_liberty $lib
}
set_dont_use $env(SYN_DONT_USE)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
set read_args [list -top $top]
foreach dir [lsort -unique $incdirs] {
  lappend read_args -include $dir
}
dict for {name value} $defines {
  if {$value eq ""} {
    lappend read_args -define $name
  } else {
    lappend read_args -define $name=$value
  }
}
read_rtl {*}$read_args {*}$sources

# Units stay as modules of their own, timed in place with the whole design,
# so that cells and area can be given per top-level instance.
set_keep_hierarchy -in_place $env(SYN_KEEP)
set_design_rules -same_polarity
set_reset_inputs $env(SYN_RESET)

link_design $top
read_sdc $env(SYN_SDC)

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
synthesize

write_netlist $out_dir/synth.v
write_netlist -flat -paths $out_dir/synth_flat.v

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
report_results                                   > $out_dir/results.rpt
report_wns -digits 1                             > $out_dir/wns.rpt
report_tns -digits 1                             > $out_dir/tns.rpt
report_checks -path_count $path_count -digits 1  > $out_dir/paths.rpt
report_checks -path_count 1000000 -format end -digits 1 > $out_dir/endpoints.rpt
report_estimate -path_count 4                    > $out_dir/estimate.rpt
report_cell_usage                                > $out_dir/cells.rpt
report_design_area                               > $out_dir/area.rpt
report_memories                                  > $out_dir/memories.rpt
report_check_types -digits 1                     > $out_dir/design_rules.rpt
report_self_check                                > $out_dir/self_check.rpt

# -----------------------------------------------------------------------------
# Worst path of each unit
# -----------------------------------------------------------------------------
# The endpoint list is sorted by slack, so the first endpoint seen under an
# instance name is the worst of that unit.
proc unit_of {name} {
  set head [lindex [split $name /] 0]
  if {$head eq $name} {
    return top
  }
  return $head
}

proc logic_depth {path_text} {
  set depth 0
  foreach line [split $path_text "\n"] {
    if {[string match {* -> *} $line] && ![string match {*/CLK -> *} $line]} {
      incr depth
    }
  }
  return $depth
}

set channel [open $out_dir/endpoints.rpt r]
set endpoint_text [read $channel]
close $channel

set unit_worst [dict create]
foreach line [split $endpoint_text "\n"] {
  if {[regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> end slack start]} {
    set unit [unit_of $end]
    if {![dict exists $unit_worst $unit]} {
      dict set unit_worst $unit [list $end $slack $start]
    }
  }
}

set summary [open $out_dir/unit_paths.rpt w]
puts $summary [format "%-34s %9s %6s  %s" unit slack depth "start -> end"]
dict for {unit worst} $unit_worst {
  lassign $worst end slack start
  if {$unit eq "top"} {
    set end_object [get_ports $end]
  } else {
    set end_object [get_pins $end]
  }
  report_checks -to $end_object -digits 1 > $out_dir/unit_path.tmp
  set channel [open $out_dir/unit_path.tmp r]
  set path_text [read $channel]
  close $channel
  set channel [open $out_dir/unit_paths_full.rpt a]
  puts $channel $path_text
  close $channel
  puts $summary [format "%-34s %9s %6d  %s -> %s" $unit $slack \
    [logic_depth $path_text] $start $end]
}
close $summary
file delete $out_dir/unit_path.tmp

# -----------------------------------------------------------------------------
# Ten worst paths with their depth
# -----------------------------------------------------------------------------
set channel [open $out_dir/paths.rpt r]
set paths_text [read $channel]
close $channel

set summary [open $out_dir/worst_paths.rpt w]
puts $summary [format "%-4s %9s %6s  %-22s %s" rank slack depth unit "start -> end"]
set rank 0
foreach block [lrange [split [string map [list "\nEndpoint " "\x01Endpoint "] $paths_text] "\x01"] 0 end] {
  if {![regexp {^Endpoint (\S+), slack (\S+)\nStartpoint (\S+),} $block -> end slack start]} {
    continue
  }
  incr rank
  puts $summary [format "%-4d %9s %6d  %-22s %s -> %s" $rank $slack \
    [logic_depth $block] [unit_of $end] $start $end]
}
close $summary
