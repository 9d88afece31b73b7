// =============================================================================
// dl_demap.sv : soft demapper, packer and output port
// =============================================================================

module dl_demap
  import dl_pkg::*;
#(
    localparam int S            = SYMBOLS,
    localparam int BEAT_W       = S * SLOT_W,
    localparam int LLR_STAGES   = 6,
    localparam int LEVELS       = $clog2(S),
    localparam int FIRST_LEVELS = (LEVELS + 1) / 2,
    localparam int GAP_W        = $clog2(S + 1)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          dp_rst_n,
           dl_frm_if.dst                  in,
           dl_cfg_if.unit                 cfg_if,
           dl_ctl_if.sym                  ctl,
           dl_stat_if.demap               stat,
    output logic                          m_axis_tvalid,
    input  logic                          m_axis_tready,
    output logic            [ BEAT_W-1:0] m_axis_tdata,
    output logic            [      S-1:0] m_axis_tkeep,
    output logic                          m_axis_tlast,
    output logic            [TUSER_W-1:0] m_axis_tuser
);

  typedef struct packed {
    logic usable;
    logic sf_start;
  } blk_flag_t;

  typedef logic [S-1:0][GAP_W-1:0] gap_blk_t;

  // ===========================================================================
  // Active configuration
  // ===========================================================================
  // Only the format is used here
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_t cfg_active;
  logic cfg_applied;
  /* verilator lint_on UNUSEDSIGNAL */

  // The new set is taken with the target block, so it applies from stage 1 on
  dl_cfg_stage #(
      .SAMPLE(1'b0)
  ) u_cfg (
      .clk      (clk),
      .rst_n    (dp_rst_n),
      .step     (in.step && in.sb.live),
      .seq      (in.sb.seq),
      .start_cnt(2'd0),
      .cfg_if   (cfg_if),
      .active   (cfg_active),
      .applied  (cfg_applied)
  );

  // ===========================================================================
  // Stage 1: input register
  // ===========================================================================
  sym_blk_t             r1;
  logic      [NV_W-1:0] nv1;
  logic      [   S-1:0] data1;
  blk_flag_t            flag1;

  // The block registers load on the step, so their clock is gated
  logic                 step_clk;

  dl_clkgate u_step_gate (
      .clk    (clk),
      .en     (in.step),
      .test_en(1'b0),
      .gclk   (step_clk)
  );

  // The gated build leaves the enable to the gate
  always_ff @(posedge step_clk) begin
    if (in.step || CLOCK_GATING) begin
      r1  <= in.r;
      nv1 <= ctl.nv;
      for (int l = 0; l < S; l++) data1[l] <= in.ksb[0][l].mark == MARK_DATA;
    end
  end

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      flag1 <= '0;
    end else if (in.step) begin
      flag1 <= '{usable: in.sb.live && in.valid && !in.abort && ctl.track, sf_start: in.sf_start};
    end
  end

  // ===========================================================================
  // Stages 2 to 7: LLRs, with marks and flags alongside
  // ===========================================================================
  logic      [       S-1:0][SLOT_W-1:0] pair7;
  logic      [LLR_STAGES:1][     S-1:0] data_line;
  gap_blk_t  [LLR_STAGES:1]             gap_line;
  blk_flag_t [LLR_STAGES:1]             flag_line;

  dl_demap_llr u_llr (
      .clk (clk),
      .step(in.step),
      .r   (r1),
      .fmt (cfg_active.fmt),
      .nv  (nv1),
      .slot(pair7)
  );

  // Gap counts by a parallel prefix over two stages
  function automatic gap_blk_t prefix(input gap_blk_t value, input int first_level,
                                      input int last_level);
    gap_blk_t result;
    gap_blk_t previous;
    result = value;
    for (int b = first_level; b < last_level; b++) begin
      previous = result;
      for (int l = 0; l < S; l++) begin
        if (l >= (1 << b)) result[l] = previous[l] + previous[l-(1<<b)];
      end
    end
    return result;
  endfunction

  gap_blk_t gap_start;

  always_comb begin
    for (int l = 0; l < S; l++) gap_start[l] = GAP_W'(!data1[l]);
  end

  always_ff @(posedge step_clk) begin
    if (in.step || CLOCK_GATING) begin
      data_line[1] <= data1;
      gap_line[1]  <= prefix(gap_start, 0, FIRST_LEVELS);
      gap_line[2]  <= prefix(gap_line[1], FIRST_LEVELS, LEVELS);
      for (int i = 2; i <= LLR_STAGES; i++) data_line[i] <= data_line[i-1];
      for (int i = 3; i <= LLR_STAGES; i++) gap_line[i] <= gap_line[i-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      flag_line <= '0;
    end else if (in.step) begin
      flag_line[1] <= flag1;
      for (int i = 2; i <= LLR_STAGES; i++) flag_line[i] <= flag_line[i-1];
    end
  end

  // ===========================================================================
  // Stages 8 to 12: packing
  // ===========================================================================
  logic               offer_valid;
  logic [ BEAT_W-1:0] offer_data;
  logic [      S-1:0] offer_keep;
  logic               offer_last;
  logic [TUSER_W-1:0] offer_user;

  dl_demap_pack u_pack (
      .clk        (clk),
      .rst_n      (dp_rst_n),
      .step       (in.step),
      .pair       (pair7),
      .data       (data_line[LLR_STAGES]),
      .gap        (gap_line[LLR_STAGES]),
      .usable     (flag_line[LLR_STAGES].usable),
      .sf_start   (flag_line[LLR_STAGES].sf_start),
      .offer_valid(offer_valid),
      .offer_data (offer_data),
      .offer_keep (offer_keep),
      .offer_last (offer_last),
      .offer_user (offer_user)
  );

  // ===========================================================================
  // Output FIFO and port
  // ===========================================================================
  dl_demap_fifo u_fifo (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_rst_n     (dp_rst_n),
      .offer_valid  (offer_valid),
      .offer_data   (offer_data),
      .offer_keep   (offer_keep),
      .offer_last   (offer_last),
      .offer_user   (offer_user),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .fifo_drop    (stat.fifo_drop)
  );

  assign stat.demap_step = in.step && in.sb.live;
  assign stat.demap_seq  = in.sb.seq;

endmodule
