// =============================================================================
// tb_top_tests_format.svh : top-level format change and QAM tests
// =============================================================================

// ===========================================================================
// Shared steps
// ===========================================================================
// Errors and bits of the superframes sent in a format, from the first of
// them after a change on. The sink counts a superframe and its errors in
// one update, so the counts before it are those of the old format.
task automatic count_new_format(int bits, longint frames, longint limit, output longint errors,
                                output longint count);
  longint start;
  longint frames_before;
  longint errors_before;
  longint bits_before;
  start         = cycle;
  frames_before = sink.format_frames(bits);
  errors_before = sink.bit_errors;
  bits_before   = sink.bit_count;
  while (sink.format_frames(bits) == frames_before && cycle - start < limit) begin
    errors_before = sink.bit_errors;
    bits_before   = sink.bit_count;
    @(posedge clk);
  end
  while (sink.format_frames(bits) - frames_before < frames && cycle - start < limit) @(posedge clk);
  check(sink.format_frames(bits) - frames_before >= frames, $sformatf(
        "%0d superframes received in the new format (%0d)", frames,
        sink.format_frames(bits) - frames_before));
  errors = sink.bit_errors - errors_before;
  count  = sink.bit_count - bits_before;
  sink.log_window("format", count, errors);
endtask

// Mean of a few readings of a status field, or of the whole register
task automatic mean_field(string name, string field, int reads, output real mean);
  logic   [31:0] word;
  longint        value;
  mean = 0.0;
  for (int k = 0; k < reads; k++) begin
    rd(name, word);
    value = field == "" ? longint'(word) : get(word, field);
    mean += real'(value) / real'(reads);
    wait_cycles(64);
  end
endtask

// Format change with the estimator window, committed together
task automatic format_window_commit(int code, int new_window);
  logic [31:0] word;
  logic [15:0] target;
  bit          done;
  rd("CPR", word);
  wr("CPR", (word & ~mask_of("CPR_WINDOW")) | put("CPR_WINDOW", new_window));
  format_commit(code, target);
  wait_commit(20000, done);
  check(done, $sformatf("commit to format %0d, window %0d passed the last stage", code, new_window));
endtask

// ---------------------------------------------------------------------------
// fmt_agc: format changes in traffic with the AGC running
// ---------------------------------------------------------------------------
// Header and pilots carry the data power in every format, so the AGC gain
// and the monitor's signal power stay where they were, and each new format
// meets its BER bound from its first superframe on. The stream goes from
// +fmt to +to, back to +fmt and on to +to2 when that is given. The gain and
// power after each change are compared with those read before it.
task automatic test_fmt_agc();
  bit     tracking;
  bit     done;
  int     path          [$];
  int     codes         [$];
  int     bits;
  longint misses;
  longint losses;
  longint errors;
  longint count;
  longint frames;
  longint freeze;
  longint settled;
  real    gain_before;
  real    gain_after;
  real    signal_before;
  real    signal_after;
  real    ber;
  real    bound;
  string  to_name;
  logic   [15:0] target;
  logic   [31:0] word;
  if (!$value$plusargs("to=%s", to_name)) to_name = "64qam";
  codes.push_back(format_code(to_name));
  if ($value$plusargs("to2=%s", to_name)) begin
    codes.push_back(fmt_code);
    codes.push_back(format_code(to_name));
  end
  if (!$value$plusargs("new_frames=%d", frames)) frames = 20;
  want_model = 1;
  write_format(fmt_code);
  if ($value$plusargs("dc_en=%d", freeze)) begin
    rd("INGRESS", word);
    wr("INGRESS", (word & ~mask_of("INGRESS_DC_EN")) | put("INGRESS_DC_EN", freeze));
    $display("INFO fmt_agc: INGRESS.DC_EN %0d", freeze);
  end
  configure_link();
  start_link(1);
  wait_track_path(80000, tracking, path);
  check(tracking, "acquisition reaches tracking");
  if (!tracking) return;
  settle_ber();
  wait_frames(2, 60000);
  rd_field("INGRESS", "INGRESS_AGC_FREEZE", freeze);
  check(freeze == 0, "AGC running");
  read_counter("CNT_HDR", "HDR_MISS", misses);
  read_counter("CNT_LOCK", "LOSS", losses);
  mean_field("AGC_STAT", "AGC_STAT_AGC_GAIN", 16, gain_before);
  mean_field("SIG_X", "", 4, signal_before);
  $display("INFO fmt_agc: frame length %0d, AGC gain %0.1f, SIG_X %0.0f in format %0d",
           tx.frame_len, gain_before, signal_before, fmt_code);

  foreach (codes[k]) begin
    bits = dl_tx::format_bits(codes[k]);
    if (k > 0) begin
      gain_before   = gain_after;
      signal_before = signal_after;
    end
    format_commit(codes[k], target);
    wait_commit(20000, done);
    check(done, $sformatf("commit to format %0d passed the last stage", codes[k]));
    count_new_format(bits, frames, 400000, errors, count);
    mean_field("AGC_STAT", "AGC_STAT_AGC_GAIN", 16, gain_after);
    mean_field("SIG_X", "", 4, signal_after);
    bound = qam_ber(bits, ebn0 - penalty_db);
    ber   = count > 0 ? real'(errors) / real'(count) : 1.0;
    $display("INFO fmt_agc: format %0d, %0d bit errors in %0d bits, BER %e, bound %e", codes[k],
             errors, count, ber, bound);
    $display("INFO fmt_agc: format %0d, AGC gain %0.1f, SIG_X %0.0f", codes[k], gain_after,
             signal_after);
    check(count > 0 && ber <= bound, $sformatf(
          "format %0d: BER %e from its first superframe within %e", codes[k], ber, bound));
    check(magnitude_within(gain_after, gain_before, 0.03), $sformatf(
          "format %0d: AGC gain held across the change (%0.1f, %0.1f before)", codes[k],
          gain_after, gain_before));
    check(magnitude_within(signal_after, signal_before, 0.10), $sformatf(
          "format %0d: SIG_X held across the change (%0.0f, %0.0f before)", codes[k],
          signal_after, signal_before));
  end
  rd_field("STATUS", "STATUS_AGC_SETTLED", settled);
  check(settled == 1, "AGC settled after the changes");
  check_lock_kept("format changes", misses, losses);
  check(sink.frames_aborted == 0, "no superframe aborted across the changes");
  check_no_slip("fmt_agc");
