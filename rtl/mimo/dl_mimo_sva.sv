// =============================================================================
// dl_mimo_sva.sv : assertions for dl_mimo
// =============================================================================

module dl_mimo_sva
  import dl_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  step,
    input seq_t  in_seq,
    input seq_t  out_seq,
    input logic  bank_hit,
    input logic  bank_en,
    input logic  landing,
    input taps_t coef_taps,
    input taps_t active
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Block numbers seen on in, by step
  // ===========================================================================
  seq_t seen  [LAT_MIMO];
  int   count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= 0;
    end else if (step) begin
      seen[0] <= in_seq;
      for (int k = 1; k < LAT_MIMO; k++) seen[k] <= seen[k-1];
      if (count < LAT_MIMO) count <= count + 1;
    end
  end

  // ===========================================================================
  // Latency and bank loading
  // ===========================================================================
  a_latency :
  assert property (step && count == LAT_MIMO |-> out_seq == seen[LAT_MIMO-1]);

  a_bank_load :
  assert property (step && bank_hit && !landing |=> active == $past(coef_taps));

  a_bank_hold :
  assert property (step && !bank_hit && !landing |=> $stable(active));

  a_bank_quiet :
  assert property (!step |=> $stable(active));

  // The bank sits behind a clock gate and changes only with its enable
  a_bank_gated :
  assert property (!bank_en |=> $stable(active));

endmodule

bind dl_mimo dl_mimo_sva u_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .step     (in.step),
    .in_seq   (in.sb.seq),
    .out_seq  (out.sb.seq),
    .bank_hit (bank_hit),
    .bank_en  (bank_en),
    .landing  (landing),
    .coef_taps(coef.taps),
    .active   (active)
);
