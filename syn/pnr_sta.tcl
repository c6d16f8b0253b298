# Time a routed design with its extracted parasitics at the slow and the fast corner
set libdir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set rams {fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x34 fakeram7_128x64
          fakeregfile_128x64 fakeregfile_64x64}
define_corners WC BC
foreach {corner kind} {WC SS BC FF} {
  foreach lib [list AO_RVT_${kind}_nldm_211120.lib.gz INVBUF_RVT_${kind}_nldm_220122.lib.gz \
                 OA_RVT_${kind}_nldm_211120.lib.gz SIMPLE_RVT_${kind}_nldm_211120.lib.gz \
                 SEQ_RVT_${kind}_nldm_220123.lib] {
    read_liberty -corner $corner $libdir/asap7sc7p5t_$lib
  }
  # The fakeram models have one timing view, used at both corners
  foreach ram $rams {
    read_liberty -corner $corner $libdir/$ram.lib
  }
}
read_verilog $::env(RESULTS)/6_final.v
link_design $::env(DESIGN_NAME)
read_sdc $::env(RESULTS)/6_final.sdc
read_spef $::env(RESULTS)/6_final.spef
set_propagated_clock [all_clocks]

foreach corner {WC BC} {
  puts "section $corner setup"
  report_checks -path_delay max -corner $corner -format end -group_path_count 1 -digits 1
  puts "section $corner hold"
  report_checks -path_delay min -corner $corner -format end -group_path_count 1 -digits 1
}
puts "section end"
