// =============================================================================
// dl_demap_sva.sv : output port, FIFO and framing checks
// =============================================================================

module dl_demap_sva
  import dl_pkg::*;
#(
    localparam int S      = SYMBOLS,
    localparam int BEAT_W = S * SLOT_W,
    localparam int PAIR_W = 4 * LLR_W
) (
    input logic clk,
    input logic rst_n,
    input logic step,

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

  // Kept slots hold four non-zero LLRs, empty bits are zero
  logic slots_ok;

  always_comb begin
    slots_ok = 1'b1;
    for (int j = 0; j < S; j++) begin
      if (tkeep[j]) begin
        for (int c = 0; c < 4; c++) begin
          if (tdata[j*SLOT_W+c*LLR_W+:LLR_W] == '0) slots_ok = 1'b0;
        end
        if (tdata[j*SLOT_W+PAIR_W+:SLOT_W-PAIR_W] != '0) slots_ok = 1'b0;
      end else if (tdata[j*SLOT_W+:SLOT_W] != '0) begin
        slots_ok = 1'b0;
      end
    end
  end

  a_slots :
  assert property (tvalid |-> slots_ok);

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
