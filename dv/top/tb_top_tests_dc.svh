// =============================================================================
// tb_top_tests_dc.svh : DC estimate on QAM links
// =============================================================================

// ===========================================================================
// dc_steady: QAM without carrier offset or phase noise, from reset or after
// a format change
// ===========================================================================
// The header and pilot symbols keep one mean on a steady carrier phase, and
// that mean must not be taken for a front-end offset. Errors are counted
// from +settle superframes after the last commit, once DD-LMS has settled.
// +from starts the link in another format and commits +fmt in tracking. +dc_lsb
// puts a front-end offset of that many LSB on every rail, with the sign
// alternating over the rails. +sing enables the singularity guard.
task automatic test_dc_steady();
  bit           tracking;
  bit           done;
  int           path       [$];
  int           frames;
  int           line_code;
  int           start_code;
  real          offset;
  string        from_name;
  logic  [15:0] target;
  logic  [31:0] word;
  if (!$value$plusargs("frames=%d", frames)) frames = 20;
  if (!$value$plusargs("dc_lsb=%f", offset)) offset = 0.0;
  line_code = fmt_code;
  start_code = $value$plusargs("from=%s", from_name) ? format_code(from_name) : fmt_code;
  want_model = 1;
  fiber.dc_offset = '{'{offset, -offset}, '{-offset, offset}};
  if ($test$plusargs("sing")) wr("SING", put("SING_EN", 1) | put("SING_THRESH", 16));

  // Start-up sequence in the first format
  fmt_code = start_code;
  tx.set_format(start_code);
  write_format(start_code);
  startup_settings();
  configure_link();
  start_link(1);
  wait_track_path(200000, tracking, path);
  $display("INFO dc_steady: format %0d, frame length %0d, states %s at cycle %0d", start_code,
           tx.frame_len, path_text(path), cycle);
  check(tracking, "acquisition reaches tracking");
  if (!tracking) return;
  if (start_code != 0) begin
    tracking_settings();
    wait_commit(40000, done);
    check(done, "DC_SHIFT commit passed the last stage");
  end

  // Format change in tracking, then DC_SHIFT for the new format
  if (start_code != line_code) begin
    wait_frames(4, 100000);
    format_commit(line_code, target);
    wait_commit(40000, done);
    check(done, $sformatf("commit to format %0d passed the last stage", line_code));
    fmt_code = line_code;
    if (start_code == 0) begin
      tracking_settings();
      wait_commit(40000, done);
      check(done, "DC_SHIFT commit passed the last stage");
    end
  end

  // Errors after DD-LMS has settled
  wait_good_frames(settle, 200000);
  sink.bit_count  = 0;
  sink.bit_errors = 0;
  wait_good_frames(frames, 400000);
  check(sink.frames_ok >= frames, $sformatf("%0d superframes received", sink.frames_ok));
  check_ber_far("dc_steady", qam_ber(dl_tx::format_bits(line_code), ebn0 - penalty_db));
  rd("CNT_LOCK", word);
  check(get(word, "CNT_LOCK_LOSS") == 0, "no loss of lock");
  check_no_slip("dc_steady");
endtask

