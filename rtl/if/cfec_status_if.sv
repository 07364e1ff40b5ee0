// Status levels and counter events from the datapath to the register block.
interface cfec_status_if;
  import cfec_pkg::*;

  // Front end
  logic [CORES-1:0] lane_locked;
  logic [CORES-1:0] core_fault;
  logic [CORES-1:0] id_alarm;
  logic [CORES-1:0][1:0] core_id;
  logic deskew_synced;
  logic [CORES-1:0] lock_lost;  // pulses
  logic [CORES-1:0] fault_entered;  // pulses
  logic skew_overflow;  // pulse
  logic resync;  // pulse
  logic apply_done;  // pulse, active set loaded
  logic frame_boundary;  // pulse, deskew read side between frames
  logic [TRIBS-1:0][15:0] noise_var;
  logic ber_sample_event;  // one group of subset values counted
  logic [TRIBS-1:0][7:0] ber_margin_count;  // values below BER_EDGE in that group
  logic [7:0] ber_sample_count;  // subset values per tributary in that group

  // Drain, one pulse per drained block with its corrections
  logic [CORES-1:0][BLOCK_COUNT_W-1:0] corrected_ones;
  logic [CORES-1:0][BLOCK_COUNT_W-1:0] corrected_zeros;
  logic block_decoded;
  logic block_uncorrectable;  // with block_decoded of a flagged block

  // Output
  logic frame_out;  // pulse per frame sent with tlast
  logic truncation;  // pulse per frame closed early or dropped
  logic [7:0] dropped_beats;  // beats dropped in this clock

  modport front(
      output lane_locked, core_fault, id_alarm, core_id, deskew_synced, lock_lost,
      output fault_entered, skew_overflow, resync, frame_boundary, noise_var, ber_sample_event,
      output ber_margin_count, ber_sample_count
  );
  modport drain(output corrected_ones, corrected_zeros, block_decoded, block_uncorrectable);
  modport output_stage(output frame_out, truncation, dropped_beats);
  modport control(
      input lane_locked, core_fault, id_alarm, core_id, deskew_synced, lock_lost, fault_entered,
      input skew_overflow, resync, frame_boundary, noise_var, ber_sample_event, ber_margin_count,
      input ber_sample_count, corrected_ones, corrected_zeros, block_decoded,
      input block_uncorrectable, frame_out, truncation, dropped_beats,
      output apply_done
  );
endinterface
