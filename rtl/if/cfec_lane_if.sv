// Aligned data clocks of one physical lane, from its aligner to the deskew.
interface cfec_lane_if;
  import cfec_pkg::*;

  logic valid;  // a data clock of a locked frame
  soft_t [CORE_BITS-1:0] soft_bits;
  logic erased;
  logic missed;  // the frame's alignment word missed in lock
  logic frame_start;  // data clock 0 of a frame
  logic [15:0] frame_count;  // valid with frame_start
  logic count_valid;  // a right lane-marker check has been seen since lock
  logic locked;
  logic [1:0] core_id;  // accepted logical core ID
  logic core_id_valid;
  logic lock_lost;  // one-clock pulse when lock is left
  logic line_valid;  // valid input clock at the lane outputs, kept while the core is stopped

  modport source(
      output valid, soft_bits, erased, missed, frame_start, frame_count, locked, core_id, core_id_valid,
      output lock_lost, count_valid, line_valid
  );
  modport sink(
      input valid, soft_bits, erased, missed, frame_start, frame_count, locked, core_id, core_id_valid,
      input lock_lost, count_valid, line_valid
  );
endinterface
