# ============================================================================
# synth.tcl : gatesyn synthesis at the ASAP7 slow corner
# ============================================================================

# Arguments
if {[llength $argv] != 4} {
  puts stderr "usage: gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR"
  exit 2
}
lassign $argv top file_list sdc_file out_dir

if {![info exists env(FLOW_HOME)] || $env(FLOW_HOME) eq ""} {
  puts stderr "FLOW_HOME is not set"
  exit 2
}

set threads 4
if {[info exists env(SYN_THREADS)] && $env(SYN_THREADS) ne ""} {
  set threads $env(SYN_THREADS)
}
set_thread_count $threads

# Endpoints with less slack than this are listed and grouped (10% of the period)
set margin 174
if {[info exists env(SYN_MARGIN)] && $env(SYN_MARGIN) ne ""} {
  set margin $env(SYN_MARGIN)
}

# Inner stages for the equivalence checker, when asked for
set stages_dir ""
if {[info exists env(SYN_STAGES)] && $env(SYN_STAGES) ne ""} {
  set stages_dir $env(SYN_STAGES)
}

set netlist     $out_dir/$top.v
set area_rpt    $out_dir/$top.area.rpt
set timing_rpt  $out_dir/$top.timing.rpt

# ============================================================================
# Libraries
# ============================================================================

set platform $env(FLOW_HOME)/platforms/asap7
set lib_dir  $platform/lib/NLDM
set lef_dir  $platform/lef

# WC_NLDM set of the platform, RVT
set cell_libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz     \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz     \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib       \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
]

set macros {fakeram7_256x256 fakeram7_256x32 fakeram7_64x28 fakeregfile_64x64}

# DONT_USE_CELLS of the platform
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# The macro libraries are in nanoseconds and the cell libraries in
# picoseconds. The first library read sets the unit, so macros come last.
foreach lib $cell_libs {
  read_liberty $lib
}
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}
set_dont_use $dont_use

# Layout estimate
read_lef $lef_dir/asap7_tech_1x_201209.lef
read_lef $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef $lef_dir/$macro.lef
}

# Buffer trees are built here instead of being left to placement, so the
# timing report holds for the netlist as written.
set_layout_estimate -figures {hand_over 0}

# ============================================================================
# Design
# ============================================================================

set sources {}
set list_channel [open $file_list r]
foreach line [split [read $list_channel] \n] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  lappend sources $line
}
close $list_channel

# Build parameters of the top, NAME=VALUE words
set parameters {}
if {[info exists env(SYN_PARAMS)]} {
  foreach word $env(SYN_PARAMS) {
    lappend parameters -parameter $word
  }
}

# Registers equal from reset on stay apart: the reset synchronizer and the
# duplicated enable flops are copies on purpose, and equivalence needs them
set_keep_registers

read_rtl -top $top -define MLN_ASAP7_MACROS {*}$parameters $sources
set_design_rules -same_polarity
set_reset_inputs rst_ni
read_sdc $sdc_file

# ============================================================================
# Build
# ============================================================================

if {$stages_dir eq ""} {
  synthesize
} else {
  file delete -force $stages_dir
  synthesize -stages $stages_dir
}
write_netlist $netlist

# ============================================================================
# Reports
# ============================================================================

proc section {file title} {
  set channel [open $file a]
  puts $channel ""
  puts $channel "# [string repeat = 76]"
  puts $channel "# $title"
  puts $channel "# [string repeat = 76]"
  close $channel
}

proc note {file text} {
  set channel [open $file a]
  puts $channel $text
  close $channel
}

# Unit of a pin: its instance path without the pair index and the cell
proc unit_of {pin} {
  set name [lindex [split $pin /] 0]
  set parts [split $name .]
  if {[llength $parts] < 2} {
    return "ports"
  }
  set unit {}
  foreach part [lrange $parts 0 end-1] {
    if {![regexp {^g_pair\[[0-9]+\]$} $part]} {
      lappend unit $part
    }
  }
  if {[llength $unit] == 0} {
    return "top"
  }
  return [join $unit .]
}

# Count and group the endpoints of the last section by start and end unit.
# A line that is neither blank, a title nor an endpoint stops the run.
proc margin_groups {file margin} {
  set channel [open $file r]
  set lines [split [read $channel] \n]
  close $channel
  set start [lsearch -glob $lines "# Setup endpoints below margin*"]
  set count 0
  array set groups {}
  foreach line [lrange $lines [expr {$start + 2}] end] {
    if {$line eq "" || [string match "#*" $line] || $line eq "no path is found"} {
      continue
    }
    if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)$} $line -> end slack from]} {
      puts stderr "unparsed endpoint line: $line"
      exit 3
    }
    incr count
    set key "[unit_of $from] -> [unit_of $end]"
    if {![info exists groups($key)]} {
      set groups($key) [list 0 $slack]
    }
    lassign $groups($key) number worst
    set groups($key) [list [expr {$number + 1}] [expr {min($worst, $slack)}]]
  }

  section $file "Margin groups"
  note $file "endpoints below margin $count"
  set rows {}
  foreach key [array names groups] {
    lappend rows [list $key {*}$groups($key)]
  }
  foreach row [lsort -integer -decreasing -index 1 $rows] {
    lassign $row key number worst
    note $file [format "%7d  %8.1f  %s" $number $worst $key]
  }
}

# Area and cells
file delete -force $area_rpt
section $area_rpt "Results"
report_results >> $area_rpt
section $area_rpt "Cells"
report_cell_usage >> $area_rpt
section $area_rpt "Memories"
report_memories >> $area_rpt
section $area_rpt "Design rules"
report_check_types >> $area_rpt

# Timing, slow corner
file delete -force $timing_rpt
section $timing_rpt "Setup summary (SS corner, 0.63 V, 100 C)"
report_worst_slack -max -digits 1 >> $timing_rpt
report_tns -max -digits 1 >> $timing_rpt
section $timing_rpt "Setup paths"
report_checks -path_count 20 -digits 1 >> $timing_rpt
section $timing_rpt "Setup endpoints below margin ($margin ps)"
report_checks -slack_max $margin -path_count 1000000 -format end -digits 1 >> $timing_rpt
margin_groups $timing_rpt $margin
section $timing_rpt "Layout estimate"
report_estimate -path_count 4 >> $timing_rpt
section $timing_rpt "Hold"
note $timing_rpt "not run: synthesis does not time hold; it is timed at the BC corner after clock tree synthesis"
