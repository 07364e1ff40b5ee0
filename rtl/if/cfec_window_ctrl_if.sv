// Slot roles and drain control from the scheduler to the window memory.
interface cfec_window_ctrl_if;
  import cfec_pkg::*;

  slot_t fill_slot;  // slot of the block being filled
  logic  drain_start;  // pulse, drain_slot flip states are final
  slot_t drain_slot;

  modport scheduler(output fill_slot, drain_start, drain_slot);
  modport window(input fill_slot, drain_start, drain_slot);
endinterface
