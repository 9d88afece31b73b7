// =============================================================================
// tb_top_tests_mon.svh : interrupt and counter tests of the monitor
// =============================================================================

// ===========================================================================
// irq_mask: sticky bits, IRQ_MASK, W1C strobes and the irq port
// ===========================================================================
// A snapshot and a tap load aimed far ahead are cancelled by a datapath
// reset, which sets SNAP_CANCEL and LOAD_CANCEL without traffic.
function automatic void check_irq(bit expected, string label);
  check(irq === expected, $sformatf("%s: irq %b", label, irq));
endfunction

task automatic expect_pending(logic [31:0] expected, string label);
  logic [31:0] word;
  rd("IRQ_PEND", word);
  check(word == expected, $sformatf("%s: IRQ_PEND %h, expected %h", label, word, expected));
endtask

task automatic test_irq_mask();
  logic [31:0] word;
  logic [31:0] snap_cancel;
  logic [31:0] load_cancel;
  logic [31:0] both;
  snap_cancel = mask_of("ERR_SNAP_CANCEL");
  load_cancel = mask_of("ERR_LOAD_CANCEL");
  both        = snap_cancel | load_cancel;

  // No estimate yet: NV shows NV_DEFAULT
  rd("NV_DEFAULT", word);
  bus.expect_read(addr_of("NV"), word & mask_of("NV_DEFAULT_NV"), mask_of("NV_NV"),
                  "NV shows NV_DEFAULT before the first estimate");
  bus.expect_read(addr_of("STATUS"), 32'h0, mask_of("STATUS_NV_VALID"), "NV_VALID clear");
  bus.expect_read(addr_of("EST_COUNT"), 32'h0, mask_of("EST_COUNT_COUNT"), "no estimate counted");

  // Both requests pending, then cancelled
  wr("SNAP_TARGET", put("SNAP_TARGET_SEQ", 16'h4000));
  wr("LOAD_TARGET", put("LOAD_TARGET_SEQ", 16'h5000));
  wr("TAP_CTRL", put("TAP_CTRL_SNAP_REQ", 1) | put("TAP_CTRL_SNAP_AT", 1) | put(
     "TAP_CTRL_LOAD_REQ", 1) | put("TAP_CTRL_LOAD_AT", 1));
  rd("STATUS", word);
  check(get(word, "STATUS_SNAP_PEND") == 1 && get(word, "STATUS_LOAD_PEND") == 1,
        "snapshot and load pending");
  dp_reset_pulse(4);
  wait_cycles(4);
  rd("ERR_STATUS", word);
  check((word & both) == both, $sformatf("both cancels sticky (%h)", word));
  expect_pending(32'h0, "mask clear");
  check_irq(0, "mask clear");

  // One bit enabled
  wr("IRQ_MASK", snap_cancel);
  wait_cycles(3);
  check_irq(1, "SNAP_CANCEL enabled");
  expect_pending(snap_cancel, "SNAP_CANCEL enabled");

  // Both enabled, one cleared: the other keeps irq high
  wr("IRQ_MASK", both);
  wr("ERR_STATUS", snap_cancel);
  wait_cycles(3);
  rd("ERR_STATUS", word);
  check((word & both) == load_cancel, $sformatf("W1C clears SNAP_CANCEL only (%h)", word));
  expect_pending(load_cancel, "LOAD_CANCEL left");
  check_irq(1, "LOAD_CANCEL left");

  // A W1C whose byte strobe is low clears nothing
  bus.write(addr_of("ERR_STATUS"), load_cancel, 4'b1011);
  wait_cycles(3);
  rd("ERR_STATUS", word);
  check((word & load_cancel) == load_cancel, "W1C without its byte strobe clears nothing");
  check_irq(1, "W1C without strobe");

  // Mask removed: irq falls, the sticky bit stays
  wr("IRQ_MASK", 32'h0);
  wait_cycles(3);
  check_irq(0, "mask removed");
  expect_pending(32'h0, "mask removed");
  rd("ERR_STATUS", word);
  check((word & load_cancel) == load_cancel, "sticky bit kept under a cleared mask");

  // Mask written over a set bit raises irq again
  wr("IRQ_MASK", load_cancel);
  wait_cycles(3);
  check_irq(1, "mask over a set bit");

  // W1C with its strobe: irq falls
  bus.write(addr_of("ERR_STATUS"), load_cancel, 4'b0100);
  wait_cycles(3);
  check_irq(0, "last pending bit cleared");
  expect_pending(32'h0, "last pending bit cleared");
  rd("ERR_STATUS", word);
  check((word & both) == 0, $sformatf("both cancels cleared (%h)", word));
  wr("IRQ_MASK", 32'h0);
endtask

// ===========================================================================
// cnt_drop: FIFO drops counted per superframe, then CNT_CLEAR
// ===========================================================================
// The sink holds ready low for +hold cycles in tracking, so the output FIFO
// fills. The writer then drops the first beat of every superframe that
// starts, counting one drop each (Demapper, FIFO writer actions), so the
// count follows the input blocks of the hold divided by the superframe
// length in blocks, within a few superframes for the pipeline and the fill.
// Saturation at 0xFFFF would take 65,535 superframes, over four million
// cycles, and is not run.
task automatic test_cnt_drop();
  bit            tracking;
  logic   [31:0] word;
  longint        hold;
  longint        value;
  longint        drops;
  longint        blocks;
  longint        expected;
  int            frame_blocks;
  if (!$value$plusargs("hold=%d", hold)) hold = 20000;
  configure_link();
  start_link(1);
  wait_track(60000, tracking);
  check(tracking, "acquisition reaches tracking");
  if (!tracking) return;
  wait_frames(3, 60000);
  rd("CNT_SLIP", word);
  check(get(word, "CNT_SLIP_FIFO_DROP") == 0, "no drop before the hold");

  // Estimates made and handed over in tracking
  rd("STATUS", word);
  check(get(word, "STATUS_NV_VALID") == 1, "NV holds an estimate");
  rd("ERR_STATUS", word);
  check(get(word, "ERR_NV_UPDATE") == 1, "NV_UPDATE set by the handover");
  rd_field("EST_COUNT", "EST_COUNT_COUNT", value);
  check(value > 0, $sformatf("estimates counted (%0d)", value));
  read_counter("CNT_HDR", "HDR_SEEN", value);
  check(value > 0, $sformatf("headers seen counted (%0d)", value));

  // Hold, counting the input blocks
  frame_blocks    = (64 + period * groups) / SYMBOLS;
  sink.hold_from  = cycle + 2;
  sink.hold_until = cycle + 2 + hold;
  blocks          = 0;
  repeat (int'(hold) + 2) begin
    @(posedge clk);
    if (in_valid === 1'b1) blocks++;
  end
  wait_cycles(200);
  read_counter("CNT_SLIP", "FIFO_DROP", drops);
  expected = blocks / frame_blocks;
  check(drops >= expected - 3 && drops <= expected + 3, $sformatf(
        "one drop per superframe in the hold (%0d drops, %0d blocks, %0d superframes)",
        drops,
        blocks,
        expected
        ));
  read_counter("CNT_SLIP", "EB_SLIP", value);
  check(value == 0, "no elastic-buffer slip in the hold");
  rd("ERR_STATUS", word);
  check(get(word, "ERR_FIFO_DROP") == 1, "FIFO_DROP sticky bit set");

  // Beats flow again without further drops, then the counters are cleared
  wait_frames(3, 60000);
  read_counter("CNT_SLIP", "FIFO_DROP", value);
  check(value == drops, $sformatf("no drop after the hold (%0d)", value - drops));
  wr("CTRL", put("CTRL_CNT_CLEAR", 1));
  read_counter("CNT_SLIP", "FIFO_DROP", value);
  check(value == 0, $sformatf("CNT_CLEAR clears FIFO_DROP (%0d)", value));
  read_counter("CNT_LOCK", "LOCK", value);
  check(value == 0, $sformatf("CNT_CLEAR clears CNT_LOCK.LOCK (%0d)", value));
  rd("ERR_STATUS", word);
  check(get(word, "ERR_FIFO_DROP") == 1, "CNT_CLEAR leaves the sticky bits");
endtask

// ===========================================================================
// acq_timeout: a state whose timeout is shorter than its dwell
// ===========================================================================
// The ACQ_TIME word of the state named by +state gets a dwell 64 steps
// above its timeout, so the state can only end by the timeout whatever its
// lock test says, and the machine restarts from it for as long as the
// setting stands. A timeout of 1 in ACQ_AGC restarts in every step, which
// takes CNT_ACQ.RESTART to 0xFFFF in about 65,535 steps (+saturate). The
// normal timing is then restored under a datapath reset and the link must
// reach tracking.
function automatic int state_code(string name);
  case (name)
    "agc":    return int'(regs.get("DL_ACQ_AGC"));
    "timing": return int'(regs.get("DL_ACQ_TIMING"));
    "cma":    return int'(regs.get("DL_ACQ_CMA"));
    "rde":    return int'(regs.get("DL_ACQ_RDE"));
    "frame":  return int'(regs.get("DL_ACQ_FRAME"));
    "foe_da": return int'(regs.get("DL_ACQ_FOE_DA"));
    default:  return -1;
  endcase
endfunction

task automatic test_acq_timeout();
  string         state_name;
  int            state;
  int            timeout;
  int            path       [$];
  int            highest;
  bit            tracking;
  bit            saturate;
  longint        start;
  longint        restarts;
  longint        value;
  logic   [31:0] word;
  logic   [31:0] normal;
  if (!$value$plusargs("state=%s", state_name)) state_name = "agc";
  if (!$value$plusargs("timeout=%d", timeout)) timeout = 32;
  saturate = $test$plusargs("saturate");
  state    = state_code(state_name);
  check(state >= 0, {"known state ", state_name});
  if (state < 0) return;

  rate_setup();
  fiber.freq_offset = freq_offset;
  write_format(fmt_code);
  rate_registers();
  bus.read(addr_of("ACQ_TIME", state), normal);
  bus.write(addr_of("ACQ_TIME", state), put("ACQ_TIME_DWELL", timeout + 64) | put(
            "ACQ_TIME_TIMEOUT", timeout));
  configure_link();
  wr("IRQ_MASK", mask_of("ERR_ACQ_TIMEOUT"));
  irq_seen  = 0;
  irq_watch = 1;
  start_link(1);

  // Restarts from the state, never past it
  start    = cycle;
  restarts = 0;
  highest  = 0;
  while (cycle - start < 100000 && restarts < 4) begin
    rd_field("STATUS", "STATUS_ACQ_STATE", value);
    if (path.size() == 0 || path[$] != int'(value)) path.push_back(int'(value));
    if (int'(value) > highest) highest = int'(value);
    read_counter("CNT_ACQ", "RESTART", restarts);
    wait_cycles(16);
  end
  $display("INFO acq_timeout %s: %0d restarts by cycle %0d, states %s", state_name, restarts,
           cycle - start, path.size() > 40 ? "(many)" : path_text(path));
  check(restarts >= 4, $sformatf("%s: %0d restarts counted", state_name, restarts));
  check(highest == state, $sformatf(
        "%s: highest state %0d, expected %0d", state_name, highest, state));
  rd("ERR_STATUS", word);
  check(get(word, "ERR_ACQ_TIMEOUT") == 1 && get(word, "ERR_ACQ_RESTART") == 1, {
        state_name, ": ACQ_TIMEOUT and ACQ_RESTART set"});
  check(get(word, "ERR_TRACK") == 0, {state_name, ": tracking never entered"});
  check(get(word, "ERR_SLIP_BURST") == 0 && get(word, "ERR_SNR_LOW") == 0, {
        state_name, ": no other restart cause"});
  check(irq_seen, {state_name, ": timeout interrupt raised"});
  read_counter("CNT_LOCK", "LOCK", value);
  check(value == 0, $sformatf("%s: CNT_LOCK.LOCK is 0 (%0d)", state_name, value));

  // Restart counter held at its limit, then cleared while it still counts
  if (saturate) begin
    while (cycle - start < 400000 && restarts != 16'hFFFF) begin
      wait_cycles(1024);
      read_counter("CNT_ACQ", "RESTART", restarts);
    end
    $display("INFO acq_timeout %s: CNT_ACQ.RESTART %0d at cycle %0d", state_name, restarts,
             cycle - start);
    check(restarts == 16'hFFFF, $sformatf("%s: restart counter reaches 0xFFFF", state_name));
    wait_cycles(2000);
    read_counter("CNT_ACQ", "RESTART", restarts);
    check(restarts == 16'hFFFF, $sformatf(
          "%s: restart counter held at 0xFFFF (%0d)", state_name, restarts));
    wr("CTRL", put("CTRL_CNT_CLEAR", 1));
    read_counter("CNT_ACQ", "RESTART", restarts);
    check(restarts < 64, $sformatf("%s: CNT_CLEAR restarts the count (%0d)", state_name, restarts));
    wait_cycles(200);
    read_counter("CNT_ACQ", "RESTART", value);
    check(value > restarts, $sformatf(
          "%s: counting goes on after the clear (%0d)", state_name, value));
  end

  // Normal timing restored: the link acquires
  irq_watch = 0;
  bus.write(addr_of("ACQ_TIME", state), normal);
  dp_reset_pulse(4);
  wr("ERR_STATUS", 32'hFFFF_FFFF);
  wait_track_path(200000, tracking, path);
  $display("INFO acq_timeout %s: states %s after the restore", state_name, path_text(path));
  check(tracking, {state_name, ": tracking after the timing is restored"});
  wr("IRQ_MASK", 32'h0);
endtask

// ===========================================================================
// relock: output released only after the receiver has settled
// ===========================================================================
// A floor of 0xFFFF on ACQ_LIMIT.SNR_FLOOR restarts the acquisition at the
// next estimate (SNR_LOW), and a floor of 0 lets it acquire again. Every
// superframe delivered after a relock must align with a transmitted one, so
// a superframe turned by a quarter turn or released before the frequency has
// settled fails in the sink.
task automatic link_from_reset(output bit tracking, ref int path[$]);
  rate_setup();
  fiber.freq_offset = freq_offset;
  write_format(fmt_code);
  rate_registers();
  impaired_registers();
  configure_link();
  start_link(1);
  wait_track_path(200000, tracking, path);
endtask

task automatic commit_snr_floor(longint floor, string label);
  bit done;
  set_field("ACQ_LIMIT", "ACQ_LIMIT_SNR_FLOOR", floor);
  wr("CTRL", put("CTRL_COMMIT", 1));
  wait_commit(40000, done);
  check(done, $sformatf("%s: SNR_FLOOR %0h committed", label, floor));
endtask

task automatic test_relock();
  bit            tracking;
  int            path     [$];
  int            relocks;
  int            early;
  string         label;
  longint        restarts;
  longint        value;
  longint        start;
  longint        errors_before;
  longint        frames_before;
  longint        slips_x;
  longint        slips_y;
  longint        after_x;
  longint        after_y;
  logic   [31:0] word;
  if (!$value$plusargs("relocks=%d", relocks)) relocks = 3;
  if (!$value$plusargs("early=%d", early)) early = 5;
  want_model = 1;
  link_from_reset(tracking, path);
  $display("INFO relock: states %s", path_text(path));
  check(tracking, "first acquisition reaches tracking");
  if (!tracking) return;
  wait_frames(3, 100000);

  for (int round = 1; round <= relocks; round++) begin
    label = $sformatf("relock %0d", round);

    // Floor above the link SNR
    read_counter("CNT_ACQ", "RESTART", restarts);
    wr("ERR_STATUS", mask_of("ERR_SNR_LOW") | mask_of("ERR_ACQ_RESTART"));
    commit_snr_floor(16'hFFFF, label);
    start = cycle;
    do begin
      wait_cycles(64);
      read_counter("CNT_ACQ", "RESTART", value);
    end while (value == restarts && cycle - start < 60000);
    check(value > restarts, $sformatf("%s: acquisition restarted", label));
    rd("ERR_STATUS", word);
    check(get(word, "ERR_SNR_LOW") == 1, $sformatf("%s: SNR_LOW set", label));

    // Floor off, acquisition again
    commit_snr_floor(0, label);
    errors_before = sink.bit_errors;
    frames_before = sink.frames_ok;
    read_counter("CNT_CSLIP", "X", slips_x);
    read_counter("CNT_CSLIP", "Y", slips_y);
    wait_track_path(200000, tracking, path);
    $display("INFO %s: states %s", label, path_text(path));
    check(tracking, $sformatf("%s: tracking again", label));
    if (!tracking) return;

    // First superframes after the release
    wait_good_frames(early, 100000);
    read_counter("CNT_CSLIP", "X", after_x);
    read_counter("CNT_CSLIP", "Y", after_y);
    $display("INFO %s: %0d superframes, %0d bit errors, cycle slips %0d and %0d after the release",
             label, sink.frames_ok - frames_before, sink.bit_errors - errors_before,
             after_x - slips_x, after_y - slips_y);
    check(sink.frames_ok - frames_before >= early, $sformatf(
          "%s: %0d superframes delivered", label, sink.frames_ok - frames_before));
    check(sink.errors == 0, $sformatf("%s: every superframe matches a transmitted one", label));
  end

  check_ber_far("relock", qam_ber(tx.bits_per_symbol, ebn0 - penalty_db));
  check_no_slip("relock");
endtask

// ===========================================================================
// release_qam: errors counted from the first beat of 16QAM and 64QAM
// ===========================================================================
// DD-LMS must settle before the first superframe is released, so the bit
// errors from the first beat on stay close to the AWGN curve at the SNR of
// the row. The start-up settings include DC_SHIFT 14 committed once TRACK is
// set.
task automatic test_release_qam();
  bit     tracking;
  bit     done;
  int     path     [$];
  int     frames;
  longint previous;
  longint counted;
  string  errors;
  if (!$value$plusargs("frames=%d", frames)) frames = 10;
  want_model = 1;
  link_from_reset(tracking, path);
  $display("INFO release_qam: states %s", path_text(path));
  check(tracking, "acquisition reaches tracking");
  if (!tracking) return;
  if ($test$plusargs("startup") && fmt_code != 0) tracking_settings();

  // Errors of every superframe from the first one
  errors   = "";
  previous = 0;
  counted  = 0;
  while (counted < frames && sink.errors == 0) begin
    wait_good_frames(1, 100000);
    if (sink.frames_ok == counted) break;
    counted = sink.frames_ok;
    errors  = {errors, $sformatf(" %0d", sink.bit_errors - previous)};
    previous = sink.bit_errors;
  end
  $display("INFO release_qam: bit errors per superframe:%s", errors);
  check(counted >= frames, $sformatf("%0d superframes delivered", counted));
  if ($test$plusargs("startup") && fmt_code != 0) begin
    wait_commit(20000, done);
    check(done, "INGRESS.DC_SHIFT 14 committed in tracking");
  end
  check_ber_far("release_qam", qam_ber(tx.bits_per_symbol, ebn0 - penalty_db));
endtask

// ===========================================================================
// release_first: bit errors of each superframe from the first beat
// ===========================================================================
// The first +early superframes delivered are held against the link once it
// has settled. With +clean the link must have no bit error at all, so every
// early superframe must be free of errors. Otherwise the rate r is taken from
// the +settled superframes that follow a gap of +gap, and each early
// superframe of n bits may carry at most m + 4*sqrt(m) + 4 errors, m = r*n.
// For a Poisson count this limit is passed with a probability of at most
// 1e-5 per superframe for m up to 12 (8.1 for 64QAM at Eb/N0 14.8 dB), and
// 1.3e-4 when r comes out 20 % low, three standard deviations of 24 settled
// superframes at that rate. A settled rate of 0 leaves 4 errors.
task automatic test_release_first();
  bit     tracking;
  bit     done;
  int     path           [$];
  int     early;
  int     gap;
  int     settled;
  longint settled_bits;
  longint settled_errors;
  real    rate;
  real    mean;
  real    limit;
  string  errors;
  if (!$value$plusargs("early=%d", early)) early = 4;
  if (!$value$plusargs("gap=%d", gap)) gap = 4;
  if (!$value$plusargs("settled=%d", settled)) settled = 24;
  if ($test$plusargs("clean")) begin
    gap     = 0;
    settled = 0;
  end
  want_model = 1;
  link_from_reset(tracking, path);
  $display("INFO release_first: states %s", path_text(path));
  check(tracking, "acquisition reaches tracking");
  if (!tracking) return;
  if ($test$plusargs("startup") && fmt_code != 0) tracking_settings();

  // Superframes from the first beat
  wait_good_frames(early + gap + settled, 200000);
  errors = "";
  foreach (sink.frame_wrong[k]) errors = {errors, $sformatf(" %0d", sink.frame_wrong[k])};
  $display("INFO release_first: bit errors per superframe:%s", errors);
  check(sink.frame_wrong.size() >= early + gap + settled, $sformatf(
        "%0d superframes delivered", sink.frame_wrong.size()));
  if (sink.frame_wrong.size() < early + gap + settled) return;
  if ($test$plusargs("startup") && fmt_code != 0) begin
    wait_commit(20000, done);
    check(done, "INGRESS.DC_SHIFT 14 committed in tracking");
  end

  // Settled rate
  settled_bits   = 0;
  settled_errors = 0;
  for (int k = early + gap; k < early + gap + settled; k++) begin
    settled_bits += sink.frame_count[k];
    settled_errors += sink.frame_wrong[k];
  end
  rate = settled_bits > 0 ? real'(settled_errors) / real'(settled_bits) : 0.0;
  $display("INFO release_first: settled rate %e (%0d errors in %0d bits)", rate, settled_errors,
           settled_bits);

  // Early superframes against it
  for (int k = 0; k < early; k++) begin
    mean  = rate * real'(sink.frame_count[k]);
    limit = $test$plusargs("clean") ? 0.0 : mean + 4.0 * $sqrt(mean) + 4.0;
    check(real'(sink.frame_wrong[k]) <= limit, $sformatf(
          "superframe %0d: %0d bit errors within %0d", k, sink.frame_wrong[k],
          longint'($floor(limit))));
  end
endtask

`DL_TOP_TEST(irq_mask)
`DL_TOP_TEST(cnt_drop)
`DL_TOP_TEST(acq_timeout)
`DL_TOP_TEST(relock)
`DL_TOP_TEST(release_qam)
`DL_TOP_TEST(release_first)
