+define+CFEC_N=8
+define+CFEC_FORMAL
rtl/cfec_pkg.sv
rtl/if/cfec_axis_if.sv
rtl/if/cfec_status_if.sv
rtl/common/cfec_ram_1r1w.sv
rtl/output/cfec_output_stage.sv
rtl/checkers/cfec_output_order_checker.sv
formal/cfec_output_harness.sv
