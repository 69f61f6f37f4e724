# The mutant swaps the digit tree and the plain operator in the narrow bound
# compares, and both give bound <= value. One partition for the whole module,
# because the default split into single bits takes hundreds of proofs.
[gold]
read_slang --top ar_bound_index ar_pkg.sv gold.sv
prep -top ar_bound_index

[gate]
read_slang --top ar_bound_index ar_pkg.sv gate.sv
prep -top ar_bound_index

[collect *]
group *

[strategy sby]
use sby
depth 1
engine smtbmc bitwuzla
