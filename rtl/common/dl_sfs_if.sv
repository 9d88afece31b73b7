// =============================================================================
// dl_sfs_if.sv : superframe start per output from dl_frame
// =============================================================================

interface dl_sfs_if;
  import dl_pkg::*;

  sf_start_t [1:0] start;

  modport frame(output start);
  modport unit(input start);
endinterface
