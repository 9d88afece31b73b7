rtl/grad/dl_grad_sva.sv
