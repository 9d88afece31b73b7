// =============================================================================
// dl_interp_gbx.sv : gearbox, elastic buffer and shift execution
// =============================================================================

module dl_interp_gbx
  import dl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic step,

    // Interpolants and the sideband of their input block
    input logic     [ CNT_W-1:0] itp_count,
    input logic                  itp_on_time,
    input itp_blk_t              itp_data,
    input logic                  cfg_mark,
    input logic     [GAIN_W-1:0] agc_gain,
    input logic     [LOCK_W-1:0] ted_lock,

    // Shift requests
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

    // Released blocks
    output logic     rel_next,
    output smp_blk_t out_data,
    output blk_sb_t  out_sb,

    // Formation and status
    output logic [       1:0] start_cnt,
    output seq_t              start_seq,
    output seq_t              rel_seq,
    output logic              rel_valid,
    output logic              eb_slip,
    output logic [SLIP_W-1:0] eb_slip_syms,
    output logic              shift_done
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int S = SYMBOLS;
  localparam int SLOTS = 4;
  localparam int DEPTH = SLOTS * S;
  localparam int IN_SYMS = S + 1;
  localparam int OUT_SYMS = S + 2;
  localparam int WINDOW = 2 * S + 2;
  localparam int OFF_W = $clog2(S);
  localparam int FILL_W = $clog2(DEPTH + 1);
  localparam int SYM_CNT_W = $clog2(S + 3);
  localparam int CALC_W = $clog2(DEPTH + WINDOW) + 1;

  typedef smp_t [1:0][1:0] symbol_t;
  typedef logic [CALC_W-1:0] calc_t;

  function automatic logic [SLIP_W-1:0] add_sat(input logic [SLIP_W-1:0] a, input calc_t b);
    logic [CALC_W+SLIP_W-1:0] sum;
    sum = (CALC_W + SLIP_W)'(a) + (CALC_W + SLIP_W)'(b);
    return (sum > (CALC_W + SLIP_W)'({SLIP_W{1'b1}})) ? '1 : SLIP_W'(sum);
  endfunction

  // ===========================================================================
  // Pairing
  // ===========================================================================
  symbol_t [  IN_SYMS-1:0] u;
  logic    [SYM_CNT_W-1:0] sym_count;
  logic                    first_new;
  logic                    step_new;
  // verilator lint_off UNUSEDSIGNAL
  // Contract flags for the bound checker only
  logic                    held_valid;
  logic                    held_lost;
  logic                    lead_lost;
  // verilator lint_on UNUSEDSIGNAL
  logic                    flag;
  logic    [   GAIN_W-1:0] step_agc;
  logic    [   LOCK_W-1:0] step_lock;

  dl_interp_pair u_pair (
      .clk        (clk),
      .rst_n      (rst_n),
      .step       (step),
      .itp_count  (itp_count),
      .itp_on_time(itp_on_time),
      .itp_data   (itp_data),
      .flag       (cfg_mark),
      .sym        (u),
      .sym_count  (sym_count),
      .first_new  (first_new),
      .step_new   (step_new),
      .held_valid (held_valid),
      .held_lost  (held_lost),
      .lead_lost  (lead_lost)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flag      <= 1'b0;
      step_agc  <= '0;
      step_lock <= '0;
    end else if (step) begin
      flag      <= cfg_mark;
      step_agc  <= agc_gain;
      step_lock <= ted_lock;
    end
  end

  // ===========================================================================
  // Gearbox state
  // ===========================================================================
  logic    [ OFF_W-1:0]        off;
  logic    [       1:0]        wslot;
  logic    [       1:0]        rslot;
  seq_t                        next_block;
  logic    [FILL_W-1:0]        fill;
  symbol_t                     last;
  logic                        last_new;
  logic                        mark_pending;
  blk_sb_t                     pending_sb;
  blk_sb_t [ SLOTS-1:0]        slot_sb;
  symbol_t [ SLOTS-1:0][S-1:0] buffer;

  // ===========================================================================
  // Shift requests
  // ===========================================================================
  logic                        frame_armed;
  seq_t                        frame_block;
  shift_e                      frame_shift;
  logic                        frame_hit;
  logic                        eq_armed;
  seq_t                        eq_block;
  shift_e                      eq_shift;
  logic                        eq_hit;
  logic    [       1:0]        starts;

  dl_interp_req u_req (
      .clk         (clk),
      .rst_n       (rst_n),
      .next_block  (next_block),
      .starts      (starts),
      .frame_req   (frame_req),
      .frame_target(frame_target),
      .frame_dir   (frame_dir),
      .frame_done  (frame_done),
      .frame_reject(frame_reject),
      .eq_req      (eq_req),
      .eq_target   (eq_target),
      .eq_dir      (eq_dir),
      .eq_done     (eq_done),
      .eq_reject   (eq_reject),
      .frame_armed (frame_armed),
      .frame_block (frame_block),
      .frame_shift (frame_shift),
      .frame_hit   (frame_hit),
      .eq_armed    (eq_armed),
      .eq_block    (eq_block),
      .eq_shift    (eq_shift),
      .eq_hit      (eq_hit)
  );

  // ===========================================================================
  // Write plan
  // ===========================================================================
  calc_t   n;
  calc_t   need;
  calc_t   space;
  calc_t   width;
  calc_t   kept;
  calc_t   lost;
  calc_t   total;
  logic    rel;
  seq_t    frame_ahead;
  seq_t    eq_ahead;
  calc_t   frame_idx;
  calc_t   eq_idx;
  logic    hit;
  logic    hit_eq;
  logic    hit_far;
  calc_t   idx;
  shift_e  hit_dir;
  logic    drop;
  logic    repeat_hit;
  symbol_t repeat_sym;
  symbol_t dropped_sym;
  symbol_t [OUT_SYMS-1:0] v;

  assign rel = (fill >= FILL_W'(S));
  assign rel_next = rel;
  assign n = calc_t'(sym_count);

  always_comb begin
    need = (off == '0) ? '0 : calc_t'(S) - calc_t'(off);
    space = calc_t'(DEPTH) - calc_t'(fill) + (rel ? calc_t'(S) : '0);

    frame_ahead = frame_block - next_block;
    eq_ahead = eq_block - next_block;
    frame_idx = need + ((frame_ahead == seq_t'(1)) ? calc_t'(S) : '0);
    eq_idx = need + ((eq_ahead == seq_t'(1)) ? calc_t'(S) : '0);

    frame_hit = step && frame_armed && (frame_ahead <= seq_t'(1))
        && (frame_idx < n) && (frame_idx < space);
    eq_hit = step && eq_armed && (eq_ahead <= seq_t'(1))
        && (eq_idx < n) && (eq_idx < space) && !frame_hit;

    hit = frame_hit || eq_hit;
    hit_eq = eq_hit;
    hit_far = frame_hit ? (frame_ahead == seq_t'(1)) : (eq_ahead == seq_t'(1));
    idx = frame_hit ? frame_idx : eq_idx;
    hit_dir = frame_hit ? frame_shift : eq_shift;
    drop = hit && (hit_dir == SHIFT_DROP);
    repeat_hit = hit && (hit_dir == SHIFT_REPEAT);
  end

  // Shifted symbol list
  always_comb begin
    repeat_sym  = last;
    dropped_sym = '0;
    for (int i = 0; i < IN_SYMS; i++) begin
      if (calc_t'(i + 1) == idx) repeat_sym = u[i];
      if (calc_t'(i) == idx) dropped_sym = u[i];
    end

    for (int i = 0; i < OUT_SYMS; i++) begin
      symbol_t here, next, prev;
      here = (i < IN_SYMS) ? u[i] : '0;
      next = (i + 1 < IN_SYMS) ? u[i+1] : '0;
      prev = (i >= 1) ? u[i-1] : '0;
      if (drop && calc_t'(i) >= idx) v[i] = next;
      else if (repeat_hit && calc_t'(i) == idx) v[i] = repeat_sym;
      else if (repeat_hit && calc_t'(i) > idx) v[i] = prev;
      else v[i] = here;
    end
  end

  always_comb begin
    width = n - calc_t'(drop) + calc_t'(repeat_hit);
    if (!step) kept = '0;
    else if (width < space) kept = width;
    else kept = space;
    lost   = step ? width - kept : '0;
    total  = calc_t'(off) + kept;
    starts = 2'(kept > need) + 2'(kept > need + calc_t'(S));
  end

  // ===========================================================================
  // Buffer write
  // ===========================================================================
  symbol_t [WINDOW-1:0] rotated;

  always_comb begin
    symbol_t [WINDOW-1:0] stage;
    for (int e = 0; e < WINDOW; e++) stage[e] = (e < OUT_SYMS) ? v[e] : '0;
    for (int b = 0; b < OFF_W; b++) begin
      for (int e = WINDOW - 1; e >= 0; e--) begin
        if (off[b]) stage[e] = (e >= (1 << b)) ? stage[e-(1<<b)] : '0;
      end
    end
    rotated = stage;
  end

  // A step spans at most three slots, counted from the one being formed.
  // Each slot has its own gate, open when the step writes symbols and the
  // slot is one of the three, and the lane compares still pick the symbols.
  for (genvar q = 0; q < SLOTS; q++) begin : g_slot
    logic            slot_en;
    logic            slot_clk;
    symbol_t [S-1:0] slot_data;

    assign slot_en = (calc_t'(off) < total) && (2'(q) - wslot != 2'd3);

    dl_clkgate u_slot_gate (
        .clk    (clk),
        .en     (slot_en),
        .test_en(1'b0),
        .gclk   (slot_clk)
    );

    always_ff @(posedge slot_clk) begin
      for (int k = 0; k < 3; k++) begin
        for (int i = 0; i < S; i++) begin
          if (2'(q) - wslot == 2'(k) && k * S + i < WINDOW
              && calc_t'(k * S + i) >= calc_t'(off) && calc_t'(k * S + i) < total) begin
            slot_data[i] <= rotated[(k*S+i<WINDOW)?k*S+i : 0];
          end
        end
      end
    end

    assign buffer[q] = slot_data;
  end

  // ===========================================================================
  // Settings mark
  // ===========================================================================
  logic first_start_new;
  logic second_start_new;
  logic last_kept_new;
  logic mark_first;
  logic mark_second;

  // Only u[0] can come from an earlier step, and a repeat brings in last
  function automatic logic source_new(input calc_t i, input calc_t at, input logic is_drop,
                                      input logic is_repeat, input logic zero_new,
                                      input logic now_new, input logic last_now);
    calc_t source;
    if (is_repeat && i == at) begin
      if (at == '0) return last_now;
      return (at == calc_t'(1)) ? zero_new : now_new;
    end
    if (is_drop && i >= at) source = i + calc_t'(1);
    else if (is_repeat && i > at) source = i - calc_t'(1);
    else source = i;
    return (source == '0) ? zero_new : now_new;
  endfunction

  always_comb begin
    first_start_new =
        source_new(need, idx, drop, repeat_hit, first_new, step_new, last_new && step_new);
    second_start_new = source_new(need + calc_t'(S), idx, drop, repeat_hit, first_new, step_new,
                                  last_new && step_new);
    last_kept_new = source_new(kept - calc_t'(1), idx, drop, repeat_hit, first_new, step_new,
                               last_new && step_new);
    mark_first = mark_pending && (starts != 2'd0) && first_start_new;
    mark_second = mark_pending && !mark_first && (starts == 2'd2) && second_start_new;
  end

  // ===========================================================================
  // Sideband of started blocks
  // ===========================================================================
  logic    [1:0] first_slot;
  logic    [OFF_W-1:0] off_next;
  blk_sb_t first_sb;
  blk_sb_t second_sb;
  blk_sb_t pending_next;
  symbol_t shift_dropped;

  assign first_slot = (off == '0) ? wslot : wslot + 2'd1;
  assign off_next   = total[OFF_W-1:0];

  always_comb begin
    shift_dropped = drop ? dropped_sym : '0;

    first_sb = pending_sb;
    first_sb.live = 1'b1;
    first_sb.seq = next_block;
    first_sb.smp_cfg = mark_first;
    first_sb.agc_gain = step_agc;
    first_sb.ted_lock = step_lock;
    if (hit && !hit_far) begin
      first_sb.shift = hit_dir;
      first_sb.shift_taps = hit_eq;
      first_sb.dropped = shift_dropped;
    end

    second_sb = '0;
    second_sb.live = 1'b1;
    second_sb.seq = next_block + seq_t'(1);
    second_sb.smp_cfg = mark_second;
    second_sb.agc_gain = step_agc;
    second_sb.ted_lock = step_lock;
    if (hit && hit_far) begin
      second_sb.shift = hit_dir;
      second_sb.shift_taps = hit_eq;
      second_sb.dropped = shift_dropped;
    end

    // Block T waits for its first symbol after a drop at the end of the step
    pending_next = (starts != 2'd0) ? blk_sb_t'('0) : pending_sb;
    if (hit && (starts <= 2'(hit_far))) begin
      pending_next.shift = hit_dir;
      pending_next.shift_taps = hit_eq;
      pending_next.dropped = shift_dropped;
    end

    // A write that loses symbols leaves the buffer exactly full, so the write
    // position sits on a block boundary and the slip belongs to the next block.
    if (lost != '0) begin
      pending_next.slip = 1'b1;
      pending_next.slip_syms = add_sat(pending_next.slip_syms, lost);
    end
  end

  // ===========================================================================
  // State update
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      off          <= '0;
      wslot        <= '0;
      rslot        <= '0;
      next_block   <= '0;
      fill         <= '0;
      last         <= '0;
      last_new     <= 1'b0;
      mark_pending <= 1'b0;
      pending_sb   <= '0;
      slot_sb      <= '0;
      start_cnt    <= '0;
      start_seq    <= '0;
    end else begin
      fill  <= fill + FILL_W'(kept) - (rel ? FILL_W'(S) : '0);
      rslot <= rslot + 2'(rel);
      if (step) begin
        off        <= off_next;
        wslot      <= wslot + 2'(total >> OFF_W);
        next_block <= next_block + seq_t'(starts);
        pending_sb <= pending_next;
        start_cnt  <= starts;
        start_seq  <= next_block;
        if (kept != '0) begin
          last     <= v[kept-calc_t'(1)];
          last_new <= last_kept_new;
        end else begin
          last_new <= last_new && step_new;
        end
        if (flag) mark_pending <= 1'b1;
        else if (mark_first || mark_second) mark_pending <= 1'b0;
        if (starts != 2'd0) slot_sb[first_slot] <= first_sb;
        if (starts == 2'd2) slot_sb[first_slot+2'd1] <= second_sb;
      end
    end
  end

  // ===========================================================================
  // Release
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (rel) begin
      for (int j = 0; j < S; j++) begin
        for (int pol = 0; pol < 2; pol++) begin
          out_data[pol][2*j]   <= buffer[rslot][j][pol][0];
          out_data[pol][2*j+1] <= buffer[rslot][j][pol][1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_sb    <= '0;
      rel_seq   <= '0;
      rel_valid <= 1'b0;
    end else if (rel) begin
      out_sb    <= slot_sb[rslot];
      rel_seq   <= slot_sb[rslot].seq;
      rel_valid <= 1'b1;
    end
  end

  // ===========================================================================
  // Status
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eb_slip      <= 1'b0;
      eb_slip_syms <= '0;
      shift_done   <= 1'b0;
    end else begin
      eb_slip      <= (lost != '0);
      eb_slip_syms <= add_sat('0, lost);
      shift_done   <= hit;
    end
  end

endmodule
