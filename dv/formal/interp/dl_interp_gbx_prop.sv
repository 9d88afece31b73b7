// =============================================================================
// dl_interp_gbx_prop.sv : gearbox invariants for the proof
// =============================================================================

module dl_interp_gbx_prop
  import dl_pkg::*;
#(
    localparam int S         = SYMBOLS,
    localparam int DEPTH     = 4 * S,
    localparam int FILL_W    = $clog2(DEPTH + 1),
    localparam int OFF_W     = $clog2(S),
    localparam int SYM_CNT_W = $clog2(S + 3),
    localparam int CALC_W    = $clog2(DEPTH + 2 * S + 2) + 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 step,
    input logic [   FILL_W-1:0] fill,
    input logic [    OFF_W-1:0] off,
    input logic [          1:0] wslot,
    input logic [          1:0] rslot,
    input logic                 rel_next,
    input logic [   CALC_W-1:0] kept,
    input logic [   CALC_W-1:0] lost,
    input logic [   CALC_W-1:0] total,
    input logic [SYM_CNT_W-1:0] sym_count,
    input logic                 drop,
    input logic                 repeat_hit,
    input logic                 frame_done,
    input logic                 frame_reject,
    input logic                 frame_armed,
    input seq_t                 frame_block,
    input logic                 frame_hit,
    input logic                 eq_done,
    input logic                 eq_reject,
    input logic                 eq_armed,
    input seq_t                 eq_block,
    input logic                 eq_hit,
    input seq_t                 next_block,
    input seq_t                 start_seq,
    input logic                 held_lost,
    input logic                 lead_lost
);

  localparam int COUNT_W = 12;

  // ===========================================================================
  // Registered history
  // ===========================================================================
  logic [COUNT_W-1:0] balance;
  logic               frame_hit_q;
  logic               eq_hit_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      balance     <= '0;
      frame_hit_q <= 1'b0;
      eq_hit_q    <= 1'b0;
    end else begin
      balance <= balance + (step ? COUNT_W'(sym_count) : '0) + COUNT_W'(repeat_hit)
          - COUNT_W'(drop) - COUNT_W'(lost) - (rel_next ? COUNT_W'(S) : '0);
      frame_hit_q <= frame_hit;
      eq_hit_q <= eq_hit;
    end
  end

  function automatic logic near(input seq_t a, input seq_t b);
    seq_t diff;
    diff = a - b;
    return (diff == seq_t'(0)) || (diff == seq_t'(1)) || (diff == '1);
  endfunction

  // ===========================================================================
  // Invariants, one expression each
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      assert (fill <= FILL_W'(DEPTH));
      assert (balance == COUNT_W'(fill));
      assert (({wslot, off} - {rslot, {OFF_W{1'b0}}}) == (OFF_W + 2)'(fill));
      assert (!rel_next || fill >= FILL_W'(S));
      assert (!(step && lost != '0) || (CALC_W'(fill) + kept) == CALC_W'(DEPTH)
              + (rel_next ? CALC_W'(S) : '0));
      assert (!(step && lost != '0) || total[OFF_W-1:0] == '0);
      assert (!(frame_done && frame_reject));
      assert (!(eq_done && eq_reject));
      assert (!frame_done || frame_hit_q);
      assert (!eq_done || eq_hit_q);
      assert (!(frame_hit && eq_hit));
      assert (!frame_hit || frame_armed);
      assert (!eq_hit || eq_armed);
`ifndef FV_NO_SEQ
      assert (seq_t'(next_block - start_seq) <= seq_t'(2));
      assert (!(frame_armed && eq_armed) || !near(frame_block, eq_block));
      assert (!frame_armed || seq_ge(frame_block, next_block));
      assert (!eq_armed || seq_ge(eq_block, next_block));
`endif
      assert (!(drop && repeat_hit));
`ifndef FV_NO_PAIR
      assert (!held_lost && !lead_lost);
`endif
    end
  end

endmodule

bind dl_interp_gbx dl_interp_gbx_prop u_prop (.*);
