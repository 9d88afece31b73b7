// =============================================================================
// dl_interp_sva.sv : gearbox and elastic buffer checker
// =============================================================================

module dl_interp_sva
  import dl_pkg::*;
#(
    localparam int S         = SYMBOLS,
    localparam int DEPTH     = 4 * S,
    localparam int FILL_W    = $clog2(DEPTH + 1),
    localparam int OFF_W     = $clog2(S),
    localparam int SYM_CNT_W = $clog2(S + 3),
    localparam int CALC_W    = $clog2(DEPTH + 2 * S + 2) + 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   step,
    input logic   [   FILL_W-1:0] fill,
    input logic   [    OFF_W-1:0] off,
    input logic   [          1:0] wslot,
    input logic   [          1:0] rslot,
    input logic                   rel_next,
    input logic   [   CALC_W-1:0] kept,
    input logic   [   CALC_W-1:0] lost,
    input logic   [SYM_CNT_W-1:0] sym_count,
    input logic                   drop,
    input logic                   repeat_hit,
    input logic   [          1:0] starts,
    input logic                   frame_req,
    input seq_t                   frame_target,
    input shift_e                 frame_dir,
    input logic                   frame_done,
    input logic                   frame_reject,
    input logic                   frame_armed,
    input seq_t                   frame_block,
    input logic                   frame_hit,
    input logic                   eq_req,
    input seq_t                   eq_target,
    input shift_e                 eq_dir,
    input logic                   eq_done,
    input logic                   eq_reject,
    input logic                   eq_armed,
    input seq_t                   eq_block,
    input logic                   eq_hit,
    input logic                   held_lost,
    input logic                   lead_lost
);

  localparam int COUNT_W = 24;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Symbol accounting
  // ===========================================================================
  logic [COUNT_W-1:0] symbols_in;
  logic [COUNT_W-1:0] symbols_out;
  logic [COUNT_W-1:0] symbols_lost;
  logic [COUNT_W-1:0] symbols_repeated;
  logic [COUNT_W-1:0] symbols_dropped;
  logic [COUNT_W-1:0] balance;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      symbols_in       <= '0;
      symbols_out      <= '0;
      symbols_lost     <= '0;
      symbols_repeated <= '0;
      symbols_dropped  <= '0;
    end else begin
      if (step) symbols_in <= symbols_in + COUNT_W'(sym_count);
      if (rel_next) symbols_out <= symbols_out + COUNT_W'(S);
      symbols_lost     <= symbols_lost + COUNT_W'(lost);
      symbols_repeated <= symbols_repeated + COUNT_W'(repeat_hit);
      symbols_dropped  <= symbols_dropped + COUNT_W'(drop);
    end
  end

  assign balance = symbols_in + symbols_repeated - symbols_dropped - symbols_lost - symbols_out;

  a_balance :
  assert property (balance == COUNT_W'(fill));

  // ===========================================================================
  // Pointers and fill
  // ===========================================================================
  logic [OFF_W+1:0] write_pos;
  logic [OFF_W+1:0] read_pos;

  assign write_pos = {wslot, off};
  assign read_pos  = {rslot, {OFF_W{1'b0}}};

  a_fill_max :
  assert property (fill <= FILL_W'(DEPTH));

  a_pointers :
  assert property ((write_pos - read_pos) == (OFF_W + 2)'(fill));

  a_release_full :
  assert property (rel_next |-> fill >= FILL_W'(S));

  a_no_idle_full :
  assert property (fill >= FILL_W'(S) |-> rel_next);

  a_kept_fits :
  assert property (step |-> (CALC_W'(fill) + kept) <= CALC_W'(DEPTH) + (rel_next ? CALC_W'(S) : '0));

  a_lost_only_full :
  assert property (lost != '0 |-> (CALC_W'(fill) + kept) == CALC_W'(DEPTH) + (rel_next ? CALC_W'(S) : '0));

  a_starts :
  assert property (starts != 2'd3);

  // ===========================================================================
  // Shift requests
  // ===========================================================================
  function automatic logic near(input seq_t a, input seq_t b);
    seq_t diff;
    diff = a - b;
    return (diff == seq_t'(0)) || (diff == seq_t'(1)) || (diff == '1);
  endfunction

  a_frame_ack_one :
  assert property (!(frame_done && frame_reject));

  a_eq_ack_one :
  assert property (!(eq_done && eq_reject));

  a_frame_hit_armed :
  assert property (frame_hit |-> frame_armed);

  a_eq_hit_armed :
  assert property (eq_hit |-> eq_armed);

  a_one_hit :
  assert property (!(frame_hit && eq_hit));

  a_frame_done_after_hit :
  assert property ($past(rst_n) && frame_done |-> $past(frame_hit));

  a_eq_done_after_hit :
  assert property ($past(rst_n) && eq_done |-> $past(eq_hit));

  a_frame_pulse :
  assert property ((frame_done || frame_reject) |=> !(frame_done || frame_reject));

  a_eq_pulse :
  assert property ((eq_done || eq_reject) |=> !(eq_done || eq_reject));

  a_targets_apart :
  assert property ((frame_armed && eq_armed) |-> !near(frame_block, eq_block));

  a_shift_kind :
  assert property (!(drop && repeat_hit));

  // Requesters hold target and direction until the answer
  a_frame_stable :
  assert property (($past(
      rst_n
  ) && frame_req && $past(
      frame_req
  ) && !$past(
      frame_done || frame_reject
  )) |-> ($stable(
      frame_target
  ) && $stable(
      frame_dir
  )));

  a_eq_stable :
  assert property (($past(
      rst_n
  ) && eq_req && $past(
      eq_req
  ) && !$past(
      eq_done || eq_reject
  )) |-> ($stable(
      eq_target
  ) && $stable(
      eq_dir
  )));

  // ===========================================================================
  // Strobe contract
  // ===========================================================================
  a_no_held_lost :
  assert property (!held_lost);

  a_no_lead_lost :
  assert property (!lead_lost);

endmodule

bind dl_interp_gbx dl_interp_sva u_sva (.*);
