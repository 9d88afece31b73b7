// =============================================================================
// tb_mon_regs.sv : dl_mon counters, sticky bits, interrupt and power estimates
// =============================================================================

`timescale 1ns / 1ps

module tb_mon_regs;
  import dl_pkg::*;

  // ===========================================================================
  // Register map indices
  // ===========================================================================
  // Counters of dl_mon_if.count
  localparam int C_EB_SLIP = 0;
  localparam int C_FIFO_DROP = 1;
  localparam int C_LOCK = 2;
  localparam int C_LOSS = 3;
  localparam int C_CENT_SHIFT = 4;
  localparam int C_SING = 5;
  localparam int C_CYCLE_SLIP = 6;
  localparam int C_RESTART = 7;
  localparam int C_HDR_SEEN = 8;
  localparam int C_HDR_MISS = 9;
  localparam int C_SLIP_SYMS = 10;
  localparam int C_SHIFT_DONE = 11;
  localparam int C_CSLIP_X = 12;
  localparam int C_CSLIP_Y = 13;
  localparam int COUNTERS = 14;
  localparam int LIMIT = 16'hFFFF;

  // ERR_STATUS bits
  localparam int B_EB_SLIP = 0;
  localparam int B_FIFO_DROP = 1;
  localparam int B_TED_CLAMP = 2;
  localparam int B_FOE_CLAMP = 3;
  localparam int B_FRAME_LOSS = 4;
  localparam int B_CYCLE_SLIP = 5;
  localparam int B_SING = 6;
  localparam int B_CENT_SHIFT = 7;
  localparam int B_ACQ_RESTART = 8;
  localparam int B_TRACK = 9;
  localparam int B_ACQ_TIMEOUT = 10;
  localparam int B_SLIP_BURST = 11;
  localparam int B_SNR_LOW = 12;
  localparam int B_SNAP_DONE = 16;
  localparam int B_LOAD_DONE = 17;
  localparam int B_SNAP_CANCEL = 18;
  localparam int B_LOAD_CANCEL = 19;
  localparam int B_COMMIT_DONE = 20;
  localparam int B_NV_UPDATE = 21;

  // Event inputs driven by the bench
  localparam int S_EB_SLIP = 0;
  localparam int S_FIFO_DROP = 1;
  localparam int S_TED_CLAMP = 2;
  localparam int S_FOE_CLAMP = 3;
  localparam int S_FRAME_LOSS = 4;
  localparam int S_CSLIP_X = 5;
  localparam int S_CSLIP_Y = 6;
  localparam int S_SING = 7;
  localparam int S_CENT_SHIFT = 8;
  localparam int S_HDR_SEEN = 9;
  localparam int S_HDR_MISS = 10;
  localparam int S_SHIFT_DONE = 11;
  localparam int S_SNAP_DONE = 12;
  localparam int S_LOAD_DONE = 13;
  localparam int S_SNAP_CANCEL = 14;
  localparam int S_LOAD_CANCEL = 15;
  localparam int S_COMMIT_DONE = 16;
  localparam int SOURCES = 17;

  // Sticky bit and counter of each source, -1 for none
  localparam int SOURCE_BIT[SOURCES] = '{
      B_EB_SLIP,
      B_FIFO_DROP,
      B_TED_CLAMP,
      B_FOE_CLAMP,
      B_FRAME_LOSS,
      B_CYCLE_SLIP,
      B_CYCLE_SLIP,
      B_SING,
      B_CENT_SHIFT,
      -1,
      -1,
      -1,
      B_SNAP_DONE,
      B_LOAD_DONE,
      B_SNAP_CANCEL,
      B_LOAD_CANCEL,
      B_COMMIT_DONE
  };
  localparam int SOURCE_COUNTER[SOURCES] = '{
      C_EB_SLIP,
      C_FIFO_DROP,
      -1,
      -1,
      C_LOSS,
      C_CSLIP_X,
      C_CSLIP_Y,
      C_SING,
      C_CENT_SHIFT,
      C_HDR_SEEN,
      C_HDR_MISS,
      C_SHIFT_DONE,
      -1,
      -1,
      -1,
      -1,
      -1
  };

  // Estimator latencies of the reduced build in blocks
  localparam int TREE_DEPTH = ($clog2(SYMBOLS) + 1) / 2;
  localparam int PWR_LAT = 4 + TREE_DEPTH;
  localparam int SNR_LAT = 7 + TREE_DEPTH;

  // Superframe of the power tests: the header, then as many data blocks
  localparam int HEADER_BLOCKS = 64 / SYMBOLS;
  localparam int FRAME_BLOCKS = 2 * HEADER_BLOCKS;
  localparam int CLOSE_BLOCK = HEADER_BLOCKS - 1;

  // ===========================================================================
  // Clock, resets and unit
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n;
  logic dp_rst_n;
  logic irq;

  always #1 clk = ~clk;

  dl_frm_if frm_if ();
  dl_err_if err_if ();
  dl_cpr_if cpr_if ();
  dl_stat_if stat_if ();
  dl_ctl_if ctl_if ();
  dl_cfg_if cfg_if ();
  dl_mon_if regs_if ();

  dl_mon u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .dp_rst_n(dp_rst_n),
      .frm     (frm_if),
      .err     (err_if),
      .cpr     (cpr_if),
      .stat    (stat_if),
      .ctl     (ctl_if),
      .cfg_if  (cfg_if),
      .regs    (regs_if),
      .irq     (irq)
  );

  int passed = 0;
  int failed = 0;
  int shown = 0;

  function automatic void check(bit condition, string label);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (shown < 40) begin
        $display("FAIL %s", label);
        shown++;
      end
    end
  endfunction

  // ===========================================================================
  // Reference counters and sticky bits
  // ===========================================================================
  longint        count_ref  [COUNTERS];
  logic   [31:0] status_ref;

  function automatic void count_add(int index, longint amount);
    count_ref[index] = (count_ref[index] + amount > LIMIT) ? LIMIT : count_ref[index] + amount;
  endfunction

  function automatic void reference_clear();
    for (int i = 0; i < COUNTERS; i++) count_ref[i] = 0;
  endfunction

  // ===========================================================================
  // Inputs of one cycle
  // ===========================================================================
  task automatic drive_sources(logic [SOURCES-1:0] on, int syms);
    stat_if.eb_slip        = on[S_EB_SLIP];
    stat_if.eb_slip_syms   = SLIP_W'(syms);
    stat_if.fifo_drop      = on[S_FIFO_DROP];
    stat_if.ted_clamp      = on[S_TED_CLAMP];
    stat_if.foe_clamp      = on[S_FOE_CLAMP];
    stat_if.frame_loss     = on[S_FRAME_LOSS];
    stat_if.frame_cslip    = {on[S_CSLIP_Y], on[S_CSLIP_X]};
    stat_if.sing_event     = on[S_SING];
    stat_if.cent_shift     = on[S_CENT_SHIFT];
    stat_if.frame_hdr_seen = on[S_HDR_SEEN];
    stat_if.frame_hdr_miss = on[S_HDR_MISS];
    stat_if.shift_done     = on[S_SHIFT_DONE];
    regs_if.snap_done      = on[S_SNAP_DONE];
    regs_if.load_done      = on[S_LOAD_DONE];
    regs_if.snap_cancel    = on[S_SNAP_CANCEL];
    regs_if.load_cancel    = on[S_LOAD_CANCEL];
    regs_if.commit_done    = on[S_COMMIT_DONE];
  endtask

  // One cycle of events, counter clear and W1C mask, with the reference.
  // The inputs change half a cycle after the edge and hold for one cycle.
  task automatic pulse(logic [SOURCES-1:0] on, int syms, bit clear, logic [31:0] w1c);
    logic [31:0] set;
    drive_sources(on, syms);
    regs_if.count_clear  = clear;
    regs_if.status_clear = w1c;
    @(posedge clk);
    #0.5;
    drive_sources('0, 0);
    regs_if.count_clear = 1'b0;
    regs_if.status_clear = '0;

    set = '0;
    for (int s = 0; s < SOURCES; s++) if (on[s] && SOURCE_BIT[s] >= 0) set[SOURCE_BIT[s]] = 1'b1;
    status_ref = (status_ref & ~w1c) | set;
    if (clear) begin
      reference_clear();
      return;
    end
    for (int s = 0; s < SOURCES; s++)
      if (on[s] && SOURCE_COUNTER[s] >= 0) count_add(SOURCE_COUNTER[s], 1);
    if (on[S_EB_SLIP]) count_add(C_SLIP_SYMS, syms);
    count_add(C_CYCLE_SLIP, int'(on[S_CSLIP_X]) + int'(on[S_CSLIP_Y]));
  endtask

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(posedge clk);
      #0.5;
    end
  endtask

  // Counters and sticky bits after the pipeline has drained
  task automatic compare_all(string label, logic [31:0] status_mask = 32'h001F_00FF);
    idle(4);
    for (int i = 0; i < COUNTERS; i++)
      check(longint'(regs_if.count[i]) == count_ref[i], $sformatf(
            "%s: counter %0d is %0d, expected %0d", label, i, regs_if.count[i], count_ref[i]));
    check((regs_if.status & status_mask) == (status_ref & status_mask), $sformatf(
          "%s: ERR_STATUS %08h, expected %08h (mask %08h)",
          label,
          regs_if.status,
          status_ref,
          status_mask
          ));
  endtask

  // ===========================================================================
  // Resets and configuration
  // ===========================================================================
  // The configuration is changed only while the datapath reset is held, so
  // every state of dl_mon leaves the reset with it.
  task automatic quiet_inputs();
    drive_sources('0, 0);
    regs_if.status_clear = '0;
    regs_if.irq_mask     = '0;
    regs_if.count_clear  = 1'b0;
    regs_if.form_step    = 1'b0;
    regs_if.start_seq    = '0;
    regs_if.start_cnt    = '0;
    stat_if.agc_settled  = 1'b1;
    stat_if.frame_lock   = 1'b1;
    stat_if.foe_loaded   = 1'b1;
    stat_if.foe_final    = 1'b1;
    stat_if.foe_perr     = '0;
    cfg_if.pend          = 1'b0;
    cfg_if.smp_pend      = 1'b0;
    cfg_if.target        = '0;
    frm_if.step          = 1'b0;
    frm_if.sb            = '0;
    frm_if.valid         = 1'b0;
    frm_if.sf_start      = 1'b0;
    frm_if.abort         = 1'b0;
    frm_if.r             = '0;
    frm_if.dec           = '0;
    frm_if.ksb           = '0;
    err_if.step          = 1'b0;
    err_if.seq           = '0;
    err_if.valid         = 1'b0;
    err_if.e             = '0;
    cpr_if.sb            = '0;
    cpr_if.r             = '0;
  endtask

  // Every state passes in one step, no timeout, no floor
  task automatic base_config();
    cfg_if.cfg                 = '0;
    cfg_if.cfg.fmt             = FMT_QPSK;
    cfg_if.cfg.ted_lock_thresh = 8'd10;
    cfg_if.cfg.nv_default      = 16'd1234;
    for (int s = 0; s < NUM_ACQ; s++) cfg_if.cfg.dwell[s] = 16'd1;
  endtask

  task automatic full_reset();
    rst_n    = 1'b0;
    dp_rst_n = 1'b0;
    quiet_inputs();
    idle(4);
    rst_n    = 1'b1;
    dp_rst_n = 1'b1;
    idle(2);
    reference_clear();
    status_ref = '0;
  endtask

  task automatic datapath_reset();
    dp_rst_n = 1'b0;
    idle(4);
    dp_rst_n = 1'b1;
    idle(2);
  endtask

  // ===========================================================================
  // Steps with an empty live block
  // ===========================================================================
  int seq_next;

  task automatic step_blank(bit loss = 1'b0);
    frm_if.step        = 1'b1;
    frm_if.sb.live     = 1'b1;
    frm_if.sb.seq      = seq_t'(seq_next);
    frm_if.valid       = 1'b0;
    frm_if.sf_start    = 1'b0;
    stat_if.frame_loss = loss;
    seq_next++;
    @(posedge clk);
    #0.5;
    frm_if.step        = 1'b0;
    stat_if.frame_loss = 1'b0;
  endtask

  // ===========================================================================
  // Counters: counting, clear against a count, saturation
  // ===========================================================================
  task automatic test_counts();
    logic [SOURCES-1:0] on;
    full_reset();

    // Random events, clears and W1C writes against the reference
    for (int k = 0; k < 3000; k++) begin
      for (int s = 0; s < SOURCES; s++) on[s] = ($urandom_range(3) == 0);
      pulse(on, $urandom_range(255), $urandom_range(63) == 0, ($urandom_range(15
            ) == 0) ? $urandom() : 32'h0);
      if (k % 100 == 99) compare_all($sformatf("random events to cycle %0d", k));
    end

    // A clear in the same cycle as a count of every counter
    pulse('1, 9, 1'b0, '0);
    compare_all("all counting before the clear");
    pulse('1, 9, 1'b1, '0);
    compare_all("clear with a count of every counter");
    check(regs_if.count == '0, "every counter zero after a clear that met a count");
    pulse('1, 9, 1'b0, '0);
    compare_all("count after the clear");

    // Every counter of an event to two below the limit in one run of cycles
    pulse('0, 0, 1'b1, '0);
    on = '1;
    repeat (LIMIT - 2) pulse(on, 1, 1'b0, '0);
    compare_all("every counter at 0xFFFD");
    check(regs_if.count[C_FIFO_DROP] == 16'hFFFD, "FIFO_DROP at 0xFFFD");
    check(regs_if.count[C_CYCLE_SLIP] == 16'hFFFF, "CYCLE_SLIP, two per cycle, held at 0xFFFF");

    // SLIP_SYMS steps past the limit by five symbols
    pulse(on, 6, 1'b0, '0);
    compare_all("every counter at 0xFFFE");
    check(regs_if.count[C_SLIP_SYMS] == 16'hFFFF, $sformatf(
          "SLIP_SYMS from 0xFFFD by 6 saturates (%h)", regs_if.count[C_SLIP_SYMS]));
    pulse(on, 1, 1'b0, '0);
    compare_all("every counter at 0xFFFF");
    repeat (5) pulse(on, 255, 1'b0, '0);
    compare_all("every counter held at 0xFFFF");
    for (int i = 0; i < COUNTERS; i++)
      if (i != C_LOCK && i != C_RESTART)
        check(regs_if.count[i] == 16'hFFFF, $sformatf("counter %0d saturated", i));

    // A clear meets a count at the limit
    pulse(on, 200, 1'b1, '0);
    compare_all("clear at the limit with a count");
    pulse(on, 200, 1'b0, '0);
    compare_all("one count after the clear at the limit");

    // SLIP_SYMS in large steps to 0xFFFC, then seven and 255 more
    pulse('0, 0, 1'b1, '0);
    on = '0;
    on[S_EB_SLIP] = 1'b1;
    repeat (256) pulse(on, 255, 1'b0, '0);
    pulse(on, 252, 1'b0, '0);
    compare_all("SLIP_SYMS at 0xFFFC");
    check(regs_if.count[C_SLIP_SYMS] == 16'hFFFC, "SLIP_SYMS reaches 0xFFFC in 257 slips");
    pulse(on, 7, 1'b0, '0);
    compare_all("SLIP_SYMS past the limit by four");
    check(regs_if.count[C_SLIP_SYMS] == 16'hFFFF && regs_if.count[C_EB_SLIP] == 16'd258,
          "SLIP_SYMS saturated, EB_SLIP 258");
    pulse(on, 255, 1'b0, '0);
    compare_all("SLIP_SYMS held at the limit");
    pulse('0, 0, 1'b1, '0);
    compare_all("cleared");
  endtask

  // ===========================================================================
  // Restarts and entries into tracking to their limits
  // ===========================================================================
  task automatic test_acq_counts();
    longint entries;
    longint losses;
    bit     checked;
    acq_e   last;
    full_reset();

    // ACQ_AGC with a timeout of one step and a longer dwell restarts in
    // every step
    dp_rst_n = 1'b0;
    base_config();
    cfg_if.cfg.dwell[ACQ_AGC]   = 16'd100;
    cfg_if.cfg.timeout[ACQ_AGC] = 16'd1;
    idle(4);
    dp_rst_n = 1'b1;
    idle(2);
    seq_next = 0;
    repeat (LIMIT - 1) step_blank();
    idle(4);
    check(regs_if.count[C_RESTART] == 16'hFFFE, $sformatf(
          "one restart per step in ACQ_AGC, %0d after 65534 steps", regs_if.count[C_RESTART]));
    check(ctl_if.state == ACQ_AGC, "state held in ACQ_AGC");
    check(
        regs_if.status[B_ACQ_TIMEOUT] && regs_if.status[B_ACQ_RESTART] && !regs_if.status[B_TRACK],
        "ACQ_TIMEOUT and ACQ_RESTART set, TRACK clear");
    step_blank();
    idle(4);
    check(regs_if.count[C_RESTART] == 16'hFFFF, "RESTART reaches 0xFFFF");

    // W1C of the restart bits while the machine restarts in every step
    frm_if.step          = 1'b1;
    frm_if.sb.live       = 1'b1;
    regs_if.status_clear = (32'd1 << B_ACQ_TIMEOUT) | (32'd1 << B_ACQ_RESTART);
    repeat (8) begin
      frm_if.sb.seq = seq_t'(seq_next++);
      @(posedge clk);
      #0.5;
      check(regs_if.status[B_ACQ_TIMEOUT] && regs_if.status[B_ACQ_RESTART],
            "restart in the cycle of the W1C keeps the bits");
    end
    regs_if.status_clear = '0;
    frm_if.step          = 1'b0;
    idle(4);
    check(regs_if.count[C_RESTART] == 16'hFFFF, "RESTART held at 0xFFFF");
    regs_if.status_clear = (32'd1 << B_ACQ_TIMEOUT) | (32'd1 << B_ACQ_RESTART);
    idle(1);
    regs_if.status_clear = '0;
    idle(2);
    check(!regs_if.status[B_ACQ_TIMEOUT] && !regs_if.status[B_ACQ_RESTART],
          "W1C without a restart clears the bits");

    // Tracking and a frame loss in turn: one entry, loss and restart each
    regs_if.count_clear = 1'b1;
    idle(1);
    regs_if.count_clear = 1'b0;
    dp_rst_n            = 1'b0;
    base_config();
    idle(4);
    dp_rst_n = 1'b1;
    idle(2);
    entries = 0;
    losses  = 0;
    checked = 1'b0;
    last    = ctl_if.state;
    while (entries < LIMIT + 2) begin
      if (ctl_if.state == ACQ_TRACK && last != ACQ_TRACK) entries++;
      last = ctl_if.state;
      if (entries == LIMIT - 1 && ctl_if.state == ACQ_TRACK && !checked) begin
        idle(4);
        check(
            regs_if.count[C_LOCK] == 16'hFFFE && regs_if.count[C_LOSS] == 16'hFFFD &&
                  regs_if.count[C_RESTART] == 16'hFFFD,
            $sformatf(
            "after 65534 entries: LOCK %0d, LOSS %0d, RESTART %0d",
            regs_if.count[C_LOCK],
            regs_if.count[C_LOSS],
            regs_if.count[C_RESTART]
            ));
        checked = 1'b1;
      end
      if (ctl_if.state == ACQ_TRACK) losses++;
      step_blank(ctl_if.state == ACQ_TRACK);
    end
    idle(4);
    $display("mon_regs: %0d entries into tracking, %0d frame losses", entries, losses);
    check(
        regs_if.count[C_LOCK] == 16'hFFFF && regs_if.count[C_LOSS] == 16'hFFFF &&
              regs_if.count[C_RESTART] == 16'hFFFF,
        "LOCK, LOSS and RESTART saturated");
    check(
        regs_if.status[B_TRACK] && regs_if.status[B_FRAME_LOSS] && regs_if.status[B_ACQ_RESTART]
              && !regs_if.status[B_ACQ_TIMEOUT],
        "TRACK, FRAME_LOSS and ACQ_RESTART set");
  endtask

  // ===========================================================================
  // Sticky bits: set, W1C, W1C meeting the event, and the interrupt
  // ===========================================================================
  task automatic test_sticky();
    logic [SOURCES-1:0] on;
    logic [       31:0] bit_mask;
    int                 waited;
    full_reset();
    for (int s = 0; s < SOURCES; s++) begin
      if (SOURCE_BIT[s] < 0) continue;
      bit_mask         = 32'd1 << SOURCE_BIT[s];
      on               = '0;
      on[s]            = 1'b1;
      regs_if.irq_mask = bit_mask;

      // Set by its event, then irq one cycle after the bit
      pulse(on, 3, 1'b0, '0);
      waited = 0;
      while (!(regs_if.status & bit_mask) && waited < 4) begin
        check(irq == 1'b0, $sformatf("source %0d: irq low before the bit", s));
        idle(1);
        waited++;
      end
      check((regs_if.status & bit_mask) != 0, $sformatf("source %0d sets bit %0d", s, SOURCE_BIT[s]
            ));
      check(irq == 1'b0, $sformatf("source %0d: irq low in the cycle the bit rises", s));
      idle(1);
      check(irq == 1'b1, $sformatf("source %0d: irq high one cycle after the bit", s));

      // W1C in the same cycle as the event: the event wins
      pulse(on, 3, 1'b0, bit_mask);
      idle(1);
      check((regs_if.status & bit_mask) != 0, $sformatf(
            "source %0d: event wins over the W1C of its cycle", s));
      check(irq == 1'b1, $sformatf("source %0d: irq kept when the event wins", s));

      // W1C of the other bits leaves it, W1C of the bit clears it
      pulse('0, 0, 1'b0, ~bit_mask);
      check((regs_if.status & bit_mask) != 0, $sformatf("source %0d: other W1C keeps bit", s));
      pulse('0, 0, 1'b0, bit_mask);
      check((regs_if.status & bit_mask) == 0, $sformatf("source %0d: W1C clears the bit", s));
      check(irq == 1'b1, $sformatf("source %0d: irq still high in the cycle of the clear", s));
      idle(1);
      check(irq == 1'b0, $sformatf("source %0d: irq low one cycle after the clear", s));

      // Mask cleared over a set bit, then set again
      pulse(on, 3, 1'b0, '0);
      idle(3);
      regs_if.irq_mask = '0;
      check(irq == 1'b1, $sformatf("source %0d: irq high in the cycle the mask clears", s));
      idle(1);
      check(irq == 1'b0, $sformatf("source %0d: irq low after the mask clears", s));
      regs_if.irq_mask = bit_mask;
      check(irq == 1'b0, $sformatf("source %0d: irq low in the cycle the mask sets", s));
      idle(1);
      check(irq == 1'b1, $sformatf("source %0d: irq high after the mask sets", s));
      regs_if.irq_mask = '0;
      pulse('0, 0, 1'b0, '1);
      idle(2);
    end
    compare_all("after the sticky tests", 32'h001F_00FF);

    // Two bits pending: clearing one keeps irq
    regs_if.irq_mask = (32'd1 << B_LOAD_DONE) | (32'd1 << B_FOE_CLAMP);
    on = '0;
    on[S_LOAD_DONE] = 1'b1;
    on[S_FOE_CLAMP] = 1'b1;
    pulse(on, 0, 1'b0, '0);
    idle(3);
    check(regs_if.status[B_LOAD_DONE] && regs_if.status[B_FOE_CLAMP],
          "LOAD_DONE and FOE_CLAMP set");
    pulse('0, 0, 1'b0, 32'd1 << B_LOAD_DONE);
    idle(3);
    check(irq == 1'b1 && regs_if.status[B_FOE_CLAMP] && !regs_if.status[B_LOAD_DONE],
          "FOE_CLAMP keeps irq after LOAD_DONE is cleared");
    pulse('0, 0, 1'b0, 32'd1 << B_FOE_CLAMP);
    idle(3);
    check(irq == 1'b0, "irq low with both cleared");

    // Every mask bit set over a clear ERR_STATUS
    regs_if.irq_mask = '1;
    idle(2);
    check(irq == 1'b0, "irq low with every mask bit and no sticky bit");
    regs_if.irq_mask = '0;
  endtask

  // ===========================================================================
  // Power estimates, noise variance and the SNR floor
  // ===========================================================================
  // One superframe of header symbols per case, replayed in every superframe.
  // The expected registers follow the integer forms of the Monitor section.
  sym_t   header_r  [2][64];
  logic   [1:0] header_known[2][64];
  longint sig_ref   [2];
  longint noise_ref [2];
  longint nv_ref;

  task automatic make_header(int amplitude[2], int spread[2]);
    longint c;
    longint e;
    longint total;
    int     p_re;
    int     p_im;
    int     r_re;
    int     r_im;
    total = 0;
    for (int q = 0; q < 2; q++) begin
      c = 0;
      e = 0;
      for (int n = 0; n < 64; n++) begin
        header_known[q][n] = 2'($urandom_range(3));
        p_re = 1 - 2 * int'(header_known[q][n][0]);
        p_im = 1 - 2 * int'(header_known[q][n][1]);
        r_re = amplitude[q] * p_re + $urandom_range(2 * spread[q]) - spread[q];
        r_im = amplitude[q] * p_im + $urandom_range(2 * spread[q]) - spread[q];
        header_r[q][n].re = SYM_W'(r_re);
        header_r[q][n].im = SYM_W'(r_im);
        c += p_re * r_re + p_im * r_im;
        e += r_re * r_re + r_im * r_im;
      end
      sig_ref[q]   = (c * c) / 32;
      noise_ref[q] = (128 * e - c * c) / 32;
      total += 128 * e - c * c;
    end
    nv_ref = (total + (1 << 13)) / (1 << 14);
    if (nv_ref > 65535) nv_ref = 65535;
    if (nv_ref < 1) nv_ref = 1;
  endtask

  // One block of the replayed superframe; data blocks carry noise only
  task automatic step_frame_block(int index);
    frm_if.step     = 1'b1;
    frm_if.sb.live  = 1'b1;
    frm_if.sb.seq   = seq_t'(seq_next);
    frm_if.valid    = 1'b1;
    frm_if.sf_start = (index == 0);
    for (int q = 0; q < 2; q++) begin
      for (int n = 0; n < SYMBOLS; n++) begin
        if (index < HEADER_BLOCKS) begin
          frm_if.r[q][n]         = header_r[q][SYMBOLS*index+n];
          frm_if.ksb[q][n].mark  = MARK_HEADER;
          frm_if.ksb[q][n].known = header_known[q][SYMBOLS*index+n];
        end else begin
          frm_if.r[q][n].re      = SYM_W'($urandom_range(400) - 200);
          frm_if.r[q][n].im      = SYM_W'($urandom_range(400) - 200);
          frm_if.ksb[q][n].mark  = MARK_DATA;
          frm_if.ksb[q][n].known = 2'($urandom_range(3));
        end
      end
    end
    seq_next++;
    @(posedge clk);
    #0.5;
    frm_if.step     = 1'b0;
    frm_if.valid    = 1'b0;
    frm_if.sf_start = 1'b0;
  endtask

  // Largest floor that both outputs pass
  function automatic int passing_floor();
    longint best;
    best = 65535;
    for (int q = 0; q < 2; q++)
    if (noise_ref[q] != 0 && (sig_ref[q] * 256) / noise_ref[q] < best)
      best = (sig_ref[q] * 256) / noise_ref[q];
    return int'(best);
  endfunction

  // With the cpr inputs idle the first separation decision of ACQ_CMA, in its
  // step 259, finds the outputs separated, and ACQ_CMA ends after it. The
  // power cases step that many more blank blocks to reach ACQ_TRACK.
  localparam int CMA_DECISION = 259;

  // Superframes of one case. The checks are made with each block on frm,
  // before its step: the power registers change in the step of block
  // CLOSE_BLOCK + PWR_LAT, the handover in the step of the next superframe
  // start, and a failed SNR test restarts in the step of CLOSE_BLOCK + SNR_LAT.
  // The floor is floor_value, or with floor_mode 1 the largest ratio that
  // passes on both outputs plus floor_value, with floor_mode 2 that of X.
  task automatic run_power(string name, int amplitude[2], int spread[2], int floor_mode,
                           int floor_value, int frames, bit expect_restart);
    longint est_first;
    longint restarts_first;
    bit     fail_q;
    make_header(amplitude, spread);
    if (floor_mode == 1) floor_value += passing_floor();
    if (floor_mode == 2) floor_value += int'((sig_ref[0] * 256) / noise_ref[0]);
    check(floor_value <= 65535, $sformatf("%s: floor %0d fits SNR_FLOOR", name, floor_value));
    full_reset();
    dp_rst_n = 1'b0;
    base_config();
    cfg_if.cfg.snr_floor = 16'(floor_value);
    idle(4);
    dp_rst_n = 1'b1;
    idle(2);
    seq_next = 0;
    repeat (6 + CMA_DECISION) step_blank();
    check(ctl_if.state == ACQ_TRACK, {name, ": tracking before the first header"});
    check(ctl_if.nv == 16'd1234 && regs_if.nv == 16'd1234 && !regs_if.nv_valid, {
          name, ": NV_DEFAULT before the first handover"});
    est_first      = regs_if.est_count;
    restarts_first = regs_if.count[C_RESTART];
    fail_q         = 1'b0;
    for (int q = 0; q < 2; q++)
      if (floor_value != 0 && sig_ref[q] * 256 < longint'(floor_value) * noise_ref[q])
        fail_q = 1'b1;
    check(fail_q == expect_restart, $sformatf(
          "%s: case fails its SNR test as planned (%0d)", name, fail_q));
    $display("mon_regs %s: SIG %0d %0d, NOISE %0d %0d, NV %0d, floor %0d", name, sig_ref[0],
             sig_ref[1], noise_ref[0], noise_ref[1], nv_ref, floor_value);

    for (int f = 0; f < frames; f++) begin
      // Blank blocks for ACQ_CMA after a restart, which the estimator skips
      if (f > 0 && expect_restart) repeat (CMA_DECISION) step_blank();
      for (int index = 0; index < FRAME_BLOCKS; index++) begin
        // Power registers of the first estimate
        if (f == 0 && index == CLOSE_BLOCK + PWR_LAT)
          check(regs_if.sig[0] == 0 && regs_if.noise[0] == 0 && regs_if.est_count == est_first, {
                name, ": power registers unchanged before their step"});
        if (f == 0 && index == CLOSE_BLOCK + PWR_LAT + 1) begin
          for (int q = 0; q < 2; q++)
          check(
              longint'(regs_if.sig[q]) == sig_ref[q] && longint'(regs_if.noise[q]) == noise_ref[q],
              $sformatf(
              "%s: output %0d SIG %0d NOISE %0d, expected %0d %0d",
              name,
              q,
              regs_if.sig[q],
              regs_if.noise[q],
              sig_ref[q],
              noise_ref[q]
              ));
          check(regs_if.est_count == 16'(est_first + 1), {name, ": estimate counted"});
        end

        // Noise variance handed over at the next superframe start
        if (f == 1 && index == 0)
          check(ctl_if.nv == 16'd1234 && !regs_if.nv_valid && !regs_if.status[B_NV_UPDATE], {
                name, ": NV_DEFAULT up to the superframe start"});
        if (f == 1 && index == 1)
          check(
              longint'(ctl_if.nv) == nv_ref && longint'(regs_if.nv) == nv_ref &&
                    regs_if.nv_valid && regs_if.status[B_NV_UPDATE],
              $sformatf("%s: NV %0d after the handover, expected %0d", name, ctl_if.nv, nv_ref));

        // SNR test of each estimate
        if (index == CLOSE_BLOCK + SNR_LAT)
          check(ctl_if.state == ACQ_TRACK, $sformatf(
                "%s frame %0d: tracking up to the step of the SNR test", name, f));
        if (index == CLOSE_BLOCK + SNR_LAT + 1)
          check((ctl_if.state == ACQ_AGC) == expect_restart, $sformatf(
                "%s frame %0d: state %s after the SNR test", name, f, ctl_if.state.name()));
        step_frame_block(index);
      end
    end
    idle(4);
    check(regs_if.est_count == 16'(est_first + frames), $sformatf(
          "%s: %0d estimates counted", name, regs_if.est_count - est_first));
    check(
        regs_if.status[B_SNR_LOW] == expect_restart && regs_if.status[B_ACQ_RESTART] ==
              expect_restart,
        {name, ": SNR_LOW and ACQ_RESTART"});
    check(longint'(regs_if.count[C_RESTART]) == restarts_first + (expect_restart ? frames : 0),
          $sformatf("%s: %0d restarts counted", name, regs_if.count[C_RESTART]));
    for (int q = 0; q < 2; q++)
      check(longint'(regs_if.sig[q]) == sig_ref[q] && longint'(regs_if.noise[q]) == noise_ref[q],
            $sformatf("%s: output %0d power registers kept", name, q));
  endtask

  task automatic test_power();
    int amplitude[2];
    int spread   [2];

    // Moderate noise, then the floor at the ratio of the worse output and
    // one above it
    amplitude = '{100, 100};
    spread    = '{12, 12};
    run_power("moderate noise", amplitude, spread, 0, 0, 3, 0);
    run_power("floor at the ratio", amplitude, spread, 1, 0, 3, 0);
    run_power("floor one above", amplitude, spread, 1, 1, 3, 1);

    // Y noisier than X: the floor at the ratio of X fails on Y alone
    amplitude = '{100, 70};
    spread    = '{16, 30};
    run_power("Y below the floor", amplitude, spread, 2, 0, 2, 1);

    // No noise: NOISE 0, NV at its floor of 1, no floor can fail
    amplitude = '{120, 90};
    spread    = '{0, 0};
    run_power("no noise", amplitude, spread, 0, 65535, 2, 0);
    check(regs_if.noise[0] == 0 && regs_if.noise[1] == 0 && regs_if.nv == 16'd1,
          "no noise: NOISE 0 and NV 1");

    // Noise alone, far above the NV range: NV saturates
    amplitude = '{0, 0};
    spread    = '{400, 400};
    run_power("noise only", amplitude, spread, 0, 0, 2, 0);
    check(regs_if.nv == 16'hFFFF, "noise only: NV saturated at 0xFFFF");
  endtask

  // ===========================================================================
  // Test list
  // ===========================================================================
  initial begin
    void'($urandom(32'd9127));
    rst_n    = 1'b0;
    dp_rst_n = 1'b0;
    base_config();
    quiet_inputs();
    seq_next = 0;

    test_counts();
    $display("mon_regs counts: %0d checks passed, %0d failed", passed, failed);
    test_acq_counts();
    $display("mon_regs acquisition counters: %0d checks passed, %0d failed", passed, failed);
    test_sticky();
    $display("mon_regs sticky bits: %0d checks passed, %0d failed", passed, failed);
    test_power();
    $display("mon_regs power: %0d checks passed, %0d failed", passed, failed);

    $display("TEST tb_mon_regs: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_mon_regs failed");
    $finish;
  end

endmodule
