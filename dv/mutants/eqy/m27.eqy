# =============================================================================
# m27.eqy : dl_grad tree depth of mutant M27 against the original
# =============================================================================
# The function is evaluated once, at elaboration, for SYMBOLS. The unit
# testbench of the mutant uses the reduced build (SYMBOLS = 4), where both
# forms give one stage, so the mutant builds the same dl_grad. In the full
# build (SYMBOLS = 32) the mutant gives two stages against three, and the
# LAT_GRAD check of dl_grad stops elaboration.

[gold]
read_slang -D DL_REDUCED ../../../rtl/common/dl_pkg.sv m27_gold.sv --top m27_tree
prep -top m27_tree

[gate]
read_slang -D DL_REDUCED ../../../rtl/common/dl_pkg.sv m27_gate.sv --top m27_tree
prep -top m27_tree

[strategy sat]
use sat
depth 1
