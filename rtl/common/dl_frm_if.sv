// =============================================================================
// dl_frm_if.sv : framed, aligned symbols, dl_frame to dl_demap
// =============================================================================

interface dl_frm_if;
  import dl_pkg::*;

  logic                                   step;
  blk_sb_t                                sb;
  logic                                   valid;
  logic                                   sf_start;
  logic                                   abort;
  sym_blk_t                               r;
  logic     [1:0][SYMBOLS-1:0][DEC_W-1:0] dec;
  ksb_blk_t                               ksb;

  modport src(
      input step,
      output sb,
      output valid,
      output sf_start,
      output abort,
      output r,
      output dec,
      output ksb
  );
  modport dst(
      input step,
      input sb,
      input valid,
      input sf_start,
      input abort,
      input r,
      input dec,
      input ksb
  );
endinterface
