// =============================================================================
// dl_demap_sva.sv : port, FIFO, framing and LLR sign checks
// =============================================================================

module dl_demap_sva
  import dl_pkg::*;
#(
    localparam int S      = SYMBOLS,
    localparam int BEAT_W = S * SLOT_W,
    localparam int LLRS   = SLOT_W / LLR_W,
    localparam int DEPTH  = 6
) (
    input logic clk,
    input logic rst_n,
    input logic step,

    // Demapper
    input sym_blk_t                     r,
    input fmt_e                         fmt,
    input logic     [S-1:0][SLOT_W-1:0] slot,

    // Port
    input logic               tvalid,
    input logic               tready,
    input logic [ BEAT_W-1:0] tdata,
    input logic [      S-1:0] tkeep,
    input logic               tlast,
    input logic [TUSER_W-1:0] tuser,

    // FIFO
    input logic [4:0] count,
    input logic       we,
    input logic       re,
    input logic       wr_open,

    // Packer offers
    input logic second_v,
    input logic beat0_v
);

  default clocking cb @(posedge clk);
  endclocking

  // ===========================================================================
  // Checks start after the first reset
  // ===========================================================================
  // A reset made by a register can read high in the first cycle, before any
  // reset was applied. The initial value holds the checks off until rst_n
  // has been seen low once.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  default disable iff (!rst_n || !reset_seen);

  // ===========================================================================
  // AXI4-Stream handshake
  // ===========================================================================
  a_hold :
  assert property (tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tkeep
  ) && $stable(
      tlast
  ) && $stable(
      tuser
  ));

  a_user_reserved :
  assert property (tvalid |-> !tuser[3]);

  a_abort_last :
  assert property (tvalid && tuser[2] |-> tlast);

  a_keep_full :
  assert property (tvalid && !tlast |-> &tkeep);

  // Kept slots hold 4, 8 or 12 non-zero LLRs from the low end, the rest zero
  logic slots_ok;

  function automatic logic slot_valid(input logic [SLOT_W-1:0] value);
    int used;
    used = 0;
    while (used < LLRS && value[used*LLR_W+:LLR_W] != '0) used++;
    if (used != 4 && used != 8 && used != 12) return 1'b0;
    return used == LLRS || (value >> (used * LLR_W)) == '0;
  endfunction

  always_comb begin
    slots_ok = 1'b1;
    for (int j = 0; j < S; j++) begin
      if (tkeep[j]) begin
        if (!slot_valid(tdata[j*SLOT_W+:SLOT_W])) slots_ok = 1'b0;
      end else if (tdata[j*SLOT_W+:SLOT_W] != '0) begin
        slots_ok = 1'b0;
      end
    end
  end

  a_slots :
  assert property (tvalid |-> slots_ok);

  // ===========================================================================
  // LLR signs against the hard decision
  // ===========================================================================
  typedef struct packed {
    logic [1:0]             width;
    logic [S-1:0][LLRS-1:0] bits;
  } expect_t;

  // Label bits of every slot position, the level taken by counting thresholds
  function automatic expect_t decide(input sym_blk_t value, input fmt_e format);
    expect_t                 result;
    int                      levels;
    logic        [      1:0] row;
    int                      index;
    int                      rail;
    logic signed [SYM_W-1:0] x;
    unique case (format)
      FMT_16QAM: begin
        levels = 4;
        row    = 2'd1;
        result.width = 2'd2;
      end
      FMT_64QAM: begin
        levels = 8;
        row    = 2'd2;
        result.width = 2'd3;
      end
      default: begin
        levels = 2;
        row    = 2'd0;
        result.width = 2'd1;
      end
    endcase
    result.bits = '0;
    for (int l = 0; l < S; l++) begin
      for (int c = 0; c < 4; c++) begin
        x     = c[0] ? value[c/2][l].im : value[c/2][l].re;
        index = 0;
        for (int k = 1; k < levels; k++) begin
          if (int'(x) >= GRID_THRESH[row][k]) index++;
        end
        rail = (levels - 1 - index) ^ ((levels - 1 - index) >> 1);
        for (int b = 0; b < int'(result.width); b++) begin
          result.bits[l][c*int'(result.width)+b] = rail[int'(result.width)-1-b];
        end
      end
    end
    return result;
  endfunction

  expect_t [DEPTH:1] expect_line;
  logic    [    2:0] filled;

  always_ff @(posedge clk) begin
    if (step) begin
      expect_line[1] <= decide(r, fmt);
      for (int i = 2; i <= DEPTH; i++) expect_line[i] <= expect_line[i-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) filled <= '0;
    else if (step && filled != 3'(DEPTH)) filled <= filled + 3'd1;
  end

  logic signs_ok;

  always_comb begin
    logic signed [LLR_W-1:0] llr;
    signs_ok = 1'b1;
    for (int l = 0; l < S; l++) begin
      for (int j = 0; j < LLRS; j++) begin
        llr = slot[l][j*LLR_W+:LLR_W];
        if (j < 4 * int'(expect_line[DEPTH].width)) begin
          if (llr == '0 || (llr < 0) != expect_line[DEPTH].bits[l][j]) signs_ok = 1'b0;
        end else if (llr != '0) begin
          signs_ok = 1'b0;
        end
      end
    end
  end

  a_llr_sign :
  assert property (filled == 3'(DEPTH) |-> signs_ok);

  // ===========================================================================
  // Superframe framing on the port
  // ===========================================================================
  logic port_open;

  always_ff @(posedge clk) begin
    if (!rst_n) port_open <= 1'b0;
    else if (tvalid && tready) port_open <= !tlast;
  end

  a_start_closed :
  assert property (tvalid && tuser[0] |-> !port_open);

  a_body_open :
  assert property (tvalid && !tuser[0] |-> port_open);

  // ===========================================================================
  // FIFO
  // ===========================================================================
  a_count_range :
  assert property (count <= 5'd16);

  a_no_overflow :
  assert property (count == 5'd16 |-> !we);

  a_no_underflow :
  assert property (count == 5'd0 |-> !re);

  a_reserve :
  assert property (wr_open |-> count <= 5'd15);

  // One beat offered per cycle
  a_offer_single :
  assert property (second_v |-> !(step && beat0_v));

endmodule

bind dl_demap dl_demap_sva u_demap_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .step    (in.step),
    .r       (u_llr.r),
    .fmt     (u_llr.fmt),
    .slot    (u_llr.slot),
    .tvalid  (m_axis_tvalid),
    .tready  (m_axis_tready),
    .tdata   (m_axis_tdata),
    .tkeep   (m_axis_tkeep),
    .tlast   (m_axis_tlast),
    .tuser   (m_axis_tuser),
    .count   (u_fifo.count),
    .we      (u_fifo.we),
    .re      (u_fifo.re),
    .wr_open (u_fifo.wr_open),
    .second_v(u_pack.second_v),
    .beat0_v (u_pack.beat0_v)
);
