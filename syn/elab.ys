# =============================================================================
# elab.ys : structural checks after reading the design
# =============================================================================

hierarchy -check -top dl_top
proc

# Latches: only the clock-gate wrapper holds one on purpose. The front end
# flattens the wrapper, so its latch is known by the enable it drives.
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr %u %u */dl_clkgate %d w:*en_latched %ci1 %d

flatten
opt_clean

# Loops, undriven and multiply driven nets
check -assert
