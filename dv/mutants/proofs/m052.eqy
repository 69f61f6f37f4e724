# The mutant narrows a cast of a one-bit event, which the sum widens again
[gold]
read_slang -G NUM_COUNTERS=4 --top ar_csr_counters gold.sv
prep -top ar_csr_counters

[gate]
read_slang -G NUM_COUNTERS=4 --top ar_csr_counters gate.sv
prep -top ar_csr_counters

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
