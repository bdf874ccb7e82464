# ==============================================================================
# synth.tcl : gatesyn synthesis and per-unit timing reports
# ==============================================================================

if {[llength $argv] != 4} {
  puts stderr "synth.tcl: expected TOP FILE_LIST SDC OUTPUT_DIR, got '$argv'"
  exit 2
}
lassign $argv top file_list sdc_file output_dir

# ------------------------------------------------------------------------------
# Libraries
# ------------------------------------------------------------------------------
# Slow corner, RVT, as the platform's WC_NLDM_LIB_FILES. The macro library
# comes last because the first file sets the time unit (ps) and the macro
# library is written in ns.
if {![info exists env(FLOW_HOME)]} {
  puts stderr "synth.tcl: FLOW_HOME is not set"
  exit 2
}
set library_dir $env(FLOW_HOME)/platforms/asap7/lib/NLDM

set libraries [list \
  $library_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz     \
  $library_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $library_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz     \
  $library_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib       \
  $library_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]

# Macros of the block, named by the caller
if {[info exists env(SYNTH_MACROS)]} {
  foreach macro $env(SYNTH_MACROS) {
    lappend libraries $library_dir/$macro.lib
  }
}

# Same barred cells as the platform: fractional drives, scan flops, clock gates
set dont_use_cells {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

foreach library $libraries {
  if {![file readable $library]} {
    puts stderr "synth.tcl: cannot read $library"
    exit 2
  }
}
read_liberty -dont_use $dont_use_cells $libraries

# ------------------------------------------------------------------------------
# Settings
# ------------------------------------------------------------------------------
# Threads, 8 unless the caller gives a number
if {[info exists env(SYNTH_THREADS)] && $env(SYNTH_THREADS) ne ""} {
  set_thread_count $env(SYNTH_THREADS)
} else {
  set_thread_count 8
}
set_design_rules -same_polarity

# Flop memories above the default limit, for a build that keeps its tables
# in flops
if {[info exists env(SYNTH_MEMORY_LIMIT)] && $env(SYNTH_MEMORY_LIMIT) ne ""} {
  set_memory_limit $env(SYNTH_MEMORY_LIMIT)
}
set_reset_inputs rst_ni
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}

# ------------------------------------------------------------------------------
# Sources
# ------------------------------------------------------------------------------
proc read_file_list {path} {
  set sources {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line {} line
    set line [string trim $line]
    if {$line ne ""} {
      lappend sources $line
    }
  }
  close $channel
  return $sources
}

set sources [read_file_list $file_list]
if {[llength $sources] == 0} {
  puts stderr "synth.tcl: $file_list names no source"
  exit 2
}
read_rtl -top $top -ignore_assertions $sources
read_sdc $sdc_file

# ------------------------------------------------------------------------------
# Synthesis
# ------------------------------------------------------------------------------
file mkdir $output_dir

# The pass mark is the timing report, which times the netlist as written,
# with no repair. Under the default balanced goal the tool spends spare time
# on area against its own layout estimate, and small RTL changes then moved
# the report's worst slack by over 100 ps either way, so the build asks for
# speed. The clock and the port budgets stay those of the SDC.
synthesize -goal speed

write_netlist $output_dir/$top.v

# ------------------------------------------------------------------------------
# Design reports
# ------------------------------------------------------------------------------
report_results                 > $output_dir/results.rpt
report_cell_usage              > $output_dir/cells.rpt
report_design_area             > $output_dir/area.rpt
report_memories                > $output_dir/memories.rpt
report_estimate -path_count 4  > $output_dir/estimate.rpt
report_check_types -violators  > $output_dir/design_rules.rpt
report_checks -path_count 10   > $output_dir/timing_$top.rpt

# ------------------------------------------------------------------------------
# Unit sections
# ------------------------------------------------------------------------------
# Instance paths of the units in ebr_top, with flattened names. A unit that is
# synthesized alone keeps its own section and those of the units inside it.
set unit_paths {
  ebr_boq              u_boq.
  ebr_checkpoint_store u_checkpoint_store.
  ebr_walker           u_walker.
  ebr_rename_log       u_walker.u_rename_log.
  ebr_resolve          u_resolve.
  ebr_frontend_repair  u_frontend_repair.
  ebr_event_collector  u_event_collector.
  ebr_early_recovery   u_early_recovery.
  ebr_csr              u_csr.
}

# A block gives its own units as pairs of module and instance prefix
set block_units 0
if {[info exists env(SYNTH_UNIT_PATHS)] && $env(SYNTH_UNIT_PATHS) ne ""} {
  set unit_paths  $env(SYNTH_UNIT_PATHS)
  set block_units 1
}

