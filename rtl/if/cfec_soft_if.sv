// Soft bits of one core per clock, from a combiner to its aligner.
interface cfec_soft_if;
  import cfec_pkg::*;

  logic valid;
  soft_t [CORE_BITS-1:0] soft_bits;  // clock word, bit order of the clock word
  logic erased;  // whole clock word is erased (faulted core)
  logic line_valid;  // valid input clock, with or without data of this core
  modulation_e modulation;  // active when the samples of this word entered
  logic three_core;  // active core count when the samples of this word entered

  modport source(output valid, soft_bits, erased, line_valid, modulation, three_core);
  modport sink(input valid, soft_bits, erased, line_valid, modulation, three_core);
endinterface
