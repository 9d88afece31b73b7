# =============================================================================
# m19.eqy : the symbol power of mutant M19 against the original
# =============================================================================
# dl_err registers the square of each rail in stage 1 and sums the two
# squares in stage 2, and the mutant narrows the real square to SQ_W - 1 bits
# before the sum. The stage-1 register is loaded only with the square, so the
# harness takes the two stages as one function of the symbol. The square of a
# 10-bit rail is at most 2^18 and fits in 19 bits, so the two sums are equal.

[gold]
read_slang ../../../rtl/common/dl_pkg.sv m19_gold.sv --top m19_power
prep -top m19_power

[gate]
read_slang ../../../rtl/common/dl_pkg.sv m19_gate.sv --top m19_power
prep -top m19_power

[collect *]
group *

[strategy sat]
use sat
depth 1
