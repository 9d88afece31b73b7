# =============================================================================
# m08.eqy : the clip function of mutant M08 against the original
# =============================================================================
# The mutant changes a strict bound test to an inclusive one inside a pure
# clip function, so equivalence of the function gives equivalence of the unit.

[gold]
read_slang ../../../rtl/common/dl_pkg.sv m08_gold.sv --top m08_clip
prep -top m08_clip

[gate]
read_slang ../../../rtl/common/dl_pkg.sv m08_gate.sv --top m08_clip
prep -top m08_clip

[strategy sat]
use sat
depth 1
