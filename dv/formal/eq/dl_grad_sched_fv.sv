// =============================================================================
// dl_grad_sched_fv.sv : proof that each update lands at block n + D
// =============================================================================

module dl_grad_sched_fv
  import dl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic step,
    input logic err_valid,
    input logic read_ok
);

  // ===========================================================================
  // Block numbers of an aligned datapath
  // ===========================================================================
  logic first = 1'b1;
  seq_t in_seq;
  seq_t err_seq;

  always_ff @(posedge clk) first <= 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) in_seq <= '0;
    else if (step) in_seq <= in_seq + 1'b1;
  end

  // The error of block n reaches dl_grad D - LAT_GRAD steps after block n
  // reaches dl_mimo.
  assign err_seq = in_seq - seq_t'(UPD_DELAY - LAT_GRAD);

  // ===========================================================================
  // Schedule under proof
  // ===========================================================================
  seq_t read_seq;
  seq_t upd_seq;
  logic upd_valid;
  seq_t tag;
  logic tag_valid;

  dl_grad_sched u_sched (
      .clk      (clk),
      .rst_n    (rst_n),
      .step     (step),
      .err_seq  (err_seq),
      .err_valid(err_valid),
      .read_ok  (read_ok),
      .read_seq (read_seq),
      .upd_seq  (upd_seq),
      .upd_valid(upd_valid),
      .tag      (tag),
      .tag_valid(tag_valid)
  );

  // ===========================================================================
  // Last applied update and the dl_mimo bank rule
  // ===========================================================================
  logic last_valid;
  seq_t last_seq;
  logic mimo_load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
    end else if (step) begin
      last_valid <= upd_valid;
      last_seq   <= upd_seq;
    end
  end

  assign mimo_load = step && tag_valid && (tag == in_seq);

  always_comb begin
    if (first) assume (!rst_n);
  end

  // The offered bank is always the one for the block on in
  a_tag :
  assert property (@(posedge clk) !(rst_n && step && tag_valid) || tag == in_seq);

  // A bank that holds the update of block n is loaded for block n + D
  a_lands :
  assert property (@(posedge clk)
      !(rst_n && step && tag_valid && last_valid) || (mimo_load && seq_t'(last_seq + seq_t'(UPD_DELAY)) == in_seq));

  // Every applied update is followed by a bank that dl_mimo loads
  a_loaded :
  assert property (@(posedge clk)
      !(rst_n && step && upd_valid && since_filled()) || seq_t'(upd_seq + seq_t'(UPD_DELAY - 1)) == in_seq);

  function automatic logic since_filled();
    return u_sched.since_reset >= 8'(UPD_DELAY);
  endfunction

endmodule
