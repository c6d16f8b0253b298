# Time a synthesized netlist for setup at the slow corner
set libdir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set rams {fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x34 fakeram7_128x64
          fakeregfile_128x64 fakeregfile_64x64}
foreach lib [list AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
               OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz \
               SEQ_RVT_SS_nldm_220123.lib] {
  read_liberty $libdir/asap7sc7p5t_$lib
}
foreach ram $rams {
  read_liberty $libdir/$ram.lib
}
read_verilog $::env(NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(REPO_DIR)/syn/constraint.sdc

# The reset net has no buffer tree before placement, so its paths are left
# to the layout flow and only data pins are timed here.
set_false_path -from [get_ports rst_n]

puts "section setup_paths"
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout} -digits 1
puts "section setup_endpoints"
report_checks -path_delay max -group_path_count 50000 -endpoint_path_count 1 \
  -format end -digits 1
puts "section summary"
report_worst_slack -max -digits 1
report_tns -max -digits 1
puts "section end"
