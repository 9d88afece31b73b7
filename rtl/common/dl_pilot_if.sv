// =============================================================================
// dl_pilot_if.sv : pilot sequence banks, read in parallel by dl_foe
// =============================================================================

interface dl_pilot_if;
  import dl_pkg::*;

  logic [1:0][PILOT_BITS-1:0] bank;
  logic                       foe_bank;

  modport csr(output bank, input foe_bank);
  modport foe(input bank, output foe_bank);
  modport frame(input bank, input foe_bank);
endinterface
