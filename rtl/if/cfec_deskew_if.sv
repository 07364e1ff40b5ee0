// Deskewed data clocks of the four logical lanes, from the deskew to the interleaver.
interface cfec_deskew_if;
  import cfec_pkg::*;

  logic valid;  // one data clock of every logical lane
  soft_t [CORES-1:0][CORE_BITS-1:0] soft_bits;  // [logical lane][clock word bit]
  logic [CORES-1:0] erased;  // combiner erasure carried through the buffer
  logic [CORES-1:0] substituted;  // lane replaced by erased soft bits
  logic frame_start;  // data clock 0 of a frame
  logic discontinuity;  // with frame_start, first frame after a synchronization
  logic frame_missed;  // with frame_start, every serving lane missed the frame's alignment word
  logic three_core;  // frame layout, constant within a frame
  logic [1:0] rel_threshold;  // REL_THR of the frame, constant within a frame
  logic resync;  // pulse, the read side resynchronizes after the frame last sent

  modport source(
      output valid, soft_bits, erased, substituted, frame_start, discontinuity, frame_missed,
      three_core, rel_threshold, resync
  );
  modport sink(
      input valid, soft_bits, erased, substituted, frame_start, discontinuity, frame_missed,
      three_core, rel_threshold, resync
  );
endinterface
