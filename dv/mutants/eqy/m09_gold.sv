// =============================================================================
// m09_gold.sv : accumulator clip of dl_ingress_iq, gold side of mutant M09
// =============================================================================

module m09_clip
  import dl_ingress_pkg::*;
(
    input  logic signed [  IQ_ERR_W:0] value,
    output logic signed [IQ_ACC_W-1:0] result
);

  typedef logic signed [IQ_ERR_W:0] acc_sum_t;
  typedef logic signed [IQ_ACC_W-1:0] iq_acc_t;

  localparam acc_sum_t ACC_MAX = acc_sum_t'(2 ** (IQ_ACC_W - 1) - 1);
  localparam acc_sum_t ACC_MIN = -acc_sum_t'(2 ** (IQ_ACC_W - 1));

  function automatic iq_acc_t sat_acc(input acc_sum_t value);
    if (value > ACC_MAX) return iq_acc_t'(ACC_MAX);
    if (value < ACC_MIN) return iq_acc_t'(ACC_MIN);
    return iq_acc_t'(value);
  endfunction

  assign result = sat_acc(value);

endmodule
