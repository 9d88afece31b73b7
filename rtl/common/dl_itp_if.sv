// =============================================================================
// dl_itp_if.sv : compacted interpolants, interpolator to timing detector
// =============================================================================

interface dl_itp_if;
  import dl_pkg::*;

  logic                 step;
  logic     [CNT_W-1:0] count;
  logic                 on_time;
  itp_blk_t             data;

  modport src(input step, output count, output on_time, output data);
  modport dst(input step, input count, input on_time, input data);
endinterface
