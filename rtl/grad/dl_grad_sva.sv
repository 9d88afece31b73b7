// =============================================================================
// dl_grad_sva.sv : assertions for dl_grad
// =============================================================================

module dl_grad_sva
  import dl_pkg::*;
#(
    localparam int ACC_BITS  = 2 * 2 * MAX_TAPS * 2 * ACC_W,
    localparam int TAP_IDX_W = $clog2(MAX_TAPS + 1),
    localparam int ERR_OP_W  = 3 * ERR_W + 2,
    localparam int SMP_OP_W  = 3 * SMP_W + 1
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
    input taps_t snap_taps,
    input taps_t coef_taps,
    input logic sing_issue,
    input logic sing_due,
    input logic rebuild,
    input logic kick,
    input logic sing_event,
    input logic [TAP_IDX_W-1:0] sing_ref,
    input logic [MAX_TAPS-1:0] acc_used,
    input logic [SYMBOLS-1:0] lane_used,
    input logic err_step,
    input logic [SYMBOLS-1:0] lane_ref,
    input logic [MAX_TAPS-1:0] tap_used,
    input logic [1:0][SYMBOLS-1:0][ERR_OP_W-1:0] error_op,
    input logic [1:0][MAX_TAPS-1:0][SYMBOLS-1:0][SMP_OP_W-1:0] sample_op,
    input logic sing_eval_en,
    input logic [1:0][63:0] sing_eval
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

  // ===========================================================================
  // Singularity guard
  // ===========================================================================
  function automatic logic signed [TAP_W-1:0] flip(input logic signed [TAP_W-1:0] value);
    if (value == -(TAP_W'(1) <<< (TAP_W - 1))) return TAP_W'((1 << (TAP_W - 1)) - 1);
    return -value;
  endfunction

  // Y rows expected from the X rows of the same bank
  function automatic taps_t mirrored(input taps_t bank, input int centre,
                                     input logic [MAX_TAPS-1:0] window);
    taps_t result;
    result = bank;
    for (int m = 0; m < MAX_TAPS; m++) begin
      int source;
      source = 2 * centre - m;
      result[1][0][m] = '0;
      result[1][1][m] = '0;
      if (window[m] && source >= 0 && source < MAX_TAPS && window[source]) begin
        result[1][1][m].re = bank[0][0][source].re;
        result[1][1][m].im = flip(bank[0][0][source].im);
        result[1][0][m].re = flip(bank[0][1][source].re);
        result[1][0][m].im = bank[0][1][source].im;
      end
    end
    return result;
  endfunction

  a_sing_one_outstanding :
  assert property (sing_issue |-> !sing_due);

  a_sing_due_once :
  assert property (step && sing_due |=> !sing_due);

  logic                 rebuilt;
  logic [TAP_IDX_W-1:0] rebuilt_ref;
  logic [ MAX_TAPS-1:0] rebuilt_window;

  always_ff @(posedge clk) begin
    rebuilt        <= rst_n && step && rebuild;
    rebuilt_ref    <= sing_ref;
    rebuilt_window <= acc_used;
  end

  a_sing_mirror :
  assert property (rebuilt |-> coef_taps == mirrored(coef_taps, int'(rebuilt_ref), rebuilt_window));

  a_sing_event :
  assert property (step && rebuild |=> sing_event);

  a_sing_eval_gated :
  assert property (!sing_eval_en |=> $stable(sing_eval));

  a_sing_event_only :
  assert property (!(step && rebuild) |=> !sing_event);

  // A kick loads the accumulators and cancels a rebuild
  a_kick_loads :
  assert property (step && kick |-> acc_en);
  a_kick_no_rebuild :
  assert property (kick |-> !rebuild);

  // ===========================================================================
  // Pruned lanes and unused taps
  // ===========================================================================
  for (genvar n = 0; n < SYMBOLS; n++) begin : g_lane
    logic [2*ERR_OP_W+2*MAX_TAPS*SMP_OP_W-1:0] operands;
    logic [2*MAX_TAPS*SMP_OP_W-1:0] window_operands;

    always_comb begin
      operands = '0;
      window_operands = '0;
      for (int i = 0; i < 2; i++) operands[i*ERR_OP_W+:ERR_OP_W] = error_op[i][n];
      for (int j = 0; j < 2; j++) begin
        for (int m = 0; m < MAX_TAPS; m++) begin
          operands[2*ERR_OP_W+(j*MAX_TAPS+m)*SMP_OP_W+:SMP_OP_W] = sample_op[j][m][n];
          if (!tap_used[m]) begin
            window_operands[(j*MAX_TAPS+m)*SMP_OP_W+:SMP_OP_W] = sample_op[j][m][n];
          end
        end
      end
    end

    a_lane_isolated :
    assert property (!lane_used[n] |-> operands == '0);

    // Registered history rather than $stable, so the value compared is the
    // one of the previous edge whatever order the simulator settles in
    logic [$bits(operands)-1:0] operands_q;
    logic                       unused_q;

    always_ff @(posedge clk) begin
      operands_q <= operands;
      unused_q   <= rst_n && !lane_used[n];
    end

    a_lane_held :
    assert property (!lane_used[n] && unused_q |-> operands == operands_q);

    a_tap_isolated :
    assert property (window_operands == '0);
  end

  // The offset keeps the lane count of the table entry of N_samp
  logic lanes_set;

  always_ff @(posedge clk) begin
    if (!rst_n) lanes_set <= 1'b0;
    else if (err_step) lanes_set <= 1'b1;
  end

  a_lane_count :
  assert property (lanes_set |-> $countones(lane_used) == $countones(lane_ref));

endmodule

bind dl_grad dl_grad_sva u_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .step        (in.step),
    .in_seq      (in.sb.seq),
    .landing     (landing),
    .err_valid   (err.valid),
    .read_seq    (read_seq),
    .line_seq    (line_seq),
    .primed      (u_sched.primed),
    .upd_seq     (upd_seq),
    .upd_valid   (upd_valid),
    .coef_load   (coef.load),
    .coef_tag    (coef.tag),
    .req         (shift.req),
    .target      (shift.target),
    .dir         (shift.dir),
    .done        (shift.done),
    .reject      (shift.reject),
    .issue       (issue),
    .acc_en      (acc_en),
    .acc         (acc),
    .snap_en     (snap_en),
    .snap_taps   (tap.snap_taps),
    .coef_taps   (coef.taps),
    .sing_issue  (sing_issue),
    .sing_due    (sing_due),
    .rebuild     (rebuild),
    .kick        (kick),
    .sing_event  (stat.sing_event),
    .sing_ref    (sing_ref),
    .acc_used    (acc_used),
    .lane_used   (lane_used),
    .err_step    (err.step),
    .lane_ref    (lane_table[num_samp]),
    .tap_used    (tap_used),
    .error_op    (u_corr.error_op),
    .sample_op   (u_corr.sample_op),
    .sing_eval_en(u_sing.eval_en),
    .sing_eval   ({64'(u_sing.scaled_det), 64'(u_sing.scaled_power)})
);
