set units {bl_ingress bl_segbuf bl_sched bl_flit_tx bl_flit_rx bl_rxbuf bl_link bl_tunnel}
set cell_target 40000
set expected_macros {fakeregfile_128x64 13 fakeram7_64x256 1}
set path_count 10
set stat_file $::env(REPORTS_DIR)/synth_stat.txt
set stock_report $::env(REPORTS_DIR)/1_Post_synthesis.rpt

proc fail { message } {
  puts "synth report: $message"
  exit 1
}

# cell counts per netlist module
if { ![file exists $stat_file] } {
  fail "$stat_file is missing"
}
set channel [open $stat_file r]
set section ""
set in_totals 0
array set std_cells {}
array set macro_cells {}
array set listed_cells {}
array set cell_types {}
array set flop_cells {}
array set buffer_cells {}
set design_cells -1
while { [gets $channel line] >= 0 } {
  if { [regexp {^=== (.*) ===$} $line -> name] } {
    set section $name
    set in_totals 0
    if { $section ne "design hierarchy" } {
      set std_cells($section) 0
      set macro_cells($section) 0
      set flop_cells($section) 0
      set buffer_cells($section) 0
    }
    continue
  }
  if { $section eq "" } {
    continue
  }
  if { $section eq "design hierarchy" } {
    if { [regexp {^\s+(\d+)\s+\S+\s+cells$} $line -> count] } {
      set design_cells $count
      set in_totals 1
    } elseif { $in_totals && [regexp {^\s+(\d+)\s+[0-9][.0-9Ee+-]*\s+(\S+)$} $line -> count cell] } {
      set cell_types($cell) $count
    }
    continue
  }
  if { [regexp {^\s+(\d+)\s+\S+\s+cells$} $line -> count] } {
    set listed_cells($section) $count
  } elseif { [regexp {^\s+(\d+)\s+[0-9][.0-9Ee+-]*\s+(\S+)$} $line -> count cell] } {
    if { [string match fake* $cell] } {
      incr macro_cells($section) $count
    } else {
      incr std_cells($section) $count
    }
    if { [string match DFF* $cell] } {
      incr flop_cells($section) $count
    } elseif { [string match BUF* $cell] } {
      incr buffer_cells($section) $count
    }
  }
}
close $channel

# every cell line must add up to the totals that yosys printed
if { $design_cells < 0 || [array size cell_types] == 0 } {
  fail "no design hierarchy totals in $stat_file"
}
set summed 0
foreach section [array names std_cells] {
  set local [expr { $std_cells($section) + $macro_cells($section) }]
  if { [info exists listed_cells($section)] && $listed_cells($section) != $local } {
    fail "cell lines of $section add up to $local, not $listed_cells($section)"
  }
  incr summed $local
}
if { $summed != $design_cells } {
  fail "module cells add up to $summed, not $design_cells"
}

set unit_rows {}
set total_std 0
set total_macro 0
set matched {}
foreach unit $units {
  set found [lsearch -all -inline -regexp [array names std_cells] "^${unit}(\\$.*)?\$"]
  if { [llength $found] != 1 } {
    fail "expected one netlist module for $unit, found [llength $found]"
  }
  set section [lindex $found 0]
  lappend matched $section
  lappend unit_rows [list $unit $std_cells($section) $flop_cells($section) \
    $buffer_cells($section) $macro_cells($section)]
  incr total_std $std_cells($section)
  incr total_macro $macro_cells($section)
}
set glue [list "bl_d2d glue" 0 0 0 0]
foreach section [array names std_cells] {
  if { [lsearch -exact $matched $section] < 0 } {
    lset glue 1 [expr { [lindex $glue 1] + $std_cells($section) }]
    lset glue 2 [expr { [lindex $glue 2] + $flop_cells($section) }]
    lset glue 3 [expr { [lindex $glue 3] + $buffer_cells($section) }]
    lset glue 4 [expr { [lindex $glue 4] + $macro_cells($section) }]
  }
}
lappend unit_rows $glue
incr total_std [lindex $glue 1]
incr total_macro [lindex $glue 4]
set total_flops 0
set total_buffers 0
foreach row $unit_rows {
  incr total_flops [lindex $row 2]
  incr total_buffers [lindex $row 3]
}

