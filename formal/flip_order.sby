[options]
mode prove
depth 3
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define --unroll-limit 1000000 -f formal/cfec_arbiter_proof.f --top cfec_arbiter_harness
hierarchy -top cfec_arbiter_harness
proc
flatten
opt_clean
prep -top cfec_arbiter_harness

[files]
rtl rtl
formal/cfec_arbiter_proof.f formal/cfec_arbiter_proof.f
formal/cfec_arbiter_harness.sv formal/cfec_arbiter_harness.sv
