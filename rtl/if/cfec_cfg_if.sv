// Active configuration and control pulses from the register block.
interface cfec_cfg_if;
  import cfec_pkg::*;

  modulation_e modulation;
  logic [CORES-1:0] core_enable;
  logic gate_enable;
  logic [5:0] aw_tolerance;
  logic [3:0] lock_count;
  logic [3:0] unlock_count;
  logic [3:0] id_persist;
  logic [7:0] read_margin;
  logic [7:0] lost_frames;
  logic [1:0] rel_threshold;
  logic [2:0] ewma_shift;
  logic [7:0] ber_edge;
  logic [15:0] fault_level;
  logic [7:0] fault_enter;
  logic [7:0] fault_exit;
  logic three_core;  // exactly three cores enabled
  logic resync_request;  // CTRL.RESYNC pulse
  logic apply_pending;  // shadow set waits for a frame boundary
  logic apply_load;  // active set loads in this clock

  modport control(
      output modulation, core_enable, gate_enable, aw_tolerance, lock_count, unlock_count,
      output id_persist, read_margin, lost_frames, rel_threshold, ewma_shift, ber_edge,
      output fault_level, fault_enter, fault_exit, three_core, resync_request, apply_pending,
      output apply_load
  );

  modport unit(
      input modulation, core_enable, gate_enable, aw_tolerance, lock_count, unlock_count,
      input id_persist, read_margin, lost_frames, rel_threshold, ewma_shift, ber_edge,
      input fault_level, fault_enter, fault_exit, three_core, resync_request, apply_pending,
      input apply_load
  );
endinterface
