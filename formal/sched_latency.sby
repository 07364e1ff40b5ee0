[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
read_slang --no-synthesis-define --unroll-limit 1000000 -f formal/cfec_sched_proof.f --top cfec_sched_harness
hierarchy -top cfec_sched_harness
proc
flatten
opt_clean
prep -top cfec_sched_harness

[files]
rtl rtl
formal/cfec_sched_proof.f formal/cfec_sched_proof.f
formal/cfec_sched_harness.sv formal/cfec_sched_harness.sv
