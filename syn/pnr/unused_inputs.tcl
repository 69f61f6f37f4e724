# Input bits that no cell reads get no pin. The interfaces carry whole tables
# of settings, of which a unit reads a few fields, and a pin for every bit
# would set the die by its edge alone (35,029 input bits on the result builder).
set block [ord::get_db_block]
set handle [open $::env(REPORTS_DIR)/unused_inputs.txt w]
foreach bterm [$block getBTerms] {
  if {[$bterm getIoType] ne "INPUT"} {
    continue
  }
  set net [$bterm getNet]
  if {[llength [$net getITerms]] == 0 && [llength [$net getBTerms]] == 1} {
    puts $handle [$bterm getName]
    odb::dbBTerm_destroy $bterm
    odb::dbNet_destroy $net
  }
}
close $handle
