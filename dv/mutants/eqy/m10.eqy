# =============================================================================
# m10.eqy : centroid persistence count of mutant M10 against the original
# =============================================================================
# The mutant resets last_behind to 1. The count is 0 after reset, and the
# first counted evaluation writes last_behind in the step in which the count
# leaves 0, so the reset value is never read. The harness holds the count
# logic of dl_grad_cent, applies a reset in its first cycle and compares the
# count and fire from then on. The state stays unmatched so that PDR proves
# the sequences equal from reset.

[gold]
read_slang m10_gold.sv --top m10_persist
prep -top m10_persist

[gate]
read_slang m10_gate.sv --top m10_persist
prep -top m10_persist

[match *]
gold-nomatch last_behind
gate-nomatch last_behind
gold-nomatch count
gate-nomatch count
gold-nomatch count_next
gate-nomatch count_next
gold-nomatch booted
gate-nomatch booted
gold-nomatch rst_int
gate-nomatch rst_int

[strategy pdr]
use sby
engine abc pdr
