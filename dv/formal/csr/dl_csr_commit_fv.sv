// =============================================================================
// dl_csr_commit_fv.sv : shadow commit proof harness
// =============================================================================

module dl_csr_commit_fv
  import dl_pkg::*;
#(
    parameter int STAGE_LAG = 2,
    parameter int DEMAP_LAG = 5,
    parameter int FILL_MAX  = 4
) (
    input logic       clk,
    input logic       commit_write,
    input logic       dp_reset_next,
    input logic       we,
    input cfg_t       wdata,
    input logic       sym_step,
    input logic       form_step,
    input logic [1:0] start_cnt,
    input logic       sf_valid,
    input seq_t       sf_seq
);

  localparam int SYM_SHIFT = $clog2(SYMBOLS);
  localparam seq_t LEN_MAX = seq_t'((255 * 255 + HDR_LEN) >> SYM_SHIFT);

  // ===========================================================================
  // Resets
  // ===========================================================================
  // Only the first two cycles are in reset, so that the datapath registers
  // are reset once before the first access. Checks start one cycle later,
  // when the history registers are valid.
  logic [1:0] boot = '0;
  logic       rst_n;
  logic       past_valid;

  always @(posedge clk) if (boot != 2'd3) boot <= boot + 2'd1;

  assign rst_n      = boot >= 2'd2;
  assign past_valid = boot == 2'd3;

  logic dp_reset;
  logic dp_reset_d;
  logic dp_hold;
  logic dp_rst_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      dp_reset   <= 1'b0;
      dp_reset_d <= 1'b0;
    end else begin
      dp_reset   <= dp_reset_next;
      dp_reset_d <= dp_reset;
    end
    dp_rst_n <= rst_n && !dp_reset;
  end

  assign dp_hold = dp_reset || dp_reset_d;

  // ===========================================================================
  // Block streams
  // ===========================================================================
  // Released and started block counts restart with the datapath. The stage
  // sees the released block STAGE_LAG steps later and dl_demap DEMAP_LAG.
  seq_t next_rel;
  seq_t next_start;
  logic rel_valid;
  seq_t rel_seq;
  seq_t rel;
  seq_t stage_seq;
  seq_t demap_seq;
  seq_t fill;
  logic sym_go;
  logic form_go;

  assign sym_go    = sym_step && dp_rst_n;
  assign form_go   = form_step && dp_rst_n;
  assign rel_seq   = next_rel - seq_t'(1);
  assign rel       = rel_valid ? rel_seq : '0;
  assign stage_seq = rel_seq - seq_t'(STAGE_LAG);
  assign demap_seq = rel_seq - seq_t'(DEMAP_LAG);
  assign fill      = next_start - next_rel;

  always @(posedge clk) begin
    if (!dp_rst_n) begin
      next_rel   <= '0;
      next_start <= '0;
      rel_valid  <= 1'b0;
    end else begin
      if (sym_go) begin
        next_rel  <= next_rel + seq_t'(1);
        rel_valid <= 1'b1;
      end
      if (form_go) next_start <= next_start + seq_t'(start_cnt);
    end
  end

  // ===========================================================================
  // Design under proof
  // ===========================================================================
  logic hit;
  logic [31:0] value;
  cfg_t shadow;
  cfg_t unused_shadow;
  cfg_t reset_cfg;
  logic commit_req;
  cfg_t cfg;
  seq_t target;
  logic pend;
  logic smp_pend;
  logic waiting;
  seq_t commit_seq;
  logic commit_done;

  // Same gate as dl_csr: a commit is taken only when none is open
  assign commit_req = commit_write && !dp_reset && !dp_reset_next && !pend && !smp_pend && !waiting;

  // The shadow set is a free register here, so that one write may change
  // any number of fields. dl_csr_shadow still gives the reset values.
  dl_csr_shadow u_shadow (
      .clk      (clk),
      .rst_n    (rst_n),
      .addr     ('0),
      .we       (1'b0),
      .wdata    ('0),
      .strb     ('0),
      .hit      (hit),
      .value    (value),
      .shadow   (unused_shadow),
      .reset_cfg(reset_cfg)
  );

  always @(posedge clk) begin
    if (!rst_n) shadow <= reset_cfg;
    else if (we) shadow <= wdata;
  end

  dl_csr_commit u_commit (
      .clk        (clk),
      .rst_n      (rst_n),
      .reset_cfg  (reset_cfg),
      .shadow     (shadow),
      .commit_req (commit_req),
      .dp_hold    (dp_hold),
      .rel_seq    (rel),
      .sf_valid   (sf_valid),
      .sf_seq     (sf_seq),
      .demap_step (sym_go),
      .demap_seq  (demap_seq),
      .form_step  (form_go),
      .start_seq  (next_start),
      .start_cnt  (start_cnt),
      .cfg        (cfg),
      .target     (target),
      .pend       (pend),
      .smp_pend   (smp_pend),
      .waiting    (waiting),
      .commit_seq (commit_seq),
      .commit_done(commit_done)
  );

  dl_cfg_if cfg_if ();

  assign cfg_if.cfg      = cfg;
  assign cfg_if.target   = target;
  assign cfg_if.pend     = pend;
  assign cfg_if.smp_pend = smp_pend;

  cfg_t sym_active;
  logic sym_applied;
  cfg_t smp_active;
  logic smp_applied;

  dl_cfg_stage #(
      .SAMPLE(1'b0)
  ) u_sym_stage (
      .clk      (clk),
      .rst_n    (dp_rst_n),
      .step     (sym_go),
      .seq      (stage_seq),
      .start_cnt(2'd0),
      .cfg_if   (cfg_if),
      .active   (sym_active),
      .applied  (sym_applied)
  );

  dl_cfg_stage #(
      .SAMPLE(1'b1)
  ) u_smp_stage (
      .clk      (clk),
      .rst_n    (dp_rst_n),
      .step     (form_go),
      .seq      (next_start),
      .start_cnt(start_cnt),
      .cfg_if   (cfg_if),
      .active   (smp_active),
      .applied  (smp_applied)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  // The frame unit reports a superframe only from a running datapath, and
  // the elastic buffer holds at most FILL_MAX blocks.
  logic [1:0] quiet;

  always @(posedge clk) begin
    if (!dp_rst_n) quiet <= '0;
    else if (quiet != 2'd3) quiet <= quiet + 2'd1;
  end

  // APB gives at most one access phase in two cycles, and none in the first
  // cycle after reset, where pready is low
  logic access;
  logic access_q;

  assign access = we || commit_write || (dp_reset_next != dp_reset);

  always @(posedge clk) access_q <= !rst_n || access;

  always @(posedge clk) begin
    assume (!(access && access_q));
    assume (!(we && (commit_write || (dp_reset_next != dp_reset))));
    assume (!(we && waiting));
    assume (start_cnt <= 2'd2);
    assume (!sf_valid || (quiet == 2'd3));
    assume (!sym_go || (fill != '0));
    if (form_go) assume (seq_t'(fill - seq_t'(sym_go) + seq_t'(start_cnt)) <= seq_t'(FILL_MAX));
  end

  // ===========================================================================
  // Reference values
  // ===========================================================================
  seq_t base;
  logic sym_hit;
  logic smp_hit;

  assign base = rel + seq_t'(LEAD_K);
  assign sym_hit = sym_go && pend && (stage_seq == target);
  assign smp_hit = form_go && smp_pend && seq_in(next_start, start_cnt, target);

  // Superframe length of the committed set, taken through two registers as
  // in the design. A separate check shows the pilot fields were steady over
  // those cycles, so the length is that of the set before the commit.
  logic [15:0] pilot;
  logic [15:0] pilot_q;
  logic [15:0] pilot_qq;
  logic [15:0] pilot_qqq;
  logic [15:0] pilot_prod;
  seq_t        sf_len;

  assign pilot = {cfg.pilot_groups, cfg.pilot_period};

  always @(posedge clk) begin
    pilot_q    <= pilot;
    pilot_qq   <= pilot_q;
    pilot_qqq  <= pilot_qq;
    pilot_prod <= 16'(cfg.pilot_groups) * 16'(cfg.pilot_period);
    sf_len     <= seq_t'((17'(pilot_prod) + 17'(HDR_LEN)) >> SYM_SHIFT);
  end

  // ===========================================================================
  // Registered history
  // ===========================================================================
  cfg_t shadow_q;
  cfg_t cfg_q;
  cfg_t sym_active_q;
  cfg_t smp_active_q;
  seq_t target_q;
  seq_t base_q;
  seq_t sf_seq_q;
  seq_t sf_len_q;
  seq_t demap_seq_q;
  logic sf_valid_q;
  logic commit_req_q;
  logic waiting_q;
  logic pend_q;
  logic smp_pend_q;
  logic dp_hold_q;
  logic dp_rst_n_q;
  logic sym_go_q;
  logic sym_hit_q;
  logic smp_hit_q;
  logic sym_taken;
  logic smp_taken;

  always @(posedge clk) begin
    shadow_q     <= shadow;
    cfg_q        <= cfg;
    sym_active_q <= sym_active;
    smp_active_q <= smp_active;
    target_q     <= target;
    base_q       <= base;
    sf_seq_q     <= sf_seq;
    sf_len_q     <= sf_len;
    demap_seq_q  <= demap_seq;
    sf_valid_q   <= sf_valid;
    commit_req_q <= commit_req;
    waiting_q    <= waiting;
    pend_q       <= pend;
    smp_pend_q   <= smp_pend;
    dp_hold_q    <= dp_hold;
    dp_rst_n_q   <= dp_rst_n;
    sym_go_q     <= sym_go;
    sym_hit_q    <= sym_hit;
    smp_hit_q    <= smp_hit;
  end

  // Set when a stage takes the open commit, cleared by the next commit
  logic applied_now;

  assign applied_now = pend && !pend_q;

  always @(posedge clk) begin
    if (!rst_n || dp_hold) begin
      sym_taken <= 1'b0;
      smp_taken <= 1'b0;
    end else begin
      if (applied_now) begin
        sym_taken <= 1'b0;
        smp_taken <= 1'b0;
      end
      if (sym_applied) sym_taken <= 1'b1;
      if (smp_applied) smp_taken <= 1'b1;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  logic pend_fall;
  logic smp_pend_fall;
  logic dp_exit;

  assign pend_fall     = pend_q && !pend && !dp_hold_q;
  assign smp_pend_fall = smp_pend_q && !smp_pend && !dp_hold_q;
  assign dp_exit       = dp_rst_n && !dp_rst_n_q;

  // ---------------------------------------------------------------------------
  // Control group
  // ---------------------------------------------------------------------------
  localparam int CTRL_CHECKS = 15;

  logic [CTRL_CHECKS-1:0] ctrl_ok;

  // Each request applied exactly once
  assign ctrl_ok[0]  = !applied_now || ((commit_req_q || waiting_q) && !dp_hold_q);
  assign ctrl_ok[1]  = !(commit_req_q && !dp_hold_q) || applied_now || waiting;
  assign ctrl_ok[2]  = !(waiting_q && !dp_hold_q) || applied_now || waiting;
  assign ctrl_ok[3]  = !applied_now || !waiting;
  assign ctrl_ok[4]  = !waiting || waiting_q || commit_req_q;
  assign ctrl_ok[5]  = !waiting || (!pend && !smp_pend);
  assign ctrl_ok[6]  = !applied_now || (commit_seq == target);

  // Target without a superframe
  assign ctrl_ok[7]  = !applied_now || sf_valid_q || (target == base_q);

  // Pend flags
  assign ctrl_ok[8]  = !(pend_q && pend) || (target == target_q);
  assign ctrl_ok[9]  = !pend_fall || (sym_go_q && (demap_seq_q == target_q));
  assign ctrl_ok[10] = !smp_pend_fall || smp_hit_q;
  assign ctrl_ok[11] = !(smp_hit_q && !dp_hold_q) || !smp_pend;
  assign ctrl_ok[12] = !dp_hold_q || (!pend && !smp_pend && !waiting);

  // Sample stage, once and in time
  assign ctrl_ok[13] = !(smp_applied && smp_taken);
  assign ctrl_ok[14] = !smp_pend_fall || smp_applied;

  // The control group is proven on its own by pdr. The inductions of the
  // other groups take it as assumed, so that they need not restate it.
`ifdef FV_CTRL_ASSUMED
  always @(posedge clk) begin
    if (past_valid) ac_ctrl : assume (&ctrl_ok);
  end
`elsif FV_CTRL
  always @(posedge clk) begin
    if (past_valid) begin
      ap_apply_source : assert (ctrl_ok[0]);
      ap_request_kept : assert (ctrl_ok[1]);
      ap_wait_kept : assert (ctrl_ok[2]);
      ap_apply_closes : assert (ctrl_ok[3]);
      ap_wait_source : assert (ctrl_ok[4]);
      ap_wait_excl : assert (ctrl_ok[5]);
      ap_apply_seq : assert (ctrl_ok[6]);
      ap_target_free : assert (ctrl_ok[7]);
      ap_target_held : assert (ctrl_ok[8]);
      ap_pend_clear : assert (ctrl_ok[9]);
      ap_smp_clear : assert (ctrl_ok[10]);
      ap_smp_done : assert (ctrl_ok[11]);
      ap_hold_clear : assert (ctrl_ok[12]);
      ap_smp_once : assert (ctrl_ok[13]);
      ap_smp_before_end : assert (ctrl_ok[14]);
    end
  end
`endif

`ifdef FV_DATA
  always @(posedge clk) begin
    if (past_valid) begin
      // Atomic, from the shadow set of the apply cycle
      ap_apply_cfg : assert (!applied_now || (cfg == shadow_q));
      ap_cfg_stable : assert (applied_now || dp_hold_q || (cfg == cfg_q));

      // Datapath reset
      ap_hold_cfg : assert (!dp_hold_q || (cfg == shadow_q));
      ap_exit_cfg :
      assert (!dp_exit || ((cfg == shadow) && (sym_active == cfg) && (smp_active == cfg)));

      // Stages take the committed set only at a hit
      ap_sym_at_target : assert (!sym_applied || (sym_hit_q && (sym_active == cfg_q)));
      ap_sym_stable : assert (sym_applied || !dp_rst_n_q || (sym_active == sym_active_q));
      ap_sym_current : assert (!sym_taken || applied_now || (sym_active == cfg));
      ap_smp_at_target : assert (!smp_applied || (smp_hit_q && (smp_active == cfg_q)));
      ap_smp_stable : assert (smp_applied || !dp_rst_n_q || (smp_active == smp_active_q));
      ap_smp_current : assert (!smp_taken || applied_now || (smp_active == cfg));
    end
  end
`endif

`ifdef FV_SEQ
  always @(posedge clk) begin
    if (past_valid) begin
      // Target lead and first superframe start
      ap_target_lead : assert (!applied_now || seq_ge(target, base_q));
      ap_pilot_steady :
      assert (!(applied_now && sf_valid_q) || ((pilot_q == pilot_qq) && (pilot_qq == pilot_qqq)));
      ap_target_first : assert (!(applied_now && sf_valid_q) || !seq_ge(target - sf_len_q, base_q));

      // Pend and the symbol stage
      ap_pend_done :
      assert (!(pend_q && sym_go_q && (demap_seq_q == target_q) && !dp_hold_q) || !pend);
      ap_sym_once : assert (!(sym_applied && sym_taken));
      ap_sym_before_end : assert (!pend_fall || sym_taken);

      // Invariants that make the group inductive
      ap_fill : assert (fill <= seq_t'(FILL_MAX));
      ap_rel_start : assert (rel_valid || (next_rel == '0));
      ap_search_pair : assert (u_commit.prev == seq_t'(u_commit.cand - u_commit.step_len));
      ap_len_max : assert ((u_commit.step_len <= LEN_MAX) && (u_commit.sf_blocks <= LEN_MAX));
      ap_pend_ahead : assert (!pend || seq_ge(target, demap_seq));
      ap_stage_ahead :
      assert (!pend || applied_now || sym_taken || sym_applied || seq_ge(target, stage_seq));
      ap_stage_behind :
      assert (!pend || applied_now || !(sym_taken || sym_applied) || !seq_ge(target, stage_seq));
    end
  end
`endif

`ifdef FV_LATTICE
  // dl_frame reports a start at most one superframe and the pipeline depth
  // behind the released block. Without this bound the reported start could
  // run many superframes ahead in a few cycles, and the lattice, which does
  // not divide 2^16, would no longer be defined modulo 2^16. The target may
  // still lie on either side of the reported start, so both are tried.
  localparam int REACH_W = SEQ_W + 1;

  seq_t start_ahead;
  seq_t start_behind;

  assign start_ahead  = target - sf_seq_q;
  assign start_behind = sf_seq_q - target;

  always @(posedge clk) begin
    if (sf_valid) assume (REACH_W'(seq_t'(rel - sf_seq)) < REACH_W'(sf_len) + REACH_W'(REQ_DEPTH));
    if (past_valid) begin
      ap_target_start :
      assert (!(applied_now && sf_valid_q) || ((start_ahead % sf_len_q) == '0) ||
              ((start_behind % sf_len_q) == '0));
    end
  end
`endif

`ifdef FV_COVER
  always @(posedge clk) begin
    if (past_valid) begin
      cp_commit_free : cover (applied_now && !sf_valid_q);
      cp_commit_start : cover (applied_now && sf_valid_q && (target != base_q));
      cp_commit_waited : cover (applied_now && waiting_q);
      cp_reset_pending : cover (dp_hold && pend);
    end
  end
`endif

  // A commit that passes both stages and dl_demap lies about LEAD_K steps
  // deep, beyond the reach of cover. This check is expected to fail, and its
  // trace is the witness.
`ifdef FV_REACH
  always @(posedge clk) begin
    assume (!sf_valid && !we && !dp_reset_next);
    assume (form_step && (start_cnt == 2'd1));
    assume (sym_step == (fill != '0));
    if (past_valid) ap_no_landing : assert (!(pend_fall && sym_taken && smp_taken));
  end
`endif

endmodule
