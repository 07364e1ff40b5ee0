// Soft bits of one core per clock, from a combiner to its aligner.
interface cfec_soft_if;
  import cfec_pkg::*;

  logic valid;
  soft_t [CORE_BITS-1:0] soft_bits;  // clock word, bit order of the clock word
  logic erased;  // whole clock word is erased (faulted core)

  modport source(output valid, soft_bits, erased);
  modport sink(input valid, soft_bits, erased);
endinterface
