# ============================================================================
# final_summary.tcl : slack and routing summary of a finished run
# ============================================================================

set ::summary_file $::env(REPORTS_DIR)/pnr_summary.rpt

proc summary_section {title} {
  set channel [open $::summary_file a]
  puts $channel ""
  puts $channel "# [string repeat = 76]"
  puts $channel "# $title"
  puts $channel "# [string repeat = 76]"
  close $channel
}

proc summary_line {text} {
  set channel [open $::summary_file a]
  puts $channel $text
  close $channel
}

file delete -force $::summary_file
summary_line "design $::env(DESIGN_NAME)"

# Setup and hold at both corners
foreach corner {WC BC} {
  foreach {check delay} {Setup max Hold min} {
    summary_section "$check $corner"
    report_checks -path_delay $delay -corner $corner -format slack_only >> $::summary_file
    summary_section "$check $corner failing endpoints"
    report_checks -path_delay $delay -corner $corner -format end -slack_max 0 \
      -group_path_count 1000000 -endpoint_path_count 1 >> $::summary_file
  }
}

# Nets with two or more pins and no wire
summary_section "Routing"
set unrouted {}
foreach net [[ord::get_db_block] getNets] {
  if {[lsearch -exact {SIGNAL CLOCK RESET} [$net getSigType]] < 0} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}
summary_line "unrouted nets [llength $unrouted]"
foreach name [lrange $unrouted 0 19] {
  summary_line "unrouted $name"
}
summary_section "End"
