// =============================================================================
// dl_smp_if.sv : corrected sample blocks, ingress to interpolator
// =============================================================================

interface dl_smp_if;
  import dl_pkg::*;

  logic                  step;
  smp_blk_t              data;
  logic                  cfg_mark;
  logic     [GAIN_W-1:0] agc_gain;

  modport src(input step, output data, output cfg_mark, output agc_gain);
  modport dst(input step, input data, input cfg_mark, input agc_gain);
endinterface
