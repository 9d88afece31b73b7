# =============================================================================
# m71.eqy : the header collection mask of mutant M71 against the original
# =============================================================================
# The mutant also collects the product at header symbol 0, the lane with
# first_in set, which the specification leaves out (Carrier Recovery, section
# 2.11). dl_foe_ksb gives that lane the weight w(0) = 0, and dl_foe delays
# first and weight in one line, so the product adds zero to the header sum.
# The harness states this as its source contract and leaves the other weights
# and every other input free. The mask, the weights and their registers stay
# unmatched. Both copies start from one power-up state, zero in every
# register, and the harness resets them in its first cycle. X propagation is
# off, so that scorr in abc can merge the equal weight registers of the two
# copies and PDR compares each product once. The reduced build of the unit
# testbench is proved. The full build is not proved, because SAT takes more
# than 4 GB on its product stage and PDR needs longer than the 600 s that
# make mutants gives a proof on its weighted products.

[gold]
read_slang -D DL_NO_CLOCK_GATING -D DL_REDUCED ../../../rtl/common/dl_pkg.sv ../../../rtl/common/dl_clkgate.sv ../../../rtl/foe/dl_step_delay.sv ../../../rtl/foe/dl_foe_tree.sv ../../../rtl/foe/dl_cordic_vec.sv ../../../rtl/foe/dl_foe_da.sv m71_da.sv --top m71_da
prep -flatten -top m71_da
setundef -zero -init
memory_map
simplemap
opt_clean

[gate]
read_slang -D DL_NO_CLOCK_GATING -D DL_REDUCED ../../../rtl/common/dl_pkg.sv ../../../rtl/common/dl_clkgate.sv ../../../rtl/foe/dl_step_delay.sv ../../../rtl/foe/dl_foe_tree.sv ../../../rtl/foe/dl_cordic_vec.sv @MUTANT@/rtl/foe/dl_foe_da.sv m71_da.sv --top m71_da
prep -flatten -top m71_da
setundef -zero -init
memory_map
simplemap
opt_clean

[match *]
# Collection mask and weights
gold-nomatch u_da.counted*
gate-nomatch u_da.counted*
gold-nomatch u_da.mask_q
gate-nomatch u_da.mask_q
gold-nomatch u_da.weight*
gate-nomatch u_da.weight*
# Harness contract and reset
gold-nomatch weight_in
gate-nomatch weight_in
gold-nomatch booted
gate-nomatch booted
gold-nomatch rst_int
gate-nomatch rst_int

[collect *]
# One partition per net rather than per bit
group * \1

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
xprop off
engine abc scorr; pdr
