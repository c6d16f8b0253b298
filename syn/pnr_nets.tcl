# Count the signal nets of a routed design that connect two or more pins and have no wire
read_db $::env(RESULTS)/6_final.odb
set checked 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} continue
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} continue
  incr checked
  if {[$net getWire] eq "NULL"} { incr unrouted }
}
puts "nets checked $checked"
puts "unrouted nets $unrouted"
