# Input ports that drive nothing are removed before floorplanning. The
# constant-bank buses carry every field to every unit, and a unit laid out alone
# would otherwise need a die sized for tens of thousands of unused pins.
set unused {}
foreach bterm [[ord::get_db_block] getBTerms] {
  set net [$bterm getNet]
  if { [$bterm getIoType] == "INPUT" && [llength [$net getITerms]] == 0
       && [llength [$net getBTerms]] == 1 } {
    dict set unused [$bterm getName] $bterm
  }
}

# Their input delays go first, so that the written constraints name no deleted
# port. The timing graph of this step still refers to them through the reference
# pin, so no timing may run here afterwards. The next step reads the constraints
# afresh.
set ports {}
foreach port [all_inputs] {
  if { [dict exists $unused [get_full_name $port]] } {
    lappend ports $port
  }
}
if { [llength $ports] > 0 } {
  foreach clock [all_clocks] {
    unset_input_delay -clock [get_name $clock] $ports
  }
}

dict for {name bterm} $unused {
  set net [$bterm getNet]
  odb::dbBTerm_destroy $bterm
  odb::dbNet_destroy $net
}
puts "Removed [dict size $unused] unused input ports"
