# =============================================================================
# m09.eqy : the clip function of mutant M09 against the original
# =============================================================================
# The mutant changes a strict bound test to an inclusive one inside a pure
# clip function, so equivalence of the function gives equivalence of the unit.

[gold]
read_slang ../../../rtl/common/dl_pkg.sv ../../../rtl/ingress/dl_ingress_pkg.sv m09_gold.sv --top m09_clip
prep -top m09_clip

[gate]
read_slang ../../../rtl/common/dl_pkg.sv ../../../rtl/ingress/dl_ingress_pkg.sv m09_gate.sv --top m09_clip
prep -top m09_clip

[strategy sat]
use sat
depth 1
