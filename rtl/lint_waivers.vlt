// =============================================================================
// lint_waivers.vlt : Verilator lint waivers, one reason each
// =============================================================================

`verilator_config

// The clock-gate wrapper holds its enable in a latch on purpose
lint_off -rule LATCH -file "*/rtl/common/dl_clkgate.sv"
