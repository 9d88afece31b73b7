// =============================================================================
// dl_cpr_if.sv : carrier-corrected symbols, decisions and phase
// =============================================================================

interface dl_cpr_if;
  import dl_pkg::*;

  logic                                   step;
  blk_sb_t                                sb;
  sym_blk_t                               r;
  logic     [1:0][SYMBOLS-1:0][DEC_W-1:0] dec;
  phase_t   [1:0][SYMBOLS-1:0]            theta;
  logic     [1:0][SYMBOLS-1:0]            jump;
  ksb_blk_t                               ksb;

  modport src(input step, output sb, output r, output dec, output theta, output jump, output ksb);
  modport dst(input step, input sb, input r, input dec, input theta, input jump, input ksb);
endinterface
