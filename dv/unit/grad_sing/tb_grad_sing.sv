// =============================================================================
// tb_grad_sing.sv : singularity guard testbench, dl_grad and dl_mimo
// =============================================================================

`timescale 1ns / 1ps

module tb_grad_sing;
  import dl_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int CENTRE = MAX_TAPS / 2;
  localparam bit FULL = MAX_TAPS > 8;
  localparam int ERR_LAG = UPD_DELAY - LAT_GRAD;
  localparam int LEAD = 10;
  localparam int PERSIST = 4;
  localparam int LOAD_AHEAD = 12;
  localparam int ACC_MAX_REF = (1 << (ACC_W - 1)) - 1;
  localparam int ACC_MIN_REF = -(1 << (ACC_W - 1));

  // ===========================================================================
  // Clock, reset and links
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n;

  always #1.389 clk = ~clk;

  dl_blk_if blk_link ();
  dl_sym_if sym_link ();
  dl_err_if err_link ();
  dl_coef_if coef_link ();
  dl_shift_if shift_link ();
  dl_tap_if tap_link ();
  dl_cfg_if cfg_link ();
  dl_ctl_if ctl_link ();
  dl_stat_if stat_link ();

  logic step;

  assign blk_link.step = step;
  assign sym_link.step = step;
  assign err_link.step = step;

  dl_mimo u_mimo (
      .clk   (clk),
      .rst_n (rst_n),
      .in    (blk_link),
      .coef  (coef_link),
      .out   (sym_link),
      .cfg_if(cfg_link)
  );

  dl_grad u_grad (
      .clk   (clk),
      .rst_n (rst_n),
      .in    (blk_link),
      .err   (err_link),
      .coef  (coef_link),
      .shift (shift_link),
      .tap   (tap_link),
      .cfg_if(cfg_link),
      .ctl   (ctl_link),
      .stat  (stat_link)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================
  int passed = 0;
  int failed = 0;

  task automatic check(input string what, input logic ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endtask

  // ===========================================================================
  // Reference formulas of the guard
  // ===========================================================================
  function automatic bit in_window(input int m, input int taps);
    return m >= CENTRE - taps / 2 && m < CENTRE + taps / 2;
  endfunction

  function automatic int neg_sat(input int value);
    return (-value > 511) ? 511 : -value;
  endfunction

  function automatic longint absl(input longint value);
    return value < 0 ? -value : value;
  endfunction

  function automatic bit is_low(input taps_t bank, input int taps, input int thresh);
    longint h_re[2][2];
    longint h_im[2][2];
    longint det_re;
    longint det_im;
    longint power;
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        h_re[i][j] = 0;
        h_im[i][j] = 0;
        for (int m = 0; m < MAX_TAPS; m++) begin
          if (in_window(m, taps)) begin
            h_re[i][j] += bank[i][j][m].re;
            h_im[i][j] += bank[i][j][m].im;
          end
        end
      end
    end
    det_re = h_re[0][0] * h_re[1][1] - h_im[0][0] * h_im[1][1]
           - h_re[0][1] * h_re[1][0] + h_im[0][1] * h_im[1][0];
    det_im = h_re[0][0] * h_im[1][1] + h_im[0][0] * h_re[1][1]
           - h_re[0][1] * h_im[1][0] - h_im[0][1] * h_re[1][0];
    power = 0;
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) power += h_re[i][j] ** 2 + h_im[i][j] ** 2;
    end
    return 256 * (absl(det_re) + absl(det_im)) < longint'(thresh) * power;
  endfunction

  function automatic int main_tap(input taps_t bank, input int taps);
    int     best;
    longint best_energy;
    best = -1;
    best_energy = -1;
    for (int m = 0; m < MAX_TAPS; m += 2) begin
      longint energy;
      if (!in_window(m, taps)) continue;
      energy = longint'(bank[0][0][m].re) ** 2 + longint'(bank[0][0][m].im) ** 2
             + longint'(bank[0][1][m].re) ** 2 + longint'(bank[0][1][m].im) ** 2;
      if (energy > best_energy) begin
        best = m;
        best_energy = energy;
      end
    end
    return best;
  endfunction

  function automatic taps_t rebuilt(input taps_t bank, input int taps, input int reference);
    taps_t result;
    result = bank;
    for (int m = 0; m < MAX_TAPS; m++) begin
      int k;
      k = 2 * reference - m;
      result[1][0][m] = '0;
      result[1][1][m] = '0;
      if (in_window(m, taps) && in_window(k, taps)) begin
        result[1][1][m].re = bank[0][0][k].re;
        result[1][1][m].im = TAP_W'(neg_sat(bank[0][0][k].im));
        result[1][0][m].re = TAP_W'(neg_sat(bank[0][1][k].re));
        result[1][0][m].im = bank[0][1][k].im;
      end
    end
    return result;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  seq_t block_seq;
  int step_index;
  int events;
  int event_step[$];
  int issues;
  int second_rebuilds;
  int lows_seen;

  typedef logic [1:0][MAX_TAPS-1:0][2*ACC_W-1:0] acc_row_t;

  // The event is a one-cycle pulse after the step, seen at the next edge
  always @(posedge clk) begin
    if (rst_n && stat_link.sing_event) begin
      events++;
      event_step.push_back(step_index);
    end
  end

  always @(posedge clk) begin
    if (rst_n && u_grad.sing_issue) issues++;
  end

  // The gearbox answers every request at once and lands it at its target
  logic   land_pending;
  seq_t   land_target;
  shift_e land_dir;
  seq_t   request_target;
  logic   request_seen;

  always @(negedge clk) begin
    shift_link.done   <= 1'b0;
    shift_link.reject <= 1'b0;
    if (rst_n && shift_link.req && !shift_link.done && !land_pending) begin
      shift_link.done <= 1'b1;
      land_pending   = 1'b1;
      land_target    = shift_link.target;
      land_dir       = shift_link.dir;
      request_seen   = 1'b1;
      request_target = shift_link.target;
    end
  end

  always @(posedge clk) begin
    if (tap_link.load_done) tap_link.load_req = 1'b0;
  end

  function automatic cfg_t guard_cfg(input int taps, input int thresh, input bit freeze,
                                     input bit centroid);
    cfg_t cfg;
    cfg                  = '0;
    cfg.num_taps         = 5'(taps);
    cfg.num_samp         = 6'(SYMBOLS);
    cfg.mu_shift         = 5'd8;
    cfg.eq_freeze        = freeze;
    cfg.centroid_en      = centroid;
    cfg.centroid_thresh  = 16'd0;
    cfg.centroid_persist = 8'd1;
    cfg.sing_en          = 1'b1;
    cfg.sing_thresh      = 8'(thresh);
    return cfg;
  endfunction

  // One block step with the error of block seq - ERR_LAG
  bit error_on;

  task automatic one_step();
    blk_sb_t  sb;
    smp_blk_t data;
    @(negedge clk);
    sb      = '0;
    sb.live = 1'b1;
    sb.seq  = block_seq;
    if (land_pending && block_seq == land_target) begin
      sb.shift      = land_dir;
      sb.shift_taps = 1'b1;
      land_pending  = 1'b0;
    end
    for (int p = 0; p < 2; p++) begin
      for (int l = 0; l < LANES; l++) begin
        data[p][l].re = SMP_W'($urandom_range(200) - 100);
        data[p][l].im = SMP_W'($urandom_range(200) - 100);
      end
    end
    blk_link.sb = sb;
    blk_link.data = data;
    err_link.seq = block_seq - seq_t'(ERR_LAG);
    err_link.valid = error_on;
    for (int i = 0; i < 2; i++) begin
      for (int n = 0; n < SYMBOLS; n++) begin
        err_link.e[i][n].re = ERR_W'($urandom_range(100) - 50);
        err_link.e[i][n].im = ERR_W'($urandom_range(100) - 50);
      end
    end
    step = 1'b1;
    @(posedge clk);
    #0.1;
    step_index++;
    block_seq++;
    @(negedge clk);
    step = 1'b0;
    @(posedge clk);
    #0.1;
  endtask

  task automatic start(input cfg_t cfg);
    cfg_link.cfg      = cfg;
    cfg_link.pend     = 1'b0;
    cfg_link.smp_pend = 1'b0;
    cfg_link.target   = '0;
    ctl_link.eq_run   = 1'b0;
    ctl_link.eq_init  = 1'b0;
    ctl_link.eq_kick  = KICK_NONE;
    ctl_link.err_mode = ERR_CMA;
    tap_link.snap_req = 1'b0;
    tap_link.load_req = 1'b0;
    step              = 1'b0;
    error_on          = 1'b0;
    land_pending      = 1'b0;
    request_seen      = 1'b0;
    rst_n             = 1'b0;
    block_seq         = '0;
    step_index        = 0;
    events            = 0;
    event_step.delete();
    issues = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic request_load(input taps_t bank, input int target);
    tap_link.load_req    = 1'b1;
    tap_link.load_target = seq_t'(target);
    tap_link.load_taps   = bank;
  endtask

  // Runs to the step of block target, so coef.taps holds the bank tagged target
  task automatic run_to(input int target);
    while (step_index < target) one_step();
  endtask

  // ===========================================================================
  // Bank makers
  // ===========================================================================
  function automatic tap_t random_tap(input int span);
    tap_t tap;
    tap.re = TAP_W'(int'($urandom_range(2 * span)) - span);
    tap.im = TAP_W'(int'($urandom_range(2 * span)) - span);
    return tap;
  endfunction

  // X row with a dominant tap at main (any parity), Y row equal to the X row
  function automatic taps_t singular_bank(input int taps, input int main, input int kind);
    taps_t bank;
    for (int j = 0; j < 2; j++) begin
      for (int m = 0; m < MAX_TAPS; m++) begin
        bank[0][j][m] = in_window(m, taps) ? random_tap(60) : random_tap(500);
      end
    end
    bank[0][0][main].re = TAP_W'(300 + $urandom_range(150));
    if (kind == 1) begin
      // Two on-time taps of equal energy
      bank[0][0][main+2] = bank[0][0][main];
      bank[0][1][main+2] = bank[0][1][main];
    end else if (kind == 2) begin
      // Rails, so the mirror meets -512
      for (int m = 0; m < MAX_TAPS; m += 3) begin
        bank[0][0][m].im = -10'sd512;
        bank[0][1][m].re = -10'sd512;
      end
      bank[0][0][main].re = 10'sd511;
      bank[0][0][main].im = 10'sd511;
    end
    bank[1] = bank[0];
    return bank;
  endfunction

  // ===========================================================================
  // Reference kick of the accumulators
  // ===========================================================================
  function automatic int sat_acc(input longint value);
    if (value > longint'(ACC_MAX_REF)) return ACC_MAX_REF;
    if (value < longint'(ACC_MIN_REF)) return ACC_MIN_REF;
    return int'(value);
  endfunction

  function automatic int three_quarters(input longint value);
    return sat_acc(value - (value >>> 2));
  endfunction

  function automatic acc_bank_t kicked(input acc_bank_t acc, input kick_e kind);
    acc_bank_t result;
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        for (int m = 0; m < MAX_TAPS; m++) begin
          longint re;
          longint im;
          longint other_re;
          longint other_im;
          re       = longint'(acc[i][j][m].re);
          im       = longint'(acc[i][j][m].im);
          other_re = longint'(acc[1-i][j][m].re);
          other_im = longint'(acc[1-i][j][m].im);
          if (kind == KICK_CPLX) begin
            result[i][j][m].re = ACC_W'(three_quarters(re - other_im));
            result[i][j][m].im = ACC_W'(three_quarters(im + other_re));
          end else if (i == 0) begin
            result[i][j][m].re = ACC_W'(three_quarters(re - other_re));
            result[i][j][m].im = ACC_W'(three_quarters(im - other_im));
          end else begin
            result[i][j][m].re = ACC_W'(three_quarters(re + other_re));
            result[i][j][m].im = ACC_W'(three_quarters(im + other_im));
          end
        end
      end
    end
    return result;
  endfunction

  function automatic tap_t tap_of_acc(input tap_acc_t value);
    tap_t tap;
    int   re;
    int   im;
    re     = (int'(value.re) + 8192) >>> 14;
    im     = (int'(value.im) + 8192) >>> 14;
    tap.re = TAP_W'((re > 511) ? 511 : re);
    tap.im = TAP_W'((im > 511) ? 511 : im);
    return tap;
  endfunction

  function automatic acc_bank_t bank_acc(input taps_t bank);
    acc_bank_t acc;
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        for (int m = 0; m < MAX_TAPS; m++) begin
          acc[i][j][m].re = ACC_W'(int'(bank[i][j][m].re) * 16384);
          acc[i][j][m].im = ACC_W'(int'(bank[i][j][m].im) * 16384);
        end
      end
    end
    return acc;
  endfunction

  function automatic taps_t bank_of(input acc_bank_t acc);
    taps_t bank;
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        for (int m = 0; m < MAX_TAPS; m++) bank[i][j][m] = tap_of_acc(acc[i][j][m]);
      end
    end
    return bank;
  endfunction

  // ===========================================================================
  // Cases
  // ===========================================================================
  // Singular bank loaded at block L: decision on the fourth bank, rebuild at
  // R = L + 3 + LEAD
  task automatic formula_case(input int taps, input int main, input int kind);
    taps_t bank;
    taps_t expected;
    int    load_at;
    int    rebuild_at;
    int    reference;
    string name;
    start(guard_cfg(taps, 16, 0, 0));
    bank       = singular_bank(taps, main, kind);
    load_at    = UPD_DELAY + 8;
    rebuild_at = load_at + PERSIST - 1 + LEAD;
    reference  = main_tap(bank, taps);
    expected   = rebuilt(bank, taps, reference);
    $sformat(name, "N=%0d main=%0d kind=%0d ref=%0d", taps, main, kind, reference);
    request_load(bank, load_at);
    run_to(load_at);
    check({name, " loaded"}, coef_link.load && coef_link.taps == bank);
    check({name, " detected as low"}, is_low(bank, taps, 16));
    run_to(rebuild_at - 1);
    check({name, " no rebuild before R"}, events == 0 && coef_link.taps == bank);
    run_to(rebuild_at);
    check({name, " tag R"}, coef_link.tag == seq_t'(rebuild_at));
    check({name, " mirror at R"}, coef_link.taps == expected);
    check({name, " one event after R-1"}, events == 1 && event_step[0] == rebuild_at);
    one_step();
    check({name, " active bank at R"}, coef_link.active == expected);
    // A mirror that the zero fill cuts short can leave the bank low
    run_to(rebuild_at + UPD_DELAY + 20);
    check({name, " second rebuild only for a low rebuilt bank"}, events == (is_low(
          expected, taps, 16) ? 2 : 1));
    second_rebuilds += is_low(expected, taps, 16);
    if (coef_link.taps != expected) begin
      for (int j = 0; j < 2; j++) begin
        for (int m = 0; m < MAX_TAPS; m++) begin
          if (coef_link.taps[1][j][m] != expected[1][j][m])
            $display(
                "  m=%0d j=%0d seen %0d,%0d expected %0d,%0d",
                m,
                j,
                coef_link.taps[1][j][m].re,
                coef_link.taps[1][j][m].im,
                expected[1][j][m].re,
                expected[1][j][m].im
            );
        end
      end
    end
  endtask

  // Random Y rows around the singular one: the event follows the formula
  task automatic threshold_case(input int taps, input int spread, input int thresh);
    taps_t bank;
    int    load_at;
    bit    low;
    string name;
    start(guard_cfg(taps, thresh, 0, 0));
    bank = singular_bank(taps, CENTRE, 0);
    for (int j = 0; j < 2; j++) begin
      for (int m = 0; m < MAX_TAPS; m++) begin
        tap_t delta;
        delta = random_tap(spread);
        bank[1][j][m].re = bank[1][j][m].re + delta.re;
        bank[1][j][m].im = bank[1][j][m].im + delta.im;
      end
    end
    bank[1][1][CENTRE].re = bank[1][1][CENTRE].re + TAP_W'(spread);
    low                   = is_low(bank, taps, thresh);
    load_at               = UPD_DELAY + 8;
    $sformat(name, "threshold N=%0d spread=%0d thresh=%0d low=%0d", taps, spread, thresh, low);
    request_load(bank, load_at);
    run_to(load_at + PERSIST - 1 + LEAD + 4);
    check(name, events == (low ? 1 : 0));
    lows_seen += low;
    if (events != (low ? 1 : 0))
      $display(
          "  events %0d first at %0d, load %0d",
          events,
          event_step.size() > 0 ? event_step[0] : -1,
          load_at
      );
  endtask


  // A kick of a loaded bank, with taps at both rails for the saturation
  task automatic kick_case(input kick_e kind, input int span);
    taps_t     bank;
    acc_bank_t held;
    int        load_at;
    string     name;
    name = $sformatf("kick %s of span %0d", kind.name(), span);
    start(guard_cfg(MAX_TAPS, 0, 0, 0));
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        for (int m = 0; m < MAX_TAPS; m++) bank[i][j][m] = random_tap(span);
      end
    end
    bank[0][0][CENTRE] = '{re: 10'sd511, im: -10'sd512};
    bank[1][0][CENTRE] = '{re: 10'sd511, im: -10'sd512};
    load_at = UPD_DELAY + 8;
    request_load(bank, load_at);
    run_to(load_at + 2);
    tap_link.load_req = 1'b0;
    held = u_grad.acc;
    ctl_link.eq_kick = kind;
    one_step();
    ctl_link.eq_kick = KICK_NONE;
    check({name, ": accumulators"}, u_grad.acc == kicked(held, kind));
    one_step();
    check({name, ": bank"}, coef_link.taps == bank_of(kicked(held, kind)));
    check({name, ": no event"}, events == 0);
  endtask

  // A rebuild that meets a tap load, eq_init, a kick or freeze is cancelled
  task automatic meeting_case(input int kind);
    taps_t bank;
    taps_t other;
    int    load_at;
    int    rebuild_at;
    string name;
    start(guard_cfg(MAX_TAPS, 16, kind == 2, 0));
    bank       = singular_bank(MAX_TAPS, CENTRE, 0);
    other      = singular_bank(MAX_TAPS, CENTRE - 2, 0);
    other[1]   = rebuilt(other, MAX_TAPS, main_tap(other, MAX_TAPS)) [1];
    load_at    = UPD_DELAY + 8;
    rebuild_at = load_at + PERSIST - 1 + LEAD;
    request_load(bank, load_at);
    run_to(load_at + 1);
    if (kind == 0) request_load(other, rebuild_at);
    run_to(rebuild_at - 1);
    if (kind == 1) ctl_link.eq_init = 1'b1;
    if (kind == 3) ctl_link.eq_kick = KICK_CPLX;
    one_step();
    ctl_link.eq_init = 1'b0;
    ctl_link.eq_kick = KICK_NONE;
    case (kind)
      0: begin
        name = "meeting a tap load";
        check({name, ": load wins"}, coef_link.taps == other);
      end
      1: begin
        name = "meeting eq_init";
        check({name, ": spike wins"},
              coef_link.taps[0][0][CENTRE].re == 10'sd256
              && coef_link.taps[1][1][CENTRE].re == 10'sd256 && coef_link.taps[1][0] == '0);
      end
      3: begin
        name = "meeting a kick";
        check({name, ": kick wins"}, coef_link.taps == bank_of(kicked(bank_acc(bank), KICK_CPLX)));
      end
      default: begin
        name = "meeting a freeze";
        check({name, ": taps hold"}, coef_link.taps == bank);
      end
    endcase
    check({name, ": no event"}, events == 0);
    // The hold ends at R + D, after which a persisting singularity is decided again
    run_to(rebuild_at + UPD_DELAY + PERSIST + LEAD + 2);
    if (kind == 2) check({name, ": cancelled again later"}, events == 0 && issues == 2);
    else if (kind == 0) check({name, ": healthy load stays"}, events == 0);
    else if (kind == 3) check({name, ": singular kicked bank decided again"}, issues == 2);
    else check({name, ": spike stays"}, events == 0);
  endtask

  // A rebuild due in the step of a landing block is cancelled, one due a
  // step earlier is carried out and shifted with the bank
  task automatic landing_case(input int offset);
    taps_t bank;
    taps_t imbalanced;
    int    load_at;
    int    rebuild_at;
    int    landing_at;
    string name;
    start(guard_cfg(MAX_TAPS, 16, 0, 1));
    imbalanced = '0;
    imbalanced[0][0][CENTRE+2].re = 10'sd200;
    imbalanced[1][1][CENTRE+2].re = 10'sd200;
    imbalanced[1][1][CENTRE].re = 10'sd100;
    imbalanced[0][0][CENTRE].re = 10'sd100;
    request_load(imbalanced, UPD_DELAY + 4);
    while (!request_seen) one_step();
    landing_at = int'(request_target);
    bank       = singular_bank(MAX_TAPS, CENTRE, 0);
    rebuild_at = landing_at + 1 - offset;
    load_at    = rebuild_at - PERSIST + 1 - LEAD;
    request_load(bank, load_at);
    run_to(rebuild_at);
    $sformat(name, "landing at R-1+%0d", offset);
    if (offset == 0) begin
      check({name, ": cancelled"}, events == 0);
    end else begin
      check({name, ": carried out"}, events == 1 && event_step[0] == rebuild_at);
      check({name, ": mirror at R"}, coef_link.taps == rebuilt(
            bank, MAX_TAPS, main_tap(bank, MAX_TAPS)));
    end
    run_to(landing_at + 2);
    check({name, ": landed"}, !land_pending);
  endtask

  // Updates of blocks before R that land after it reach the X rows only
  task automatic discard_case();
    taps_t bank;
    acc_row_t y_before;
    int    load_at;
    int    rebuild_at;
    bit    x_moved;
    bit    y_held;
    bit    y_moved;
    start(guard_cfg(MAX_TAPS, 16, 0, 0));
    bank       = singular_bank(MAX_TAPS, CENTRE, 0);
    load_at    = UPD_DELAY + 70;
    rebuild_at = load_at + PERSIST - 1 + LEAD;
    request_load(bank, load_at);
    // Updates land LAT_GRAD - 1 steps after their error, so the four
    // evaluated banks stay as loaded
    run_to(load_at + PERSIST);
    error_on = 1'b1;
    run_to(rebuild_at);
    check("discard: rebuilt", events == 1);
    y_before = u_grad.acc[1];
    x_moved  = 1'b0;
    y_held   = 1'b1;
    for (int k = 0; k < UPD_DELAY - 1; k++) begin
      acc_row_t x_now;
      x_now = u_grad.acc[0];
      one_step();
      if (u_grad.acc[0] != x_now) x_moved = 1'b1;
      if (u_grad.acc[1] != y_before) y_held = 1'b0;
    end
    check("discard: X rows updated", x_moved);
    check("discard: Y rows held", y_held);
    y_moved = 1'b0;
    for (int k = 0; k < 4; k++) begin
      one_step();
      if (u_grad.acc[1] != y_before) y_moved = 1'b1;
    end
    check("discard: Y rows updated after the window", y_moved);
  endtask

  initial begin
    void'($urandom(11));
    // Mirror against the formula at every tap count
    second_rebuilds = 0;
    for (int taps = 8; taps <= MAX_TAPS; taps += 4) begin
      formula_case(taps, CENTRE, 0);
      formula_case(taps, CENTRE - taps / 2, 0);
      formula_case(taps, CENTRE + taps / 2 - 2, 2);
      formula_case(taps, CENTRE + taps / 2 - 1, 0);
      formula_case(taps, CENTRE - 2, 1);
      formula_case(taps, CENTRE + 1 - 2 * (taps / 8), 0);
    end

    $display("formula cases with a low rebuilt bank: %0d", second_rebuilds);

    // Detection against the formula
    lows_seen = 0;
    for (int k = 0; k < 24; k++) begin
      threshold_case(8 + 4 * (k % ((MAX_TAPS - 4) / 4)), 4 + k * 8, (k % 3 == 0) ? 16 : 60);
    end

    $display("threshold cases: %0d of 24 low", lows_seen);
    check("both outcomes of the threshold", lows_seen > 4 && lows_seen < 20);

    // Meetings
    for (int kind = 0; kind < 4; kind++) meeting_case(kind);

    // Kicks of the accumulators against the formula
    for (int k = 0; k < 4; k++) begin
      kick_case(KICK_REAL, (k < 2) ? 200 : 511);
      kick_case(KICK_CPLX, (k < 2) ? 200 : 511);
    end
    landing_case(0);
    landing_case(1);
    discard_case();

    $display("TEST tb_grad_sing: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_grad_sing failed");
    $finish;
  end

endmodule
