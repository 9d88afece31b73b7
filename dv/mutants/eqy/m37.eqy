# =============================================================================
# m37.eqy : the LLR rounding sum of mutant M37 against the original
# =============================================================================
# Stages 2 to 5 of the LLR path are taken as one combinational function. The
# largest magnitude times the largest table entry (256) stays below the bit
# that the mutant drops, so the two sums are equal for every input.

[gold]
read_slang ../../../rtl/common/dl_pkg.sv m37_gold.sv --top m37_sum
prep -top m37_sum

[gate]
read_slang ../../../rtl/common/dl_pkg.sv m37_gate.sv --top m37_sum
prep -top m37_sum

[collect *]
group *

[strategy sat]
use sat
depth 1
