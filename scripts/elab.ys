# UNDRIVEN BITS
# read_slang ties every undriven bit to x through a buffer, so a buffer fed by
# x marks one. Explicit x values elsewhere are left alone.
setundef -anyseq
select -assert-none t:$anyseq %co2 t:$buf %i %co1 w:* %i

# LATCHES
# Only the behavioural model of the clock gate may hold a latch
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr %u %u a:src=*cfec_clock_gate.sv* %d %co1 w:* %i

# LOOPS AND DRIVERS
flatten
check -assert
