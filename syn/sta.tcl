# Time a synthesized netlist for setup at the slow corner
set platform $::env(FLOW_HOME)/platforms/asap7
set libdir $platform/lib/NLDM
set rams {fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x34 fakeram7_128x64
          fakeregfile_128x64 fakeregfile_64x64}
set repair [expr {[info exists ::env(STA_REPAIR)] && $::env(STA_REPAIR) == 1}]

# STA_REPAIR=1 (OpenROAD only) also times the netlist after design repair
if {$repair} {
  if {[info commands repair_design] eq ""} {
    puts "sta: STA_REPAIR=1 needs OpenROAD, not OpenSTA"
    exit 1
  }
  read_lef $platform/lef/asap7_tech_1x_201209.lef
  read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
  foreach ram $rams {
    read_lef $platform/lef/$ram.lef
  }
}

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

proc report_setup {prefix} {
  puts "section ${prefix}setup_paths"
  report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
    -fields {fanout} -digits 1
  puts "section ${prefix}setup_endpoints"
  report_checks -path_delay max -group_path_count 50000 -endpoint_path_count 1 \
    -format end -digits 1
  puts "section ${prefix}summary"
  report_worst_slack -max -digits 1
  report_tns -max -digits 1
}

report_setup ""

# STA_WHOLE=1: the stitched design, where every failing endpoint is counted
# and its worst path is listed in full for the units it passes through
if {[info exists ::env(STA_WHOLE)] && $::env(STA_WHOLE) == 1} {
  puts "section violations"
  puts "failing endpoints [sta::endpoint_violation_count max]"
  puts "section failing_paths"
  report_checks -path_delay max -group_path_count 1000000 -endpoint_path_count 1 \
    -slack_max 0 -digits 1
}

if {$repair} {
  puts "section repair"
  # Nothing is placed, so repair_design buffers by gain (fanout load against
  # drive) instead of by wire length. The reset is left alone, as above.
  source $platform/setRC.tcl
  set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
  set_dont_touch [get_nets rst_n]
  set cells_before [sta::network_leaf_instance_count]
  repair_design -pre_placement -buffer_gain 4.0
  puts "cells before $cells_before after [sta::network_leaf_instance_count]"
  report_setup "repaired_"
}
puts "section end"
