// =============================================================================
// dl_form_if.sv : gearbox block formation and release points
// =============================================================================

interface dl_form_if;
  import dl_pkg::*;

  logic       step;
  logic [1:0] start_cnt;
  seq_t       start_seq;
  seq_t       rel_seq;
  logic       rel_valid;

  modport gbx(input step, output start_cnt, output start_seq, output rel_seq, output rel_valid);
  modport smp(input step, input start_cnt, input start_seq);
  modport csr(input step, input start_cnt, input start_seq, input rel_seq, input rel_valid);
endinterface
