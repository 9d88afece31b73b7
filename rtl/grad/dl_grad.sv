// =============================================================================
// dl_grad.sv : pruned gradient, tap accumulators and bank control
// =============================================================================

module dl_grad
  import dl_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          dl_blk_if.dst         in,
          dl_err_if.dst         err,
          dl_coef_if.grad       coef,
          dl_shift_if.requester shift,
          dl_tap_if.eq          tap,
          dl_cfg_if.unit        cfg_if,
          dl_ctl_if.sym         ctl,
          dl_stat_if.grad       stat
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int CENTRE = MAX_TAPS / 2;
  localparam int WIN = LANES + MAX_TAPS - 2;
  localparam int TAP_IDX_W = $clog2(MAX_TAPS + 1);
  localparam int SAMP_W = $clog2(SYMBOLS + 1);
  localparam int DL_DEPTH = 2 ** $clog2(UPD_DELAY - LAT_GRAD + 1);
  localparam int DL_AW = $clog2(DL_DEPTH);
  localparam int DL_W = SEQ_W + 2 * WIN * $bits(smp_t);
  localparam int NORM_W = 10;
  localparam int TAP_LSB = 14;
  localparam int TAPS_MIN = 8;
  localparam int SAMP_MIN = 4;
  localparam int MU_MIN = 8;
  localparam int MU_MAX = 16;
  localparam int TREE_LAT = tree_latency(SYMBOLS);
  localparam int NORM_CFG = TREE_LAT;
  localparam int SCALE_CFG = TREE_LAT + 1;
  localparam int ACC_CFG = TREE_LAT + 2;

  if (TREE_LAT + 5 != LAT_GRAD) begin : g_latency_check
    $error("dl_grad pipeline does not match LAT_GRAD");
  end

  // Settings of one update, taken with its block
  typedef struct packed {
    logic [TAP_IDX_W-1:0] num_taps;
    logic [NORM_W-1:0]    norm;
    logic [4:0]           mu_shift;
    logic                 leak_en;
    logic [4:0]           leak_shift;
    logic                 freeze;
    logic                 centroid_en;
    logic [15:0]          centroid_thresh;
    logic [7:0]           centroid_persist;
    logic                 sing_en;
    logic [7:0]           sing_thresh;
  } upd_cfg_t;

  // ===========================================================================
  // Configuration
  // ===========================================================================
  // Only the equalizer fields of the set are used here
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_t                     cfg_active;
  logic                     cfg_applied;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [TAP_IDX_W-1:0] num_taps;
  logic     [   SAMP_W-1:0] num_samp;
  logic     [          4:0] mu_shift;
  logic     [ MAX_TAPS-1:0] tap_used;
  logic     [  SYMBOLS-1:0] lane_used;
  upd_cfg_t                 cfg_now;

  dl_cfg_stage #(
      .SAMPLE(1'b0)
  ) u_cfg (
      .clk      (clk),
      .rst_n    (rst_n),
      .step     (err.step),
      .seq      (err.seq),
      .start_cnt(2'd0),
      .cfg_if   (cfg_if),
      .active   (cfg_active),
      .applied  (cfg_applied)
  );

  function automatic logic [SAMP_W-1:0] samp_clamped(input logic [5:0] count);
    if (count >= 6'(SYMBOLS)) return SAMP_W'(SYMBOLS);
    else if (count < 6'(SAMP_MIN)) return SAMP_W'(SAMP_MIN);
    else return SAMP_W'(count);
  endfunction

  always_comb begin
    if (cfg_active.num_taps >= 5'(MAX_TAPS)) num_taps = TAP_IDX_W'(MAX_TAPS);
    else if (cfg_active.num_taps < 5'(TAPS_MIN)) num_taps = TAP_IDX_W'(TAPS_MIN);
    else num_taps = TAP_IDX_W'({cfg_active.num_taps[4:2], 2'b00});

    num_samp = samp_clamped(cfg_active.num_samp);

    if (cfg_active.mu_shift > 5'(MU_MAX)) mu_shift = 5'(MU_MAX);
    else if (cfg_active.mu_shift < 5'(MU_MIN)) mu_shift = 5'(MU_MIN);
    else mu_shift = cfg_active.mu_shift;
  end

  always_comb begin
    for (int m = 0; m < MAX_TAPS; m++) begin
      tap_used[m] = (m + int'(num_taps) / 2 >= CENTRE) && (m < CENTRE + int'(num_taps) / 2);
    end
  end

  // ===========================================================================
  // Pruning tables, indexed by N_samp
  // ===========================================================================
  typedef logic [SYMBOLS-1:0] lane_mask_t;
  typedef logic [NORM_W-1:0] norm_t;

  function automatic lane_mask_t lane_mask_of(input int count);
    lane_mask_t mask;
    mask = '0;
    for (int k = 0; k < count; k++) mask[(k*SYMBOLS)/count] = 1'b1;
    return mask;
  endfunction

  function automatic norm_t norm_of(input int count);
    return NORM_W'((4096 / count + 1) / 2);
  endfunction

  lane_mask_t lane_table[SYMBOLS+1];
  norm_t      norm_table[SYMBOLS+1];

  for (genvar k = 0; k <= SYMBOLS; k++) begin : g_table
    if (k < SAMP_MIN) begin : g_unused
      assign lane_table[k] = '0;
      assign norm_table[k] = '0;
    end else begin : g_entry
      assign lane_table[k] = lane_mask_of(k);
      assign norm_table[k] = norm_of(k);
    end
  end

  // The positions of a block are registered with its error, so they take
  // the N_samp that the active set holds after that step.
  logic       [       5:0] samp_upcoming;
  logic       [SAMP_W-1:0] samp_next;
  lane_mask_t              lane_base;

  always_comb begin
    if (cfg_if.pend && err.seq == cfg_if.target) samp_upcoming = cfg_if.cfg.num_samp;
    else samp_upcoming = cfg_active.num_samp;
    samp_next = samp_clamped(samp_upcoming);
    lane_base = lane_table[samp_next];
  end

  dl_grad_pos u_pos (
      .clk      (clk),
      .rst_n    (rst_n),
      .step     (err.step),
      .seq      (err.seq),
      .lane_base(lane_base),
      .lane_used(lane_used)
  );

  always_comb begin
    cfg_now                  = '0;
    cfg_now.num_taps         = num_taps;
    cfg_now.norm             = norm_table[num_samp];
    cfg_now.mu_shift         = mu_shift;
    cfg_now.leak_en          = cfg_active.leak_en;
    cfg_now.leak_shift       = cfg_active.leak_shift;
    cfg_now.freeze           = cfg_active.eq_freeze;
    cfg_now.centroid_en      = cfg_active.centroid_en;
    cfg_now.centroid_thresh  = cfg_active.centroid_thresh;
    cfg_now.centroid_persist = cfg_active.centroid_persist;
    cfg_now.sing_en          = cfg_active.sing_en;
    cfg_now.sing_thresh      = cfg_active.sing_thresh;
  end

  // ===========================================================================
  // Delay line of sample windows
  // ===========================================================================
  smp_t    [     1:0][WIN-1:0] window;
  // Only the block number of the held sideband is stored
  /* verilator lint_off UNUSEDSIGNAL */
  blk_sb_t                     window_sb;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [DL_W-1:0]          line_rdata;
  seq_t                        line_seq;
  smp_t    [     1:0][WIN-1:0] line_window;

  dl_mimo_window u_window (
      .clk      (clk),
      .rst_n    (rst_n),
      .step     (in.step),
      .data     (in.data),
      .sb       (in.sb),
      .window   (window),
      .window_sb(window_sb)
  );

  dl_ram_1r1w #(
      .WIDTH(DL_W),
      .DEPTH(DL_DEPTH)
  ) u_line (
      .clk  (clk),
      .we   (in.step && window_sb.live),
      .waddr(window_sb.seq[DL_AW-1:0]),
      .wdata({window_sb.seq, window}),
      .re   (err.step),
      .raddr(err.seq[DL_AW-1:0]),
      .rdata(line_rdata)
  );

  assign {line_seq, line_window} = line_rdata;

  // ===========================================================================
  // Block schedule
  // ===========================================================================
  seq_t read_seq;
  seq_t upd_seq;
  logic upd_valid;
  seq_t tag;
  logic tag_valid;

  dl_grad_sched u_sched (
      .clk      (clk),
      .rst_n    (rst_n),
      .step     (err.step),
      .err_seq  (err.seq),
      .err_valid(err.valid),
      .read_ok  (line_seq == read_seq),
      .read_seq (read_seq),
      .upd_seq  (upd_seq),
      .upd_valid(upd_valid),
      .tag      (tag),
      .tag_valid(tag_valid)
  );

  // ===========================================================================
  // Gradient of the block, scaled to accumulator steps
  // ===========================================================================
  upd_cfg_t  cfg_pipe[LAT_GRAD-2];
  acc_bank_t delta;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < LAT_GRAD - 2; k++) cfg_pipe[k] <= '0;
    end else if (err.step) begin
      cfg_pipe[0] <= cfg_now;
      for (int k = 1; k < LAT_GRAD - 2; k++) cfg_pipe[k] <= cfg_pipe[k-1];
    end
  end

  dl_grad_corr #(
      .NORM_W(NORM_W)
  ) u_corr (
      .clk      (clk),
      .step     (err.step),
      .error    (err.e),
      .window   (line_window),
      .lane_used(lane_used),
      .tap_used (tap_used),
      .norm     (cfg_pipe[NORM_CFG].norm),
      .mu_shift (cfg_pipe[SCALE_CFG].mu_shift),
      .delta    (delta)
  );

  // ===========================================================================
  // Accumulator stage
  // ===========================================================================
  localparam logic signed [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam logic signed [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};

  acc_bank_t                               acc;
  acc_bank_t                               acc_update;
  acc_bank_t                               acc_shifted;
  acc_bank_t                               acc_spike;
  acc_bank_t                               acc_kick;
  logic                                    kick;
  acc_bank_t                               acc_load;
  acc_bank_t                               acc_mirror;
  acc_bank_t                               acc_next;
  logic      [ MAX_TAPS-1:0]               acc_used;
  logic      [TAP_IDX_W-1:0]               acc_taps;
  logic                                    landing;
  logic                                    load_hit;
  seq_t                                    load_tag;
  logic                                    discard_live;
  seq_t                                    discard_target;
  logic                                    discard;
  logic                                    applied;
  seq_t                                    tag_next;
  logic                                    issue;
  seq_t                                    issue_target;
  logic                                    sing_due;
  logic                                    rebuild;
  tap_t      [          1:0][MAX_TAPS-1:0] sing_mirror;
  logic                                    sing_issue;
  seq_t                                    sing_target;
  logic                                    ydiscard_live;
  seq_t                                    ydiscard_target;
  logic                                    ydiscard;

  assign tag_next = upd_seq + seq_t'(UPD_DELAY);
  assign landing = in.sb.live && (in.sb.shift != SHIFT_NONE) && in.sb.shift_taps;
  assign load_tag = in.sb.seq + 1'b1;

  // The load takes its tag from the block on in, because upd_seq holds 0
  // while void blocks fill the error pipeline after reset.
  assign load_hit = tap.load_req && in.sb.live && (tap.load_target == load_tag);

  assign discard = discard_live && seq_ge(
      tag_next, discard_target
  ) && !seq_ge(
      upd_seq, discard_target
  );
  assign applied = upd_valid && !cfg_pipe[ACC_CFG].freeze && !discard;
  assign ydiscard = ydiscard_live && seq_ge(
      tag_next, ydiscard_target
  ) && !seq_ge(
      upd_seq, ydiscard_target
  );

  assign kick = (ctl.eq_kick != KICK_NONE);

  // A rebuild gives way to every action above it and is cancelled by freeze
  assign rebuild = sing_due && !load_hit && !ctl.eq_init && !kick && !landing &&
      !cfg_pipe[ACC_CFG].freeze;

  assign acc_taps = cfg_pipe[ACC_CFG].num_taps;

  always_comb begin
    for (int m = 0; m < MAX_TAPS; m++) begin
      acc_used[m] = (m + int'(acc_taps) / 2 >= CENTRE) && (m < CENTRE + int'(acc_taps) / 2);
    end
  end

  function automatic logic signed [ACC_W-1:0] leak_step(
      input logic signed [ACC_W-1:0] value, input logic signed [ACC_W-1:0] change,
      input logic enable, input logic [4:0] amount);
    logic signed [ACC_W+1:0] leak;
    logic signed [ACC_W+1:0] total;
    leak  = enable ? (ACC_W + 2)'(value >>> amount) : '0;
    total = (ACC_W + 2)'(value) - (ACC_W + 2)'(change) - leak;
    if (total > (ACC_W + 2)'(ACC_MAX)) return ACC_MAX;
    if (total < (ACC_W + 2)'(ACC_MIN)) return ACC_MIN;
    return total[ACC_W-1:0];
  endfunction

  always_comb begin
    acc_spike = '0;
    acc_spike[0][0][CENTRE].re = ACC_W'(256) <<< TAP_LSB;
    acc_spike[1][1][CENTRE].re = ACC_W'(256) <<< TAP_LSB;

    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        for (int m = 0; m < MAX_TAPS; m++) begin
          acc_load[i][j][m].re = {tap.load_taps[i][j][m].re, TAP_LSB'(0)};
          acc_load[i][j][m].im = {tap.load_taps[i][j][m].im, TAP_LSB'(0)};

          if (i == 0) acc_mirror[i][j][m] = acc[i][j][m];
          else begin
            acc_mirror[i][j][m].re = {sing_mirror[j][m].re, TAP_LSB'(0)};
            acc_mirror[i][j][m].im = {sing_mirror[j][m].im, TAP_LSB'(0)};
          end

          if (in.sb.shift == SHIFT_DROP) acc_shifted[i][j][m] = (m >= 2) ? acc[i][j][m-2] : '0;
          else acc_shifted[i][j][m] = (m < MAX_TAPS - 2) ? acc[i][j][m+2] : '0;

          if (acc_used[m]) begin
            acc_update[i][j][m].re = leak_step(
              acc[i][j][m].re,
              delta[i][j][m].re,
              cfg_pipe[ACC_CFG].leak_en,
              cfg_pipe[ACC_CFG].leak_shift
            );
            acc_update[i][j][m].im = leak_step(
              acc[i][j][m].im,
              delta[i][j][m].im,
              cfg_pipe[ACC_CFG].leak_en,
              cfg_pipe[ACC_CFG].leak_shift
            );
          end else begin
            acc_update[i][j][m] = '0;
          end
        end
      end
    end
  end

  dl_grad_kick u_kick (
      .acc        (acc),
      .complex_mix(ctl.eq_kick == KICK_CPLX),
      .kicked     (acc_kick)
  );

  // A landing drops the update of its step, which always comes from a block
  // inside the discard window of the request.
  always_comb begin
    if (load_hit) acc_next = acc_load;
    else if (ctl.eq_init) acc_next = acc_spike;
    else if (kick) acc_next = acc_kick;
    else if (landing) acc_next = acc_shifted;
    else if (rebuild) acc_next = acc_mirror;
    else if (applied && ydiscard) acc_next = {acc[1], acc_update[0]};
    else if (applied) acc_next = acc_update;
    else acc_next = acc;
  end

  // The accumulators hold on every step without an update, so their clock is gated
  logic acc_en;
  logic acc_clk;

  assign acc_en = in.step && (load_hit || ctl.eq_init || kick || landing || rebuild || applied);

  dl_clkgate u_acc_gate (
      .clk    (clk),
      .en     (acc_en || !rst_n),
      .test_en(1'b0),
      .gclk   (acc_clk)
  );

  // The gated build leaves the enable to the gate
  always_ff @(posedge acc_clk) begin
    if (!rst_n) acc <= '0;
    else if (acc_en || CLOCK_GATING) acc <= acc_next;
  end

  // Gradients of blocks before the shift target that would land after it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discard_live   <= 1'b0;
      discard_target <= '0;
    end else begin
      if (in.step && discard_live && seq_ge(upd_seq, discard_target)) discard_live <= 1'b0;
      if (issue) begin
        discard_live   <= 1'b1;
        discard_target <= issue_target;
      end
    end
  end

  // Y-row gradients of blocks before a rebuild that would land after it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ydiscard_live   <= 1'b0;
      ydiscard_target <= '0;
    end else begin
      if (in.step && ydiscard_live && seq_ge(upd_seq, ydiscard_target)) ydiscard_live <= 1'b0;
      if (sing_issue) begin
        ydiscard_live   <= 1'b1;
        ydiscard_target <= sing_target;
      end
    end
  end

  // ===========================================================================
  // Next bank
  // ===========================================================================
  localparam int TOP_W = ACC_W - TAP_LSB + 1;
  localparam logic signed [ACC_W:0] TAP_HALF = (ACC_W + 1)'(1 << (TAP_LSB - 1));
  localparam logic signed [TOP_W-1:0] TAP_MAX = TOP_W'((1 << (TAP_W - 1)) - 1);

  function automatic logic signed [TAP_W-1:0] tap_of(input logic signed [ACC_W-1:0] value);
    logic signed [TOP_W-1:0] top;
    top = TOP_W'(((ACC_W + 1)'(value) + TAP_HALF) >>> TAP_LSB);
    if (top > TAP_MAX) return TAP_MAX[TAP_W-1:0];
    return top[TAP_W-1:0];
  endfunction

  taps_t                 bank;
  logic                  cent_en;
  logic  [         15:0] cent_thresh;
  logic  [          7:0] cent_persist;
  logic  [TAP_IDX_W-1:0] cent_taps;
  logic                  sing_en;
  logic  [          7:0] sing_thresh;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        for (int m = 0; m < MAX_TAPS; m++) begin
          bank[i][j][m].re = tap_of(acc[i][j][m].re);
          bank[i][j][m].im = tap_of(acc[i][j][m].im);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cent_en      <= 1'b0;
      cent_thresh  <= '0;
      cent_persist <= '0;
      cent_taps    <= '0;
      sing_en      <= 1'b0;
      sing_thresh  <= '0;
    end else if (in.step) begin
      cent_en      <= cfg_pipe[ACC_CFG].centroid_en;
      cent_thresh  <= cfg_pipe[ACC_CFG].centroid_thresh;
      cent_persist <= cfg_pipe[ACC_CFG].centroid_persist;
      cent_taps    <= cfg_pipe[ACC_CFG].num_taps;
      sing_en      <= cfg_pipe[ACC_CFG].sing_en;
      sing_thresh  <= cfg_pipe[ACC_CFG].sing_thresh;
    end
  end

  taps_t                                          held_taps;
  logic  [          1:0][MAX_TAPS-1:0][2*TAP_W:0] held_energy;
  logic  [TAP_IDX_W-1:0]                          sing_ref;

  // Bank offered to dl_mimo
  logic                                           load_made;
  seq_t                                           load_made_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_made     <= 1'b0;
      load_made_tag <= '0;
    end else if (in.step) begin
      load_made     <= load_hit;
      load_made_tag <= load_tag;
    end
  end

  // A load before the schedule fills is offered on its own tag. The
  // centroid and singularity evaluations still wait for tag_valid.
  assign coef.load = tag_valid || load_made;
  assign coef.tag  = load_made ? load_made_tag : tag;
  assign coef.taps = bank;

  // ===========================================================================
  // Centroid control
  // ===========================================================================
  dl_grad_cent u_cent (
      .clk         (clk),
      .rst_n       (rst_n),
      .step        (in.step),
      .taps        (bank),
      .tag         (tag),
      .tag_valid   (tag_valid),
      .enable      (cent_en),
      .thresh      (cent_thresh),
      .persist     (cent_persist),
      .num_taps    (cent_taps),
      .in_seq      (in.sb.seq),
      .shift       (shift),
      .issue       (issue),
      .issue_target(issue_target),
      .held_taps   (held_taps),
      .x_energy    (held_energy)
  );

  // ===========================================================================
  // Singularity guard
  // ===========================================================================
  dl_grad_sing u_sing (
      .clk         (clk),
      .rst_n       (rst_n),
      .step        (in.step),
      .tag         (tag),
      .tag_valid   (tag_valid),
      .enable      (sing_en),
      .thresh      (sing_thresh),
      .num_taps    (cent_taps),
      .held_taps   (held_taps),
      .x_energy    (held_energy),
      .x_taps      (bank[0]),
      .window      (acc_used),
      .due         (sing_due),
      .ref_tap     (sing_ref),
      .y_mirror    (sing_mirror),
      .issue       (sing_issue),
      .issue_target(sing_target)
  );

  // ===========================================================================
  // Snapshot, load and events
  // ===========================================================================
  logic snap_armed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_armed    <= 1'b0;
      tap.snap_done <= 1'b0;
      tap.load_done <= 1'b0;
      stat.cent_shift <= 1'b0;
      stat.sing_event <= 1'b0;
    end else begin
      tap.snap_done   <= 1'b0;
      tap.load_done   <= in.step && load_hit;
      stat.cent_shift <= in.step && landing;
      stat.sing_event <= in.step && rebuild;
      if (in.step) begin
        snap_armed <= tap.snap_req && in.sb.live && (in.sb.seq == tap.snap_target);
        if (snap_armed) tap.snap_done <= 1'b1;
      end
    end
  end

  // dl_mimo writes the bank of the target block at the target step, so the
  // copy is taken at the next step, before the bank changes again.
  logic snap_en;
  logic snap_clk;

  assign snap_en = in.step && snap_armed;

  dl_clkgate u_snap_gate (
      .clk    (clk),
      .en     (snap_en),
      .test_en(1'b0),
      .gclk   (snap_clk)
  );

  always_ff @(posedge snap_clk) begin
    if (snap_en || CLOCK_GATING) begin
      tap.snap_taps <= coef.active;
      tap.snap_seq  <= in.sb.seq - 1'b1;
    end
  end

endmodule
