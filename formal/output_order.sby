[options]
mode prove
depth 5
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define --unroll-limit 1000000 -f formal/cfec_output_proof.f --top cfec_output_harness
hierarchy -top cfec_output_harness
proc
flatten
opt_clean
prep -top cfec_output_harness

[files]
rtl rtl
formal/cfec_output_proof.f formal/cfec_output_proof.f
formal/cfec_output_harness.sv formal/cfec_output_harness.sv
