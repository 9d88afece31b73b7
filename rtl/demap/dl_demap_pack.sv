// =============================================================================
// dl_demap_pack.sv : pilot removal and beat packing
// =============================================================================

module dl_demap_pack
  import dl_pkg::*;
#(
    localparam int S      = SYMBOLS,
    localparam int LANE_W = (S > 1) ? $clog2(S) : 1,
    localparam int LEVELS = $clog2(S),
    localparam int FIRST  = (LEVELS + 1) / 2,
    localparam int PAIR_W = SLOT_W,
    localparam int FILL_W = LANE_W + 2,
    localparam int GAP_W  = $clog2(S + 1),
    localparam int BEAT_W = S * SLOT_W
) (
    input logic clk,
    input logic rst_n,
    input logic step,

    // Block in the last LLR stage
    input logic [S-1:0][PAIR_W-1:0] pair,
    input logic [S-1:0]             data,
    input logic [S-1:0][ GAP_W-1:0] gap,
    input logic                     usable,
    input logic                     sf_start,

    // Beats offered to the FIFO writer, one per cycle
    output logic               offer_valid,
    output logic [ BEAT_W-1:0] offer_data,
    output logic [      S-1:0] offer_keep,
    output logic               offer_last,
    output logic [TUSER_W-1:0] offer_user
);

  typedef struct packed {
    logic              full;
    logic [PAIR_W-1:0] value;
  } slot_t;

  typedef struct packed {
    logic              full;
    logic [LANE_W-1:0] move;
    logic [PAIR_W-1:0] value;
  } item_t;

  typedef struct packed {
    logic [BEAT_W-1:0]  data;
    logic [S-1:0]       keep;
    logic               last;
    logic [TUSER_W-1:0] user;
  } beat_t;

  // ===========================================================================
  // Stage 8: shift amounts and first compaction levels
  // ===========================================================================
  item_t [S-1:0] items;
  item_t [S-1:0] comp8;
  item_t [S-1:0] comp9;
  logic [FILL_W-1:0] count_in;
  logic [FILL_W-1:0] count8;
  logic [FILL_W-1:0] count9;
  logic usable8, usable9, start8, start9;

  // A data lane's inclusive gap count is the number of gaps before it
  always_comb begin
    for (int l = 0; l < S; l++) begin
      items[l].full  = data[l];
      items[l].move  = LANE_W'(gap[l]);
      items[l].value = pair[l];
    end
    count_in = FILL_W'(S) - FILL_W'(gap[S-1]);
  end

  // Moving left by the bits of the gap count, lowest bit first, never makes two
  // items meet, because an item's gap count is at most its lane.
  function automatic item_t [S-1:0] compact(input item_t [S-1:0] value, input int first_level,
                                            input int last_level);
    item_t [S-1:0] result;
    result = value;
    for (int b = first_level; b < last_level; b++) begin
      item_t [S-1:0] moved;
      moved = '0;
      for (int l = 0; l < S; l++) begin
        if (result[l].full && result[l].move[b]) begin
          if (l >= (1 << b)) moved[l-(1<<b)] = result[l];
        end else if (result[l].full) begin
          moved[l] = result[l];
        end
      end
      result = moved;
    end
    return result;
  endfunction

  // The pipeline registers load on the step, so their clock is gated
  logic step_clk;

  dl_clkgate u_step_gate (
      .clk    (clk),
      .en     (step),
      .test_en(1'b0),
      .gclk   (step_clk)
  );

  // The gated build leaves the enable to the gate
  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      comp8 <= compact(items, 0, FIRST);
      comp9 <= compact(comp8, FIRST, LEVELS);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count8  <= '0;
      count9  <= '0;
      usable8 <= 1'b0;
      usable9 <= 1'b0;
      start8  <= 1'b0;
      start9  <= 1'b0;
    end else if (step) begin
      count8  <= count_in;
      count9  <= count8;
      usable8 <= usable;
      usable9 <= usable8;
      start8  <= sf_start;
      start9  <= start8;
    end
  end

  // ===========================================================================
  // Stage 10: packer decision and first rotation levels
  // ===========================================================================
  logic               open_q;
  logic               first_q;
  logic               disc_q;
  logic [ LANE_W-1:0] fill_q;

  logic               take;
  logic               close;
  logic               close_abort;
  logic [ FILL_W-1:0] total;
  logic               beat0_go;
  logic               beat1_go;
  logic               open_d;
  logic               first_d;
  logic               disc_d;
  logic [TUSER_W-1:0] user0;
  logic [TUSER_W-1:0] user1;
  logic               next_opens;

  assign next_opens = usable8 && start8;

  always_comb begin
    take        = 1'b0;
    close       = 1'b0;
    close_abort = 1'b0;
    open_d      = open_q;
    first_d     = first_q;
    disc_d      = disc_q;

    if (open_q) begin
      if (!usable9) begin
        close       = 1'b1;
        close_abort = 1'b1;
        open_d      = 1'b0;
      end else begin
        take   = 1'b1;
        close  = next_opens;
        open_d = !next_opens;
      end
    end else if (usable9 && start9) begin
      take    = 1'b1;
      close   = next_opens;
      open_d  = !next_opens;
      first_d = 1'b1;
    end

    total    = FILL_W'(fill_q) + (take ? count9 : '0);
    beat0_go = close || (total >= FILL_W'(S));
    beat1_go = close && (total > FILL_W'(S));

    user0 = '0;
    user1 = '0;
    if (beat0_go && first_d) begin
      user0[0] = 1'b1;
      user0[1] = disc_q;
      first_d  = 1'b0;
      disc_d   = 1'b0;
    end
    if (close_abort) begin
      disc_d = 1'b1;
      if (beat1_go) user1[2] = 1'b1;
      else user0[2] = 1'b1;
    end
  end

  logic [   2*S-1:0][PAIR_W:0] rot10;
  logic [LANE_W-1:0]           fill10;
  logic [FILL_W-1:0]           total10;
  logic close10, beat0_10, beat1_10;
  logic [TUSER_W-1:0] user0_10, user1_10;

  function automatic logic [2*S-1:0][PAIR_W:0] rotate(input logic [2*S-1:0][PAIR_W:0] value,
                                                      input logic [LANE_W-1:0] amount,
                                                      input int first_level, input int last_level);
    logic [2*S-1:0][PAIR_W:0] result;
    result = value;
    for (int b = first_level; b < last_level; b++) begin
      if (amount[b]) result = result << ((1 << b) * (PAIR_W + 1));
    end
    return result;
  endfunction

  logic [2*S-1:0][PAIR_W:0] block_slots;
  logic [2*S-1:0][PAIR_W:0] rot_first;

  always_comb begin
    block_slots = '0;
    for (int l = 0; l < S; l++) begin
      block_slots[l] = {comp9[l].full && take, comp9[l].value};
    end
    rot_first = rotate(block_slots, fill_q, 0, FIRST);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q   <= 1'b0;
      first_q  <= 1'b0;
      disc_q   <= 1'b1;
      fill_q   <= '0;
      fill10   <= '0;
      total10  <= '0;
      close10  <= 1'b0;
      beat0_10 <= 1'b0;
      beat1_10 <= 1'b0;
      user0_10 <= '0;
      user1_10 <= '0;
    end else if (step) begin
      open_q   <= open_d;
      first_q  <= first_d;
      disc_q   <= disc_d;
      fill_q   <= close ? '0 : LANE_W'(total);
      fill10   <= fill_q;
      total10  <= total;
      close10  <= close;
      beat0_10 <= beat0_go;
      beat1_10 <= beat1_go;
      user0_10 <= user0;
      user1_10 <= user1;
    end
  end

  // The slot flags of the rotation stages are reset, because a close before
  // the first full beat after a datapath reset would send stale pairs.
  logic rot_clk;

  dl_clkgate u_rot_gate (
      .clk    (clk),
      .en     (step || !rst_n),
      .test_en(1'b0),
      .gclk   (rot_clk)
  );

  always_ff @(posedge rot_clk) begin
    if (!rst_n) begin
      for (int j = 0; j < 2 * S; j++) rot10[j][PAIR_W] <= 1'b0;
    end else if (step || CLOCK_GATING) begin
      rot10 <= rot_first;
    end
  end

  // ===========================================================================
  // Stage 11: remaining rotation levels
  // ===========================================================================
  logic [2*S-1:0][PAIR_W:0] rot11;
  logic [2*S-1:0][PAIR_W:0] rot_second;

  assign rot_second = rotate(rot10, fill10, FIRST, LEVELS);
  logic [FILL_W-1:0] total11;
  logic close11, beat0_11, beat1_11;
  logic [TUSER_W-1:0] user0_11, user1_11;

  always_ff @(posedge rot_clk) begin
    if (!rst_n) begin
      for (int j = 0; j < 2 * S; j++) rot11[j][PAIR_W] <= 1'b0;
    end else if (step || CLOCK_GATING) begin
      rot11 <= rot_second;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      total11  <= '0;
      close11  <= 1'b0;
      beat0_11 <= 1'b0;
      beat1_11 <= 1'b0;
      user0_11 <= '0;
      user1_11 <= '0;
    end else if (step) begin
      total11  <= total10;
      close11  <= close10;
      beat0_11 <= beat0_10;
      beat1_11 <= beat1_10;
      user0_11 <= user0_10;
      user1_11 <= user1_10;
    end
  end

  // ===========================================================================
  // Stage 12: merge with held pairs, form beats
  // ===========================================================================
  slot_t [  S-1:0] held;
  slot_t [2*S-1:0] merged;
  beat_t           beat0_q;
  beat_t           beat1_q;
  logic            beat0_v;
  logic            beat1_v;

  function automatic beat_t make_beat(input slot_t [S-1:0] slots, input logic last,
                                      input logic [TUSER_W-1:0] user);
    beat_t beat;
    beat.data = '0;
    for (int j = 0; j < S; j++) begin
      beat.keep[j] = slots[j].full;
      if (slots[j].full) beat.data[j*SLOT_W+:PAIR_W] = slots[j].value;
    end
    beat.last = last;
    beat.user = user;
    return beat;
  endfunction

  always_comb begin
    for (int j = 0; j < 2 * S; j++) begin
      merged[j] = '{full: rot11[j][PAIR_W], value: rot11[j][PAIR_W-1:0]};
      if (j < S && !rot11[j][PAIR_W]) merged[j] = held[j];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held    <= '0;
      beat0_v <= 1'b0;
      beat1_v <= 1'b0;
    end else if (step) begin
      beat0_v <= beat0_11;
      beat1_v <= beat1_11;
      if (close11) held <= '0;
      else if (total11 >= FILL_W'(S)) held <= merged[2*S-1:S];
      else held <= merged[S-1:0];
    end
  end

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      beat0_q <= make_beat(merged[S-1:0], close11 && !beat1_11, user0_11);
      beat1_q <= make_beat(merged[2*S-1:S], 1'b1, user1_11);
    end
  end

  // ===========================================================================
  // Offer, the second beat of a step one cycle later
  // ===========================================================================
  beat_t second_q;
  logic  second_v;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_v <= 1'b0;
    end else begin
      second_v <= step && beat1_v;
      if (step && beat1_v) second_q <= beat1_q;
    end
  end

  always_comb begin
    beat_t chosen;
    chosen      = second_v ? second_q : beat0_q;
    offer_valid = second_v || (step && beat0_v);
    offer_data  = chosen.data;
    offer_keep  = chosen.keep;
    offer_last  = chosen.last;
    offer_user  = chosen.user;
  end

endmodule
