// =============================================================================
// dl_frame_ctl.sv : superframe lock controller and alignment requests
// =============================================================================

module dl_frame_ctl
  import dl_pkg::*;
#(
    localparam int S          = SYMBOLS,
    localparam int LANE_W     = (S > 1) ? $clog2(S) : 1,
    localparam int METRIC_W   = 7,
    localparam int HB         = HDR_LEN / S,
    localparam int DS         = 5,
    localparam int WAIT       = (16 + S - 1) / S,
    localparam int PAIR_HIST  = WAIT * S + S + 16,
    localparam int SHIFT_LEAD = LEAD_K + DS + 1,
    localparam int MAP_LEAD   = DS + LAT_FOE + 8,
    localparam int LB_MIN     = 96 / S,
    localparam int LEAD_X0    = HB - 1 + MAP_LEAD,
    localparam int NSUB       = LEAD_X0 / LB_MIN,
    localparam int DLY_W      = 5,
    localparam int LEN_W      = 16,
    localparam int CONF_W     = 16
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        step,
    input logic                                        live,
    input logic [       1:0][1:0][S-1:0][METRIC_W-1:0] metric,
    input seq_t                                        eval_seq,
    input logic                                        eval_slip,
    // Only the count modulo S matters for the realignment
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [SLIP_W-1:0]                           eval_slip_syms,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                        commit_hit,
    input logic [       7:0]                           commit_period,
    input logic [       7:0]                           commit_groups,
    input logic [       3:0]                           miss_limit_cfg,
    input logic [       6:0]                           hdr_thresh,
    input logic                                        frame_run,

    // Gearbox requests
    output logic   shift_req,
    output seq_t   shift_target,
    output shift_e shift_dir,
    input  logic   shift_done,
    input  logic   shift_reject,

    // Mapping
    output logic                  map_valid,
    output seq_t                  map_target,
    output logic [1:0]            map_hdr_sel,
    output logic [1:0][POS_W-1:0] map_pos,

    // Block flags of the evaluated block
    output logic             blk_valid,
    output logic             blk_sf_start,
    output logic             blk_abort,
    output logic             blk_swap,
    output logic             blk_ref,
    output logic [DLY_W-1:0] blk_delay,

    // Status
    output logic                     frame_lock,
    output logic                     hdr_seen,
    output logic                     hdr_miss,
    output logic                     frame_loss,
    output logic                     frame_swap,
    output logic signed [OFFS_W-1:0] frame_offset,
    output logic                     sf_valid,
    output seq_t                     sf_seq
);

  typedef enum logic [2:0] {
    ST_SEARCH  = 3'd0,
    ST_VERIFY  = 3'd1,
    ST_PAIR    = 3'd2,
    ST_SHIFT   = 3'd3,
    ST_CONFIRM = 3'd4,
    ST_TRACK   = 3'd5
  } state_e;

  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [POS_W-1:0] blk_cnt_t;

  // ===========================================================================
  // Superframe length and mapping position
  // ===========================================================================
  logic     [LEN_W-1:0] sf_len;
  blk_cnt_t             sf_blocks;
  logic     [LEN_W-1:0] commit_len_now;
  logic     [LEN_W-1:0] commit_len;
  blk_cnt_t             commit_blocks;
  blk_cnt_t             blocks_eval;
  logic                 relock;
  blk_cnt_t [   NSUB:0] lead_chain;

  // The committed length is formed ahead, because the commit is made many
  // blocks before its target reaches the evaluation.
  assign commit_len_now = LEN_W'(HDR_LEN) + LEN_W'(commit_groups) * LEN_W'(commit_period);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_len    <= commit_len_now;
      commit_blocks <= blk_cnt_t'(commit_len_now >> LANE_W);
    end else begin
      commit_len    <= commit_len_now;
      commit_blocks <= blk_cnt_t'(commit_len >> LANE_W);
    end
  end

  // The target block is evaluated with the committed length, and the length
  // of the last evaluated block is held from there.
  assign blocks_eval = commit_hit ? commit_blocks : sf_blocks;
  assign relock      = commit_hit && (commit_len != sf_len);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sf_len     <= commit_len_now;
      sf_blocks  <= blk_cnt_t'(commit_len_now >> LANE_W);
      lead_chain <= '0;
    end else begin
      if (step && live && commit_hit) begin
        sf_len    <= commit_len;
        sf_blocks <= commit_blocks;
      end
      lead_chain[0] <= blk_cnt_t'(LEAD_X0);
      for (int i = 1; i <= NSUB; i++) begin
        lead_chain[i] <= (lead_chain[i-1] >= sf_blocks) ? lead_chain[i-1] - sf_blocks :
            lead_chain[i-1];
      end
    end
  end

  // ===========================================================================
  // Detections of the evaluated block
  // ===========================================================================
  logic  [1:0][1:0][S-1:0] det;
  logic                    first0_any;
  lane_t                   first0_lane;
  logic                    first0_sel;

  always_comb begin
    for (int o = 0; o < 2; o++) begin
      for (int h = 0; h < 2; h++) begin
        for (int l = 0; l < S; l++) begin
          det[o][h][l] = metric[o][h][l] >= hdr_thresh;
        end
      end
    end

    first0_any  = 1'b0;
    first0_lane = '0;
    first0_sel  = 1'b0;
    for (int l = S - 1; l >= 0; l--) begin
      if (det[0][0][l] || det[0][1][l]) begin
        first0_any  = 1'b1;
        first0_lane = lane_t'(l);
        first0_sel  = !det[0][0][l];
      end
    end
  end

  // ===========================================================================
  // Output 1 detection history for the pair window
  // ===========================================================================
  logic [1:0][PAIR_HIST-1:0] pair_hist;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_hist <= '0;
    end else if (step && live) begin
      for (int h = 0; h < 2; h++) begin
        for (int i = 0; i < PAIR_HIST; i++) begin
          pair_hist[h][i] <= (i < S) ? det[1][h][S-1-i] : pair_hist[h][i-S];
        end
      end
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  state_e state_q, state_d;
  seq_t expect_q, expect_d;
  lane_t lane0_q, lane0_d;
  logic sel0_q, sel0_d;
  logic swap_q, swap_d;
  logic signed [OFFS_W-1:0] offset_q, offset_d;
  logic ref_q, ref_d;
  logic ref_sel_q, ref_sel_d;
  logic [DLY_W-1:0] delay_q, delay_d;
  logic [LANE_W:0] remain_q, remain_d;
  shift_e dir_q, dir_d;
  logic req_q, req_d;
  seq_t target_q, target_d;
  logic stale_q, stale_d;
  logic rejected_q, rejected_d;
  seq_t last_target_q, last_target_d;
  seq_t eval_seq_q, eval_seq_d;
  logic [CONF_W-1:0] confirm_q, confirm_d;
  blk_cnt_t sf_cnt_q, sf_cnt_d;
  logic [3:0] miss_q, miss_d;
  logic aligned_q, aligned_d;
  logic valid_q, valid_d;
  logic                  map_valid_d;
  seq_t                  map_target_d;
  logic [1:0]            map_sel_d;
  logic [1:0][POS_W-1:0] map_pos_d;
  seq_t                  sf_seq_d;
  logic seen_d, miss_pulse_d, loss_d;
  logic flag_valid_d, flag_start_d, flag_abort_d;

  // ===========================================================================
  // Pair window and request counts
  // ===========================================================================
  logic                     pair_found;
  logic signed [OFFS_W-1:0] pair_offset;

  always_comb begin
    pair_found  = 1'b0;
    pair_offset = '0;
    for (int k = 16; k >= -16; k--) begin
      if (pair_hist[!sel0_q][WAIT*S+S-1-int'(lane0_q)-k]) begin
        pair_found  = 1'b1;
        pair_offset = OFFS_W'(k);
      end
    end
  end

  function automatic logic [LANE_W:0] request_count(input lane_t start);
    return (int'(start) <= S / 2) ? (LANE_W + 1)'(start) : (LANE_W + 1)'(S - int'(start));
  endfunction

  function automatic shift_e request_dir(input lane_t start);
    return (int'(start) <= S / 2) ? SHIFT_DROP : SHIFT_REPEAT;
  endfunction

  lane_t              pair_start;
  lane_t              slip_start;
  logic               ref_hit;
  logic               pair_ref;
  blk_cnt_t           map_pos_ref;
  logic     [POS_W:0] map_pos_early;
  logic     [    3:0] miss_limit;

  always_comb begin
    pair_ref      = pair_offset > 0;
    pair_start    = lane0_q + (pair_ref ? lane_t'(pair_offset) : '0) + lane_t'(1);
    slip_start    = lane_t'(S) - lane_t'(eval_slip_syms);
    ref_hit       = det[ref_q][ref_sel_q][S-1];
    map_pos_ref   = blk_cnt_t'(lead_chain[NSUB] << LANE_W);
    map_pos_early = (POS_W + 1)'(map_pos_ref) + (POS_W + 1)'(delay_q);
    if (map_pos_early >= (POS_W + 1)'(sf_len)) begin
      map_pos_early = map_pos_early - (POS_W + 1)'(sf_len);
    end
    miss_limit = (miss_limit_cfg == '0) ? 4'd1 : miss_limit_cfg;
  end

  // ===========================================================================
  // Next state
  // ===========================================================================
  always_comb begin
    state_d       = state_q;
    expect_d      = expect_q;
    lane0_d       = lane0_q;
    sel0_d        = sel0_q;
    swap_d        = swap_q;
    offset_d      = offset_q;
    ref_d         = ref_q;
    ref_sel_d     = ref_sel_q;
    delay_d       = delay_q;
    remain_d      = remain_q;
    dir_d         = dir_q;
    req_d         = req_q;
    target_d      = target_q;
    stale_d       = stale_q;
    rejected_d    = rejected_q;
    last_target_d = last_target_q;
    eval_seq_d    = eval_seq_q;
    confirm_d     = confirm_q;
    sf_cnt_d      = sf_cnt_q;
    miss_d        = miss_q;
    aligned_d     = aligned_q;
    valid_d       = valid_q;
    map_valid_d   = map_valid;
    map_target_d  = map_target;
    map_sel_d     = map_hdr_sel;
    map_pos_d     = map_pos;
    sf_seq_d      = sf_seq;
    seen_d        = 1'b0;
    miss_pulse_d  = 1'b0;
    loss_d        = 1'b0;
    flag_valid_d  = blk_valid;
    flag_start_d  = blk_sf_start;
    flag_abort_d  = blk_abort;

    // Request completion
    if (req_q && (shift_done || shift_reject)) begin
      req_d   = 1'b0;
      stale_d = 1'b0;
      if (!stale_q) begin
        if (shift_done) begin
          remain_d      = remain_q - 1'b1;
          last_target_d = target_q;
        end else begin
          rejected_d = 1'b1;
        end
      end
    end

    // A void block after a reset is not evaluated and is never valid
    if (step && !live) begin
      flag_valid_d = 1'b0;
      flag_start_d = 1'b0;
      flag_abort_d = valid_q;
      valid_d      = 1'b0;
    end

    // Block evaluation
    if (step && live) begin
      eval_seq_d = eval_seq;

      // A new superframe length invalidates every position held
      if (!frame_run || relock) begin
        state_d = ST_SEARCH;
      end else if (eval_slip && state_q != ST_SEARCH) begin
        if (state_q == ST_TRACK) begin
          state_d       = ST_SHIFT;
          remain_d      = request_count(slip_start);
          dir_d         = request_dir(slip_start);
          rejected_d    = 1'b0;
          last_target_d = eval_seq;
        end else begin
          state_d = ST_SEARCH;
        end
      end else begin
        unique case (state_q)
          ST_SEARCH: begin
            if (first0_any) begin
              state_d  = ST_VERIFY;
              expect_d = eval_seq + seq_t'(blocks_eval);
              lane0_d  = first0_lane;
              sel0_d   = first0_sel;
            end
          end

          ST_VERIFY: begin
            if (eval_seq == expect_q) begin
              if (det[0][sel0_q][lane0_q]) begin
                state_d  = ST_PAIR;
                expect_d = eval_seq + seq_t'(WAIT + 1);
              end else if (first0_any) begin
                expect_d = eval_seq + seq_t'(blocks_eval);
                lane0_d  = first0_lane;
                sel0_d   = first0_sel;
              end else begin
                state_d = ST_SEARCH;
              end
            end
          end

          ST_PAIR: begin
            if (eval_seq == expect_q) begin
              if (pair_found) begin
                state_d       = ST_SHIFT;
                swap_d        = sel0_q;
                offset_d      = pair_offset;
                ref_d         = pair_ref;
                ref_sel_d     = pair_ref ? !sel0_q : sel0_q;
                delay_d       = DLY_W'(pair_offset < 0 ? -pair_offset : pair_offset);
                remain_d      = request_count(pair_start);
                dir_d         = request_dir(pair_start);
                rejected_d    = 1'b0;
                last_target_d = eval_seq;
              end else begin
                state_d = ST_SEARCH;
              end
            end
          end

          ST_SHIFT: begin
            if (rejected_d) begin
              state_d = ST_SEARCH;
            end else if (remain_d == '0 && !req_d && seq_ge(eval_seq, last_target_d)) begin
              state_d   = ST_CONFIRM;
              confirm_d = '0;
            end
          end

          ST_CONFIRM: begin
            if (ref_hit) begin
              state_d           = ST_TRACK;
              sf_cnt_d          = blk_cnt_t'(HB);
              miss_d            = '0;
              aligned_d         = 1'b0;
              seen_d            = 1'b1;
              map_valid_d       = 1'b1;
              map_target_d      = eval_seq + seq_t'(MAP_LEAD);
              map_sel_d         = {!sel0_q, sel0_q};
              map_pos_d[ref_q]  = map_pos_ref;
              map_pos_d[!ref_q] = POS_W'(map_pos_early);
              sf_seq_d          = eval_seq - seq_t'(HB - 1);
            end else if (confirm_q + 1'b1 >= CONF_W'({blocks_eval, 1'b0})) begin
              state_d = ST_SEARCH;
            end else begin
              confirm_d = confirm_q + 1'b1;
            end
          end

          ST_TRACK: begin
            sf_cnt_d = (sf_cnt_q + 1'b1 >= blocks_eval) ? '0 : sf_cnt_q + 1'b1;
            if (sf_cnt_q == '0) begin
              sf_seq_d = eval_seq;
              if (seq_ge(eval_seq, map_target + seq_t'(WAIT))) aligned_d = 1'b1;
            end
            if (sf_cnt_q == blk_cnt_t'(HB - 1)) begin
              if (ref_hit) begin
                seen_d = 1'b1;
                miss_d = '0;
              end else begin
                miss_pulse_d = 1'b1;
                miss_d       = miss_q + 1'b1;
                if (miss_q + 1'b1 >= miss_limit) begin
                  loss_d  = 1'b1;
                  state_d = ST_SEARCH;
                end
              end
            end
          end

          default: state_d = ST_SEARCH;
        endcase
      end

      // Leaving TRACK drops the mapping and the alignment
      if (state_d != ST_TRACK) begin
        map_valid_d = 1'b0;
        aligned_d   = 1'b0;
      end

      // A request held past SHIFT runs out and is then ignored
      if (state_q == ST_SHIFT && state_d != ST_SHIFT && req_d) stale_d = 1'b1;

      flag_valid_d = (state_d == ST_TRACK) && aligned_d;
      flag_start_d = flag_valid_d && (state_q == ST_TRACK) && (sf_cnt_q == '0);
      flag_abort_d = valid_q && !flag_valid_d;
      valid_d      = flag_valid_d;
    end

    // Request issue
    if (!req_q && state_d == ST_SHIFT && remain_d != '0 && !rejected_d) begin
      req_d    = 1'b1;
      target_d = eval_seq_d + seq_t'(SHIFT_LEAD);
    end
  end

  // ===========================================================================
  // State registers
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q       <= ST_SEARCH;
      expect_q      <= '0;
      lane0_q       <= '0;
      sel0_q        <= 1'b0;
      swap_q        <= 1'b0;
      offset_q      <= '0;
      ref_q         <= 1'b0;
      ref_sel_q     <= 1'b0;
      delay_q       <= '0;
      remain_q      <= '0;
      dir_q         <= SHIFT_NONE;
      req_q         <= 1'b0;
      target_q      <= '0;
      stale_q       <= 1'b0;
      rejected_q    <= 1'b0;
      last_target_q <= '0;
      eval_seq_q    <= '0;
      confirm_q     <= '0;
      sf_cnt_q      <= '0;
      miss_q        <= '0;
      aligned_q     <= 1'b0;
      valid_q       <= 1'b0;
      map_valid     <= 1'b0;
      map_target    <= '0;
      map_hdr_sel   <= 2'b10;
      map_pos       <= '0;
      sf_seq        <= '0;
      hdr_seen      <= 1'b0;
      hdr_miss      <= 1'b0;
      frame_loss    <= 1'b0;
      blk_valid     <= 1'b0;
      blk_sf_start  <= 1'b0;
      blk_abort     <= 1'b0;
    end else begin
      state_q       <= state_d;
      expect_q      <= expect_d;
      lane0_q       <= lane0_d;
      sel0_q        <= sel0_d;
      swap_q        <= swap_d;
      offset_q      <= offset_d;
      ref_q         <= ref_d;
      ref_sel_q     <= ref_sel_d;
      delay_q       <= delay_d;
      remain_q      <= remain_d;
      dir_q         <= dir_d;
      req_q         <= req_d;
      target_q      <= target_d;
      stale_q       <= stale_d;
      rejected_q    <= rejected_d;
      last_target_q <= last_target_d;
      eval_seq_q    <= eval_seq_d;
      confirm_q     <= confirm_d;
      sf_cnt_q      <= sf_cnt_d;
      miss_q        <= miss_d;
      aligned_q     <= aligned_d;
      valid_q       <= valid_d;
      map_valid     <= map_valid_d;
      map_target    <= map_target_d;
      map_hdr_sel   <= map_sel_d;
      map_pos       <= map_pos_d;
      sf_seq        <= sf_seq_d;
      hdr_seen      <= seen_d;
      hdr_miss      <= miss_pulse_d;
      frame_loss    <= loss_d;
      blk_valid     <= flag_valid_d;
      blk_sf_start  <= flag_start_d;
      blk_abort     <= flag_abort_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign shift_req    = req_q;
  assign shift_target = target_q;
  assign shift_dir    = dir_q;
  assign blk_swap     = swap_q;
  assign blk_ref      = ref_q;
  assign blk_delay    = delay_q;
  assign frame_lock   = state_q == ST_TRACK;
  assign sf_valid     = state_q == ST_TRACK;
  assign frame_swap   = swap_q;
  assign frame_offset = offset_q;

endmodule
