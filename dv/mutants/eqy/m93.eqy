# =============================================================================
# m93.eqy : the step saturation of mutant M93 against the original
# =============================================================================
# The mutant also saturates a step equal to ACC_MAX, which the original
# returns unchanged in its low ACC_W bits, so the two functions agree. The
# step width depends on SYMBOLS, so every build's width is proved.

[gold]
read_slang ../../../rtl/common/dl_pkg.sv m93_gold.sv --top m93_sat
prep -top m93_sat

[gate]
read_slang ../../../rtl/common/dl_pkg.sv m93_gate.sv --top m93_sat
prep -top m93_sat

[collect *]
group *

[strategy sat]
use sat
depth 1
