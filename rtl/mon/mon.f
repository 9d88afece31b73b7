rtl/mon/dl_mon_sum.sv
rtl/mon/dl_mon_snr.sv
rtl/mon/dl_mon_events.sv
rtl/mon/dl_mon_sep.sv
rtl/mon/dl_mon.sv
