# =============================================================================
# m41.eqy : the block flags of mutant M41 against the original
# =============================================================================
# The mutant sets valid_q on a void block, so the next block that is not
# valid carries abort although the block before it was void. valid_q feeds
# only that abort flag. The output path passes abort only after a released
# block (out.abort = abort and rel, Superframe Handling, Release), and a void
# block is never valid, so out.abort stays the same. The harness joins the
# controller and the output path as dl_frame does, with one step for both,
# because dl_top drives search.step and in.step from copies of one register
# (checked by a_step_copies). Every other input is free. The flag registers,
# their line to out.abort and the nets that read them stay unmatched, so that
# PDR proves the flags from the first reset, and SAT proves every other
# register against its match. The full build is proved with the banks
# ungated. The reduced build passes as well when run by hand.

[gold]
read_slang -D DL_NO_CLOCK_GATING ../../../rtl/common/dl_pkg.sv ../../../rtl/common/dl_clkgate.sv ../../../rtl/common/asap7/fakeregfile_32x46.sv ../../../rtl/common/asap7/fakeregfile_64x64.sv ../../../rtl/common/asap7/fakeregfile_128x64.sv ../../../rtl/common/dl_ram_1r1w.sv ../../../rtl/frame/dl_frame_vote.sv ../../../rtl/frame/dl_frame_slip.sv ../../../rtl/frame/dl_frame_delay.sv ../../../rtl/frame/dl_frame_path.sv ../../../rtl/frame/dl_frame_ctl.sv m41_frame.sv --top m41_frame
prep -flatten -top m41_frame
memory_map
simplemap
opt_clean

[gate]
read_slang -D DL_NO_CLOCK_GATING ../../../rtl/common/dl_pkg.sv ../../../rtl/common/dl_clkgate.sv ../../../rtl/common/asap7/fakeregfile_32x46.sv ../../../rtl/common/asap7/fakeregfile_64x64.sv ../../../rtl/common/asap7/fakeregfile_128x64.sv ../../../rtl/common/dl_ram_1r1w.sv ../../../rtl/frame/dl_frame_vote.sv ../../../rtl/frame/dl_frame_slip.sv ../../../rtl/frame/dl_frame_delay.sv ../../../rtl/frame/dl_frame_path.sv @MUTANT@/rtl/frame/dl_frame_ctl.sv m41_frame.sv --top m41_frame
prep -flatten -top m41_frame
memory_map
simplemap
opt_clean

[match *]
# Abort and valid flags and their readers
gold-nomatch u_ctl.valid_*
gate-nomatch u_ctl.valid_*
gold-nomatch u_ctl.flag_*
gate-nomatch u_ctl.flag_*
gold-nomatch u_ctl.blk_*
gate-nomatch u_ctl.blk_*
gold-nomatch blk_*
gate-nomatch blk_*
gold-nomatch u_path.u_slip.run
gate-nomatch u_path.u_slip.run
gold-nomatch u_path.blk_*
gate-nomatch u_path.blk_*
gold-nomatch u_path.ctl_*
gate-nomatch u_path.ctl_*
gold-nomatch u_path.align_ctl*
gate-nomatch u_path.align_ctl*
gold-nomatch u_path.turn_flag*
gate-nomatch u_path.turn_flag*
gold-nomatch u_path.flag_line*
gate-nomatch u_path.flag_line*
gold-nomatch u_path.released
gate-nomatch u_path.released
gold-nomatch u_path.out_*
gate-nomatch u_path.out_*
# Harness reset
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
engine abc pdr
