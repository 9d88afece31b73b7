# =============================================================================
# eq.sby : update landing proof of the dl_grad schedule
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D DL_FORMAL dl_pkg.sv dl_grad_sched.sv dl_grad_sched_fv.sv --top dl_grad_sched_fv
prep -top dl_grad_sched_fv

[files]
../../../rtl/common/dl_pkg.sv
../../../rtl/grad/dl_grad_sched.sv
dl_grad_sched_fv.sv
