// Decodes that passed the decision table and the reliability rule, per bank.
// A decode read at slot t is presented during slot t+8.
interface cfec_candidate_if;
  import cfec_pkg::*;

  logic [ENGINE_LANES-1:0] valid;  // candidate with at least one flip
  logic [ENGINE_LANES-1:0] decoded;  // lane did a nonzero decode (activity count)
  synd_t [ENGINE_LANES-1:0] syndrome;  // syndrome read, for the own update
  logic [ENGINE_LANES-1:0][1:0] flip_valid;
  pos_t [ENGINE_LANES-1:0][1:0] position;  // codeword positions of the flips
  logic [2:0] tile;  // issue clock of the read
  logic [3:0] read_slot;  // slot index of the read

  modport bank(output valid, decoded, syndrome, flip_valid, position, tile, read_slot);
  modport arbiter(input valid, decoded, syndrome, flip_valid, position, tile, read_slot);
endinterface
