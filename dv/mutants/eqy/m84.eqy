# =============================================================================
# m84.eqy : the segment fill test of mutant M84 against the original
# =============================================================================
# The mutant lets align_live rise one step later after a reset, and align_live
# is the only output of dl_frame_path that the fill test reaches. The record
# that it then hides was written from the second block shown on the input
# after the reset. dl_frame takes its input from dl_cpr, which leaves reset
# with it and shows void blocks for its first LAT_CPR steps (Carrier
# Recovery, section 3.8), so that record is void in the design. The harness
# states this as its assumption and leaves the input free otherwise. The gate
# reads the unit from the mutant copy that scripts/run_mutants.py names as
# @MUTANT@. The full build is proved with the banks ungated, which keeps
# every enable of the gated build. The reduced build, whose segment buffer is
# a RAM, passes as well, but PDR takes minutes instead of seconds there.

[gold]
read_slang -D DL_NO_CLOCK_GATING ../../../rtl/common/dl_pkg.sv ../../../rtl/common/dl_clkgate.sv ../../../rtl/common/asap7/fakeregfile_32x46.sv ../../../rtl/common/asap7/fakeregfile_64x64.sv ../../../rtl/common/asap7/fakeregfile_128x64.sv ../../../rtl/common/dl_ram_1r1w.sv ../../../rtl/frame/dl_frame_vote.sv ../../../rtl/frame/dl_frame_slip.sv ../../../rtl/frame/dl_frame_delay.sv ../../../rtl/frame/dl_frame_path.sv m84_path.sv --top m84_path
prep -flatten -top m84_path
memory_map
simplemap
opt_clean

[gate]
read_slang -D DL_NO_CLOCK_GATING ../../../rtl/common/dl_pkg.sv ../../../rtl/common/dl_clkgate.sv ../../../rtl/common/asap7/fakeregfile_32x46.sv ../../../rtl/common/asap7/fakeregfile_64x64.sv ../../../rtl/common/asap7/fakeregfile_128x64.sv ../../../rtl/common/dl_ram_1r1w.sv ../../../rtl/frame/dl_frame_vote.sv ../../../rtl/frame/dl_frame_slip.sv ../../../rtl/frame/dl_frame_delay.sv @MUTANT@/rtl/frame/dl_frame_path.sv m84_path.sv --top m84_path
prep -flatten -top m84_path
memory_map
simplemap
opt_clean

# Only the ports are matched, so that PDR proves align_live equal from the
# first reset
[match *]
gold-nomatch u_path.*
gate-nomatch u_path.*
gold-nomatch booted
gate-nomatch booted
gold-nomatch rst_int
gate-nomatch rst_int
gold-nomatch void_steps
gate-nomatch void_steps
gold-nomatch source_sb
gate-nomatch source_sb

[collect *]
group *

[strategy pdr]
use sby
engine abc pdr
