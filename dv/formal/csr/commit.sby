# =============================================================================
# commit.sby : shadow commit and stage application proofs
# =============================================================================
# ctrl  : abc pdr, unbounded (requests, pend flags, sample stage)
# data  : smtbmc k-induction, unbounded, ctrl assumed (atomic set, stages)
# seq   : smtbmc k-induction, unbounded, ctrl assumed (target, symbol stage)
# start : smtbmc bmc, bounded to 18 cycles (target on a superframe start)
# cover : smtbmc cover, commits of each kind within 16 cycles
# reach : abc bmc3 to 200 cycles, expected to fail at 181 (a commit lands in both
#         stages and passes dl_demap, the trace is the witness)

[tasks]
ctrl
data
seq
start
cover
reach

[options]
ctrl:  mode prove
data:  mode prove
data:  depth 4
seq:   mode prove
seq:   depth 6
start: mode bmc
start: depth 18
cover: mode cover
cover: depth 16
reach: mode bmc
reach: depth 200
reach: expect fail

[engines]
ctrl:  abc pdr
data:  smtbmc yices
seq:   smtbmc bitwuzla
start: smtbmc bitwuzla
cover: smtbmc yices
reach: abc bmc3

[script]
# The proofs step every register on one clock, so the gated banks are read
# in their ungated form, which the unit testbenches run against the gated one.
ctrl: read_slang -D DL_FORMAL -D DL_NO_CLOCK_GATING -D FV_CTRL dl_pkg.sv dl_clkgate.sv dl_cfg_if.sv dl_cfg_stage.sv dl_csr_shadow.sv dl_csr_commit.sv dl_csr_commit_fv.sv --top dl_csr_commit_fv
data: read_slang -D DL_FORMAL -D DL_NO_CLOCK_GATING -D FV_CTRL_ASSUMED -D FV_DATA dl_pkg.sv dl_clkgate.sv dl_cfg_if.sv dl_cfg_stage.sv dl_csr_shadow.sv dl_csr_commit.sv dl_csr_commit_fv.sv --top dl_csr_commit_fv
seq: read_slang -D DL_FORMAL -D DL_NO_CLOCK_GATING -D FV_CTRL_ASSUMED -D FV_SEQ dl_pkg.sv dl_clkgate.sv dl_cfg_if.sv dl_cfg_stage.sv dl_csr_shadow.sv dl_csr_commit.sv dl_csr_commit_fv.sv --top dl_csr_commit_fv
start: read_slang -D DL_FORMAL -D DL_NO_CLOCK_GATING -D FV_CTRL_ASSUMED -D FV_LATTICE dl_pkg.sv dl_clkgate.sv dl_cfg_if.sv dl_cfg_stage.sv dl_csr_shadow.sv dl_csr_commit.sv dl_csr_commit_fv.sv --top dl_csr_commit_fv
cover: read_slang -D DL_FORMAL -D DL_NO_CLOCK_GATING -D FV_COVER dl_pkg.sv dl_clkgate.sv dl_cfg_if.sv dl_cfg_stage.sv dl_csr_shadow.sv dl_csr_commit.sv dl_csr_commit_fv.sv --top dl_csr_commit_fv
reach: read_slang -D DL_FORMAL -D DL_NO_CLOCK_GATING -D FV_REACH dl_pkg.sv dl_clkgate.sv dl_cfg_if.sv dl_cfg_stage.sv dl_csr_shadow.sv dl_csr_commit.sv dl_csr_commit_fv.sv --top dl_csr_commit_fv
prep -top dl_csr_commit_fv

[files]
../../../rtl/common/dl_pkg.sv
../../../rtl/common/dl_clkgate.sv
../../../rtl/common/dl_cfg_if.sv
../../../rtl/common/dl_cfg_stage.sv
../../../rtl/csr/dl_csr_shadow.sv
../../../rtl/csr/dl_csr_commit.sv
dl_csr_commit_fv.sv
