// =============================================================================
// dl_interp_req.sv : acceptance of the two symbol-shift request ports
// =============================================================================

module dl_interp_req
  import dl_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input seq_t       next_block,
    input logic [1:0] starts,

    // Requests
    input  logic   frame_req,
    input  seq_t   frame_target,
    input  shift_e frame_dir,
    output logic   frame_done,
    output logic   frame_reject,
    input  logic   eq_req,
    input  seq_t   eq_target,
    input  shift_e eq_dir,
    output logic   eq_done,
    output logic   eq_reject,

    // Accepted requests and their execution
    output logic   frame_armed,
    output seq_t   frame_block,
    output shift_e frame_shift,
    input  logic   frame_hit,
    output logic   eq_armed,
    output seq_t   eq_block,
    output shift_e eq_shift,
    input  logic   eq_hit
);

  seq_t first_free;
  logic frame_new;
  logic frame_ok;
  logic frame_take;
  logic frame_holds;
  seq_t frame_held;
  logic eq_new;
  logic eq_ok;
  logic eq_take;
  logic eq_bump;

  function automatic logic dir_valid(input shift_e dir);
    return (dir == SHIFT_DROP) || (dir == SHIFT_REPEAT);
  endfunction

  // Targets one apart could both start in one step
  function automatic logic near(input seq_t a, input seq_t b);
    seq_t diff;
    diff = a - b;
    return (diff == seq_t'(0)) || (diff == seq_t'(1)) || (diff == '1);
  endfunction

  // ===========================================================================
  // Acceptance
  // ===========================================================================
  assign first_free = next_block + seq_t'(starts) + seq_t'(1);

  assign frame_new = frame_req && !frame_armed && !frame_done && !frame_reject;
  assign frame_ok = dir_valid(frame_dir) && seq_ge(frame_target, first_free);
  assign frame_take = frame_new && frame_ok;

  assign frame_holds = frame_take || frame_armed;
  assign frame_held = frame_take ? frame_target : frame_block;

  assign eq_new = eq_req && !eq_armed && !eq_done && !eq_reject;
  assign eq_ok = dir_valid(
      eq_dir
  ) && seq_ge(
      eq_target, first_free
  ) && !(frame_holds && near(
      eq_target, frame_held
  ));
  assign eq_take = eq_new && eq_ok;

  // A frame request displaces a waiting equalizer request next to its block
  assign eq_bump = eq_armed && !eq_hit && frame_take && near(eq_block, frame_target);

  // ===========================================================================
  // Accepted requests
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_armed  <= 1'b0;
      frame_block  <= '0;
      frame_shift  <= SHIFT_NONE;
      frame_done   <= 1'b0;
      frame_reject <= 1'b0;
    end else begin
      frame_done   <= frame_hit;
      frame_reject <= frame_new && !frame_ok;
      if (frame_take) begin
        frame_armed <= 1'b1;
        frame_block <= frame_target;
        frame_shift <= frame_dir;
      end else if (frame_hit) begin
        frame_armed <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eq_armed  <= 1'b0;
      eq_block  <= '0;
      eq_shift  <= SHIFT_NONE;
      eq_done   <= 1'b0;
      eq_reject <= 1'b0;
    end else begin
      eq_done   <= eq_hit;
      eq_reject <= (eq_new && !eq_ok) || eq_bump;
      if (eq_take) begin
        eq_armed <= 1'b1;
        eq_block <= eq_target;
        eq_shift <= eq_dir;
      end else if (eq_hit || eq_bump) begin
        eq_armed <= 1'b0;
      end
    end
  end

endmodule
