// =============================================================================
// dl_tap_if.sv : tap snapshot and tap load at a named block
// =============================================================================

interface dl_tap_if;
  import dl_pkg::*;

  logic  snap_req;
  seq_t  snap_target;
  logic  snap_done;
  seq_t  snap_seq;
  taps_t snap_taps;
  logic  load_req;
  seq_t  load_target;
  taps_t load_taps;
  logic  load_done;

  modport csr(
      output snap_req,
      output snap_target,
      input snap_done,
      input snap_seq,
      input snap_taps,
      output load_req,
      output load_target,
      output load_taps,
      input load_done
  );
  modport eq(
      input snap_req,
      input snap_target,
      output snap_done,
      output snap_seq,
      output snap_taps,
      input load_req,
      input load_target,
      input load_taps,
      output load_done
  );
endinterface
