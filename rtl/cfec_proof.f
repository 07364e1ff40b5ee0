+define+CFEC_N=8
rtl/cfec_pkg.sv
rtl/if/cfec_axis_if.sv
rtl/if/cfec_block_if.sv
rtl/if/cfec_candidate_if.sv
rtl/if/cfec_cfg_if.sv
rtl/if/cfec_commit_if.sv
rtl/if/cfec_drain_if.sv
rtl/if/cfec_fill_if.sv
rtl/if/cfec_flip_if.sv
rtl/if/cfec_issue_if.sv
rtl/if/cfec_lane_if.sv
rtl/if/cfec_quant_if.sv
rtl/if/cfec_rel_if.sv
rtl/if/cfec_soft_if.sv
rtl/if/cfec_status_if.sv
rtl/if/cfec_store_ctrl_if.sv
rtl/if/cfec_window_ctrl_if.sv
rtl/common/cfec_ram_1p.sv
rtl/common/cfec_ram_1r1w.sv
rtl/common/cfec_clock_gate.sv
rtl/decoder/cfec_window_select.sv
rtl/decoder/cfec_window_flip_row.sv
rtl/decoder/cfec_window_slot.sv
rtl/decoder/cfec_window_xbar.sv
rtl/decoder/cfec_window_fill.sv
rtl/decoder/cfec_window_drain.sv
rtl/decoder/cfec_window_lookup.sv
rtl/decoder/cfec_window.sv
rtl/decoder/cfec_synd_store_entry.sv
rtl/decoder/cfec_synd_store_slot.sv
rtl/decoder/cfec_synd_store_bypass.sv
rtl/decoder/cfec_synd_store_fill.sv
rtl/decoder/cfec_synd_store_decode.sv
rtl/decoder/cfec_synd_store_read.sv
rtl/decoder/cfec_synd_store.sv
rtl/decoder/cfec_proof_top.sv
