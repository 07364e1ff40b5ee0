+define+CFEC_N=16
+define+CFEC_FORMAL
rtl/cfec_pkg.sv
rtl/if/cfec_fill_if.sv
rtl/if/cfec_issue_if.sv
rtl/if/cfec_store_ctrl_if.sv
rtl/if/cfec_commit_if.sv
rtl/if/cfec_flip_if.sv
rtl/if/cfec_candidate_if.sv
rtl/decoder/cfec_synd_store_entry.sv
rtl/decoder/cfec_synd_store_slot.sv
rtl/decoder/cfec_synd_store_bypass.sv
rtl/decoder/cfec_synd_store_fill.sv
rtl/decoder/cfec_synd_store_decode.sv
rtl/decoder/cfec_synd_store_read.sv
rtl/decoder/cfec_synd_store.sv
rtl/decoder/cfec_arbiter_popcount.sv
rtl/decoder/cfec_arbiter_prefix_count.sv
rtl/decoder/cfec_arbiter_budget_lane.sv
rtl/decoder/cfec_arbiter_budget.sv
rtl/decoder/cfec_arbiter_flip_decode.sv
rtl/decoder/cfec_arbiter_stale_route.sv
rtl/decoder/cfec_arbiter_commit_ports.sv
rtl/decoder/cfec_arbiter_stale_lanes.sv
rtl/decoder/cfec_arbiter_check_stage.sv
rtl/decoder/cfec_arbiter_budget_stage.sv
rtl/decoder/cfec_arbiter_select_stage.sv
rtl/decoder/cfec_commit_arbiter.sv
rtl/checkers/cfec_flip_order_checker.sv
formal/cfec_arbiter_harness.sv
