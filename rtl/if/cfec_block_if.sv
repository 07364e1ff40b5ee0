// Descriptor of the leaving block, valid with its first drain row group.
interface cfec_block_if;
  import cfec_pkg::*;

  logic valid;
  logic flagged;  // uncorrectable by any rule of the block flags
  logic frame_start;  // first block of a frame
  logic [2:0] frame_block;  // 0 to 5, position of the block in its frame
  logic three_core;  // interleaver map of the block used six tributaries

  modport source(output valid, flagged, frame_start, frame_block, three_core);
  modport sink(input valid, flagged, frame_start, frame_block, three_core);
endinterface
