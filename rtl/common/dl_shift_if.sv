// =============================================================================
// dl_shift_if.sv : symbol shift request to the gearbox
// =============================================================================

interface dl_shift_if;
  import dl_pkg::*;

  logic   req;
  seq_t   target;
  shift_e dir;
  logic   done;
  logic   reject;

  modport requester(output req, output target, output dir, input done, input reject);
  modport gbx(input req, input target, input dir, output done, output reject);
endinterface
