// =============================================================================
// dl_err_if.sv : equalizer error per output symbol
// =============================================================================

interface dl_err_if;
  import dl_pkg::*;

  logic                    step;
  seq_t                    seq;
  logic                    valid;
  err_t [1:0][SYMBOLS-1:0] e;

  modport src(input step, output seq, output valid, output e);
  modport dst(input step, input seq, input valid, input e);
endinterface
