// =============================================================================
// tb_top_tests_dc.svh : QAM on a steady carrier phase, DC estimate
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
// Test processes
// ===========================================================================
`DL_TOP_TEST(dc_steady)
