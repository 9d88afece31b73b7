# =============================================================================
# synth_top.tcl : dl_top glue mapped with the units as black boxes
# =============================================================================

yosys -import

set work     $::env(TOP_WORK)
set lib_dir  $::env(TOP_LIB_DIR)
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}

# -----------------------------------------------------------------------------
# Read the top over the unit stubs
# -----------------------------------------------------------------------------
# The stubs hold the unit headers alone. The slang front end refuses a black
# box with interface ports, so the empty units are kept as modules and turned
# into black boxes after elaboration.
read_slang -D SYNTHESIS {*}$::env(TOP_DEFINES) --keep-hierarchy --compat=vcs \
  --ignore-assertions --allow-toplevel-iface-ports --top dl_top \
  {*}$::env(TOP_FILES)
foreach unit $::env(TOP_UNITS) {
  blackbox "dl_${unit}\$dl_top.u_${unit}"
}
hierarchy -check -top dl_top

# -----------------------------------------------------------------------------
# Generic synthesis and ASAP7 mapping
# -----------------------------------------------------------------------------
synth -top dl_top -flatten
opt_clean -purge

set seq_lib [glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]
dfflibmap -liberty $seq_lib {*}$dont_use

set abc_libs {}
foreach group {AO INVBUF OA SEQ SIMPLE} {
  lappend abc_libs -liberty [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]
}
abc -D 2777 {*}$abc_libs {*}$dont_use
opt_clean -purge

hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
setundef -zero
opt_clean -purge

tee -o $work/synth_stat.txt stat {*}$abc_libs
write_verilog -noattr -noexpr -nohex -nodec $work/dl_top_glue.v
