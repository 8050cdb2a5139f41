# Setup at WC and hold at BC of a routed partition, on the parasitics that the final report extracted
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set file [open $::env(REPORTS_DIR)/pnr_slack.txt w]
foreach {check corner flag} {setup WC -max hold BC -min} {
  puts $file "$check $corner [worst_slack -corner $corner $flag] [total_negative_slack -corner $corner $flag]"
}
close $file

# Worst paths over both corners, which are WC for setup and BC for hold
report_checks -path_delay max -group_path_count 5 -fields {fanout} -digits 0 \
  > $::env(REPORTS_DIR)/pnr_setup.rpt
report_checks -path_delay min -group_path_count 5 -digits 0 > $::env(REPORTS_DIR)/pnr_hold.rpt
