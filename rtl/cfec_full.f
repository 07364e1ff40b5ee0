+define+CFEC_N=128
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
rtl/decoder/cfec_gf_pkg.sv
rtl/decoder/cfec_bdd_engine.sv
rtl/decoder/cfec_engine_bank.sv
rtl/front/cfec_tracker.sv
rtl/front/cfec_combiner.sv
rtl/front/cfec_aligner_offset.sv
rtl/front/cfec_aligner_shift.sv
rtl/front/cfec_aligner.sv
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
rtl/decoder/cfec_sched.sv
rtl/decoder/cfec_arbiter_flip_decode.sv
rtl/decoder/cfec_arbiter_stale_route.sv
rtl/decoder/cfec_arbiter_budget_lane.sv
rtl/decoder/cfec_arbiter_prefix_count.sv
rtl/decoder/cfec_arbiter_budget.sv
rtl/decoder/cfec_arbiter_commit_ports.sv
rtl/decoder/cfec_arbiter_stale_lanes.sv
rtl/decoder/cfec_arbiter_popcount.sv
rtl/decoder/cfec_arbiter_check_stage.sv
rtl/decoder/cfec_arbiter_budget_stage.sv
rtl/decoder/cfec_arbiter_select_stage.sv
rtl/decoder/cfec_commit_arbiter.sv
rtl/decoder/cfec_decoder.sv
rtl/output/cfec_deframer_shifter.sv
rtl/output/cfec_deframer.sv
rtl/output/cfec_output_stage.sv
rtl/control/cfec_regs_counter.sv
rtl/control/cfec_regs.sv
rtl/if/cfec_deskew_if.sv
rtl/front/cfec_deskew_lane.sv
rtl/front/cfec_deskew_remap.sv
rtl/front/cfec_deskew_read.sv
rtl/front/cfec_deskew.sv
rtl/front/cfec_interleaver_select.sv
rtl/front/cfec_interleaver.sv
rtl/cfec_top.sv
