[tasks]
bmc
plain
prove
seq

[options]
bmc: mode bmc
bmc: depth 13
plain: mode bmc
plain: depth 15
prove: mode prove
seq: mode prove
seq: depth 6

[engines]
bmc: abc bmc3
plain: abc bmc3
prove: abc pdr
seq: smtbmc yices

[script]
# The proofs step every register on one clock, so the gated banks are read
# in their ungated form, which the unit testbenches run against the gated one.
bmc: read_slang -D DL_FORMAL -D DL_NO_CLOCK_GATING dl_pkg.sv dl_clkgate.sv dl_interp_pair.sv dl_interp_req.sv dl_interp_gbx.sv dl_interp_gbx_prop.sv dl_interp_gbx_fv.sv --top dl_interp_gbx_fv
plain: read_slang -D DL_FORMAL -D DL_NO_CLOCK_GATING -D FV_NO_SHIFT dl_pkg.sv dl_clkgate.sv dl_interp_pair.sv dl_interp_req.sv dl_interp_gbx.sv dl_interp_gbx_prop.sv dl_interp_gbx_fv.sv --top dl_interp_gbx_fv
seq: read_slang -D DL_FORMAL -D DL_NO_CLOCK_GATING -D FV_NO_DATA -D FV_NO_PAIR dl_pkg.sv dl_clkgate.sv dl_interp_pair.sv dl_interp_req.sv dl_interp_gbx.sv dl_interp_gbx_prop.sv dl_interp_gbx_fv.sv --top dl_interp_gbx_fv
prove: read_slang -D DL_FORMAL -D DL_NO_CLOCK_GATING -D FV_NO_DATA -D FV_NO_SEQ dl_pkg.sv dl_clkgate.sv dl_interp_pair.sv dl_interp_req.sv dl_interp_gbx.sv dl_interp_gbx_prop.sv dl_interp_gbx_fv.sv --top dl_interp_gbx_fv
prep -top dl_interp_gbx_fv
bmc: setundef -zero -init
bmc: opt_dff -sat
bmc: opt_clean
plain: setundef -zero -init
plain: opt_dff -sat
plain: opt_clean

[files]
../../../rtl/common/dl_pkg.sv
../../../rtl/common/dl_clkgate.sv
../../../rtl/interp/dl_interp_pair.sv
../../../rtl/interp/dl_interp_req.sv
../../../rtl/interp/dl_interp_gbx.sv
dl_interp_gbx_prop.sv
dl_interp_gbx_fv.sv
