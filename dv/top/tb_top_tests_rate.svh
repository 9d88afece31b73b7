// =============================================================================
// tb_top_tests_rate.svh : top-level rate, frequency range and acquisition tests
// =============================================================================

// ===========================================================================
// Rate and gap settings
// ===========================================================================
real rate_sps;
real rate_programmed;

// Samples per symbol of the stream and of TED_SPS, and the gap pattern
task automatic rate_setup();
  string gaps;
  if (!$value$plusargs("sps=%f", rate_sps)) rate_sps = 2.0;
  if (!$value$plusargs("sps_reg=%f", rate_programmed)) rate_programmed = rate_sps;
  if (!$value$plusargs("gaps=%s", gaps)) gaps = "none";
  case (gaps)
    "random": front.pattern = GAP_RANDOM;
    "bursty": front.pattern = GAP_BURSTY;
    "long":   front.pattern = GAP_LONG;
    default:  front.pattern = GAP_NONE;
  endcase
  fiber.sps       = rate_sps;
  fiber.clock_ppm = ppm;
  $display("INFO rate: %0.4f samples per symbol (TED_SPS for %0.4f), clock %0.1f ppm, gaps %s",
           rate_sps, rate_programmed, ppm, gaps);
endtask

// TED_SPS in U2.14 and the frequency loop gains of the plusargs, if given.
// A datapath reset follows in configure_link.
task automatic rate_registers();
  logic [31:0] word;
  if ($test$plusargs("startup")) startup_settings();
  wr("TED_SPS", put("TED_SPS_SPS", longint'(rate_programmed * 16384.0 + 0.5)));
  if ($test$plusargs("foe_kp") || $test$plusargs("foe_ki")) begin
    rd("FOE_LOOP", word);
    wr("FOE_LOOP", (word & ~(mask_of("FOE_LOOP_KP_SHIFT") | mask_of("FOE_LOOP_KI_SHIFT"))) | put(
       "FOE_LOOP_KP_SHIFT", foe_kp) | put("FOE_LOOP_KI_SHIFT", foe_ki));
  end
endtask

// Start-up settings of the Monitor section, for the format of the stream:
// every state ends by a timeout, and the QAM states are short.
// The QAM coarse estimate sums the most headers, up to 16, that fit in 512
// steps. The release dwell holds the QAM output while DD-LMS converges, and
// +release_dwell replaces it for any format.
task automatic startup_settings();
  int          dwell         [6];
  int          timeout       [6];
  int          hdr_avg;
  int          release_dwell;
  logic [31:0] word;
  dwell   = '{64, 256, 1024, 256, 0, 64};
  timeout = '{1024, 2048, 2048, 2048, 4096, 2048};
  for (int state = 0; state < 6; state++)
    bus.write(addr_of("ACQ_TIME", state), put("ACQ_TIME_DWELL", dwell[state]) | put(
              "ACQ_TIME_TIMEOUT", timeout[state]));
  if (!$value$plusargs("release_dwell=%d", release_dwell))
    release_dwell = fmt_code == 1 || fmt_code == 2 ? 192 : -1;
  if (release_dwell >= 0) bus.write(addr_of("ACQ_TIME", 6), put("ACQ_TIME_DWELL", release_dwell));
  rd("ACQ_LOCK", word);
  wr("ACQ_LOCK", (word & ~mask_of("ACQ_LOCK_RDE_WINDOW")) | put("ACQ_LOCK_RDE_WINDOW", 8));
  rd("TED_LOOP", word);
  wr("TED_LOOP", (word & ~(mask_of("TED_LOOP_KP_SHIFT") | mask_of("TED_LOOP_KI_SHIFT"))) | put(
     "TED_LOOP_KP_SHIFT", 8) | put("TED_LOOP_KI_SHIFT", 14));
  hdr_avg = 0;
  if (fmt_code == 1 || fmt_code == 2)
    while (hdr_avg < 4 && (2 << hdr_avg) * tx.frame_len <= 512 * SYMBOLS) hdr_avg++;
  rd("FOE_LOOP", word);
  wr("FOE_LOOP", (word & ~(mask_of("FOE_LOOP_KP_SHIFT") | mask_of("FOE_LOOP_KI_SHIFT") | mask_of(
     "FOE_LOOP_HDR_AVG"))) | put("FOE_LOOP_KP_SHIFT", fmt_code == 0 ? 10 : 12) | put(
     "FOE_LOOP_KI_SHIFT", 18) | put("FOE_LOOP_HDR_AVG", hdr_avg));
endtask

// Last step of the start-up sequence, once TRACK is set: INGRESS.DC_SHIFT of
// 14 for 16QAM and 64QAM, committed in traffic
task automatic tracking_settings();
  logic [31:0] word;
  rd("INGRESS", word);
  wr("INGRESS", (word & ~mask_of("INGRESS_DC_SHIFT")) | put("INGRESS_DC_SHIFT", 14));
  wr("CTRL", put("CTRL_COMMIT", 1));
endtask

// The last states before tracking: CMA and frame lock for QPSK
function automatic bit qpsk_path(int path[$]);
  string names[3] = '{"DL_ACQ_CMA", "DL_ACQ_FRAME", "DL_ACQ_TRACK"};
  if (path.size() < 3) return 0;
  for (int k = 0; k < 3; k++) if (path[path.size()-3+k] != int'(regs.get(names[k]))) return 0;
  return 1;
endfunction

// FOE_STAT against the offset of the stream, in 2^-16 turn per symbol
task automatic check_frequency(string label);
  logic   [31:0] word;
  longint        value;
  real           freq;
  rd("FOE_STAT", word);
  value = longint'($signed(word[15:0]));
  freq  = fiber.freq_offset * 65536.0;
  $display("INFO %s: FOE_STAT %0d for an offset of %0.4f of the symbol rate (%0.1f)", label, value,
           fiber.freq_offset, freq);
  check(real'(value) > freq - 0.05 * (freq < 0.0 ? -freq : freq) - 16.0 &&
            real'(value) < freq + 0.05 * (freq < 0.0 ? -freq : freq) + 16.0, $sformatf(
        "%s: frequency estimate %0d near %0.1f", label, value, freq));
endtask

// Superframes received, or give up once the sink has failed often enough
// that the outcome is decided
task automatic wait_good_frames(int count, longint limit);
  longint target;
  longint start;
  target = sink.frames_ok + count;
  start  = cycle;
  while (sink.frames_ok < target && cycle - start < limit && sink.errors < 16) wait_cycles(64);
endtask

task automatic check_no_clamp(string label);
  rd("ERR_STATUS", scratch);
  check(get(scratch, "ERR_TED_CLAMP") == 0, {label, ": timing loop not at its range limit"});
  check(get(scratch, "ERR_FOE_CLAMP") == 0, {label, ": frequency loop not at its range limit"});
endtask

// ===========================================================================
// rate: one rate, clock offset, gaps and frequency offset, end to end
// ===========================================================================
task automatic test_rate();
  bit tracking;
  bit done;
  int frames;
  int path[$];
  if (!$value$plusargs("frames=%d", frames)) frames = 30;
  want_model  = 1;
  check_signs = 1;
  rate_setup();
  fiber.freq_offset = freq_offset;
  write_format(fmt_code);
  rate_registers();
  configure_link();
  start_link(1);
  wait_track_path(200000, tracking, path);
  $display("INFO rate: %0d bits per symbol, acquisition states %s at cycle %0d",
           tx.bits_per_symbol, path_text(path), cycle);
  check(tracking, "acquisition reaches tracking");
  if (!tracking) return;
  check(fmt_code == 0 ? qpsk_path(path) : qam_path(path), "acquisition path of the format");
  take_snapshot(done);
  check(done, "tap snapshot captured");
  wait_good_frames(settle, 200000);
  sink.bit_count  = 0;
  sink.bit_errors = 0;
  wait_good_frames(frames, 600000);
  check(sink.frames_ok >= frames, $sformatf("%0d superframes received", sink.frames_ok));
  take_snapshot(done);
  check(done, "second tap snapshot captured");
  rd("FRAME_STAT", scratch);
  $display("INFO rate: swap %0d, rotation X %0d Y %0d, X/Y offset %0d", get(scratch,
           "FRAME_STAT_SWAP"), get(scratch, "FRAME_STAT_ROT_X"), get(scratch, "FRAME_STAT_ROT_Y"),
           $signed(6'(get(scratch, "FRAME_STAT_OFFSET"))));
  check_ber("rate", qam_ber(tx.bits_per_symbol, ebn0 - penalty_db));
  check_frequency("rate");
  check_no_clamp("rate");
  rd("CNT_LOCK", scratch);
  check(get(scratch, "CNT_LOCK_LOSS") == 0, "no loss of lock");
  check(sink.frames_aborted == 0, "no superframe aborted");
  check_no_slip("rate");
endtask

// ===========================================================================
// rate_latency: input sample to LLR in every mode, at 2.0 and at +sps
// ===========================================================================
// Each mode runs first at 2.0 samples per symbol, where every position of
// the superframe packing keeps its latency L_2, and then at +sps on the same
// stream, where every symbol must stay within L_2 - 2 and
// ceil(L_2*sps/2) + 5 cycles of its position (Interpolator, Latency).
int rate_mode_taps  [$];
int rate_mode_window[$];
int rate_mode_nsamp [$];
int rate_mode_bps   [$];

task automatic latency_phase(int mode, real phase_sps, output bit tracking);
  logic   [31:0] word;
  int            path[$];
  longint        restarts;
  taps   = rate_mode_taps[mode];
  window = rate_mode_window[mode];
  nsamp  = rate_mode_nsamp[mode];
  rate_programmed = phase_sps;
  rate_registers();
  rd("CPR", word);
  wr("CPR", (word & ~mask_of("CPR_BPS")) | put("CPR_BPS", rate_mode_bps[mode]));

  // The rate changes after the last datapath reset of the reconfiguration,
  // so that no sample of the new rate reaches a receiver still tracking
  configure_link();
  fiber.set_rate(phase_sps);
  sink.reset_state();
  sink.latency_of.delete();
  sink.latency_low.delete();
  sink.latency_high.delete();
  sink.latency_min   = 1 << 30;
  sink.latency_max   = -1;
  sink.latency_drift = 0;
  wait_track_path(200000, tracking, path);
  read_counter("CNT_ACQ", "RESTART", restarts);
  $display("INFO rate_latency %0.3f sps: acquisition states %s, %0d restarts, at cycle %0d",
           phase_sps, path_text(path), restarts, cycle);
  check(tracking, $sformatf("%0.3f sps taps %0d window %0d nsamp %0d bps %0d: tracking", phase_sps,
                            taps, window, nsamp, rate_mode_bps[mode]));
  if (!tracking) return;
  sink.bit_count  = 0;
  sink.bit_errors = 0;
  wait_frames(6, 100000);
  rd("FRAME_STAT", scratch);
  rd("FOE_STAT", word);
  $display("INFO rate_latency %0.3f sps: swap %0d, rotation X %0d Y %0d, X/Y offset %0d, FOE_STAT %0d, %0d bit errors in %0d bits",
           phase_sps, get(scratch, "FRAME_STAT_SWAP"), get(scratch, "FRAME_STAT_ROT_X"), get(
           scratch, "FRAME_STAT_ROT_Y"), $signed(6'(get(scratch, "FRAME_STAT_OFFSET"))), $signed(
           word[15:0]), sink.bit_errors, sink.bit_count);
  $display("INFO rate_latency %0.3f sps fmt %0d taps %0d window %0d nsamp %0d bps %0d: %0d to %0d cycles over %0d positions, %0d moves",
           phase_sps, fmt_code, taps, window, nsamp, rate_mode_bps[mode], sink.latency_min,
           sink.latency_max, sink.latency_of.num(), sink.latency_drift);
  check_ber_far($sformatf(
                "%0.3f sps taps %0d window %0d nsamp %0d bps %0d", phase_sps, taps, window, nsamp,
                rate_mode_bps[mode]), qam_ber(tx.bits_per_symbol, ebn0 - penalty_db));
  check(sink.latency_of.num() > 0, $sformatf("%0.3f sps taps %0d: latencies measured", phase_sps,
                                             taps));
  check(sink.latency_max >= 0 && sink.latency_max <= 200, $sformatf(
        "%0.3f sps taps %0d window %0d nsamp %0d bps %0d: latency at most 200 (%0d)", phase_sps,
        taps, window, nsamp, rate_mode_bps[mode], sink.latency_max));
endtask

task automatic test_rate_latency();
  bit     tracking;
  longint reference[int];
  longint low;
  longint high;
  int     outside;
  int     compared;
  rate_setup();
  front.pattern   = GAP_NONE;
  fiber.clock_ppm = 0.0;
  fiber.sps       = 2.0;
  for (int t = 8; t <= MAX_TAPS; t += 8) begin
    rate_mode_taps.push_back(t);
    rate_mode_window.push_back(t);
    rate_mode_nsamp.push_back(4);
    rate_mode_bps.push_back(0);
  end
  rate_mode_taps.push_back(MAX_TAPS);
  rate_mode_window.push_back(64);
  rate_mode_nsamp.push_back(SYMBOLS);
  rate_mode_bps.push_back(fmt_code == 0);
  rate_mode_taps.push_back(8);
  rate_mode_window.push_back(32);
  rate_mode_nsamp.push_back(SYMBOLS > 8 ? 8 : SYMBOLS);
  rate_mode_bps.push_back(0);
  write_format(fmt_code);
  if (!$value$plusargs("ebn0=%f", ebn0)) ebn0 = 12.0;
  start_link(1);
  foreach (rate_mode_taps[i]) begin
    latency_phase(i, 2.0, tracking);
    if (!tracking) continue;
    check(sink.latency_drift == 0, $sformatf(
          "2.0 sps taps %0d window %0d nsamp %0d bps %0d: latency of every position fixed", taps,
          window, nsamp, rate_mode_bps[i]));
    if (rate_sps == 2.0) continue;
    reference = sink.latency_of;
    latency_phase(i, rate_sps, tracking);
    if (!tracking) continue;
    outside  = 0;
    compared = 0;
    foreach (sink.latency_low[position]) begin
      if (!reference.exists(position)) continue;
      low  = reference[position] - 2;
      high = longint'($ceil(real'(reference[position]) * rate_sps / 2.0)) + 5;
      compared++;
      if (sink.latency_low[position] < low || sink.latency_high[position] > high) begin
        if (outside < 4)
          $display("INFO rate_latency position %0d: %0d to %0d cycles, bound %0d to %0d", position,
                   sink.latency_low[position], sink.latency_high[position], low, high);
        outside++;
      end
    end
    check(compared > 0 && outside == 0, $sformatf(
          "%0.3f sps taps %0d window %0d nsamp %0d bps %0d: %0d of %0d positions within the bound of their 2.0 latency",
          rate_sps, taps, window, nsamp, rate_mode_bps[i], compared - outside, compared));
  end
endtask

// ===========================================================================
// rate_limit: offset or rate beyond the range
// ===========================================================================
// +limit=foe drives the frequency loop with an offset beyond its range and
// +limit=ted gives a stream faster than the largest step of the timing NCO.
// Each must clamp, set its sticky bit and interrupt, restart acquisition
// through a state timeout and keep the register port answering.
bit  irq_seen;
bit  irq_watch;

always @(posedge clk) if (irq_watch && irq === 1'b1) irq_seen <= 1'b1;

task automatic test_rate_limit();
  string         limit;
  string         bit_name;
  longint        restarts;
  longint        state;
  longint        start;
  logic   [31:0] word;
  bit            done;
  bit            qam;
  if (!$value$plusargs("limit=%s", limit)) limit = "foe";
  qam = fmt_code == 1 || fmt_code == 2;
  want_model = 1;
  rate_setup();
  fiber.freq_offset = freq_offset;
  bit_name = limit == "ted" ? "ERR_TED_CLAMP" : "ERR_FOE_CLAMP";
  write_format(fmt_code);
  rate_registers();
  configure_link();
  wr("IRQ_MASK", mask_of(bit_name));
  irq_seen  = 0;
  irq_watch = 1;
  start_link(1);

  // Run until the bit is set and acquisition has restarted at least twice
  start = cycle;
  restarts = 0;
  word = '0;
  while (cycle - start < 150000 && !(get(word, bit_name) == 1 && restarts >= 2)) begin
    wait_cycles(512);
    rd("ERR_STATUS", word);
    read_counter("CNT_ACQ", "RESTART", restarts);
  end
  rd_field("STATUS", "STATUS_ACQ_STATE", state);
  $display("INFO rate_limit %s: ERR_STATUS %08h, %0d restarts, state %0d at cycle %0d", limit,
           word, restarts, state, cycle - start);
  rd("IRQ_PEND", scratch);
  if (limit == "foe" && !qam) begin
    // QPSK normally locks to the alias without the flag and never finds the
    // header. Near the range the loop can reach the clip instead, set the
    // flag and track on the small residual.
    check(get(word, "ERR_ACQ_RESTART") == 1 || get(word, "ERR_TRACK") == 1, {
          limit, ": acquisition restarts or tracks, never hangs"});
    check(restarts == 0 || get(word, "ERR_ACQ_TIMEOUT") == 1, {
          limit, ": acquisition restarted through a state timeout"});
    check(get(word, "ERR_TRACK") == 0 || get(word, bit_name) == 1, {
          limit, ": tracking only with the loop at its clip"});
    check(get(word, bit_name) == 0 || irq_seen, {limit, ": interrupt raised with ", bit_name});
    check(get(word, bit_name) == 0 || get(scratch, bit_name) == 1, {
          limit, ": IRQ_PEND shows the bit when set"});
  end else begin
    check(get(word, bit_name) == 1, {limit, ": range limit flagged in ", bit_name});
    check(irq_seen, {limit, ": interrupt raised"});
    check(get(scratch, bit_name) == 1, {limit, ": IRQ_PEND shows the bit"});
    check(get(word, "ERR_ACQ_TIMEOUT") == 1 && get(word, "ERR_ACQ_RESTART") == 1, {
          limit, ": acquisition restarted through a state timeout"});
    check(restarts >= 2, $sformatf("%s: %0d restarts counted", limit, restarts));
  end

  // The clipped residual of a QAM header load lies far outside the pull-in
  // of the pilot loop, so ACQ_FOE_DA can only end by its timeout
  if (limit == "foe" && qam)
    check(get(word, "ERR_TRACK") == 0, {limit, ": tracking never entered"});

  // No LLR leaves, so a tap snapshot gives the model its comparison
  take_snapshot(done);
  check(done, {limit, ": tap snapshot captured"});

  // The sticky bit clears and the interrupt falls
  irq_watch = 0;
  wr("IRQ_MASK", 32'h0);
  wr("ERR_STATUS", 32'hFFFF_FFFF);
  wait_cycles(4);
  check(irq === 1'b0, {limit, ": interrupt falls with the mask cleared"});
  rd("ID", word);
  check(word == 32'h444C_0001, {limit, ": register port answers"});
endtask

// ===========================================================================
// acq: symbols from reset to frame lock and to the first accepted beat
// ===========================================================================
// Symbols are counted at the input: the symbol time at which the ADC sample
// of the block entering in that cycle was taken, from the first sample after
// the end of the datapath reset that starts the stream. The link takes the
// impairments of impaired_link, and +no_restart fails on any count in
// CNT_ACQ.RESTART at the first beat.
bit     acq_armed;
longint acq_beat_cycle;
real    acq_beat_symbols;

always @(posedge clk)
  if (acq_armed && acq_beat_cycle < 0 && rst_n === 1'b1 && out_valid && out_ready) begin
    acq_beat_cycle   <= cycle;
    acq_beat_symbols <= fiber.adc_time(front.block_count * LANES) / 2.0;
  end

task automatic test_acq();
  bit            tracking;
  bit            done;
  bit            with_irq;
  bit            locked;
  real           lock_symbols;
  longint        lock_cycle;
  longint        start;
  longint        value;
  longint        target;
  longint        limit;
  logic   [31:0] word;
  int            path    [$];
  int            restarts;
  bit            early_commit;
  bit            committed;
  int            frames;
  with_irq = $test$plusargs("irq");
  early_commit = $test$plusargs("startup") && fmt_code != 0;
  if (!$value$plusargs("target=%d", target)) target = 1 << 17;
  if (!$value$plusargs("lock_limit=%d", limit)) limit = 200000;
  if (!$value$plusargs("frames=%d", frames)) frames = 8;
  want_model = 1;
  rate_setup();
  impaired_link();
  fiber.freq_offset = freq_offset;
  write_format(fmt_code);
  rate_registers();
  configure_link();
  if (with_irq) wr("IRQ_MASK", mask_of("ERR_TRACK"));
  irq_seen         = 0;
  irq_watch        = with_irq;
  acq_beat_cycle   = -1;
  acq_beat_symbols = 0.0;
  acq_armed        = 1;
  start_link(1);

  // Frame lock, polled every 16 cycles with the state path
  start  = cycle;
  locked = 0;
  while (!locked && cycle - start < limit) begin
    rd("STATUS", word);
    locked = get(word, "STATUS_FRAME_LOCK") == 1;
    if (path.size() == 0 || path[$] != int'(get(word, "STATUS_ACQ_STATE")))
      path.push_back(int'(get(word, "STATUS_ACQ_STATE")));
    if (!locked) wait_cycles(16);
  end
  lock_cycle   = cycle;
  lock_symbols = fiber.adc_time(front.block_count * LANES) / 2.0;
  check(locked, "superframe lock");
  // DC_SHIFT 14 as soon as ACQ_TRACK is read, within the release dwell
  committed = 0;
  while (acq_beat_cycle < 0 && cycle - start < limit) begin
    rd_field("STATUS", "STATUS_ACQ_STATE", value);
    if (path[$] != int'(value)) path.push_back(int'(value));
    if (early_commit && !committed && value == longint'(regs.get("DL_ACQ_TRACK"))) begin
      tracking_settings();
      committed = 1;
    end
    wait_cycles(16);
  end
  restarts = 0;
  foreach (path[i]) if (i > 0 && path[i] == 0) restarts++;
  $display("INFO acq: Jones rotation %0.4f rad, phase %0.4f rad", fiber.rotation_start,
           fiber.rotation_phase);
  $display("INFO acq: acquisition states %s, %0d restarts seen", path_text(path), restarts);
  check(acq_beat_cycle >= 0, "a beat accepted by the FEC sink");
  $display("INFO acq: %0d bits per symbol at %0.3f sps and %0.4f of the symbol rate: frame lock by %0.0f symbols (cycle %0d), first beat at %0.0f symbols (cycle %0d), target %0d",
           tx.bits_per_symbol, rate_sps, fiber.freq_offset, lock_symbols, lock_cycle - start,
           acq_beat_symbols, acq_beat_cycle - start, target);
  check(locked && lock_symbols <= real'(target), $sformatf(
        "frame lock within %0d symbols (%0.0f)", target, lock_symbols));
  check(acq_beat_cycle >= 0 && acq_beat_symbols <= real'(target), $sformatf(
        "first beat within %0d symbols (%0.0f)", target, acq_beat_symbols));
  if ($test$plusargs("no_restart")) begin
    read_counter("CNT_ACQ", "RESTART", value);
    check(value == 0, $sformatf("no acquisition restart (%0d)", value));
  end
  if (acq_beat_cycle < 0) return;

  // Tracking holds and the LLRs are right
  wait_track(2000, tracking);
  check(tracking, "tracking");
  if (early_commit && !committed) tracking_settings();
  wait_good_frames(frames, 200000);
  if ($test$plusargs("startup") && fmt_code != 0) begin
    wait_commit(20000, done);
    check(done, "INGRESS.DC_SHIFT 14 committed in tracking");
  end
  if ($test$plusargs("frames"))
    check(sink.frames_ok >= frames, $sformatf("%0d superframes delivered", sink.frames_ok));
  check_ber("acq", qam_ber(tx.bits_per_symbol, ebn0 - penalty_db));
  log_error_spread("acq");
  if (!with_irq) return;

  // Interrupt and counters after one entry into tracking
  check(irq_seen, "lock interrupt raised");
  rd("IRQ_PEND", word);
  check(get(word, "ERR_TRACK") == 1, "IRQ_PEND shows TRACK");
  read_counter("CNT_LOCK", "LOCK", value);
  check(value == 1, $sformatf("CNT_LOCK.LOCK is 1 (%0d)", value));
  read_counter("CNT_LOCK", "LOSS", value);
  check(value == 0, $sformatf("CNT_LOCK.LOSS is 0 (%0d)", value));
  read_counter("CNT_ACQ", "RESTART", value);
  check(value == restarts, $sformatf("CNT_ACQ.RESTART is %0d (%0d)", restarts, value));
  rd("ERR_STATUS", word);
  check(get(word, "ERR_ACQ_RESTART") == (restarts > 0), $sformatf(
        "ACQ_RESTART is %0d", restarts > 0));
  read_counter("CNT_HDR", "HDR_MISS", value);
  check(value == 0, $sformatf("no header missed (%0d)", value));
  irq_watch = 0;
  wr("ERR_STATUS", mask_of("ERR_TRACK"));
  wait_cycles(4);
  check(irq === 1'b0, "interrupt falls when TRACK is cleared");
endtask

`DL_TOP_TEST(rate)
`DL_TOP_TEST(rate_latency)
`DL_TOP_TEST(rate_limit)
`DL_TOP_TEST(acq)
