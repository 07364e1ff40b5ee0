# MACRO CLOCK PINS
set macro_clock_pins {}
foreach inst [[ord::get_db_block] getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  foreach name {rclk wclk clk} {
    lappend macro_clock_pins {*}[get_pins -quiet [$inst getName]/$name]
  }
}
if {[llength $macro_clock_pins] == 0} {
  error "no macro clock pins for the hold margin"
}

# MARGIN
# Sourced before and after the repair of global routing. The first call sets
# the margin and the second takes it off.
if {![info exists ::macro_hold_margin]} {
  set ::macro_hold_margin 25
  set_clock_uncertainty -hold $::macro_hold_margin $macro_clock_pins
  puts "hold uncertainty $::macro_hold_margin ps at [llength $macro_clock_pins] macro clock pins"
} else {
  unset_clock_uncertainty -hold $macro_clock_pins
  unset ::macro_hold_margin
  puts "hold uncertainty taken off [llength $macro_clock_pins] macro clock pins"
}
