# Time a synthesized netlist at the slow and fast ASAP7 corners
set platform $::env(FLOW_HOME)/platforms/asap7
set rams {fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x34 fakeram7_128x64
          fakeregfile_128x64 fakeregfile_64x64}
define_corners WC BC
foreach corner {WC BC} tag {SS FF} {
  foreach lib [glob $platform/lib/NLDM/asap7sc7p5t_*_RVT_${tag}_nldm_*.lib*] {
    read_liberty -corner $corner $lib
  }
  foreach ram $rams {
    read_liberty -corner $corner $platform/lib/NLDM/$ram.lib
  }
}
read_verilog $::env(NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(REPO_DIR)/syn/constraint.sdc
report_checks -path_delay max -corner WC -group_path_count 5 -format full_clock_expanded
report_checks -path_delay min -corner BC -group_path_count 5
puts "wns [sta::worst_slack_cmd max]"
puts "tns [sta::total_negative_slack_cmd max]"
report_worst_slack -max -corner WC
report_worst_slack -min -corner BC
report_tns
