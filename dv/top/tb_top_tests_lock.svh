// =============================================================================
// tb_top_tests_lock.svh : superframe lock controller tests
// =============================================================================

// ===========================================================================
// frame_relock: header repeats one lane later, then the structure matches
// ===========================================================================
// The transmitter first sends superframes of 257 symbols (one group of 193)
// while the receiver expects 256, so in VERIFY the repeat of a candidate is
// found at the next lane of the expected block and becomes the new candidate.
// Then the transmitter returns to the programmed structure with the same
// header, and lock must follow within the budget of the Superframe Handling
// specification (Lock Controller): two superframes to find and verify, S/2
// requests of about SHIFT_LEAD blocks and one superframe to confirm, about
// 600 blocks in the reduced build. The superframes delivered after the lock
// must carry the sent data.
task automatic test_frame_relock();
  bit            locked;
  bit            done;
  longint        state;
  longint        start;
  logic   [31:0] word;
  int            misaligned;
  int            bound;
  if (!$value$plusargs("misaligned=%d", misaligned)) misaligned = 1500;
  if (!$value$plusargs("bound=%d", bound)) bound = 4000;
  want_model = 1;
  configure_link();
  tx.set_frame(193, 1);
  start_link(1);

  // Misaligned superframes from the start of ACQ_FRAME
  done  = 0;
  start = cycle;
  while (!done && cycle - start < 80000) begin
    rd_field("STATUS", "STATUS_ACQ_STATE", state);
    done = state == longint'(regs.get("DL_ACQ_FRAME"));
    if (!done) wait_cycles(64);
  end
  check(done, "acquisition reaches ACQ_FRAME");
  if (!done) return;
  wait_cycles(misaligned);
  rd("STATUS", word);
  check(get(word, "STATUS_FRAME_LOCK") == 0, "no lock on superframes one symbol longer");

  // Same header and pilots from the next superframe start on
  tx.change_frame(period, groups, 1);
  tx.next_header = tx.header;
  tx.next_pilots = tx.pilots;
  start = cycle;
  wait_frame_lock(bound, locked);
  check(locked, $sformatf(
        "lock within %0d cycles of the structure change (%0d)", bound, cycle - start));
  if (!locked) return;
  wait_frames(4, 60000);
  check(sink.frames_ok >= 4, $sformatf("%0d superframes received", sink.frames_ok));
  check_ber_far("frame_relock", qpsk_ber(ebn0 - penalty_db));
  check_no_slip("frame_relock");
endtask

// ===========================================================================
// acq_offset: acquisition at a carrier offset on an impaired link
// ===========================================================================
// The link of the plusargs is acquired from reset with the start-up
// settings. ACQ_FOE_DA must be left only to ACQ_TRACK, so a timeout of the
// data-aided state fails, and the first beat must arrive within +target
// symbols. FOE_STAT is read with every state poll, and the first jump of
// more than 64 units is taken as the coarse load, which must lie within
// +load_tol units of the offset (2^-16 turn per symbol) when that is given.
task automatic impaired_link();
  real linewidth;
  real sop;
  real dgd;
  real angle;
  real turn;
  int  pol_delay;
  int  valid_pct;
  int  ready_pct;
  if ($value$plusargs("pol_delay=%d", pol_delay)) tx.pol_offset = pol_delay;
  if ($value$plusargs("valid_pct=%d", valid_pct)) begin
    front.pattern    = GAP_RANDOM;
    front.random_pct = 100 - valid_pct;
  end
  if ($value$plusargs("ready_pct=%d", ready_pct)) begin
    sink.pattern   = READY_RANDOM;
    sink.ready_pct = ready_pct;
  end
  if ($value$plusargs("linewidth_rel=%f", linewidth))
    fiber.linewidth_hz = linewidth * real'(LANES) * 360.0e6 / fiber.sps;
  if ($value$plusargs("sop=%f", sop)) fiber.rotation_start = sop;
  if ($value$plusargs("pol_turn=%f", turn)) fiber.rotation_after = turn;
  if ($value$plusargs("dgd=%f", dgd)) fiber.dgd_symbols = dgd;
  if ($value$plusargs("dgd_angle=%f", angle)) fiber.dgd_angle = angle;