// ===========================================================================
// dc_lock: QAM from reset with a front-end offset, IQ errors and skew
// ===========================================================================
// The link is acquired from reset with the start-up settings and the carrier
// offset of +fo, and bits are counted from the first beat, so the offset
// learnt before the lock must stay corrected through it. +dc_xi, +dc_xq,
// +dc_yi and +dc_yq give the offset of each rail in LSB, +iq_gain_x and
// +iq_gain_y the relative IQ gain errors, +iq_angle_x and +iq_angle_y the IQ
// phase errors in rad, and +skew_y the delay of Y in samples, which SKEW
// corrects.
task automatic test_dc_lock();
  bit            tracking;
  bit            done;
  int            path      [$];
  int            frames;
  real           offset    [4];
  real           gain      [2];
  real           angle     [2];
  real           delay;
  real           expected  [2];
  longint        estimate  [2];
  logic   [31:0] word;
  if (!$value$plusargs("frames=%d", frames)) frames = 40;
  if (!$value$plusargs("dc_xi=%f", offset[0])) offset[0] = 0.0;
  if (!$value$plusargs("dc_xq=%f", offset[1])) offset[1] = 0.0;
  if (!$value$plusargs("dc_yi=%f", offset[2])) offset[2] = 0.0;
  if (!$value$plusargs("dc_yq=%f", offset[3])) offset[3] = 0.0;
  if (!$value$plusargs("iq_gain_x=%f", gain[0])) gain[0] = 0.0;
  if (!$value$plusargs("iq_gain_y=%f", gain[1])) gain[1] = 0.0;
  if (!$value$plusargs("iq_angle_x=%f", angle[0])) angle[0] = 0.0;
  if (!$value$plusargs("iq_angle_y=%f", angle[1])) angle[1] = 0.0;
  if (!$value$plusargs("skew_y=%f", delay)) delay = 0.0;
  want_model         = 1;
  fiber.dc_offset    = '{'{offset[0], offset[1]}, '{offset[2], offset[3]}};
  fiber.iq_gain      = '{1.0 + gain[0], 1.0 + gain[1]};
  fiber.iq_angle     = '{angle[0], angle[1]};
  fiber.skew_samples = delay;
  fiber.freq_offset  = freq_offset;

  // Start-up sequence, SKEW active from the datapath reset
  write_format(fmt_code);
  startup_settings();
  wr("SKEW", put("SKEW_SKEW", longint'($floor(-delay * 16.0 + 0.5))));
  configure_link();
  start_link(1);
  wait_track_path(200000, tracking, path);
  $display("INFO dc_lock: format %0d, frame length %0d, states %s at cycle %0d", fmt_code,
           tx.frame_len, path_text(path), cycle);
  check(tracking, "acquisition reaches tracking");
  if (!tracking) return;
  tracking_settings();
  wait_commit(40000, done);
  check(done, "DC_SHIFT commit passed the last stage");

  // Errors from the first beat
  wait_good_frames(frames, 400000);
  check(sink.frames_ok >= frames, $sformatf("%0d superframes received", sink.frames_ok));
  check_ber("dc_lock", qam_ber(dl_tx::format_bits(fmt_code), ebn0 - penalty_db));
  log_error_spread("dc_lock");
  rd("CNT_LOCK", word);
  check(get(word, "CNT_LOCK_LOSS") == 0, "no loss of lock");
  check_no_slip("dc_lock");

  // Blind IQ estimates of both polarizations
  for (int p = 0; p < 2; p++) begin
    expected[p] = 512.0 * (1.0 / (fiber.iq_gain[p] * $cos(fiber.iq_angle[p])) - 1.0);
  end
  rd("IQ_GAIN_EST", word);
  estimate[0] = longint'($signed(word[9:0]));
  estimate[1] = longint'($signed(word[25:16]));
  for (int p = 0; p < 2; p++) begin
    check(real'(estimate[p]) > expected[p] - 8.0 && real'(estimate[p]) < expected[p] + 8.0,
          $sformatf("IQ gain estimate %s %0d near %0.1f", p == 0 ? "X" : "Y", estimate[p],
                    expected[p]));
  end
  for (int p = 0; p < 2; p++) expected[p] = 512.0 * fiber.iq_gain[p] * $sin(fiber.iq_angle[p]);
  rd("IQ_PHASE_EST", word);
  estimate[0] = longint'($signed(word[9:0]));
  estimate[1] = longint'($signed(word[25:16]));
  for (int p = 0; p < 2; p++) begin
    check(real'(estimate[p]) > expected[p] - 8.0 && real'(estimate[p]) < expected[p] + 8.0,
          $sformatf("IQ phase estimate %s %0d near %0.1f", p == 0 ? "X" : "Y", estimate[p],
                    expected[p]));
  end
endtask

// ===========================================================================
// Test processes
// ===========================================================================
`DL_TOP_TEST(dc_steady)
`DL_TOP_TEST(dc_lock)
