rtl/common/dl_pkg.sv
rtl/common/dl_smp_if.sv
rtl/common/dl_nco_if.sv
rtl/common/dl_itp_if.sv
rtl/common/dl_form_if.sv
rtl/common/dl_blk_if.sv
rtl/common/dl_shift_if.sv
rtl/common/dl_sym_if.sv
rtl/common/dl_ksym_if.sv
rtl/common/dl_cpr_if.sv
rtl/common/dl_err_if.sv
rtl/common/dl_coef_if.sv
rtl/common/dl_tap_if.sv
rtl/common/dl_map_if.sv
rtl/common/dl_pilot_if.sv
rtl/common/dl_frm_if.sv
rtl/common/dl_cfg_if.sv
rtl/common/dl_ctl_if.sv
rtl/common/dl_stat_if.sv
rtl/common/dl_mon_if.sv
rtl/common/dl_sfs_if.sv
rtl/common/dl_cfg_stage.sv
rtl/common/dl_cfg_lane.sv
rtl/common/dl_step_rep.sv
rtl/common/asap7/fakeregfile_32x46.sv
rtl/common/asap7/fakeregfile_64x64.sv
rtl/common/asap7/fakeregfile_128x64.sv
rtl/common/asap7/fakeram7_64x256.sv
rtl/common/asap7/fakeram7_128x64.sv
rtl/common/asap7/fakeram7_256x32.sv
rtl/common/asap7/fakeram7_2048x39.sv
rtl/common/dl_ram_1p.sv
rtl/common/dl_ram_1r1w.sv
rtl/common/dl_clkgate.sv
