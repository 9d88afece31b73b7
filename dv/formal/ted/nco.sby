# =============================================================================
# nco.sby : NCO count and base bounds, formal build
# =============================================================================
# Run from this folder with TMPDIR=/tmp: sby -f nco.sby

[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 24
prove: mode prove

[engines]
bmc: smtbmc bitwuzla
prove: abc pdr

[script]
read_slang -DDL_FORMAL dl_pkg.sv dl_ted_pkg.sv dl_ted_nco.sv nco_prove.sv --top nco_prove
prep -top nco_prove

[files]
../../../rtl/common/dl_pkg.sv
../../../rtl/ted/dl_ted_pkg.sv
../../../rtl/ted/dl_ted_nco.sv
nco_prove.sv
