# SIZE
set block [ord::get_db_block]
set area 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {$area + [$master getWidth] * [$master getHeight]}]
}
set dbu [$block getDbUnitsPerMicron]
set report [open $::env(REPORTS_DIR)/1_synth_timing.rpt w]
puts $report "cells [llength [$block getInsts]]"
puts $report [format "area %.2f" [expr {double($area) / ($dbu * $dbu)}]]

# WORST SETUP SLACK AT WC
# The reset net has no buffer tree before placement, so the data figure starts
# only at register clocks and the other inputs. No exception is set because
# the constraints are written out for the later steps after this script.
set data_sources [concat [all_registers -clock_pins] \
  [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]]
# Path ends are read before the next search, which frees them.
proc worst_setup {args} {
  set paths [find_timing_paths -path_delay max -scenes WC -group_path_count 1 -sort_by_slack {*}$args]
  if {[llength $paths] == 0} {
    return none
  }
  return [sta::format_time [[lindex $paths 0] slack] 2]
}
puts $report "WC setup_all [worst_setup]"
puts $report "WC setup_data [worst_setup -from $data_sources]"
close $report
report_checks -path_delay max -scenes WC -from $data_sources -fields {fanout} \
  >> $::env(REPORTS_DIR)/1_synth_timing.rpt
