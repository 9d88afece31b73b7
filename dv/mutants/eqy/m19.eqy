# =============================================================================
# m19.eqy : symbol power of mutant M19 against the original
# =============================================================================
# The mutant narrows the square of the real rail to SQ_W - 1 bits before the
# sum. The square of a 10-bit rail is at most 2^18, so it fits in 19 bits and
# the squares and their sum are equal for every symbol.

[gold]
read_slang ../../../rtl/common/dl_pkg.sv m19_gold.sv --top m19_power
prep -top m19_power

[gate]
read_slang ../../../rtl/common/dl_pkg.sv m19_gate.sv --top m19_power
prep -top m19_power

[strategy sat]
use sat
depth 1
