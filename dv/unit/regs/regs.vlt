`verilator_config
// The configuration and status interfaces serve units that this bench leaves out
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/cfec_cfg_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/cfec_status_if.sv"
// The bench forces one count near its limit to reach saturation
lint_off -rule MULTIDRIVEN -file "*rtl/control/cfec_regs_counter.sv"
// A write transfer returns read data that the write task does not use
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/regs/cfec_regs_tb.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/cfec_apb_driver.sv"
