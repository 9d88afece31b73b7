// =============================================================================
// dl_coef_if.sv : next coefficient bank, dl_grad to dl_mimo
// =============================================================================

interface dl_coef_if;
  import dl_pkg::*;

  logic  load;
  seq_t  tag;
  taps_t taps;
  taps_t active;

  modport grad(output load, output tag, output taps, input active);
  modport mimo(input load, input tag, input taps, output active);
endinterface
