set corners {WC BC}
set results_dir $::env(RESULTS_DIR)
set reports_dir $::env(REPORTS_DIR)
set failures {}

proc fail_check { message } {
  lappend ::failures $message
  puts "pnr report: FAIL $message"
}

proc read_text { path } {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

# flow's final figures
package require json
set metrics_file $::env(LOG_DIR)/6_report.json
set flow_worst {}
if { ![file exists $metrics_file] } {
  fail_check "$metrics_file is missing"
} else {
  set metrics [json::json2dict [read_text $metrics_file]]
  foreach {kind key} {max finish__timing__setup__ws min finish__timing__hold__ws} {
    if { [dict exists $metrics $key] } {
      dict set flow_worst $kind [dict get $metrics $key]
    } else {
      fail_check "no $key in $metrics_file"
    }
  }
}

# router DRC
set drc_rpt $reports_dir/5_route_drc.rpt
set drc_count -1
if { ![file exists $drc_rpt] } {
  fail_check "$drc_rpt is missing"
} else {
  set drc_count [regexp -all -line {^\s*violation type:} [read_text $drc_rpt]]
}

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set spef $results_dir/6_final.spef
if { ![file exists $spef] } {
  fail_check "$spef is missing"
} else {
  read_spef $spef
}
set_propagated_clock [all_clocks]

# routing
set block [ord::get_db_block]
set signal_nets 0
set unrouted {}
foreach net [$block getNets] {
  if { [$net isSpecial] || [lsearch -exact {POWER GROUND} [$net getSigType]] >= 0 } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    lappend unrouted [$net getName]
  }
}

puts ""
puts "layout of $::env(DESIGN_NAME)"
puts "  signal nets: $signal_nets, unrouted: [llength $unrouted]"
if { $signal_nets == 0 } {
  fail_check "no signal nets found"
}
if { [llength $unrouted] > 0 } {
  fail_check "unrouted nets: [lrange $unrouted 0 9]"
}
if { ![design_is_routed] } {
  fail_check "design_is_routed reports unrouted nets"
}
puts "  router DRC violations: $drc_count"
if { $drc_count != 0 } {
  fail_check "router DRC count is $drc_count"
}

puts ""
puts "worst slack after routing (ps, extracted parasitics, propagated clock)"
puts [format "  %-6s %10s %10s" corner setup hold]
set worst {}
foreach corner $corners {
  set row {}
  foreach kind {max min} {
    set paths [find_timing_paths -path_delay $kind -corner $corner -group_path_count 1]
    if { [llength $paths] == 0 } {
      fail_check "no $kind path at corner $corner"
      lappend row "-"
      continue
    }
    set slack [[lindex $paths 0] slack]
    lappend row [sta::format_time $slack 1]
    if { ![dict exists $worst $kind] || $slack < [dict get $worst $kind] } {
      dict set worst $kind $slack
    }
    if { $slack < 0 } {
      set check [expr { $kind eq "max" ? "setup" : "hold" }]
      fail_check "negative $check slack at corner $corner"
    }
  }
  puts [format "  %-6s %10s %10s" $corner {*}$row]
}
puts "  setup violating endpoints: [sta::endpoint_violation_count max]"
puts "  hold violating endpoints: [sta::endpoint_violation_count min]"
foreach kind {max min} {
  if { [dict exists $flow_worst $kind] && [dict exists $worst $kind] } {
    set mine [sta::format_time [dict get $worst $kind] 2]
    set theirs [dict get $flow_worst $kind]
    puts "  flow final report, worst slack $kind: [format %.2f $theirs]"
    if { abs($mine - $theirs) > 0.1 } {
      fail_check "worst slack $kind $mine differs from the flow's $theirs"
    }
  }
}

foreach corner $corners {
  foreach kind {max min} {
    report_checks -path_delay $kind -corner $corner -format full_clock_expanded \
      -digits 1
  }
}

puts ""
if { [llength $failures] > 0 } {
  puts "pnr $::env(DESIGN_NAME): FAIL ([llength $failures] checks)"
  exit 1
}
puts "pnr $::env(DESIGN_NAME): PASS"
