# =============================================================================
# unit_outputs.ys : unit outputs not driven straight from a flop
# =============================================================================

hierarchy -check
proc
flatten

# Arrays become flops and constant selects fold away, so that a fixed read
# of a pipeline array is a plain wire and only real logic is left
memory -nomap
memory_map
opt

# Bit-level nets, with every alias turned into a buffer so that a port tied
# to another net keeps a driver cell of its own
splitnets -ports
insbuf

# Flops
select -set flops t:*dff*

# Drivers of the output bits, traced back through the buffers
select -set output_nets o:* %ci*:+$_BUF_[A,Y]
select -set drivers @output_nets %ci1 w:* %d t:$_BUF_ %d
select -set logic_drivers @drivers @flops %d
select -set fed_inputs @output_nets i:* %i

# Outputs reached from logic or from an input without a flop in between
select -set logic_outputs @logic_drivers %co1 @fed_inputs %u %co*:+$_BUF_[A,Y] o:* %i
select -set logic_sources @logic_outputs %cie* i:* %i

tee -q -o logic_outputs.txt select -list @logic_outputs
tee -q -o logic_sources.txt select -list @logic_sources
select -assert-count 0 @logic_outputs