set sections {}
if {[dict exists $unit_paths $top]} {
  set root [dict get $unit_paths $top]
  dict for {unit path} $unit_paths {
    if {[string first $root $path] == 0} {
      lappend sections $unit [string range $path [string length $root] end]
    }
  }
} elseif {$top eq "ebr_top" || $block_units} {
  set sections $unit_paths
} else {
  set sections [list $top ""]
}

# Endpoints of a unit: flop data pins and macro inputs other than clocks
set macro_cells [get_cells -quiet -filter "is_macro == true" *]
set macro_pins {}
foreach cell $macro_cells {
  foreach pin [get_pins -quiet -of_objects $cell -filter "direction == input && is_register_clock == false"] {
    lappend macro_pins $pin
  }
}
set data_pins [concat [all_registers -data_pins] $macro_pins]

proc unit_endpoints {prefix pins} {
  set endpoints {}
  foreach pin $pins {
    if {$prefix eq "" || [string first $prefix [get_full_name $pin]] == 0} {
      lappend endpoints $pin
    }
  }
  return $endpoints
}

proc worst_endpoint_slack {endpoints} {
  set worst 1e30
  foreach pin $endpoints {
    set slack [get_property $pin slack_max]
    if {$slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}

set failures {}
set summary [open $output_dir/summary.rpt w]
puts $summary [format "%-22s %10s %12s" unit endpoints "setup slack"]

dict for {unit prefix} $sections {
  set report $output_dir/timing_$unit.rpt
  set endpoints [unit_endpoints $prefix $data_pins]

  if {[llength $endpoints] == 0} {
    puts $summary [format "%-22s %10d %12s" $unit 0 missing]
    lappend failures "$unit: no endpoint under '$prefix'"
    continue
  }

  report_checks -to $endpoints -path_count 1             > $report
  report_checks -to $endpoints -path_count 20 -format end >> $report
  if {![file exists $report] || [file size $report] == 0} {
    lappend failures "$unit: timing report is empty"
  }

  set slack [worst_endpoint_slack $endpoints]
  if {$slack >= 1e29} {
    puts $summary [format "%-22s %10d %12s" $unit [llength $endpoints] untimed]
    lappend failures "$unit: no timed endpoint"
    continue
  }
  puts $summary [format "%-22s %10d %12.1f" $unit [llength $endpoints] $slack]
  if {$slack < 0} {
    lappend failures [format "%s: worst setup slack %.1f ps" $unit $slack]
  }
}

# ------------------------------------------------------------------------------
# Design figures
# ------------------------------------------------------------------------------
set cell_count ""
set cell_area  ""
set channel [open $output_dir/results.rpt r]
foreach line [split [read $channel] "\n"] {
  regexp {^cells ([0-9]+)$} $line -> cell_count
  regexp {^area ([0-9.]+)$} $line -> cell_area
}
close $channel
if {$cell_count eq "" || $cell_area eq ""} {
  lappend failures "$top: cell count or area is missing from results.rpt"
} else {
  puts $summary [format "cells %s, area %s um2" $cell_count $cell_area]
  puts [format "synth: %s %s cells, area %s um2" $top $cell_count $cell_area]
}

set design_slack [worst_slack -max -as_given]
puts $summary [format "%-22s %10s %12.1f" "$top (all paths)" "" $design_slack]
close $summary

if {$design_slack < 0} {
  lappend failures [format "%s, all paths: worst setup slack %.1f ps" $top $design_slack]
}

puts [format "synth: %s worst setup slack %.1f ps" $top $design_slack]

# Figure of the layout estimate, printed beside the timing report only. It
# counts buffers and sizing that placement adds, so it is never the pass mark.
set estimate_slack ""
set estimate_period ""
set channel [open $output_dir/estimate.rpt r]
foreach line [split [read $channel] "\n"] {
  regexp {^Module \S+: period ([0-9.]+),} $line -> estimate_period
  if {[regexp {^Path from .* slack (-?[0-9.]+)$} $line -> slack]} {
    if {$estimate_slack eq "" || $slack < $estimate_slack} {
      set estimate_slack $slack
    }
  }
}
close $channel
# Built for speed, the estimate times its paths against the shortest
# period it reaches, which is printed instead of a slack at the clock.
if {$estimate_slack eq "" || $estimate_period eq ""} {
  lappend failures "$top: the layout estimate has no period or no timed path"
} else {
  puts [format "synth: %s period by the layout estimate %.1f ps, worst path slack %.1f ps at that period" \
          $top $estimate_period $estimate_slack]
}

foreach failure $failures {
  puts stderr "synth: FAIL $failure"
}
if {[llength $failures] > 0} {
  exit 1
}
