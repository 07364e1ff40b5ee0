# CLOCK
# ASAP7 libraries are in picoseconds. The flow reads clk_period from this
# file as the delay target of technology mapping.
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# PORT BUDGETS
# Every port except the clock is timed as a data pin, the two resets included.
# The integrator's logic is given 30 percent of the period on each side.
# The negative minimum output delay stands for the hold time of the receiving
# flop.
# The flops that drive our inputs hang on the same balanced clock tree as our
# own, so measured from an ideal clock edge their data cannot change sooner
# than the clock insertion delay. The minimum input delay is the smallest
# insertion delay at BC that a unit layout has measured: 75.0 ps to the
# earliest flop of cfec_ram_1r1w, in final_clock_latency_BC.rpt of
# make pnr PNR_TOPS=cfec_ram_1r1w. A few picoseconds here instead make the
# flow pad every input path of a gated unit with about 200 ps of hold buffers.
set input_delay_max [expr {0.3 * $clk_period}]
set input_delay_min 75
set output_delay_max [expr {0.3 * $clk_period}]
set output_delay_min -10

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs

# CROSSBAR INPUTS OF THE LOOKUP
# The window's lookup takes its marks inputs only through the window's
# crossbar, which holds no register, from the lookup's own selects and the
# slots. Their earliest arrival from any start is 96.2 ps at BC in the named
# paths of make synth SYN_BUILD=reduced SYN_TOP=cfec_top, with ideal clocks and
# no wires. We take three quarters of it, rounded down to 70 ps, on top of the
# insertion delay, because the crossbar also carries its block's worst setup
# path, and setup repair in a layout of the whole window can size up its gates.
# These ports are inputs of no other block.
set crossbar_delay_min 70
set crossbar_inputs {}
foreach port [get_ports -quiet {bank_row_marks* bank_column_marks*}] {
  if {[get_property $port direction] eq "input"} {
    lappend crossbar_inputs $port
  }
}
if {[llength $crossbar_inputs] > 0} {
  set_input_delay -min [expr {$input_delay_min + $crossbar_delay_min}] -clock clk $crossbar_inputs
}
set_output_delay -max $output_delay_max -clock clk $data_outputs
set_output_delay -min $output_delay_min -clock clk $data_outputs

# PORT DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 $data_outputs  ;# four BUFx2 inputs, in fF