endtask

// Singularity guard and header average of the plusargs, after the start-up
// settings
task automatic impaired_registers();
  int sing_thresh;
  int hdr_avg;
  if ($value$plusargs("sing_thresh=%d", sing_thresh))
    wr("SING", put("SING_EN", 1) | put("SING_THRESH", sing_thresh));
  if ($value$plusargs("hdr_avg=%d", hdr_avg)) set_field("FOE_LOOP", "FOE_LOOP_HDR_AVG", hdr_avg);
endtask

task automatic test_acq_offset();
  bit            tracking;
  bit            loaded;
  bit            done;
  int            path      [$];
  int            load_tol;
  int            foe_da;
  int            track;
  longint        start;
  longint        target;
  longint        state;
  longint        frequency;
  longint        previous;
  longint        load_value;
  real           expected;
  real           error;
  logic   [31:0] word;
  if (!$value$plusargs("target=%d", target)) target = 1 << 17;
  if (!$value$plusargs("load_tol=%d", load_tol)) load_tol = -1;
  foe_da     = int'(regs.get("DL_ACQ_FOE_DA"));
  track      = int'(regs.get("DL_ACQ_TRACK"));
  want_model = 1;
  rate_setup();
  impaired_link();
  fiber.freq_offset = freq_offset;
  write_format(fmt_code);
  rate_registers();
  impaired_registers();
  configure_link();
  acq_beat_cycle   = -1;
  acq_beat_symbols = 0.0;
  acq_armed        = 1;
  start_link(1);

  // States and FOE_STAT up to the first beat
  start    = cycle;
  loaded   = 0;
  previous = 0;
  while (acq_beat_cycle < 0 && cycle - start < 400000) begin
    rd_field("STATUS", "STATUS_ACQ_STATE", state);
    if (path.size() == 0 || path[$] != int'(state)) path.push_back(int'(state));
    rd("FOE_STAT", word);
    frequency = longint'($signed(word[15:0]));
    if (!loaded && fmt_code != 0 && (frequency - previous > 64 || previous - frequency > 64)) begin
      loaded     = 1;
      load_value = frequency;
    end
    previous = frequency;
    wait_cycles(16);
  end
  expected = fiber.freq_offset * 65536.0;
  $display("INFO acq_offset: states %s, first beat at %0.0f symbols (cycle %0d), target %0d",
           path_text(path), acq_beat_symbols, acq_beat_cycle - start, target);
  check(acq_beat_cycle >= 0 && acq_beat_symbols <= real'(target), $sformatf(
        "first beat within %0d symbols (%0.0f)", target, acq_beat_symbols));
  foreach (path[i])
  if (path[i] == foe_da && i + 1 < path.size())
    check(path[i+1] == track, $sformatf("ACQ_FOE_DA left to state %0d", path[i+1]));
  if (load_tol >= 0 && fmt_code != 0) begin
    $display("INFO acq_offset: coarse load %0d for an offset of %0.1f", loaded ? load_value : 0,
             expected);
    check(loaded, "coarse load seen on FOE_STAT");
    error = real'(load_value) - expected;
    check(loaded && error <= real'(load_tol) && -error <= real'(load_tol), $sformatf(
          "coarse load within %0d of the offset (%0.1f)", load_tol, error));
  end
  if (acq_beat_cycle < 0) return;

  // Tracking holds
  wait_track(2000, tracking);
  check(tracking, "tracking");
  if ($test$plusargs("startup") && fmt_code != 0) tracking_settings();
  wait_good_frames(6, 200000);
  if ($test$plusargs("startup") && fmt_code != 0) begin
    wait_commit(20000, done);
    check(done, "INGRESS.DC_SHIFT 14 committed in tracking");
  end
  check_frequency("acq_offset");
endtask

`DL_TOP_TEST(frame_relock)
`DL_TOP_TEST(acq_offset)
