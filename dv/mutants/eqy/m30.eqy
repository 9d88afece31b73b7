# =============================================================================
# m30.eqy : the first CORDIC rotation of mutant M30 against the original
# =============================================================================
# The mutant turns an arithmetic shift into a logical one on the branch taken
# only for y >= 0, where both shifts give the same value. Every stage of the
# x update is proved.

[gold]
read_slang ../../../rtl/common/dl_pkg.sv m30_gold.sv --top m30_rotate
prep -top m30_rotate

[gate]
read_slang ../../../rtl/common/dl_pkg.sv m30_gate.sv --top m30_rotate
prep -top m30_rotate

[collect *]
group *

[strategy sat]
use sat
depth 1
