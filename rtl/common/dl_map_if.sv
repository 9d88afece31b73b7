// =============================================================================
// dl_map_if.sv : per-output superframe mapping published by dl_frame
// =============================================================================

interface dl_map_if;
  import dl_pkg::*;

  logic                  valid;
  seq_t                  target;
  logic [1:0]            hdr_sel;
  logic [1:0][POS_W-1:0] pos;

  modport frame(output valid, output target, output hdr_sel, output pos);
  modport foe(input valid, input target, input hdr_sel, input pos);
endinterface
