// =============================================================================
// tb_top_tests_settle.svh : release after settling, every superframe checked
// =============================================================================

// ===========================================================================
// settle: every superframe after each release carries the sent data
// ===========================================================================
// The link of the plusargs is acquired from reset, then the acquisition is
// restarted +relocks times in tracking by the cause of +cause:
//
//   snr       ACQ_LIMIT.SNR_FLOOR 0xFFFF committed, then 0
//   lapse     a superframe length that the line does not carry, committed,
//             then the length of the line once the lock lapse has restarted
//             the acquisition
//   dp_reset  CTRL.DP_RESET in the middle of a superframe
//
// After the first acquisition and after each restart the first +early
// superframes are awaited. Each superframe delivered from the restart on must
// align with a transmitted one, and its bit errors must stay within
// m + 4*sqrt(m) + 4 for m the AWGN rate of the row times its bits. A
// superframe turned by a quarter turn matches no transmitted one, and one
// decided on a frequency still pulling in carries far more errors than that.
// +pol_random draws the Jones rotation, its phase and the carrier phase from
// the stimulus seed.
int settle_first;
int settle_unrelated;

task automatic settle_mark();
  settle_first     = sink.frame_wrong.size();
  settle_unrelated = sink.unrelated_close.size();
endtask

task automatic settle_check(string label, real bound);
  real    mean;
  real    limit;
  int     bad;
  int     first_bad;
  int     unrelated;
  longint first_cycle;
  string  errors;
  errors    = "";
  bad       = 0;
  first_bad = -1;
  for (int k = settle_first; k < sink.frame_wrong.size(); k++) begin
    mean   = bound * real'(sink.frame_count[k]);
    limit  = mean + 4.0 * $sqrt(mean) + 4.0;
    errors = {errors, $sformatf(" %0d", sink.frame_wrong[k])};
    if (real'(sink.frame_wrong[k]) > limit) begin
      bad++;
      if (first_bad < 0) first_bad = k;
    end
  end
  unrelated = sink.unrelated_close.size() - settle_unrelated;
  $display("INFO %s: bit errors per superframe:%s", label, errors);
  if (first_bad >= 0)
    $display(
        "INFO %s: first superframe over its limit closed at cycle %0d, %0d of %0d bits wrong",
        label,
        sink.frame_close[first_bad],
        sink.frame_wrong[first_bad],
        sink.frame_count[first_bad]
    );
  if (unrelated > 0) begin
    first_cycle = sink.unrelated_close[settle_unrelated];
    $display("INFO %s: %0d superframes matched no transmitted one, the first closed at cycle %0d",
             label, unrelated, first_cycle);
  end
  check(unrelated == 0, $sformatf(
        "%s: every superframe delivered matches a transmitted one (%0d do not)", label, unrelated));
  check(bad == 0, $sformatf(
        "%s: every superframe delivered carries the sent data (%0d of %0d over the limit)",
        label,
        bad,
        sink.frame_wrong.size() - settle_first
        ));
endtask

// Loop word at the entry into tracking, against the offset of the stream
task automatic settle_report(string label, int path[$], longint track_cycle);
  logic [31:0] word;
  rd("FOE_STAT", word);
  $display("INFO %s: states %s, ACQ_TRACK read at cycle %0d, FOE_STAT %0d for %0.1f", label,
           path_text(path), track_cycle, longint'($signed(word[15:0])),
           fiber.freq_offset * 65536.0);
endtask

task automatic settle_restart(string label, string cause);
  logic   [31:0] word;
  longint        restarts;
  longint        value;
  longint        start;
  longint        frame_timeout;
  read_counter("CNT_ACQ", "RESTART", restarts);
  wr("ERR_STATUS", 32'hFFFF_FFFF);
  case (cause)
    "lapse": begin
      bus.read(addr_of("ACQ_TIME", int'(regs.get("DL_ACQ_FRAME"))), word);
      frame_timeout = get(word, "ACQ_TIME_TIMEOUT");
      set_field("FRAME", "FRAME_PILOT_PERIOD", period == 32 ? 16 : 32);
      commit_wait({label, " length off"});
      start = cycle;
      do begin
        wait_cycles(64);
        read_counter("CNT_ACQ", "RESTART", value);
      end while (value == restarts && cycle - start < 2 * frame_timeout + 8000);
      rd("ERR_STATUS", word);
      check(value > restarts && get(word, "ERR_FRAME_LOSS") == 1, $sformatf(
            "%s: restart by the lock lapse", label));
      set_field("FRAME", "FRAME_PILOT_PERIOD", period);
      commit_wait({label, " length back"});
    end
    "dp_reset": begin
      wait_mid_frame();
      wr("CTRL", put("CTRL_DP_RESET", 1));
      wait_cycles(20);
      wr("CTRL", 32'h0);
    end
    default: begin
      commit_snr_floor(16'hFFFF, label);
      start = cycle;
      do begin
        wait_cycles(64);
        read_counter("CNT_ACQ", "RESTART", value);
      end while (value == restarts && cycle - start < 60000);
      rd("ERR_STATUS", word);
      check(value > restarts && get(word, "ERR_SNR_LOW") == 1, $sformatf(
            "%s: restart by SNR_LOW", label));
      commit_snr_floor(0, label);
    end
  endcase
endtask

task automatic test_settle();
  bit    tracking;
  int    path     [$];
  int    relocks;
  int    early;
  real   bound;
  string cause;
  string label;
  dl_rng draw;
  if (!$value$plusargs("relocks=%d", relocks)) relocks = 4;
  if (!$value$plusargs("early=%d", early)) early = 5;
  if (!$value$plusargs("cause=%s", cause)) cause = "snr";
  if ($test$plusargs("pol_random")) begin
    draw                 = new(seed * 16 + 5);
    fiber.rotation_start = draw.uniform() * 3.14159265359;
    fiber.rotation_phase = draw.uniform() * 6.28318530718;
    fiber.phase_start    = draw.uniform() * 6.28318530718;
  end
  $display("INFO settle: Jones rotation %0.4f rad, phase %0.4f rad, carrier phase %0.4f rad",
           fiber.rotation_start, fiber.rotation_phase, fiber.phase_start);
  bound      = qam_ber(tx.bits_per_symbol, ebn0 - penalty_db);
  want_model = 1;

  // First acquisition
  settle_mark();
  link_from_reset(tracking, path);
  settle_report("acquisition", path, cycle);
  check(tracking, "acquisition reaches tracking");
  if (!tracking) return;
  wait_good_frames(early, 100000);
  settle_check("acquisition", bound);

  // Restarts in tracking
  for (int round = 1; round <= relocks; round++) begin
    label = $sformatf("%s %0d", cause, round);
    settle_mark();
    settle_restart(label, cause);
    wait_track_path(200000, tracking, path);
    settle_report(label, path, cycle);
    check(tracking, $sformatf("%s: tracking again", label));
    if (!tracking) return;
    wait_good_frames(early, 100000);
    check(sink.frame_wrong.size() - settle_first >= early, $sformatf(
          "%s: %0d superframes delivered", label, sink.frame_wrong.size() - settle_first));
    settle_check(label, bound);
  end
  check_no_slip("settle");
endtask

`DL_TOP_TEST(settle)