puts ""
puts "standard cells by unit (SRAM macros excluded)"
puts [format "  %-14s %9s %9s %9s %7s" unit cells flops buffers macros]
foreach row $unit_rows {
  puts [format "  %-14s %9d %9d %9d %7d" {*}$row]
}
puts [format "  %-14s %9d %9d %9d %7d" total $total_std $total_flops $total_buffers \
  $total_macro]
if { $total_std < $cell_target } {
  puts "  target below $cell_target: met"
} else {
  puts "  target below $cell_target: missed"
}

puts ""
puts "SRAM macros"
puts [format "  %-24s %5s %8s" macro found expected]
foreach cell [lsort [array names cell_types fake*]] {
  if { ![dict exists $expected_macros $cell] } {
    dict set expected_macros $cell 0
  }
}
dict for {cell expected} $expected_macros {
  set found 0
  if { [info exists cell_types($cell)] } {
    set found $cell_types($cell)
  }
  set note ""
  if { $found != $expected } {
    set note "  mismatch"
  }
  puts [format "  %-24s %5d %8d%s" $cell $found $expected $note]
}

puts ""
puts "largest cell types"
set ranked {}
foreach cell [array names cell_types] {
  if { ![string match fake* $cell] } {
    lappend ranked [list $cell $cell_types($cell)]
  }
}
foreach row [lrange [lsort -integer -decreasing -index 1 $ranked] 0 9] {
  puts [format "  %-24s %7d" {*}$row]
}

# stock pre-placement report
if { ![file exists $stock_report] } {
  fail "$stock_report is missing"
}
set channel [open $stock_report r]
set stock_text [read $channel]
close $channel
if { ![regexp {worst slack max (\S+)} $stock_text -> stock_wns] } {
  fail "no worst slack in $stock_report"
}

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# the reset port fans out to every control flop through unbuffered nets until
# placement, so its paths are reported apart and left out of the list below
set reset_port [get_ports i_rst_n]
set reset_paths [find_timing_paths -path_delay max -corner WC -from $reset_port]
if { [llength $reset_paths] == 0 } {
  fail "no timed path from i_rst_n"
}
set reset_slack [sta::format_time [[lindex $reset_paths 0] slack] 1]
set_false_path -from $reset_port

set data_paths [find_timing_paths -path_delay max -corner WC -sort_by_slack \
  -group_path_count $path_count -endpoint_path_count 1]
if { [llength $data_paths] < $path_count } {
  fail "only [llength $data_paths] timed endpoints"
}

puts ""
puts "setup at corner WC before placement (ps)"
puts "  stock report worst slack, all paths: $stock_wns"
puts "  worst slack from i_rst_n (unbuffered): $reset_slack"
puts "  worst slack, data paths: [sta::format_time [[lindex $data_paths 0] slack] 1]"
puts "  failing endpoints, data paths: [sta::endpoint_violation_count max]"
report_tns -digits 1
puts ""
report_checks -path_delay max -corner WC -sort_by_slack -format summary \
  -group_path_count $path_count -endpoint_path_count 1

# worst endpoint and failing endpoints of each unit
set endpoint_paths [find_timing_paths -path_delay max -corner WC -sort_by_slack \
  -group_path_count 100000 -endpoint_path_count 1]
array set unit_worst {}
array set unit_failing {}
foreach path_end $endpoint_paths {
  set endpoint [get_full_name [[$path_end vertex] pin]]
  set owner "bl_d2d"
  regexp {^(u_[a-z_]+)/} $endpoint -> owner
  set slack [$path_end slack]
  if { ![info exists unit_worst($owner)] } {
    set unit_worst($owner) [list $slack $endpoint]
    set unit_failing($owner) 0
  }
  if { $slack < 0 } {
    incr unit_failing($owner)
  }
}
puts ""
puts [format "  %-12s %8s %9s  %s" owner failing slack "worst endpoint"]
foreach owner [lsort [array names unit_worst]] {
  lassign $unit_worst($owner) slack endpoint
  puts [format "  %-12s %8d %9s  %s" $owner $unit_failing($owner) \
    [sta::format_time $slack 1] $endpoint]
}
