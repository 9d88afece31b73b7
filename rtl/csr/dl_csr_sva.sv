// =============================================================================
// dl_csr_sva.sv : assertions for dl_csr
// =============================================================================

module dl_csr_sva
  import dl_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                psel,
    input logic                                penable,
    input logic                                pwrite,
    input logic  [PADDR_W-1:0]                 paddr,
    input logic  [       31:0]                 pwdata,
    input logic  [        3:0]                 pstrb,
    input logic                                pready,
    input logic                                pslverr,
    input logic                                dp_hold,
    input cfg_t                                shadow,
    input cfg_t                                cfg,
    input logic                                pend,
    input seq_t                                commit_target,
    input seq_t                                rel,
    input logic                                smp_pend,
    input logic                                waiting,
    input logic                                snap_pend,
    input logic                                load_pend,
    input seq_t                                snap_req_seq,
    input seq_t                                load_req_seq,
    input taps_t                               load_taps,
    input logic  [        1:0][PILOT_BITS-1:0] banks,
    input logic                                snap_done,
    input logic                                snap_cancel,
    input logic                                load_cancel,
    input logic  [       31:0]                 status_clear,
    input logic  [       31:0]                 status_clear_access,
    input logic                                count_clear,
    input logic                                count_clear_access,
    input logic                                access,
    input logic                                wr_ctrl,
    input logic                                commit_bit,
    input logic                                commit_go,
    input logic                                dp_reset,
    input logic                                dp_reset_next,
    input logic                                sf_valid,
    input logic                                demap_step,
    input seq_t                                demap_seq,
    input seq_t                                commit_seq
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // APB port
  // ===========================================================================
  // No transfer completes in reset or in the first cycle after it
  a_ready_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !pready);
  a_ready_after_reset :
  assert property ($rose(rst_n) |-> !pready);
  a_error_in_access :
  assert property (pslverr |-> psel && penable && pready);

  // The clears to dl_mon are decided in the setup phase and rely on this
  a_setup_held :
  assert property (psel && !access |=> psel && penable && $stable({pwrite, paddr, pwdata, pstrb}));
  a_status_clear :
  assert property (status_clear == status_clear_access);
  a_count_clear :
  assert property (count_clear == count_clear_access);

  // ===========================================================================
  // Commit
  // ===========================================================================
  // rst_n has no minimum length, so a check that looks back one cycle also
  // requires $past(rst_n). After a one-cycle reset the sampled history still
  // holds the values from before it.

  // The committed set changes only at a commit or under the datapath reset
  a_cfg_stable :
  assert property ($past(rst_n) && !$past(dp_hold) && !$rose(pend) |-> $stable(cfg));

  // Every commit lands at least LEAD_K blocks after the last released block
  a_target_lead :
  assert property ($past(
      rst_n
  ) && $rose(
      pend
  ) |-> seq_ge(
      commit_target, $past(rel) + seq_t'(LEAD_K)
  ));

  a_wait_excl :
  assert property (waiting |-> !pend && !smp_pend);
  a_hold_cfg :
  assert property ($past(rst_n) && $past(dp_hold) |-> cfg == $past(shadow));
  a_hold_clear :
  assert property (dp_hold |=> !pend && !smp_pend && !waiting);

  seq_t lead;
  logic demap_hit;

  assign lead      = rel + seq_t'(LEAD_K);
  assign demap_hit = demap_step && (demap_seq == commit_target);

  a_apply_shadow :
  assert property ($past(
      rst_n
  ) && $rose(
      pend
  ) |-> cfg == $past(
      shadow
  ) && commit_seq == commit_target);
  a_target_free :
  assert property ($past(
      rst_n
  ) && $rose(
      pend
  ) && !$past(
      sf_valid
  ) |-> commit_target == $past(
      lead
  ));
  a_target_held :
  assert property ($past(rst_n) && pend && $past(pend) |-> $stable(commit_target));
  a_commit_single :
  assert property (commit_go |-> !pend && !smp_pend && !waiting);
  a_wait_source :
  assert property ($past(rst_n) && $rose(waiting) |-> $past(commit_go));

  // pend clears exactly one cycle after the target block passes dl_demap
  a_pend_clear :
  assert property ($past(rst_n) && $fell(pend) && !$past(dp_hold) |-> $past(demap_hit));
  a_pend_done :
  assert property (pend && demap_hit && !dp_hold |=> !pend);

  // A second commit is refused and leaves the open one alone
  logic commit_busy;
  logic commit_open;

  assign commit_open = pend || smp_pend || waiting;
  assign commit_busy = access && pwrite && wr_ctrl && commit_bit && !dp_reset && !dp_reset_next &&
      commit_open;

  a_busy_error :
  assert property (commit_busy |-> pslverr && !commit_go);
  a_busy_cfg :
  assert property (commit_busy && !waiting && !dp_hold |=> $stable(cfg));
  a_busy_target :
  assert property (commit_busy && !waiting && !dp_hold |=> $stable(commit_target));

  // ===========================================================================
  // Tap requests
  // ===========================================================================
  a_snap_cancel :
  assert property (snap_cancel == (snap_pend && dp_hold));
  a_load_cancel :
  assert property (load_cancel == (load_pend && dp_hold));
  a_snap_held :
  assert property (snap_pend && !snap_done && !snap_cancel |=> snap_pend && $stable(snap_req_seq));
  a_load_stable :
  assert property ($past(rst_n) && load_pend && $past(load_pend) |-> $stable(load_taps));
  a_load_target :
  assert property ($past(rst_n) && load_pend && $past(load_pend) |-> $stable(load_req_seq));

  // ===========================================================================
  // Pilot banks
  // ===========================================================================
  // The bank in use never changes under an APB write
  a_active_bank :
  assert property ($past(
      rst_n
  ) && $stable(
      cfg.pilot_bank
  ) |-> $stable(
      cfg.pilot_bank ? banks[1] : banks[0]
  ));

endmodule

bind dl_csr dl_csr_sva u_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .psel               (psel),
    .penable            (penable),
    .pwrite             (pwrite),
    .paddr              (paddr),
    .pwdata             (pwdata),
    .pstrb              (pstrb),
    .pready             (pready),
    .pslverr            (pslverr),
    .dp_hold            (dp_hold),
    .shadow             (shadow),
    .cfg                (cfg),
    .pend               (pend),
    .commit_target      (commit_target),
    .rel                (rel),
    .smp_pend           (smp_pend),
    .waiting            (waiting),
    .snap_pend          (snap_pend),
    .load_pend          (load_pend),
    .snap_req_seq       (snap_req_seq),
    .load_req_seq       (load_req_seq),
    .load_taps          (load_taps),
    .banks              (banks),
    .snap_done          (snap_done),
    .snap_cancel        (snap_cancel),
    .load_cancel        (load_cancel),
    .status_clear       (status_clear),
    .status_clear_access((write_ok && (paddr == A_ERR_STATUS)) ? (pwdata & byte_mask) : '0),
    .count_clear        (count_clear),
    .count_clear_access (write_ok && wr_ctrl && pstrb[0] && pwdata[CTRL_CNT_CLEAR]),
    .access             (access),
    .wr_ctrl            (wr_ctrl),
    .commit_bit         (commit_bit),
    .commit_go          (commit_go),
    .dp_reset           (dp_reset),
    .dp_reset_next      (dp_reset_next),
    .sf_valid           (stat.sf_valid),
    .demap_step         (stat.demap_step),
    .demap_seq          (stat.demap_seq),
    .commit_seq         (commit_seq)
);