endtask

// ---------------------------------------------------------------------------
// fmt_offset: QPSK to 64QAM and back at an X/Y offset, windows 8 and 64
// ---------------------------------------------------------------------------
// Y is sent +offset symbols after X. Each window sees the change both ways,
// and no bit may be wrong at the high SNR of the run.
task automatic test_fmt_offset();
  bit     tracking;
  int     path          [$];
  int     offset;
  int     to_code;
  int     seen;
  int     windows       [2] = '{8, 64};
  longint misses;
  longint losses;
  longint errors;
  longint count;
  longint errors_start;
  longint bits_start;
  longint frames;
  string  to_name;
  if (!$value$plusargs("offset=%d", offset)) offset = 16;
  if (!$value$plusargs("to=%s", to_name)) to_name = "64qam";
  if (!$value$plusargs("new_frames=%d", frames)) frames = 6;
  to_code            = format_code(to_name);
  want_model         = 1;
  tx.pol_offset      = offset;
  window             = windows[0];
  write_format(fmt_code);
  configure_link();
  start_link(1);
  wait_track_path(80000, tracking, path);
  check(tracking, "acquisition reaches tracking");
  if (!tracking) return;
  rd("FRAME_STAT", scratch);
  seen = $signed(6'(get(scratch, "FRAME_STAT_OFFSET")));
  $display("INFO fmt_offset: X/Y offset %0d symbols found, %0d sent", seen, offset);
  check(seen == offset || seen == -offset, $sformatf("X/Y offset of %0d symbols found", offset));
  settle_ber();
  wait_frames(2, 60000);
  read_counter("CNT_HDR", "HDR_MISS", misses);
  read_counter("CNT_LOCK", "LOSS", losses);
  errors_start = sink.bit_errors;
  bits_start   = sink.bit_count;
  check(sink.bit_errors == 0, $sformatf("%0d bit errors before the first change", sink.bit_errors));

  foreach (windows[w]) begin
    if (w > 0) begin
      format_window_commit(fmt_code, windows[w]);
      wait_frames(2, 60000);
    end
    format_window_commit(to_code, windows[w]);
    count_new_format(dl_tx::format_bits(to_code), frames, 200000, errors, count);
    $display("INFO fmt_offset: window %0d, %0d bit errors in %0d bits after the change to %0s",
             windows[w], errors, count, to_name);
    check(errors == 0, $sformatf("window %0d: no bit error after the change to %0s", windows[w],
                                 to_name));
    format_window_commit(fmt_code, windows[w]);
    count_new_format(dl_tx::format_bits(fmt_code), frames, 200000, errors, count);
    $display("INFO fmt_offset: window %0d, %0d bit errors in %0d bits after the change back",
             windows[w], errors, count);
    check(errors == 0, $sformatf("window %0d: no bit error after the change back", windows[w]));
  end
  $display("INFO fmt_offset: %0d bit errors in %0d bits over all changes",
           sink.bit_errors - errors_start, sink.bit_count - bits_start);
  check(sink.bit_errors == errors_start, "no bit error around any change");
  check_lock_kept("format changes", misses, losses);
  check(sink.frames_aborted == 0, "no superframe aborted across the changes");
  check_no_slip("fmt_offset");
endtask

// ---------------------------------------------------------------------------
// burst_slip: a cycle slip made by a laser phase-noise burst alone
// ---------------------------------------------------------------------------
// The burst starts after pilot +group of a superframe a few ahead of the
// transmitter and lasts +burst_symbols. No quarter turn is forced, so the
// slip is whatever the phase estimator makes of the burst. It must be found
// at a pilot and corrected, counted once per polarization, and no pair from
// the first pilot after the burst on may be wrong.
task automatic test_burst_slip();
  bit            tracking;
  int            path          [$];
  longint        slip_frame;
  longint        burst_start;
  longint        burst_symbols;
  longint        group;
  longint        x_before;
  longint        x_after;
  longint        y_before;
  longint        y_after;
  longint        slips_before;
  longint        slips_after;
  longint        losses;
  longint        frames_before;
  longint        errors_before;
  longint        first_clean;
  longint        last_group;
  real           burst;
  logic   [31:0] word;
  if (!$value$plusargs("burst=%f", burst)) burst = 40.0e6;
  if (!$value$plusargs("burst_symbols=%d", burst_symbols)) burst_symbols = 24;
  if (!$value$plusargs("group=%d", group)) group = 4;
  want_model = 1;
  write_format(fmt_code);
  configure_link();
  start_link(1);
  wait_track_path(80000, tracking, path);
  check(tracking, "acquisition reaches tracking");
  if (!tracking) return;
  settle_ber();
  wait_frames(2, 60000);
  read_counter("CNT_ACQ", "CYCLE_SLIP", slips_before);
  read_counter("CNT_CSLIP", "X", x_before);
  read_counter("CNT_CSLIP", "Y", y_before);
  read_counter("CNT_LOCK", "LOSS", losses);
  wr("ERR_STATUS", mask_of("ERR_CYCLE_SLIP"));

  // Burst in channel samples, no jump
  slip_frame  = tx.frame_count + 3;
  burst_start = slip_frame * tx.frame_len + HDR_LEN + group * tx.pilot_period + 1;
  fiber.burst_linewidth_hz = burst;
  fiber.burst_from         = 2 * burst_start;
  fiber.burst_until        = 2 * (burst_start + burst_symbols);
  sink.track_frame         = slip_frame;
  $display("INFO burst_slip: %0.1f MHz burst over symbols %0d to %0d, superframe %0d", burst / 1.0e6,
           burst_start, burst_start + burst_symbols - 1, slip_frame);
  frames_before = sink.frames_ok;
  errors_before = sink.bit_errors;
  wait_frames(6, 100000);
  check(sink.frames_ok - frames_before >= 6, "superframes received after the burst");

  // Pairs of the burst superframe from the first pilot after the burst on
  last_group  = (burst_start + burst_symbols - 1 - slip_frame * tx.frame_len - HDR_LEN) /
      tx.pilot_period;
  first_clean = (last_group + 1) * (tx.pilot_period - 1);
  check(sink.tracked_seen, $sformatf("superframe %0d of the burst received", slip_frame));
  $display("INFO burst_slip: %0d wrong pairs in the burst superframe, first at %0d, last at %0d",
           sink.tracked_wrong, sink.tracked_first, sink.tracked_last);
  check(sink.tracked_seen && (sink.tracked_wrong == 0 || sink.tracked_last < first_clean),
        $sformatf("no wrong pair from pair %0d on (the first pilot after the burst)", first_clean));
  $display("INFO burst_slip: %0d bit errors in the superframes from the burst on",
           sink.bit_errors - errors_before);
  check(sink.frames_aborted == 0, "no superframe aborted");

  read_counter("CNT_ACQ", "CYCLE_SLIP", slips_after);
  read_counter("CNT_CSLIP", "X", x_after);
  read_counter("CNT_CSLIP", "Y", y_after);
  x_after -= x_before;
  y_after -= y_before;
  slips_after -= slips_before;
  $display("INFO burst_slip: %0d slips counted in X, %0d in Y", x_after, y_after);
  check(x_after == 1, $sformatf("one cycle slip counted in X (%0d)", x_after));
  check(y_after == 1, $sformatf("one cycle slip counted in Y (%0d)", y_after));
  check(slips_after == x_after + y_after, $sformatf(
        "CNT_ACQ.CYCLE_SLIP counts both polarizations (%0d)", slips_after));
  rd("ERR_STATUS", word);
  check(get(word, "ERR_CYCLE_SLIP") == 1, "CYCLE_SLIP set");
  read_counter("CNT_LOCK", "LOSS", slips_after);
  check(slips_after == losses, "no loss of lock");
  check_no_slip("burst_slip");
endtask

// ===========================================================================
// Test processes
// ===========================================================================
`DL_TOP_TEST(fmt_agc)
`DL_TOP_TEST(fmt_offset)
`DL_TOP_TEST(burst_slip)
