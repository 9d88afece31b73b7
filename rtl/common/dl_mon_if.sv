// =============================================================================
// dl_mon_if.sv : monitor registers between dl_mon and dl_csr
// =============================================================================

interface dl_mon_if;
  import dl_pkg::*;

  // Monitor registers
  acq_e                  state;
  logic [    31:0]       status;
  logic [NV_W-1:0]       nv;
  logic                  nv_valid;
  logic [     1:0][31:0] sig;
  logic [     1:0][31:0] noise;
  logic [    15:0]       est_count;
  logic [    13:0][15:0] count;

  // Register actions
  logic [    31:0]       status_clear;
  logic [    31:0]       irq_mask;
  logic                  count_clear;

  // Events raised in dl_csr
  logic                  snap_done;
  logic                  load_done;
  logic                  snap_cancel;
  logic                  load_cancel;
  logic                  commit_done;

  // Gearbox start points for sample-domain requests
  logic                  form_step;
  seq_t                  start_seq;
  logic [     1:0]       start_cnt;

  modport mon(
      output state,
      output status,
      output nv,
      output nv_valid,
      output sig,
      output noise,
      output est_count,
      output count,
      input status_clear,
      input irq_mask,
      input count_clear,
      input snap_done,
      input load_done,
      input snap_cancel,
      input load_cancel,
      input commit_done,
      input form_step,
      input start_seq,
      input start_cnt
  );
  modport csr(
      input state,
      input status,
      input nv,
      input nv_valid,
      input sig,
      input noise,
      input est_count,
      input count,
      output status_clear,
      output irq_mask,
      output count_clear,
      output snap_done,
      output load_done,
      output snap_cancel,
      output load_cancel,
      output commit_done,
      output form_step,
      output start_seq,
      output start_cnt
  );
endinterface
