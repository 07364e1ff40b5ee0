# Mutant m14 against the aligner, both read at N = 32. scripts/mutants.sh
# runs this from a folder in which gold/ is the working tree and gate/ the copy
# with the fault.
#
# Every flop is moved to one global clock. The clock gate only removes edges,
# and the inputs are free, so a proof over every edge covers it. The flops of
# the valid, full and match pipelines start at zero in both designs, because
# unmatched flops would otherwise start apart.

[gold]
read_slang -D CFEC_N=32 --top cfec_aligner --allow-toplevel-iface-ports gold/rtl/cfec_pkg.sv gold/rtl/if/cfec_cfg_if.sv gold/rtl/if/cfec_soft_if.sv gold/rtl/if/cfec_lane_if.sv gold/rtl/common/cfec_clock_gate.sv gold/dv/unit/ram/ICGx1_ASAP7_75t_R.sv gold/rtl/front/cfec_aligner_offset.sv gold/rtl/front/cfec_aligner_shift.sv gold/rtl/front/cfec_aligner.sv
prep -top cfec_aligner
flatten
formalff -clk2ff
opt_clean
setattr -set init 1'b0 w:full_1 w:full_2 w:valid_1 w:valid_2 w:valid_3 w:g_offset*.u_offset.match


[gate]
read_slang -D CFEC_N=32 --top cfec_aligner --allow-toplevel-iface-ports gate/rtl/cfec_pkg.sv gate/rtl/if/cfec_cfg_if.sv gate/rtl/if/cfec_soft_if.sv gate/rtl/if/cfec_lane_if.sv gate/rtl/common/cfec_clock_gate.sv gate/dv/unit/ram/ICGx1_ASAP7_75t_R.sv gate/rtl/front/cfec_aligner_offset.sv gate/rtl/front/cfec_aligner_shift.sv gate/rtl/front/cfec_aligner.sv
prep -top cfec_aligner
flatten
formalff -clk2ff
opt_clean
setattr -set init 1'b0 w:full_1 w:full_2 w:valid_1 w:valid_2 w:valid_3 w:g_offset*.u_offset.match


# UNMATCHED NETS
# The fault sets full_1 in reset. It reaches match_3 two clocks after the reset,
# when valid_3 is still low from the same reset, so nothing takes it. The match
# pipeline, the first-match tree and the valid pipeline are left unmatched, so
# that each partition that reads them holds all of them and is proved by
# induction. Combinational nets of the search and the shifters are left
# unmatched only to keep the number of partitions small.
[match cfec_aligner]
gold-nomatch /full_[12]/
gold-nomatch /valid_[123]/
gold-nomatch /g_offset\[\d+\]\.u_offset\.(full|match)/
gold-nomatch /match_3/
gold-nomatch /node_(found|offset)/
gold-nomatch /(any|lowest|expected)_match/
gold-nomatch /frame_found|found_offset|marker_next/
gold-nomatch /u_marker_shift\..*/
gold-nomatch /(search|marker)_(qpsk|qam|words|symbols|candidates)/
gold-nomatch /g_offset\[\d+\]\.u_offset\.(symbols|difference|tolerance|\w+_count)/
gold-nomatch /g_(coarse|fine)\[\d+\]\.u_shift\..*/
gold-nomatch /u_clock_gate\..*|gated_clk/

# Most partitions fall to sat, the rest to sby
[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
