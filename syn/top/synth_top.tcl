# =============================================================================
# synth_top.tcl : glue of a bottom-up design with its parts as black boxes
# =============================================================================

yosys -import

set design   $::env(TOP_DESIGN)
set lib_dir  $::env(TOP_LIB_DIR)
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}

set libs {}
foreach group {AO INVBUF OA SEQ SIMPLE} {
  lappend libs [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]
}

# -----------------------------------------------------------------------------
# Read the design over the part stubs
# -----------------------------------------------------------------------------
# The cells are read first because the clock-gate wrapper places the ICG
# cell by name. The stubs hold the part headers alone. The slang front end
# refuses a black box with interface ports, so the empty parts are kept as
# modules and turned into black boxes after elaboration. A part that matches
# no module would be flattened away as an empty body, so each must match.
foreach lib $libs {
  read_liberty -overwrite -setattr liberty_cell -lib $lib
}
read_slang -D SYNTHESIS {*}$::env(TOP_DEFINES) --keep-hierarchy --compat=vcs \
  --ignore-assertions --allow-toplevel-iface-ports --top $design \
  {*}$::env(TOP_FILES)
foreach part $::env(TOP_PARTS) {
  select -assert-min 1 "${part}\$${design}.*"
  blackbox "${part}\$${design}.*"
}
hierarchy -check -top $design

# -----------------------------------------------------------------------------
# Generic synthesis and ASAP7 mapping
# -----------------------------------------------------------------------------
synth -top $design -flatten
opt_clean -purge

dfflibmap -liberty [glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib] {*}$dont_use

set abc_libs {}
foreach lib $libs {
  lappend abc_libs -liberty $lib
}
abc -D 2777 {*}$abc_libs {*}$dont_use
opt_clean -purge

hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
setundef -zero
opt_clean -purge

tee -o $::env(TOP_STAT) stat {*}$abc_libs
write_verilog -noattr -noexpr -nohex -nodec $::env(TOP_GLUE)
