yosys -import

# DESIGN MODULES
# Every module of the netlist keeps its hierarchy, and only the cells read
# below are flattened into it.
read_verilog $::env(GATE_NETLIST)
setattr -mod -set keep_hierarchy 1 *

# CELL FUNCTIONS
# The platform's UDP tables and specify blocks are cut out of the
# combinational models, because Yosys takes no UDP and stops at ifnone. The
# flops come from the behavioural file, and its clock gate stays a cell of its
# own, so Verilator keeps the latch in front of the gated clock.
foreach group {AO OA SIMPLE INVBUF} {
  set source [open [glob $::env(CELL_DIR)/asap7sc7p5t_${group}_RVT_TT_*.v]]
  set text [read $source]
  close $source
  regsub -all {\mprimitive\M.*?\mendprimitive\M} $text {} text
  regsub -all {\mspecify\M.*?\mendspecify\M} $text {} text
  set stripped [file dirname $::env(GATE_SIMPLE)]/cells_[string tolower $group].v
  set target [open $stripped w]
  puts $target $text
  close $target
  read_verilog $stripped
}
read_verilog -sv $::env(SEQ_CELLS)
blackbox ICGx1_ASAP7_75t_R

# SIMPLE GATES
hierarchy -top cfec_top
yosys proc
flatten
opt_clean -purge
write_verilog -noattr $::env(GATE_SIMPLE)
