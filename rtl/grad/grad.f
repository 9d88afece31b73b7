rtl/grad/dl_grad_sched.sv
rtl/grad/dl_grad_cent.sv
rtl/grad/dl_grad_sing.sv
rtl/grad/dl_grad_corr.sv
rtl/grad/dl_grad_pos.sv
rtl/grad/dl_grad_kick.sv
rtl/grad/dl_grad.sv
