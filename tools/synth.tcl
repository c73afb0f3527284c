if {[llength $argv] != 4} {
  puts "usage: synth.tcl TOP FILE_LIST SDC OUTPUT_DIR"
  exit 2
}
lassign $argv top file_list sdc output_dir
file mkdir $output_dir

# SYNTH_SLACK_CHECK=report records the worst setup slack without failing on it, for the unit
# synthesis of the layout flow, which checks the slacks of the routed unit itself.
set slack_check fail
if {[info exists ::env(SYNTH_SLACK_CHECK)] && $::env(SYNTH_SLACK_CHECK) ne ""} {
  set slack_check $::env(SYNTH_SLACK_CHECK)
}
if {$slack_check ni {fail report}} {
  puts "ERROR: SYNTH_SLACK_CHECK is '$slack_check', not fail or report"
  exit 2
}

set pdk $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set corner slow_1p08V_125C
set macros {
  RM_IHPSG13_1P_512x64_c2_bm_bist RM_IHPSG13_1P_1024x16_c2_bm_bist
  RM_IHPSG13_1P_1024x64_c2_bm_bist RM_IHPSG13_1P_256x64_c2_bm_bist
}

# FILE LIST
# Paths count from the repository root, and -f nests another list.
proc read_file_list {path} {
  set channel [open $path r]
  set words [regexp -all -inline {\S+} [read $channel]]
  close $channel
  set files {}
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-f"} {
      incr i
      lappend files {*}[read_file_list [lindex $words $i]]
    } else {
      lappend files $word
    }
  }
  return $files
}

# LIBRARIES
# Standard cells first, as the first Liberty file sets the units.
read_liberty $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_$corner.lib
foreach macro $macros {
  read_liberty $pdk/sg13g2_sram/lib/${macro}_$corner.lib
}
read_lef -tech $pdk/sg13g2_stdcell/lef/sg13g2_tech.lef
read_lef $pdk/sg13g2_stdcell/lef/sg13g2_stdcell.lef
foreach macro $macros {
  read_lef $pdk/sg13g2_sram/lef/$macro.lef
}

# DESIGN
if {[info exists ::env(SYNTH_THREADS)]} {
  set_thread_count $::env(SYNTH_THREADS)
}
set_design_rules -same_polarity

# Synthesis aims at 92% of the period, so that the layout estimate keeps about 1 ns for wires,
# the clock tree and the reset tree. The clock itself stays at the SDC period.
set_layout_estimate -figures {aim 0.92}
set_reset_inputs i_rst_n
# Parameters of the top, NAME=VALUE separated by spaces, as a reduced layout of a unit sets them.
set parameters {}
if {[info exists ::env(SYNTH_PARAMETERS)]} {
  foreach setting $::env(SYNTH_PARAMETERS) {
    lappend parameters -parameter $setting
  }
}
read_rtl -top $top {*}$parameters {*}[read_file_list $file_list]
read_sdc $sdc
synthesize -stages $output_dir/stages

# REPORTS
report_results > $output_dir/results.txt
report_cell_usage > $output_dir/cells.txt
report_checks -path_count 4 > $output_dir/timing.txt
report_checks -path_count 300 -format end > $output_dir/endpoints.txt
report_estimate > $output_dir/estimate.txt
write_netlist $output_dir/$top.v
write_register_record $output_dir/registers.tsv

# TRIPLICATED COPIES
# A copy of a triplicated register or reset chain that was joined with another defeats the vote.
# Constant or unread bits may go in all copies alike.
set channel [open $output_dir/registers.tsv r]
set copies 0
set removed 0
set joined {}
foreach line [split [read $channel] "\n"] {
  set fields [split $line "\t"]
  if {[string index $line 0] eq "#" || [llength $fields] < 2} continue
  lassign $fields source fate
  if {![regexp {\.(copy_r|chain_r)\[} $source]} continue
  incr copies
  switch -- $fate {
    kept {}
    removed {incr removed}
    default {lappend joined "$source $fate [lindex $fields 5]"}
  }
}
close $channel

set summary "triplicated bits: $copies, removed: $removed, joined: [llength $joined]"
set channel [open $output_dir/copies.txt w]
puts $channel $summary
foreach entry $joined {
  puts $channel $entry
}
close $channel

# SETUP SLACK
# The worst setup slack at the period of the SDC, on estimated wires and ideal clocks. A figure
# that is missing, not a number or the mark of no timed path (1e30) counts as a failure.
set slack_ok 0
if {[catch {worst_slack -max -as_given} slack]} {
  set slack_line "worst setup slack: not read ($slack)"
} elseif {![string is double -strict $slack] || $slack >= 1e29} {
  set slack_line "worst setup slack: not a timed figure ($slack)"
} else {
  set slack_line [format "worst setup slack: %.3f ns" $slack]
  set slack_ok [expr {$slack >= 0}]
}
set channel [open $output_dir/slack.txt w]
puts $channel $slack_line
close $channel

report_results
puts $summary
puts $slack_line
set failed 0
if {$copies == 0 || [llength $joined] > 0} {
  puts "ERROR: triplicated copies missing or joined, see $output_dir/copies.txt"
  set failed 1
}
if {!$slack_ok} {
  if {$slack_check eq "fail"} {
    puts "ERROR: worst setup slack negative or missing, see $output_dir/timing.txt"
    set failed 1
  } else {
    puts "WARNING: worst setup slack negative or missing, left to the layout check"
  }
}
if {$failed} {
  exit 1
}
