# =============================================================================
# m16.eqy : the FOE word update of mutant M16 against the original
# =============================================================================
# The mutant drops the two top bits of the integrator before the word sum. The
# integrator is clipped to 8191 * 2^16, below 2^29, so its three top bits are
# copies of the sign and the signed cast keeps its value. The function below
# gives the clamp flag and the new word for every value the integrator holds.

[gold]
read_slang ../../../rtl/common/dl_pkg.sv m16_gold.sv --top m16_word
prep -top m16_word

[gate]
read_slang ../../../rtl/common/dl_pkg.sv m16_gate.sv --top m16_word
prep -top m16_word

[collect *]
group *

[strategy sat]
use sat
depth 1
