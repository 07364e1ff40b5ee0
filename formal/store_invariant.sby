[tasks]
store0
store1
store2
store3
store4
store5
store6
store7

[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc bitwuzla

[script]
store0: read_slang -D CFEC_PROOF_STORE=0 --no-synthesis-define --unroll-limit 1000000 -f rtl/cfec_proof.f formal/cfec_proof_checker.sv --top cfec_proof_top
store1: read_slang -D CFEC_PROOF_STORE=1 --no-synthesis-define --unroll-limit 1000000 -f rtl/cfec_proof.f formal/cfec_proof_checker.sv --top cfec_proof_top
store2: read_slang -D CFEC_PROOF_STORE=2 --no-synthesis-define --unroll-limit 1000000 -f rtl/cfec_proof.f formal/cfec_proof_checker.sv --top cfec_proof_top
store3: read_slang -D CFEC_PROOF_STORE=3 --no-synthesis-define --unroll-limit 1000000 -f rtl/cfec_proof.f formal/cfec_proof_checker.sv --top cfec_proof_top
store4: read_slang -D CFEC_PROOF_STORE=4 --no-synthesis-define --unroll-limit 1000000 -f rtl/cfec_proof.f formal/cfec_proof_checker.sv --top cfec_proof_top
store5: read_slang -D CFEC_PROOF_STORE=5 --no-synthesis-define --unroll-limit 1000000 -f rtl/cfec_proof.f formal/cfec_proof_checker.sv --top cfec_proof_top
store6: read_slang -D CFEC_PROOF_STORE=6 --no-synthesis-define --unroll-limit 1000000 -f rtl/cfec_proof.f formal/cfec_proof_checker.sv --top cfec_proof_top
store7: read_slang -D CFEC_PROOF_STORE=7 --no-synthesis-define --unroll-limit 1000000 -f rtl/cfec_proof.f formal/cfec_proof_checker.sv --top cfec_proof_top
hierarchy -top cfec_proof_top
proc
flatten
# The marks and the drain lie outside the properties, and their gated clocks
# would need multiclock, so the unit outputs are dropped with the logic behind
# them
delete -port cfec_proof_top/o:*
opt_clean
prep -top cfec_proof_top

[files]
rtl rtl
formal/cfec_proof_checker.sv formal/cfec_proof_checker.sv
