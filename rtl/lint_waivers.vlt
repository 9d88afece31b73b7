// =============================================================================
// lint_waivers.vlt : Verilator lint waivers, one reason each
// =============================================================================

`verilator_config

// The clock-gate wrapper holds its enable in a latch on purpose
lint_off -rule LATCH -file "*rtl/common/dl_clkgate.sv"

// The named flag of the framing link matches a C++ word, which is harmless here
lint_off -rule SYMRSVDWORD -file "*rtl/common/dl_frm_if.sv" -match "*abort*"

// Symbol stages of the configuration stage have no gearbox start count
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/dl_cfg_stage.sv" -match "*start_cnt*"

// The acquisition state travels with the controls for the testbenches, and no
// unit of this release reads it
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/dl_ctl_if.sv" -match "*'state'*"

// The framing link carries the whole block sideband and the decisions, and its
// consumers read only the sequence number, the live bit and the symbols
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/dl_frm_if.sv" -match "*'sb'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/dl_frm_if.sv" -match "*'dec'*"
