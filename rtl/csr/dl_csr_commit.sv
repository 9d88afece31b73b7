// =============================================================================
// dl_csr_commit.sv : shadow commit, target search and pend flags
// =============================================================================

module dl_csr_commit
  import dl_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  cfg_t       reset_cfg,
    input  cfg_t       shadow,
    input  logic       commit_req,
    input  logic       dp_hold,
    input  seq_t       rel_seq,
    input  logic       sf_valid,
    input  seq_t       sf_seq,
    input  logic       demap_step,
    input  seq_t       demap_seq,
    input  logic       form_step,
    input  seq_t       start_seq,
    input  logic [1:0] start_cnt,
    output cfg_t       cfg,
    output seq_t       target,
    output logic       pend,
    output logic       smp_pend,
    output logic       waiting,
    output seq_t       commit_seq,
    output logic       commit_done,
    output logic       busy_next
);

  localparam int SYM_SHIFT = $clog2(SYMBOLS);
  localparam int PROD_W = 16;
  localparam int LEN_W = PROD_W + 1;

  // ===========================================================================
  // Superframe length in blocks
  // ===========================================================================
  logic [PROD_W-1:0] pilot_syms;
  seq_t              sf_blocks;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pilot_syms <= '0;
      sf_blocks  <= '0;
    end else begin
      logic [LEN_W-1:0] sf_syms;
      pilot_syms <= cfg.pilot_groups * cfg.pilot_period;
      sf_syms = LEN_W'(pilot_syms) + LEN_W'(HDR_LEN);
      sf_blocks <= seq_t'(sf_syms >> SYM_SHIFT);
    end
  end

  // ===========================================================================
  // Target search
  // ===========================================================================
  // The candidate and the start before it are kept less LEAD_K, so that each
  // test against base = rel_seq + LEAD_K is a single subtract from rel_seq.
  seq_t cand;
  seq_t prev;
  seq_t step_len;
  seq_t last_sf;
  seq_t next_sf;
  logic sf_valid_q;
  logic seeded;
  logic reseed;
  logic cand_ge;
  logic prev_ge;
  logic settled;
  seq_t base;

  assign base = rel_seq + seq_t'(LEAD_K);
  assign cand_ge = seq_ge(cand, rel_seq);
  assign prev_ge = seq_ge(prev, rel_seq);
  assign reseed  = sf_valid && (!sf_valid_q || (sf_blocks != step_len) ||
                               ((sf_seq != last_sf) && (sf_seq != next_sf)));
  assign settled = sf_valid && seeded && !reseed && cand_ge && !prev_ge;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand       <= '0;
      prev       <= '0;
      step_len   <= '0;
      last_sf    <= '0;
      next_sf    <= '0;
      sf_valid_q <= 1'b0;
      seeded     <= 1'b0;
    end else begin
      sf_valid_q <= sf_valid;
      last_sf    <= sf_seq;
      next_sf    <= sf_seq + sf_blocks;
      if (!sf_valid) begin
        seeded <= 1'b0;
      end else if (reseed) begin
        seeded   <= 1'b1;
        step_len <= sf_blocks;
        cand     <= sf_seq - seq_t'(LEAD_K);
        prev     <= sf_seq - seq_t'(LEAD_K) - sf_blocks;
      end else if (!cand_ge) begin
        prev <= cand;
        cand <= cand + step_len;
      end else if (prev_ge) begin
        cand <= prev;
        prev <= prev - step_len;
      end
    end
  end

  // ===========================================================================
  // Commit and pend flags
  // ===========================================================================
  logic apply;
  seq_t apply_target;
  logic demap_hit;
  logic smp_hit;

  // A commit that finds the search settled is applied in its own access cycle
  assign apply        = (commit_req || waiting) && !dp_hold && (!sf_valid || settled);
  assign apply_target = sf_valid ? cand + seq_t'(LEAD_K) : base;
  assign demap_hit    = demap_step && (demap_seq == target);
  assign smp_hit      = form_step && seq_in(start_seq, start_cnt, target);
  assign commit_done  = pend && demap_hit && !dp_hold;

  // The committed set loads only in a hold or on a commit, so its clock is gated
  logic cfg_en;
  logic cfg_clk;

  assign cfg_en = dp_hold || apply;

  dl_clkgate u_cfg_gate (
      .clk    (clk),
      .en     (cfg_en || !rst_n),
      .test_en(1'b0),
      .gclk   (cfg_clk)
  );

  // The gated build leaves the enable to the gate
  always_ff @(posedge cfg_clk) begin
    if (!rst_n) cfg <= reset_cfg;
    else if (cfg_en || CLOCK_GATING) cfg <= shadow;
  end

  logic pend_next;
  logic smp_pend_next;
  logic waiting_next;

  always_comb begin
    pend_next     = pend;
    smp_pend_next = smp_pend;
    waiting_next  = waiting;
    if (dp_hold) begin
      pend_next     = 1'b0;
      smp_pend_next = 1'b0;
      waiting_next  = 1'b0;
    end else if (apply) begin
      pend_next     = 1'b1;
      smp_pend_next = 1'b1;
      waiting_next  = 1'b0;
    end else begin
      if (commit_req) waiting_next = 1'b1;
      if (demap_hit) pend_next = 1'b0;
      if (smp_hit) smp_pend_next = 1'b0;
    end
  end

  // The flags of the next cycle let dl_csr decide a CTRL write in its setup phase
  assign busy_next = pend_next || smp_pend_next || waiting_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      target     <= '0;
      pend       <= 1'b0;
      smp_pend   <= 1'b0;
      waiting    <= 1'b0;
      commit_seq <= '0;
    end else begin
      pend     <= pend_next;
      smp_pend <= smp_pend_next;
      waiting  <= waiting_next;
      if (apply) begin
        target     <= apply_target;
        commit_seq <= apply_target;
      end
    end
  end

endmodule
