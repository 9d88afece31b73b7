// =============================================================================
// tb_demap.sv : dl_demap unit testbench
// =============================================================================

module tb_demap;
  import dl_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int S = SYMBOLS;
  localparam int P = 16;
  localparam int M = 6;
  localparam int L = HDR_LEN + M * P;
  localparam int LB = L / S;
  localparam int BEAT_W = S * SLOT_W;
  localparam int PAIR_W = SLOT_W;

  logic clk = 1'b0;
  logic rst_n;
  logic dp_rst_n;

  always #1 clk = ~clk;

  // ===========================================================================
  // Device under test
  // ===========================================================================
  dl_frm_if frm_if ();
  dl_cfg_if cfg_link ();
  dl_ctl_if ctl_link ();
  dl_stat_if stat_link ();

  logic               tvalid;
  logic               tready;
  logic [ BEAT_W-1:0] tdata;
  logic [      S-1:0] tkeep;
  logic               tlast;
  logic [TUSER_W-1:0] tuser;

  dl_demap u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_rst_n     (dp_rst_n),
      .in           (frm_if),
      .cfg_if       (cfg_link),
      .ctl          (ctl_link),
      .stat         (stat_link),
      .m_axis_tvalid(tvalid),
      .m_axis_tready(tready),
      .m_axis_tdata (tdata),
      .m_axis_tkeep (tkeep),
      .m_axis_tlast (tlast),
      .m_axis_tuser (tuser)
  );

  // ===========================================================================
  // Results
  // ===========================================================================
  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 60) $display("FAIL %0t: %s", $time, what);
    end
  endtask

  // ===========================================================================
  // Reference slot, max-log distances searched over the levels
  // ===========================================================================
  function automatic int bits_per_rail(input fmt_e fmt);
    if (fmt == FMT_16QAM) return 2;
    if (fmt == FMT_64QAM) return 3;
    return 1;
  endfunction

  // Levels at the reference power 32768, rounded, and thresholds at the mean
  // of neighbouring levels rounded up
  function automatic int grid_level(input int width, input int index);
    real step_size;
    int  levels;
    levels    = 1 << width;
    step_size = (width == 1) ? 128.0 : $sqrt(32768.0 * 3.0 / (2.0 * (levels * levels - 1)));
    return int'($floor(real'(2 * index - levels + 1) * step_size + 0.5));
  endfunction

  function automatic int grid_thresh(input int width, input int k);
    int sum;
    sum = grid_level(width, k - 1) + grid_level(width, k);
    return (sum >= 0) ? (sum + 1) / 2 : -((-sum) / 2);
  endfunction

  // Max-log magnitude with its breaks at the positive thresholds
  function automatic int ref_magnitude(input int a, input int width, input int b);
    int c1;
    int c2;
    int c3;
    if (width == 1) return a;
    if (width == 2) begin
      c1 = grid_thresh(2, 3);
      if (b == 0) return (a < c1) ? a : 2 * a - c1;
      return (a < c1) ? c1 - a : a - c1;
    end
    c1 = grid_thresh(3, 5);
    c2 = grid_thresh(3, 6);
    c3 = grid_thresh(3, 7);
    if (b == 0) begin
      if (a < c1) return a;
      if (a < c2) return 2 * a - c1;
      if (a < c3) return 3 * a - c1 - c2;
      return 4 * a - c1 - c2 - c3;
    end
    if (b == 1) begin
      if (a < c1) return c3 - 2 * a;
      if (a < c3) return (a < c2) ? c2 - a : a - c2;
      return 2 * a - c2 - c3;
    end
    return ((a < c2) ? c2 - a : a - c2) < c1 ? c1 - ((a < c2) ? c2 - a : a - c2) :
        ((a < c2) ? c2 - a : a - c2) - c1;
  endfunction

  // LLR of bit b (0 is the sign) of rail value x
  function automatic logic [LLR_W-1:0] ref_llr(
      input logic signed [SYM_W-1:0] x, input logic [NV_W-1:0] nv, input fmt_e fmt, input int b);
    int width;
    int levels;
    int index;
    int label;
    int t;
    int nvv;
    int e;
    int ex;
    int f;
    int numer;
    int shift;
    int rt;
    int p;
    int u;
    int mag;
    bit bit_one;
    width  = bits_per_rail(fmt);
    levels = 1 << width;
    index  = 0;
    for (int k = 1; k < levels; k++) if (int'(x) >= grid_thresh(width, k)) index = k;
    label   = (index ^ (index >> 1)) ^ (levels / 2);
    bit_one = 1'((label >> (width - 1 - b)) & 1);
    t       = ref_magnitude((x < 0) ? -int'(x) : int'(x), width, b);

    // Scaled reciprocal, round(512 G) * 2^(s - 2) / (64 + f)
    numer = (width == 1) ? 16384 : (width == 2) ? 29309 : 28602;
    shift = (width == 1) ? 0 : (width == 2) ? 2 : 3;
    nvv = (nv == 0) ? 1 : int'(nv);
    e   = 0;
    for (int k = 0; k < 16; k++) if ((nvv >> k) & 1) e = k;
    f  = ((nvv << (15 - e)) >> 9) & 63;
    rt = (2 * numer + 64 + f) / (2 * (64 + f));
    ex = e + shift;
    p  = t * rt;
    if (ex == 0) u = 2 * p;
    else if (ex == 1) u = p;
    else u = (p + (1 << (ex - 2))) >> (ex - 1);
    mag = (u > 15) ? 15 : (u < 1 ? 1 : u);
    return LLR_W'(bit_one ? -mag : mag);
  endfunction

  function automatic logic [SLOT_W-1:0] ref_slot(input sym_t x, input sym_t y,
                                                 input logic [NV_W-1:0] nv, input fmt_e fmt);
    logic signed [SYM_W-1:0] rails[4];
    logic [SLOT_W-1:0] slot;
    int width;
    rails = '{x.re, x.im, y.re, y.im};
    width = bits_per_rail(fmt);
    slot  = '0;
    for (int c = 0; c < 4; c++) begin
      for (int b = 0; b < width; b++)
      slot[(c*width+b)*LLR_W+:LLR_W] = ref_llr(rails[c], nv, fmt, b);
    end
    return slot;
  endfunction

  // ===========================================================================
  // Reference packer
  // ===========================================================================
  typedef struct {
    logic [BEAT_W-1:0]  data;
    logic [S-1:0]       keep;
    logic               last;
    logic [TUSER_W-1:0] user;
    int                 blk;
  } beat_t;

  typedef struct {
    logic [S-1:0][PAIR_W-1:0] pair;
    logic [S-1:0]             data;
    logic                     usable;
    logic                     sf_start;
    int                       index;
  } blk_t;

  beat_t              expect_q    [$];
  logic  [PAIR_W-1:0] held        [$];
  int                 m_open;
  int                 m_first;
  int                 m_disc;
  blk_t               m_prev;
  int                 m_have_prev;

  task automatic model_reset();
    held        = {};
    m_open      = 0;
    m_first     = 0;
    m_disc      = 1;
    m_have_prev = 0;
  endtask

  task automatic emit(input int count, input bit last, input bit abort_flag, input int blk);
    beat_t beat;
    beat.data = '0;
    beat.keep = '0;
    for (int j = 0; j < count; j++) begin
      beat.data[j*SLOT_W+:PAIR_W] = held.pop_front();
      beat.keep[j]                = 1'b1;
    end
    beat.last = last;
    beat.user = '0;
    if (m_first) begin
      beat.user[0] = 1'b1;
      beat.user[1] = 1'(m_disc);
      m_first      = 0;
      m_disc       = 0;
    end
    beat.user[2] = abort_flag;
    beat.blk     = blk;
    expect_q.push_back(beat);
  endtask

  task automatic model_block(input blk_t cur, input blk_t next);
    bit take;
    bit close;
    bit close_abort;
    take        = 0;
    close       = 0;
    close_abort = 0;
    if (m_open) begin
      if (!cur.usable) begin
        close       = 1;
        close_abort = 1;
        m_open      = 0;
      end else begin
        take  = 1;
        close = next.usable && next.sf_start;
      end
    end else if (cur.usable && cur.sf_start) begin
      m_open  = 1;
      m_first = 1;
      take    = 1;
      close   = next.usable && next.sf_start;
    end
    if (take) begin
      for (int l = 0; l < S; l++) if (cur.data[l]) held.push_back(cur.pair[l]);
    end
    while (held.size() > S || (held.size() == S && !close)) emit(S, 0, 0, cur.index);
    if (close) begin
      emit(held.size(), 1, close_abort, cur.index);
      if (close_abort) m_disc = 1;
      m_open = 0;
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  int          blk_index;
  int          sf_pos;
  int          valid_on;
  int          abort_at;
  int          track_off_at;
  int          track_on_at;
  int          duty;
  int          ready_duty;
  int          running;
  int unsigned lcg;
  int          step_count;
  int          blk_step     [int];
  fmt_e        model_fmt;
  int          fmt_period;
  int          near_grid;

  function automatic int unsigned next_rand();
    lcg = lcg * 1103515245 + 12345;
    return lcg >> 8;
  endfunction

  function automatic mark_e mark_of(input int position);
    if (position < HDR_LEN) return MARK_HEADER;
    if ((position - HDR_LEN) % P == 0) return MARK_PILOT;
    return MARK_DATA;
  endfunction

  // Whole 10-bit range, or a level of the widest grid with a small offset
  function automatic logic [SYM_W-1:0] rail_draw();
    int level;
    if (near_grid == 0 || next_rand() % 2 == 0) return SYM_W'(next_rand());
    level = grid_level(3, int'(next_rand() % 8));
    return SYM_W'(level + int'(next_rand() % 65) - 32);
  endfunction

  task automatic drive_cycle();
    logic step;
    blk_t cur;

    step        = (next_rand() % 100) < duty;
    frm_if.step = step;
    tready      = (next_rand() % 100) < ready_duty;
    if (!step) return;

    step_count++;

    // A commit is held until its target block has been shown
    if (cfg_link.pend && frm_if.sb.seq == cfg_link.target) cfg_link.pend = 1'b0;

    // Block contents
    frm_if.sb      = '0;
    frm_if.sb.live = 1'b1;
    frm_if.sb.seq  = seq_t'(blk_index);
    for (int o = 0; o < 2; o++) begin
      for (int l = 0; l < S; l++) begin
        frm_if.r[o][l].re      = rail_draw();
        frm_if.r[o][l].im      = rail_draw();
        frm_if.dec[o][l]       = '0;
        frm_if.ksb[o][l].mark  = mark_of(sf_pos + l);
        frm_if.ksb[o][l].known = '0;
      end
    end
    if (next_rand() % 16 == 0) ctl_link.nv = NV_W'(next_rand() % (next_rand() % 2 ? 70000 : 300));

    // Format commits, taken with their target block
    if (cfg_link.pend && frm_if.sb.seq == cfg_link.target) model_fmt = fmt_e'(cfg_link.cfg.fmt);
    if (fmt_period > 0 && !cfg_link.pend && next_rand() % fmt_period == 0) begin
      cfg_link.cfg.fmt = fmt_e'(next_rand() % 4);
      cfg_link.target  = seq_t'(blk_index + 1 + next_rand() % 3);
      cfg_link.pend    = 1'b1;
    end

    if (blk_index == abort_at) valid_on = 0;
    if (blk_index == track_off_at) ctl_link.track = 1'b0;
    if (blk_index == track_on_at) ctl_link.track = 1'b1;
    if (!valid_on && sf_pos == 0 && blk_index > abort_at + LB / 2) valid_on = 1;

    frm_if.valid    = 1'(valid_on);
    frm_if.sf_start = 1'(valid_on && sf_pos == 0);
    frm_if.abort    = 1'(blk_index == abort_at);

    // Model of the block as the unit sees it
    for (int l = 0; l < S; l++) begin
      cur.pair[l] = ref_slot(frm_if.r[0][l], frm_if.r[1][l], ctl_link.nv, model_fmt);
      cur.data[l] = frm_if.ksb[0][l].mark == MARK_DATA;
    end
    cur.usable   = frm_if.valid && !frm_if.abort && ctl_link.track;
    cur.sf_start = frm_if.sf_start;
    cur.index    = blk_index;
    blk_step[blk_index] = step_count;
    if (m_have_prev) model_block(m_prev, cur);
    m_prev      = cur;
    m_have_prev = 1;

    blk_index++;
    sf_pos = (sf_pos + S) % L;
  endtask

  // ===========================================================================
  // Port checker
  // ===========================================================================
  int port_open;
  int lost_prev;
  int sf_done;
  int sf_aborted;
  int sf_dropped;
  int drops;
  int first_written;
  int latency_checked;
  int cur_remaining;

  function automatic bit same(input beat_t e, input logic [BEAT_W-1:0] data,
                              input logic [S-1:0] keep, input logic last,
                              input logic [TUSER_W-1:0] user);
    return e.data == data && e.keep == keep && e.last == last && e.user[0] == user[0] &&
        e.user[2] == user[2] && user[3] == 1'b0;
  endfunction

  task automatic port_beat();
    if (tuser[0]) begin
      int skipped;
      bit found;
      skipped = 0;
      found   = 0;
      while (expect_q.size() > 0) begin
        if (expect_q[0].user[0] && same(expect_q[0], tdata, tkeep, tlast, tuser)) begin
          found = 1;
          break;
        end
        if (expect_q[0].user[0]) skipped++;
        void'(expect_q.pop_front());
      end
      check(found, "start beat matches an expected superframe");
      if (!found) return;
      sf_dropped += skipped;
      check(tuser[1] == (expect_q[0].user[1] || skipped > 0 || lost_prev), $sformatf(
            "discontinuity flag %0d (expected %0d, skipped %0d, lost %0d)",
            tuser[1],
            expect_q[0].user[1],
            skipped,
            lost_prev
            ));
      lost_prev = 0;
      void'(expect_q.pop_front());
      port_open = !tlast;
      if (tlast) begin
        if (tuser[2]) sf_aborted++;
        else sf_done++;
      end
      return;
    end

    check(port_open == 1, "body beat inside a superframe");
    if (expect_q.size() > 0 && !expect_q[0].user[0] && same(
            expect_q[0], tdata, tkeep, tlast, tuser
        )) begin
      void'(expect_q.pop_front());
    end else begin
      check(tlast && tuser[2] && tkeep == '0 && tdata == '0, "unexpected beat is a closing beat");
      lost_prev = 1;
      while (expect_q.size() > 0 && !expect_q[0].user[0]) void'(expect_q.pop_front());
    end
    if (tlast) begin
      port_open = 0;
      if (tuser[2]) sf_aborted++;
      else sf_done++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && stat_link.fifo_drop) drops++;
    if (running && rst_n && tvalid && tready) port_beat();
    if (running && rst_n && dp_rst_n && !latency_checked && u_dut.u_fifo.we &&
        u_dut.offer_valid && frm_if.step && expect_q.size() > 0) begin
      // The first written beat of the run completes at a known block.
      latency_checked = 1;
      check(step_count - blk_step[expect_q[0].blk] == LAT_DEMAP, $sformatf(
            "latency %0d steps", step_count - blk_step[expect_q[0].blk]));
    end
    if (!rst_n) check(tvalid == 1'b0, "tvalid low in reset");
  end

  always @(negedge clk) begin
    if (running) drive_cycle();
  end

  // ===========================================================================
  // Scenarios
  // ===========================================================================
  task automatic start_run(input int duty_value, input int ready_value);
    running      = 0;
    duty         = duty_value;
    ready_duty   = ready_value;
    blk_index    = 0;
    sf_pos       = 8 * S;
    valid_on     = 0;
    abort_at     = -1000;
    track_off_at = -1;
    track_on_at  = -1;
    expect_q     = {};
    port_open    = 0;
    lost_prev    = 0;
    sf_done      = 0;
    sf_aborted   = 0;
    sf_dropped   = 0;
    drops        = 0;
    fmt_period   = 0;
    near_grid    = 0;
    model_reset();
    running = 1;
  endtask

  task automatic wait_blocks(input int count);
    int start;
    start = blk_index;
    while (blk_index < start + count) @(negedge clk);
  endtask

  task automatic report(input string name);
    $display("%s: %0d complete, %0d aborted, %0d skipped superframes, %0d drops", name, sf_done,
             sf_aborted, sf_dropped, drops);
  endtask

  task automatic drain();
    int saved;
    saved      = duty;
    duty       = 100;
    valid_on   = 0;
    abort_at   = 1 << 30;
    ready_duty = 100;
    wait_blocks(LB + 40);
    duty = saved;
  endtask

  initial begin
    lcg                = 32'd777;
    cfg_link.cfg       = '0;
    cfg_link.pend      = 1'b0;
    cfg_link.smp_pend  = 1'b0;
    cfg_link.target    = '0;
    model_fmt          = FMT_QPSK;
    fmt_period         = 0;
    near_grid          = 0;
    ctl_link.track     = 1'b1;
    ctl_link.nv        = NV_W'(1024);
    ctl_link.frame_run = 1'b1;
    frm_if.step        = 1'b0;
    frm_if.valid       = 1'b0;
    frm_if.sf_start    = 1'b0;
    frm_if.abort       = 1'b0;
    tready             = 1'b1;
    running            = 0;
    latency_checked    = 0;
    step_count         = 0;
    rst_n              = 1'b0;
    dp_rst_n           = 1'b0;
    repeat (4) @(negedge clk);
    rst_n    = 1'b1;
    dp_rst_n = 1'b1;

    // Normal flow without backpressure, one abort from dl_frame, one track loss
    start_run(100, 100);
    valid_on     = 1;
    sf_pos       = 0;
    abort_at     = 5 * LB + 7;
    track_off_at = 9 * LB + 20;
    track_on_at  = 9 * LB + 30;
    wait_blocks(12 * LB);
    drain();
    report("plain");
    check(latency_checked == 1, "latency checked");
    check(sf_done >= 8, $sformatf("plain: %0d complete superframes", sf_done));
    check(sf_aborted >= 2, $sformatf("plain: %0d aborted superframes", sf_aborted));
    check(sf_dropped == 0 && drops == 0, "plain: nothing dropped");

    // Backpressure with gaps in the steps, FIFO overflow (closing-beat reserve)
    start_run(90, 25);
    valid_on = 0;
    wait_blocks(20 * LB);
    drain();
    report("overflow");
    check(drops > 0, $sformatf("overflow: %0d drops", drops));
    check(sf_aborted + sf_dropped > 0, $sformatf(
          "overflow: %0d aborted, %0d dropped", sf_aborted, sf_dropped));
    check(sf_done > 0, $sformatf("overflow: %0d complete superframes", sf_done));

    // Datapath reset in mid-superframe with the port stalled
    start_run(100, 100);
    wait_blocks(2 * LB + 30);
    ready_duty = 0;
    wait_blocks(8);
    dp_rst_n = 1'b0;
    duty     = 0;
    repeat (6) @(negedge clk);
    dp_rst_n   = 1'b1;
    duty       = 100;
    ready_duty = 100;
    model_reset();
    wait_blocks(3 * LB);
    drain();
    report("dp reset");
    check(sf_aborted >= 1, $sformatf("dp reset: %0d aborted superframes", sf_aborted));
    check(sf_done >= 1, $sformatf("dp reset: %0d complete superframes after it", sf_done));

    // Full reset with beats queued, then an access in the first cycle after it
    start_run(100, 30);
    wait_blocks(2 * LB + 30);
    running  = 0;
    rst_n    = 1'b0;
    dp_rst_n = 1'b0;
    frm_if.step = 1'b0;
    @(negedge clk);
    check(tvalid == 1'b0, "rst: tvalid low in the first reset cycle");
    repeat (3) @(negedge clk);
    rst_n    = 1'b1;
    dp_rst_n = 1'b1;
    check(tvalid == 1'b0 && u_dut.u_fifo.count == 0, "rst: FIFO empty after reset");
    start_run(100, 100);
    wait_blocks(3 * LB);
    drain();
    report("rst");
    check(sf_done >= 1, $sformatf("rst: %0d complete superframes after it", sf_done));

    // Format changes between blocks, symbols on and beyond every grid
    for (int fmt = 1; fmt < 4; fmt++) begin
      start_run(100, 100);
      cfg_link.cfg.fmt = fmt_e'(fmt);
      cfg_link.target  = seq_t'(blk_index + 2);
      cfg_link.pend    = 1'b1;
      near_grid        = 1;
      wait_blocks(4 * LB);
      fmt_period = 2 * LB;
      wait_blocks(12 * LB);
      fmt_period = 0;
      drain();
      report($sformatf("format %0d", fmt));
      check(sf_done >= 8, $sformatf("format %0d: %0d complete superframes", fmt, sf_done));
      check(sf_dropped == 0 && drops == 0, $sformatf("format %0d: nothing dropped", fmt));
    end

    running = 0;
    $display("TEST tb_demap: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_demap failed");
    $finish;
  end

endmodule
