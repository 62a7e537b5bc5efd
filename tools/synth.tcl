# Synthesis of one build at the ASAP7 slow corner with gatesyn.
# Usage: gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR THREADS [STAGES_DIR]
# STAGES_DIR gets the inner stages that guide eqcheck.

if {[llength $argv] ni {5 6}} {
  puts stderr "usage: gatesyn synth.tcl TOP FILE_LIST SDC OUT_DIR THREADS \[STAGES_DIR\]"
  exit 1
}
lassign $argv top file_list sdc_file out_dir threads stages_dir

if {![info exists ::env(FLOW_HOME)]} {
  puts stderr "synth.tcl: FLOW_HOME is not set"
  exit 1
}
set platform $::env(FLOW_HOME)/platforms/asap7

# File lists: one source or -f/-F list a line, // and # comments
proc read_file_list {path sources_var} {
  upvar $sources_var sources
  set channel [open $path r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    regsub {//.*$} $line "" line
    regsub {^\s*#.*$} $line "" line
    set line [string trim $line]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^-([fF])\s+(\S+)$} $line -> kind nested]} {
      if {$kind eq "F"} {
        set nested [file join [file dirname $path] $nested]
      }
      read_file_list $nested sources
    } elseif {[string index $line 0] in {- +}} {
      error "synth.tcl: $path: option not handled: $line"
    } else {
      lappend sources $line
    }
  }
}

# Standard cells first: their library sets the time unit (ps). The macros'
# libraries are in ns and come last.
set cell_libs [list \
  $platform/lib/NLDM/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $platform/lib/NLDM/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $platform/lib/NLDM/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $platform/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $platform/lib/NLDM/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set macros {
  fakeram7_256x256 fakeram7_64x256 fakeram7_64x28 fakeram7_64x25 fakeram7_64x21
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
}
set macro_libs {}
set macro_lefs {}
foreach macro $macros {
  lappend macro_libs $platform/lib/NLDM/$macro.lib
  lappend macro_lefs $platform/lef/$macro.lef
}

foreach path [concat $cell_libs $macro_libs] {
  if {![file exists $path]} {
    puts stderr "synth.tcl: missing library $path"
    exit 1
  }
}
read_liberty {*}$cell_libs
read_liberty {*}$macro_libs
read_lef $platform/lef/asap7_tech_1x_201209.lef \
  $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef {*}$macro_lefs

# the platform's own list of cells that layout does not take
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set sources {}
read_file_list $file_list sources

# The reset synchronizer keeps its own module and ports, so that the
# equivalence check can take it apart from the block that it resets. A unit
# synthesized alone has no synchronizer, and gatesyn refuses to keep a module
# that is not there.
if {[lsearch -glob $sources *lhn_reset_sync.sv] >= 0} {
  set_keep_hierarchy -ports lhn_reset_sync
}
read_rtl -top $top -define LHN_RAM_MACROS {*}$sources

# Registers keep the polarity of the RTL, for the equivalence check.
set_design_rules -same_polarity -no_loops
set_thread_count $threads

read_sdc $sdc_file
if {$stages_dir ne ""} {
  file mkdir $stages_dir
  synthesize -stages $stages_dir
} else {
  synthesize
}

file mkdir $out_dir
write_netlist $out_dir/$top.v
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 20 > $out_dir/paths.txt
report_checks -path_count 200 -format end > $out_dir/endpoints.txt

# Summary for the make target, in the project's own words: counts, the worst
# slack of the timing report and of the layout estimate, then one line per
# endpoint (slack, start, end), worst first.
proc read_lines {path} {
  set channel [open $path r]
  set lines [split [read $channel] "\n"]
  close $channel
  return $lines
}

set registers ""
set area ""
foreach line [read_lines $out_dir/results.txt] {
  regexp {^registers (\S+)$} $line -> registers
  regexp {^area (\S+)$} $line -> area
}

set estimate_slack ""
foreach line [read_lines $out_dir/estimate.txt] {
  if {[regexp {^Path from .*, slack (\S+)$} $line -> slack]} {
    if {$estimate_slack eq "" || $slack < $estimate_slack} {
      set estimate_slack $slack
    }
  }
}

set paths {}
foreach line [read_lines $out_dir/endpoints.txt] {
  if {[regexp {^Endpoint (\S+), slack (\S+), from (\S+)$} $line -> end slack start]} {
    lappend paths [format "path %.1f %s %s" $slack $start $end]
  }
}

set worst [worst_slack]
set summary [open $out_dir/summary.txt w]
puts $summary "top $top"
puts $summary "cells [llength [get_cells *]]"
puts $summary "registers $registers"
puts $summary "macros [llength [get_cells -filter is_macro==true *]]"
puts $summary "area_um2 $area"
if {$worst < 1e29 && [llength $paths] > 0} {
  puts $summary [format "worst_setup_slack_ps %.1f" $worst]
  if {$estimate_slack ne ""} {
    puts $summary [format "estimated_layout_slack_ps %.1f" $estimate_slack]
  }
  puts $summary [join $paths "\n"]
} else {
  puts $summary "timing none"
}
close $summary
