// =============================================================================
// dl_grad_sva.sv : assertions for dl_grad
// =============================================================================

module dl_grad_sva
  import dl_pkg::*;
#(
    localparam int ACC_BITS = 2 * 2 * MAX_TAPS * 2 * ACC_W
) (
    input logic clk,
    input logic rst_n,
    input logic step,
    input seq_t in_seq,
    input logic landing,
    input logic err_valid,
    input seq_t read_seq,
    input seq_t line_seq,
    input logic primed,
    input seq_t upd_seq,
    input logic upd_valid,
    input logic coef_load,
    input seq_t coef_tag,
    input logic req,
    input seq_t target,
    input shift_e dir,
    input logic done,
    input logic reject,
    input logic issue,
    input logic acc_en,
    input logic [ACC_BITS-1:0] acc,
    input logic snap_en,
    input taps_t snap_taps
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic error_seen;
  logic issued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_seen <= 1'b0;
      issued     <= 1'b0;
    end else begin
      if (step) error_seen <= err_valid;
      if (issue) issued <= 1'b1;
    end
  end

  // ===========================================================================
  // Update delay
  // ===========================================================================
  // The bank offered to dl_mimo is the one for the block on in
  a_tag_aligned :
  assert property (step && coef_load |-> coef_tag == in_seq);

  // The update of block n is formed in the step of block n + D - 1
  a_update_step :
  assert property (step && upd_valid |-> upd_seq + seq_t'(UPD_DELAY - 1) == in_seq);

  a_line_match :
  assert property (step && error_seen && primed |-> line_seq == read_seq);

  // ===========================================================================
  // Shift requests
  // ===========================================================================
  a_req_held :
  assert property (req && !done && !reject |=> req && $stable(target) && $stable(dir));

  a_one_outstanding :
  assert property (issue |-> !req);

  a_req_dir :
  assert property (req |-> dir == SHIFT_DROP || dir == SHIFT_REPEAT);

  a_landing_named :
  assert property (step && landing |-> issued && target == in_seq);

  // ===========================================================================
  // Gated banks
  // ===========================================================================
  a_acc_gated :
  assert property (!acc_en |=> $stable(acc));

  a_snap_gated :
  assert property (!snap_en |=> $stable(snap_taps));

endmodule

bind dl_grad dl_grad_sva u_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .step     (in.step),
    .in_seq   (in.sb.seq),
    .landing  (landing),
    .err_valid(err.valid),
    .read_seq (read_seq),
    .line_seq (line_seq),
    .primed   (u_sched.primed),
    .upd_seq  (upd_seq),
    .upd_valid(upd_valid),
    .coef_load(coef.load),
    .coef_tag (coef.tag),
    .req      (shift.req),
    .target   (shift.target),
    .dir      (shift.dir),
    .done     (shift.done),
    .reject   (shift.reject),
    .issue    (issue),
    .acc_en   (acc_en),
    .acc      (acc),
    .snap_en  (snap_en),
    .snap_taps(tap.snap_taps)
);
