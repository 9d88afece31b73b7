// =============================================================================
// tb_top_tests_eq.svh : top-level equalizer guard, pruning and reconfiguration tests
// =============================================================================

// ===========================================================================
// Field access and lock bookkeeping
// ===========================================================================
task automatic set_field(string name, string field, longint value);
  logic [31:0] word;
  rd(name, word);
  wr(name, (word & ~mask_of(field)) | put(field, value));
endtask

task automatic set_field_at(string name, int index, string field, longint value);
  logic [31:0] word;
  bus.read(addr_of(name, index), word);
  bus.write(addr_of(name, index), (word & ~mask_of(field)) | put(field, value));
endtask

// Counters that a setting change in tracking must leave alone
longint base_misses;
longint base_losses;
longint base_restarts;
longint base_slips;
longint base_slip_line;

task automatic lock_baseline();
  read_counter("CNT_HDR", "HDR_MISS", base_misses);
  read_counter("CNT_LOCK", "LOSS", base_losses);
  read_counter("CNT_ACQ", "RESTART", base_restarts);
  read_counter("CNT_ACQ", "CYCLE_SLIP", base_slips);
  base_slip_line = writer.lines;
endtask

// ===========================================================================
// Cycle slips against the bit-true model
// ===========================================================================
// Noise alone can take the phase estimate a quarter turn out and back, which
// counts two slips (Superframe Handling, Cycle Slips). The model runs on the
// same samples, so CNT_ACQ.CYCLE_SLIP over a span between two reads must
// equal the slips of the model in that span. A span is kept in input-file
// cycles and compared once the model has run.
typedef struct {
  string  label;
  string  dir;
  longint first;
  longint last;
  longint counted;
} slip_span_t;

slip_span_t slip_spans[$];

// A slip decided in model cycle c is first read by a read that returns at
// input line c + SLIP_READ_LAG. The order of the read task and the logging
// process within an edge is not fixed, so a model slip within SLIP_GUARD
// cycles of either read may be counted on either side.
localparam int SLIP_READ_LAG = 4;
localparam int SLIP_GUARD = 6;

function automatic void slip_span(string label, longint value);
  slip_span_t span;
  span.label   = label;
  span.dir     = writer.run_dir;
  span.first   = base_slip_line - SLIP_READ_LAG;
  span.last    = writer.lines - SLIP_READ_LAG;
  span.counted = value - base_slips;
  slip_spans.push_back(span);
endfunction

function automatic void check_slip_spans(bit model_ran);
  int     fd;
  int     status;
  longint at;
  longint count;
  longint event_at   [$];
  longint event_count[$];
  longint low;
  longint high;
  string  dir;
  string  shown;
  if (slip_spans.size() == 0) return;
  dir = "";
  fd  = 0;
  foreach (slip_spans[k]) begin
    if (slip_spans[k].dir != dir) begin
      dir = slip_spans[k].dir;
      event_at.delete();
      event_count.delete();
      fd = model_ran ? $fopen({dir, "/model_cycle_slips.txt"}, "r") : 0;
      if (fd != 0) begin
        while (!$feof(fd)) begin
          status = $fscanf(fd, "%d %d\n", at, count);
          if (status != 2) break;
          event_at.push_back(at);
          event_count.push_back(count);
        end
        $fclose(fd);
      end
    end
    if (fd == 0) begin
      check(0, $sformatf("%s: cycle slips compared with the bit-true model (no slip file)",
                         slip_spans[k].label));
      continue;
    end
    low   = 0;
    high  = 0;
    shown = "";
    foreach (event_at[e]) begin
      if (event_at[e] > slip_spans[k].first + SLIP_GUARD &&
          event_at[e] <= slip_spans[k].last - SLIP_GUARD)
        low += event_count[e];
      if (event_at[e] > slip_spans[k].first - SLIP_GUARD &&
          event_at[e] <= slip_spans[k].last + SLIP_GUARD) begin
        high += event_count[e];
        shown = $sformatf("%s %0d", shown, event_at[e]);
      end
    end
    if (high != 0)
      $display("INFO %s: model slips at cycles%s", slip_spans[k].label, shown);
    check(slip_spans[k].counted >= low && slip_spans[k].counted <= high, $sformatf(
          "%s: cycle slips as the bit-true model (%0d counted, model %0d to %0d)",
          slip_spans[k].label, slip_spans[k].counted, low, high));
  end
endfunction

task automatic check_kept(string label);
  longint value;
  rd_field("STATUS", "STATUS_ACQ_STATE", value);
  check(value == longint'(regs.get("DL_ACQ_TRACK")), {label, ": still in tracking"});
  rd_field("STATUS", "STATUS_FRAME_LOCK", value);
  check(value == 1, {label, ": superframe lock held"});
  read_counter("CNT_HDR", "HDR_MISS", value);
  check(value == base_misses, $sformatf("%s: no header missed (%0d)", label, value - base_misses));
  read_counter("CNT_LOCK", "LOSS", value);
  check(value == base_losses, $sformatf("%s: no loss of lock (%0d)", label, value - base_losses));
  read_counter("CNT_ACQ", "RESTART", value);
  check(value == base_restarts, $sformatf(
        "%s: no acquisition restart (%0d)", label, value - base_restarts));
  read_counter("CNT_ACQ", "CYCLE_SLIP", value);
  slip_span(label, value);
endtask

// Commit the shadow registers written before, wait until the target block
// has left the last stage and a few superframes more, then check the lock
task automatic commit_kept(string label, int frames = 2);
  bit done;
  wr("CTRL", put("CTRL_COMMIT", 1));
  wait_commit(40000, done);
  check(done, {label, ": commit passed the last stage"});
  wait_frames(frames, 60000);
  check_kept(label);
endtask

int commits_in_traffic;

task automatic change_kept(string label, string name, string field, longint value);
  set_field(name, field, value);
  commit_kept(label);
  commits_in_traffic++;
endtask

// Link up and tracking, with the lock counters as baseline
task automatic link_up(output bit tracking);
  configure_link();
  start_link(1);
  wait_track(80000, tracking);
  check(tracking, "acquisition reaches tracking");
  if (!tracking) return;
  settle_ber();
  wait_frames(2, 60000);
  lock_baseline();
endtask

// Snapshot with the taps returned to the test
task automatic snapshot_taps(output bit done, output taps_t taps, output logic [15:0] seq);
  logic [31:0] word;
  logic [31:0] seq_word;
  int          waited;
  wr("ERR_STATUS", mask_of("ERR_SNAP_DONE"));
  wr("TAP_CTRL", put("TAP_CTRL_SNAP_REQ", 1));
  done   = 0;
  waited = 0;
  while (!done && waited < 64) begin
    wait_cycles(32);
    waited++;
    rd("ERR_STATUS", word);
    done = get(word, "ERR_SNAP_DONE") != 0;
  end
  if (!done) return;
  read_snapshot(taps, seq);
endtask

task automatic read_snapshot(output taps_t taps, output logic [15:0] seq);
  logic [31:0] word;
  logic [31:0] seq_word;
  rd("SNAP_SEQ", seq_word);
  seq = seq_word[15:0];
  for (int i = 0; i < 2; i++)
    for (int j = 0; j < 2; j++)
      for (int m = 0; m < MAX_TAPS; m++) begin
        bus.read(addr_of("SNAP_TAP", (2 * i + j) * MAX_TAPS + m), word);
        taps[i][j][m].re = word[9:0];
        taps[i][j][m].im = word[25:16];
      end
  writer.snapshot(seq_word[SEQ_W-1:0], taps);
endtask

function automatic int tap_energy(taps_t taps, int i, int j, int m);
  int re;
  int im;
  re = int'($signed(taps[i][j][m].re));
  im = int'($signed(taps[i][j][m].im));
  return re * re + im * im;
endfunction

// Taps outside the window of N are zero and the X main tap sits at the centre
function automatic void check_window(string label, taps_t taps, int num_taps);
  int low;
  int high;
  int outside;
  int best;
  int best_m;
  int energy;
  low     = MAX_TAPS / 2 - num_taps / 2;
  high    = MAX_TAPS / 2 + num_taps / 2 - 1;
  outside = 0;
  best    = -1;
  best_m  = -1;
  for (int m = 0; m < MAX_TAPS; m++) begin
    if (m < low || m > high) begin
      for (int i = 0; i < 2; i++)
        for (int j = 0; j < 2; j++) if (tap_energy(taps, i, j, m) != 0) outside++;
    end else begin
      energy = tap_energy(taps, 0, 0, m) + tap_energy(taps, 0, 1, m);
      if (energy > best) begin
        best   = energy;
        best_m = m;
      end
    end
  end
  check(outside == 0, $sformatf("%s: no tap outside the window of %0d (%0d nonzero)", label,
                                num_taps, outside));
  check(best_m >= MAX_TAPS / 2 - 1 && best_m <= MAX_TAPS / 2 + 1, $sformatf(
        "%s: X main tap at %0d, centre %0d", label, best_m, MAX_TAPS / 2));
endfunction

// ===========================================================================
// reconf_eq: equalizer, error and phase settings committed in tracking
// ===========================================================================
// Every change keeps the lock. Tap counts step up to MAX_TAPS and back down
// to 8, so the reduced build commits 8 only, and N_samp steps over the
// positions the build has.
task automatic test_reconf_eq();
  bit            tracking;
  bit            done;
  taps_t         taps;
  logic   [15:0] seq;
  int            tap_list  [$];
  int            samp_list [$];
  want_model = 1;
  link_up(tracking);
  if (!tracking) return;
  commits_in_traffic = 0;

  // Tap count up and down, window centred
  for (int t = 12; t <= MAX_TAPS; t += 4) tap_list.push_back(t);
  for (int t = MAX_TAPS - 4; t >= 8; t -= 4) tap_list.push_back(t);
  if (tap_list.size() == 0) tap_list.push_back(8);
  foreach (tap_list[k]) begin
    change_kept($sformatf("taps %0d", tap_list[k]), "EQ_CTRL", "EQ_CTRL_NUM_TAPS", tap_list[k]);
    wait_frames(2, 60000);
    snapshot_taps(done, taps, seq);
    check(done, $sformatf("taps %0d: snapshot captured", tap_list[k]));
    if (done) check_window($sformatf("taps %0d", tap_list[k]), taps, tap_list[k]);
  end

  // Gradient positions, the same change in both directions
  samp_list = '{SYMBOLS, 4, SYMBOLS > 8 ? 8 : SYMBOLS, SYMBOLS};
  foreach (samp_list[k])
    change_kept($sformatf("nsamp %0d", samp_list[k]), "EQ_CTRL", "EQ_CTRL_NUM_SAMP", samp_list[k]);

  // Step shift, leakage and freeze
  change_kept("mu 10", "EQ_CTRL", "EQ_CTRL_MU_SHIFT", 10);
  change_kept("mu 12", "EQ_CTRL", "EQ_CTRL_MU_SHIFT", 12);
  change_kept("mu back", "EQ_CTRL", "EQ_CTRL_MU_SHIFT", mu);
  set_field("EQ_LEAK", "EQ_LEAK_LEAK_SHIFT", 18);
  change_kept("leakage on", "EQ_LEAK", "EQ_LEAK_LEAK_EN", 1);
  change_kept("leakage off", "EQ_LEAK", "EQ_LEAK_LEAK_EN", 0);
  change_kept("freeze", "EQ_CTRL", "EQ_CTRL_FREEZE", 1);
  snapshot_taps(done, taps, seq);
  check(done, "freeze: snapshot captured");
  change_kept("unfreeze", "EQ_CTRL", "EQ_CTRL_FREEZE", 0);

  // Centroid and singularity settings at values that never act on a
  // converged bank
  wr("CENTROID", put("CENTROID_EN", 1) | put("CENTROID_PERSIST", 8) | put("CENTROID_THRESH",
                                                                          16'hffff));
  commit_kept("centroid on");
  wr("CENTROID", put("CENTROID_EN", 0) | put("CENTROID_PERSIST", 16) | put("CENTROID_THRESH",
                                                                           16'h1000));
  commit_kept("centroid off");
  wr("SING", put("SING_EN", 1) | put("SING_THRESH", 8));
  commit_kept("guard on");
  wr("SING", put("SING_EN", 0) | put("SING_THRESH", 16));
  commit_kept("guard off");
  commits_in_traffic += 4;

  // Phase window and estimator
  change_kept("cpr window 16", "CPR", "CPR_WINDOW", 16);
  change_kept("cpr window 64", "CPR", "CPR_WINDOW", 64);
  change_kept("blind phase search", "CPR", "CPR_BPS", 1);
  change_kept("viterbi-viterbi", "CPR", "CPR_BPS", 0);
  change_kept("cpr window back", "CPR", "CPR_WINDOW", window);

  // Error mode override and CMA radius
  set_field("ERR_CTRL", "ERR_CTRL_ERR_MODE", 0);
  change_kept("force CMA", "ERR_CTRL", "ERR_CTRL_ERR_FORCE", 1);
  change_kept("force RDE", "ERR_CTRL", "ERR_CTRL_ERR_MODE", 1);
  change_kept("force DD", "ERR_CTRL", "ERR_CTRL_ERR_MODE", 2);
  change_kept("radius", "ERR_CTRL", "ERR_CTRL_CMA_RADIUS", 16'h1f0);
  change_kept("radius back", "ERR_CTRL", "ERR_CTRL_CMA_RADIUS", 16'h200);
  change_kept("mode by the monitor", "ERR_CTRL", "ERR_CTRL_ERR_FORCE", 0);

  $display("INFO reconf_eq: %0d commits in tracking", commits_in_traffic);
  settle_ber();
  wait_frames(6, 100000);
  check_kept("reconf_eq end");
  check_no_slip("reconf_eq");
  check_ber("reconf_eq", qpsk_ber(ebn0 - penalty_db));
endtask

// ===========================================================================
// reconf_ingress: sample-domain and loop settings committed in tracking
// ===========================================================================
task automatic test_reconf_ingress();
  bit tracking;
  want_model = 1;
  link_up(tracking);
  if (!tracking) return;
  commits_in_traffic = 0;

  // DC, IQ and AGC controls
  change_kept("dc shift", "INGRESS", "INGRESS_DC_SHIFT", 8);
  change_kept("dc off", "INGRESS", "INGRESS_DC_EN", 0);
  change_kept("dc on", "INGRESS", "INGRESS_DC_EN", 1);
  change_kept("iq shift", "INGRESS", "INGRESS_IQ_SHIFT", 9);
  change_kept("iq freeze", "INGRESS", "INGRESS_IQ_FREEZE", 1);
  change_kept("iq unfreeze", "INGRESS", "INGRESS_IQ_FREEZE", 0);
  wr("IQ_GAIN", put("IQ_GAIN_X", 3) | put("IQ_GAIN_Y", -2));
  wr("IQ_PHASE", put("IQ_PHASE_X", -2) | put("IQ_PHASE_Y", 1));
  change_kept("iq override", "INGRESS", "INGRESS_IQ_OVERRIDE", 1);
  change_kept("iq blind", "INGRESS", "INGRESS_IQ_OVERRIDE", 0);
  change_kept("iq off", "INGRESS", "INGRESS_IQ_EN", 0);
  change_kept("iq on", "INGRESS", "INGRESS_IQ_EN", 1);
  change_kept("agc shift", "INGRESS", "INGRESS_AGC_SHIFT", 5);
  change_kept("agc freeze", "INGRESS", "INGRESS_AGC_FREEZE", 1);
  change_kept("agc unfreeze", "INGRESS", "INGRESS_AGC_FREEZE", 0);
  change_kept("agc target", "AGC_TARGET", "AGC_TARGET_TARGET", 16'h1100);
  change_kept("agc target back", "AGC_TARGET", "AGC_TARGET_TARGET", 16'h1000);

  // Skew by a sixteenth of a sample and back
  change_kept("skew", "SKEW", "SKEW_SKEW", 1);
  change_kept("skew back", "SKEW", "SKEW_SKEW", 0);

  // Samples per symbol by one LSB (about 30 ppm) and back
  change_kept("sps", "TED_SPS", "TED_SPS_SPS", 16'h8001);
  change_kept("sps back", "TED_SPS", "TED_SPS_SPS", 16'h8000);

  // Timing and frequency loops
  change_kept("ted kp", "TED_LOOP", "TED_LOOP_KP_SHIFT", 9);
  change_kept("ted ki", "TED_LOOP", "TED_LOOP_KI_SHIFT", 15);
  change_kept("ted freeze", "TED_LOOP", "TED_LOOP_FREEZE", 1);
  change_kept("ted unfreeze", "TED_LOOP", "TED_LOOP_FREEZE", 0);
  change_kept("foe kp", "FOE_LOOP", "FOE_LOOP_KP_SHIFT", 9);
  change_kept("foe ki", "FOE_LOOP", "FOE_LOOP_KI_SHIFT", 17);
  change_kept("foe freeze", "FOE_LOOP", "FOE_LOOP_FREEZE", 1);
  change_kept("foe unfreeze", "FOE_LOOP", "FOE_LOOP_FREEZE", 0);

  $display("INFO reconf_ingress: %0d commits in tracking", commits_in_traffic);
  settle_ber();
  wait_frames(6, 100000);
  check_kept("reconf_ingress end");
  check_no_slip("reconf_ingress");
  check_ber("reconf_ingress", qpsk_ber(ebn0 - penalty_db));
endtask

// ===========================================================================
// reconf_acq: monitor and lock settings, then an SNR floor that restarts
// ===========================================================================
// The Monitor specification restarts the acquisition on a failed SNR test,
// and no other setting of this test restarts it. Dwells and timeouts are
// not used in tracking, so they are committed before the restart and
// govern the acquisition after it.
task automatic test_reconf_acq();
  bit     tracking;
  bit     done;
  longint value;
  longint restarts;
  longint start;
  int     path   [$];
  int     dwell  [7] = '{48, 200, 800, 800, 0, 200, 0};
  int     timeout[7] = '{4000, 8000, 0, 0, 16000, 0, 0};
  want_model = 1;
  link_up(tracking);
  if (!tracking) return;
  commits_in_traffic = 0;

  // Lock tests and limits that hold in this link
  change_kept("snr floor low", "ACQ_LIMIT", "ACQ_LIMIT_SNR_FLOOR", 1);
  change_kept("slip burst", "ACQ_LIMIT", "ACQ_LIMIT_SLIP_BURST", 8);
  change_kept("timing lock threshold", "ACQ_LIMIT", "ACQ_LIMIT_TED_LOCK_TH", 40);
  change_kept("nv default", "NV_DEFAULT", "NV_DEFAULT_NV", 16'h0300);
  change_kept("rde threshold", "ACQ_LOCK", "ACQ_LOCK_RDE_THRESH", 40);
  change_kept("rde window", "ACQ_LOCK", "ACQ_LOCK_RDE_WINDOW", 6);
  change_kept("da bound", "ACQ_LOCK", "ACQ_LOCK_DA_BOUND", 3000);
  change_kept("miss limit", "FRAME", "FRAME_MISS_LIMIT", 6);
  change_kept("header threshold", "FRAME", "FRAME_HDR_THRESH", 104);
  for (int s = 0; s < 7; s++) begin
    bus.write(addr_of("ACQ_TIME", s), put("ACQ_TIME_DWELL", dwell[s]) | put("ACQ_TIME_TIMEOUT",
                                                                          timeout[s]));
  end
  commit_kept("dwells and timeouts");
  commits_in_traffic++;

  // A floor above the link SNR restarts the acquisition
  wr("ERR_STATUS", 32'hffff_ffff);
  restarts = base_restarts;
  set_field("ACQ_LIMIT", "ACQ_LIMIT_SNR_FLOOR", 16'hff00);
  wr("CTRL", put("CTRL_COMMIT", 1));
  wait_commit(40000, done);
  check(done, "snr floor high: commit passed the last stage");
  start = cycle;
  do begin
    wait_cycles(64);
    read_counter("CNT_ACQ", "RESTART", value);
  end while (value == restarts && cycle - start < 60000);
  $display("INFO reconf_acq: restart %0d cycles after the commit passed", cycle - start);
  check(value > restarts, $sformatf("snr floor high: acquisition restarted (%0d)", value - restarts
        ));
  rd("ERR_STATUS", scratch);
  check(get(scratch, "ERR_SNR_LOW") == 1 && get(scratch, "ERR_ACQ_RESTART") == 1,
        "snr floor high: SNR_LOW and ACQ_RESTART set");

  // Floor off during acquisition, which then runs on the new dwells
  set_field("ACQ_LIMIT", "ACQ_LIMIT_SNR_FLOOR", 0);
  wr("CTRL", put("CTRL_COMMIT", 1));
  wait_commit(40000, done);
  check(done, "snr floor off: commit passed the last stage");
  wait_track_path(80000, tracking, path);
  $display("INFO reconf_acq: states %s", path_text(path));
  check(tracking, "tracking again after the SNR restart");
  if (!tracking) return;
  $display("INFO reconf_acq: %0d commits in tracking", commits_in_traffic);
  settle_ber();
  wait_frames(6, 100000);
  lock_baseline();
  wait_frames(2, 60000);
  check_kept("reconf_acq end");
  check_ber("reconf_acq", qpsk_ber(ebn0 - penalty_db));
endtask

// ===========================================================================
// reconf_frame: superframe structure and sequence committed in tracking
// ===========================================================================
// A new superframe length sends the lock controller back to SEARCH
// (Superframe Handling, Lock Controller), which is neither a loss of lock
// by missed headers nor a restart of the acquisition (Monitor, Acquisition
// State Machine). The header threshold and miss limit keep the lock.
//
// The transmitted stream changes its superframe length at each change, so
// a superframe is found from its symbol through the list of lengths in
// force, one entry per change: first superframe, its first symbol, length.
longint length_frame [$];
longint length_symbol[$];
longint length_len   [$];

function automatic void lengths_start();
  length_frame  = '{0};
  length_symbol = '{0};
  length_len    = '{longint'(tx.frame_len)};
endfunction

function automatic longint frame_start_symbol(longint frame);
  int k;
  k = length_frame.size() - 1;
  while (k > 0 && length_frame[k] > frame) k--;
  return length_symbol[k] + (frame - length_frame[k]) * length_len[k];
endfunction

function automatic longint frame_at_symbol(real symbol, output real residual);
  int     k;
  longint frame;
  k = length_frame.size() - 1;
  while (k > 0 && real'(length_symbol[k]) - real'(length_len[k]) / 2.0 > symbol) k--;
  frame    = length_frame[k] + longint'($floor((symbol - real'(length_symbol[k])) / real'(length_len[k]
                                                ) + 0.5));
  residual = symbol - real'(frame_start_symbol(frame));
  return frame;
endfunction

// pilot_commit with the superframe found through the list of lengths
task automatic structure_commit(int new_len, output logic [15:0] target);
  longint rel_seq;
  longint start_frame;
  longint frames_ahead;
  longint uniform_frame;
  real    residual;
  real    symbol;
  wr("CTRL", put("CTRL_COMMIT", 1));
  commit_applied(target, rel_seq, uniform_frame, frames_ahead, residual);
  symbol = real'(uniform_frame * tx.frame_len) + residual;
  start_frame = frame_at_symbol(symbol, residual);
  $display("INFO commit target %0d at REL_SEQ %0d, superframe %0d, residual %0.1f symbols", target,
           rel_seq, start_frame + frames_ahead, residual);
  check_residual(residual);
  tx.next_frame = start_frame + frames_ahead;
  check(tx.frame_count < tx.next_frame, "target superframe not yet transmitted");
  length_symbol.push_back(frame_start_symbol(tx.next_frame));
  length_frame.push_back(tx.next_frame);
  length_len.push_back(new_len);
  active_bank = 1 - active_bank;
endtask

task automatic frame_change(int new_period, int new_groups, int unsigned draw_seed,
                            output logic [15:0] target);
  logic [31:0] word;
  if (length_frame.size() == 0) lengths_start();
  tx.change_frame(new_period, new_groups, draw_seed, 64'h7fff_ffff_ffff);
  rd("STATUS", word);
  check(get(word, "STATUS_IDLE_BANK_WR") == 1, "idle bank writable in tracking");
  load_bank(1 - active_bank, 1);
  wr("PILOT_SEL", put("PILOT_SEL_BANK", 1 - active_bank));
  rd("FRAME", word);
  wr("FRAME", (word & ~(mask_of("FRAME_PILOT_PERIOD") | mask_of("FRAME_PILOT_GROUPS"))) | put(
     "FRAME_PILOT_PERIOD", new_period) | put("FRAME_PILOT_GROUPS", new_groups));
  structure_commit(64 + new_period * new_groups, target);
endtask

task automatic test_reconf_frame();
  bit            tracking;
  bit            done;
  bit            locked;
  bit            lock_dropped;
  logic   [15:0] target;
  longint        value;
  longint        frames;
  int            plan    [3][2] = '{'{32, 8}, '{32, 8}, '{16, 12}};
  want_model = 1;
  link_up(tracking);
  if (!tracking) return;

  for (int change = 0; change < 3; change++) begin
    bit same;
    same = plan[change][0] == period && plan[change][1] == groups;
    frame_change(plan[change][0], plan[change][1], seed * 16 + 20 + change, target);
    lock_dropped = 0;
    done = 0;
    while (!done) begin
      wait_cycles(32);
      rd("STATUS", scratch);
      if (get(scratch, "STATUS_FRAME_LOCK") == 0) lock_dropped = 1;
      done = get(scratch, "STATUS_COMMIT_PEND") == 0 && get(scratch, "STATUS_SMP_PEND") == 0;
    end
    period = plan[change][0];
    groups = plan[change][1];
    wait_frame_lock(80000, locked);
    check(locked, $sformatf("change %0d to P %0d M %0d: superframe lock", change, period, groups));
    frames = sink.frames_ok;
    wait_frames(4, 100000);
    check(sink.frames_ok >= frames + 4, $sformatf("change %0d: superframes of the new structure",
                                                  change));
    read_counter("CNT_ACQ", "RESTART", value);
    check(value == base_restarts, $sformatf("change %0d: no acquisition restart (%0d)", change,
                                            value - base_restarts));
    read_counter("CNT_LOCK", "LOSS", value);
    check(value == base_losses, $sformatf("change %0d: no loss of lock counted (%0d)", change,
                                          value - base_losses));
    read_counter("CNT_ACQ", "CYCLE_SLIP", value);
    check(value == base_slips, $sformatf("change %0d: no cycle slip (%0d)", change,
                                         value - base_slips));
    if (same) check(!lock_dropped, $sformatf("change %0d: same length, lock held", change));
    $display("INFO reconf_frame: change %0d to P %0d M %0d, lock dropped %0d", change, period,
             groups, lock_dropped);
    lock_baseline();
  end

  // Header threshold and miss limit
  change_kept("header threshold", "FRAME", "FRAME_HDR_THRESH", 100);
  change_kept("miss limit", "FRAME", "FRAME_MISS_LIMIT", 3);
  settle_ber();
  wait_frames(6, 100000);
  check_no_slip("reconf_frame");
  check_ber("reconf_frame", qpsk_ber(ebn0 - penalty_db));
endtask

// ===========================================================================
// reconf_fmt: format change QPSK to 16QAM and back in tracking
// ===========================================================================
task automatic test_reconf_fmt();
  bit            tracking;
  bit            done;
  logic   [15:0] target;
  longint        errors;
  longint        bits;
  real           limit;
  want_model  = 1;
  check_signs = 1;
  link_up(tracking);
  if (!tracking) return;
  for (int change = 0; change < 2; change++) begin
    int code;
    code = change == 0 ? 1 : 0;
    format_commit(code, target);
    wait_commit(40000, done);
    check(done, $sformatf("format %0d: commit passed the last stage", code));
    errors = sink.bit_errors;
    bits   = sink.bit_count;
    wait_frames(6, 100000);
    check_kept($sformatf("format %0d", code));
    check(sink.format_frames(dl_tx::format_bits(code)) >= 6, $sformatf(
          "format %0d: superframes received", code));
    $display("INFO reconf_fmt: format %0d, %0d bit errors in %0d bits", code,
             sink.bit_errors - errors, sink.bit_count - bits);

    // Errors since the commit, against the higher bound of the two formats
    limit = far_limit(qam_ber(dl_tx::format_bits(1), ebn0 - penalty_db), sink.bit_count - bits);
    check(sink.bit_count > bits && real'(sink.bit_errors - errors) <= limit, $sformatf(
          "format %0d: %0d bit errors since the commit, at most %0d", code,
          sink.bit_errors - errors, longint'($floor(limit))));
  end
  check_no_slip("reconf_fmt");
endtask

// ===========================================================================
// reconf_restart: settings committed in tracking that end the lock
// ===========================================================================
// Each setting of the restart table of the Register Interface (Commits in
// Traffic) is committed in tracking at a value that the line does not
// match, the restart is checked, and the matching value is committed back
// in acquisition. The slip burst needs slips, so the row runs the sample
// clock 1000 ppm slow and a stall makes them.
task automatic wait_restart(string label, longint restarts, longint limit);
  longint value;
  longint start;
  start = cycle;
  do begin
    wait_cycles(64);
    read_counter("CNT_ACQ", "RESTART", value);
  end while (value == restarts && cycle - start < limit);
  $display("INFO %s: restart %0d cycles after the commit passed", label, cycle - start);
  check(value > restarts, $sformatf("%s: acquisition restarted (%0d)", label, value - restarts));
endtask

task automatic commit_wait(string label);
  bit done;
  wr("CTRL", put("CTRL_COMMIT", 1));
  wait_commit(40000, done);
  check(done, {label, ": commit passed the last stage"});
endtask

// A commit that breaks the link lands at the superframe start of its target,
// so the sink expects that superframe and the ones after it lost until the
// restart is seen
task automatic commit_breaking(string label);
  logic   [15:0] target;
  longint        rel_seq;
  longint        start_frame;
  longint        frames_ahead;
  real           residual;
  bit            done;
  wr("CTRL", put("CTRL_COMMIT", 1));
  commit_applied(target, rel_seq, start_frame, frames_ahead, residual);
  $display("INFO %s: target %0d, superframes from %0d expected lost", label, target,
           start_frame + frames_ahead);
  check_residual(residual);
  sink.expect_loss(start_frame + frames_ahead);
  wait_commit(40000, done);
  check(done, {label, ": commit passed the last stage"});
endtask

task automatic restart_after_loss(string label);
  longint lost;
  lost = sink.frames_lost;
  wait_restart(label, base_restarts, 40000);
  sink.end_loss_at_discont();
  $display("INFO %s: %0d superframes delivered inside the expected loss", label,
           sink.frames_lost - lost);
endtask

task automatic relock(string label);
  bit tracking;
  wait_frame_lock(120000, tracking);
  check(tracking, {label, ": tracking with superframe lock again"});
  if (!tracking) return;
  wait_frames(4, 100000);
  lock_baseline();
  wr("ERR_STATUS", 32'hffff_ffff);
endtask

task automatic test_reconf_restart();
  bit                      tracking;
  logic   [          31:0] word;
  logic   [          31:0] mask;
  longint                  value;
  longint                  burst;
  longint                  losses;
  logic   [PILOT_BITS-1:0] image;
  want_model       = 1;
  fiber.clock_ppm  = ppm;
  front.pattern    = GAP_RANDOM;
  front.random_pct = 3;
  link_up(tracking);
  if (!tracking) return;
  wr("ERR_STATUS", 32'hffff_ffff);

  // Slip burst of one event, then a stall
  rd_field("ACQ_LIMIT", "ACQ_LIMIT_SLIP_BURST", burst);
  change_kept("slip burst 1", "ACQ_LIMIT", "ACQ_LIMIT_SLIP_BURST", 1);
  stall_and_catch_up(6);
  wait_restart("slip burst 1", base_restarts, 20000);
  rd("ERR_STATUS", word);
  check(get(word, "ERR_SLIP_BURST") == 1 && get(word, "ERR_ACQ_RESTART") == 1,
        "slip burst 1: SLIP_BURST and ACQ_RESTART set");
  set_field("ACQ_LIMIT", "ACQ_LIMIT_SLIP_BURST", burst);
  commit_wait("slip burst back");
  relock("slip burst back");

  // Header and pilot sequence that the transmitter does not send
  rd("STATUS", word);
  check(get(word, "STATUS_IDLE_BANK_WR") == 1, "idle bank writable in tracking");
  image = tx.bank_image(0);
  mask  = 32'h2545_f491;
  for (int w = 0; w < PILOT_BITS / 32; w++) begin
    mask = mask * 32'h0019_660d + 32'h3c6e_f35f;
    bus.write(addr_of("PILOT", 1 - active_bank, w), image[32*w+:32] ^ mask);
  end
  read_counter("CNT_LOCK", "LOSS", losses);
  wr("PILOT_SEL", put("PILOT_SEL_BANK", 1 - active_bank));
  commit_breaking("foreign sequence");
  restart_after_loss("foreign sequence");
  rd("ERR_STATUS", word);
  check(get(word, "ERR_FRAME_LOSS") == 1 && get(word, "ERR_ACQ_RESTART") == 1,
        "foreign sequence: FRAME_LOSS and ACQ_RESTART set");
  read_counter("CNT_LOCK", "LOSS", value);
  check(value == losses + 1, $sformatf("foreign sequence: one loss counted (%0d)", value - losses));
  wr("PILOT_SEL", put("PILOT_SEL_BANK", active_bank));
  commit_wait("sequence back");
  relock("sequence back");

  // Samples per symbol an eighth above the line rate
  read_counter("CNT_LOCK", "LOSS", losses);
  set_field("TED_SPS", "TED_SPS_SPS", 16'h9000);
  commit_breaking("sps 2.25");
  restart_after_loss("sps 2.25");
  rd("ERR_STATUS", word);
  check(get(word, "ERR_FRAME_LOSS") == 1 && get(word, "ERR_ACQ_RESTART") == 1,
        "sps 2.25: FRAME_LOSS and ACQ_RESTART set");
  read_counter("CNT_LOCK", "LOSS", value);
  check(value == losses + 1, $sformatf("sps 2.25: one loss counted (%0d)", value - losses));
  set_field("TED_SPS", "TED_SPS_SPS", 16'h8000);
  commit_wait("sps back");
  relock("sps back");

  settle_ber();
  wait_frames(6, 100000);
  check_kept("reconf_restart end");
  check_ber("reconf_restart", qpsk_ber(ebn0 - penalty_db));
endtask

// ===========================================================================
// reconf_length: a superframe length that the line does not carry
// ===========================================================================
// P and M are committed in tracking while the transmitter keeps its own.
// The lock controller searches again from the target block without a
// missed header, and the restart table of the Register Interface expects
// the acquisition to restart through the lock lapse of the monitor, which
// counts a loss. The lapse lasts the ACQ_FRAME timeout in steps, and the
// line brings about one block per cycle, so the wait allows twice that.
task automatic test_reconf_length();
  bit            tracking;
  logic   [31:0] word;
  longint        value;
  longint        misses;
  longint        frame_timeout;
  want_model = 1;
  link_up(tracking);
  if (!tracking) return;
  wr("ERR_STATUS", 32'hffff_ffff);
  bus.read(addr_of("ACQ_TIME", int'(regs.get("DL_ACQ_FRAME"))), word);
  frame_timeout = get(word, "ACQ_TIME_TIMEOUT");

  // Length 320 against 256 on the line
  rd("FRAME", word);
  wr("FRAME", (word & ~(mask_of("FRAME_PILOT_PERIOD") | mask_of("FRAME_PILOT_GROUPS"))) | put(
     "FRAME_PILOT_PERIOD", 32) | put("FRAME_PILOT_GROUPS", 8));
  commit_wait("length 320");
  wait_restart("length 320", base_restarts, 2 * frame_timeout + 8000);
  rd("STATUS", word);
  read_counter("CNT_HDR", "HDR_MISS", misses);
  $display("INFO reconf_length: FRAME_LOCK %0d, ACQ_STATE %0d, %0d headers missed", get(
           word, "STATUS_FRAME_LOCK"), get(word, "STATUS_ACQ_STATE"), misses - base_misses);
  rd("ERR_STATUS", word);
  check(get(word, "ERR_FRAME_LOSS") == 1 && get(word, "ERR_ACQ_RESTART") == 1,
        "length 320: FRAME_LOSS and ACQ_RESTART set");
  read_counter("CNT_LOCK", "LOSS", value);
  check(value == base_losses + 1, $sformatf(
        "length 320: one loss counted (%0d)", value - base_losses));

  // Structure of the line again
  rd("FRAME", word);
  wr("FRAME", (word & ~(mask_of("FRAME_PILOT_PERIOD") | mask_of("FRAME_PILOT_GROUPS"))) | put(
     "FRAME_PILOT_PERIOD", period) | put("FRAME_PILOT_GROUPS", groups));
  commit_wait("length back");
  relock("length back");

  settle_ber();
  wait_frames(6, 100000);
  check_kept("reconf_length end");
  check_ber("reconf_length", qpsk_ber(ebn0 - penalty_db));
endtask

// ===========================================================================
// reset_edges: each reset alone in traffic, with an APB access and an input
// beat in the first cycle after it ends
// ===========================================================================
// An access phase in the first cycle after rst_n rises takes one wait
// state (Register Interface, APB Transfers). After DP_RESET the datapath
// leaves reset two cycles after the write of 0, so the transfer that
// follows that write at once has its access phase in that cycle. Values
// read right after an edge are those of the cycle that the edge ends.
task automatic test_reset_edges();
  bit            tracking;
  logic   [31:0] word;
  longint        aborted;
  int            waited;
  string         first_dir;
  want_model = 1;
  link_up(tracking);
  if (!tracking) return;

  // DP_RESET alone in mid-superframe
  wait_mid_frame();
  aborted = sink.frames_aborted;
  wr("CTRL", put("CTRL_DP_RESET", 1));
  wait_cycles(24);
  rd("STATUS", word);
  check(get(word, "STATUS_REL_VALID") == 0, "no block released under DP_RESET");
  wr("CTRL", 32'h0);
  bus.expect_read(addr_of("ID"), regs.get("DL_ID_VALUE"), '1,
                  "read in the first cycle after the datapath reset");
  check(in_valid === 1'b1, "input beat in the first cycle after the datapath reset");
  check(sink.frames_aborted > aborted, "open superframe closed with abort by DP_RESET");
  wait_track(80000, tracking);
  check(tracking, "tracking again after DP_RESET");
  if (!tracking) return;
  settle_ber();
  wait_frames(4, 100000);
  check_ber("reset_edges DP_RESET", qpsk_ber(ebn0 - penalty_db));

  // rst_n alone in mid-superframe, input flowing through it. The run before
  // it is compared with the model at once, the run after it at the end.
  wait_mid_frame();
  @(posedge clk);
  rst_n <= 1'b0;
  bus.idle();
  wait_cycles(6);
  writer.marker("rst_n");
  first_dir = outdir;
  outdir    = writer.next_segment();
  model_compare_dir(first_dir);
  sink.reset_state();
  sink.bit_count  = 0;
  sink.bit_errors = 0;

  // Setup phase in the last reset cycle, access phase in the first cycle
  apb.psel    <= 1;
  apb.penable <= 0;
  apb.pwrite  <= 0;
  apb.paddr   <= addr_of("ID");
  @(posedge clk);
  rst_n       <= 1'b1;
  apb.penable <= 1;
  waited = 0;
  do begin
    @(posedge clk);
    if (waited == 0) check(in_valid === 1'b1, "input beat in the first cycle after rst_n");
    waited++;
  end while (apb.pready !== 1'b1 && waited < 8);
  check(waited == 2 && apb.prdata === 32'(regs.get("DL_ID_VALUE")) && apb.pslverr === 1'b0,
        $sformatf("first cycle after rst_n: read of ID after one wait state (%0d cycles, %h)",
                  waited, apb.prdata));
  apb.psel    <= 0;
  apb.penable <= 0;
  bus.expect_read(addr_of("CNT_LOCK"), 0, '1, "counters cleared by rst_n");

  configure_link();
  wait_track(80000, tracking);
  check(tracking, "tracking again after rst_n");
  if (!tracking) return;
  settle_ber();
  wait_frames(6, 100000);
  check_ber("reset_edges rst_n", qpsk_ber(ebn0 - penalty_db));
endtask

// Model replay and comparison of a closed run directory
function automatic void model_compare_dir(string dir);
  int status;
  status = $system({"timeout ", model_limit, " python3 ", root, "/dv/model/run_model.py ", dir});
  check(status == 0, {"bit-true model ran on ", dir});
  if (status != 0) return;
  status = $system({"timeout ", model_limit, " python3 ", root, "/dv/model/compare.py ", dir});
  check(status == 0, {"beats and snapshots equal to the bit-true model in ", dir});
endfunction

// ===========================================================================
// dr14: DP_RESET between COMMIT and the landing of a frame change
// ===========================================================================
// Each pass commits a new pilot period, group count and sequence and
// raises DP_RESET when the released block is a chosen distance from the
// commit target. The distances run from +dr14_from to +dr14_to in steps of
// +dr14_step, negative before the target. A distance before the commit
// itself is taken as the read right after it. Blocks are released one per
// cycle, and the write reaches the datapath three cycles after the wait.
// The reset carries the new bank select with the rest of the commit
// (Register Interface, Datapath Reset), and dl_foe leaves reset on it
// (Carrier Recovery, section 2.8), so the released bank takes a write in
// the first cycle after the reset and the new bank refuses one.
task automatic test_dr14();
  bit            tracking;
  bit            locked;
  logic   [31:0] word;
  logic   [15:0] target;
  longint        released;
  longint        ahead;
  longint        wait_for;
  longint        value;
  longint        slips;
  longint        misses;
  int            first;
  int            last;
  int            step;
  int            pass;
  int            old_bank;
  int            plan     [2][2] = '{'{32, 8}, '{16, 12}};
  if (!$value$plusargs("dr14_from=%d", first)) first = -(LEAD_K + 80);
  if (!$value$plusargs("dr14_to=%d", last)) last = REQ_DEPTH + 4;
  if (!$value$plusargs("dr14_step=%d", step)) step = 1;
  want_model = 1;
  link_up(tracking);
  if (!tracking) return;
  pass = 0;
  for (int distance = first; distance <= last; distance += step) begin
    int p_new;
    int m_new;
    p_new    = plan[pass%2][0];
    m_new    = plan[pass%2][1];
    old_bank = active_bank;
    frame_change(p_new, m_new, seed * 16 + 40 + pass, target);
    rd_field("SEQ", "SEQ_REL_SEQ", released);
    ahead    = seq_ahead(target, released);
    wait_for = ahead + distance - 3;
    if (wait_for < 0) wait_for = 0;
    wait_cycles(int'(wait_for));
    wr("CTRL", put("CTRL_DP_RESET", 1));
    wait_cycles(4);
    wr("CTRL", 32'h0);

    // First cycle after the reset
    bus.write(addr_of("PILOT", old_bank, 5), 32'h5a5a_a5a5);
    bus.write_error(addr_of("PILOT", active_bank, 5), 32'h0);
    rd("STATUS", word);
    check(get(word, "STATUS_ACTIVE_BANK") == active_bank && get(word, "STATUS_FOE_BANK"
          ) == active_bank, $sformatf("distance %0d: new bank active and read by dl_foe",
                                      distance));
    check(get(word, "STATUS_COMMIT_PEND") == 0 && get(word, "STATUS_SMP_PEND") == 0, $sformatf(
          "distance %0d: pend flags clear", distance));
    $display("INFO dr14: pass %0d, target %0d blocks ahead of the read, reset at %0d", pass, ahead,
             wait_for + 3 - ahead);
    period = p_new;
    groups = m_new;
    read_counter("CNT_ACQ", "CYCLE_SLIP", slips);
    wr("ERR_STATUS", mask_of("ERR_CYCLE_SLIP"));

    // Lock on the new structure, and no slip from the reset on
    wait_frame_lock(80000, locked);
    check(locked, $sformatf("distance %0d: superframe lock on P %0d M %0d", distance, p_new, m_new
          ));
    if (!locked) return;
    wait_track(40000, tracking);
    check(tracking, $sformatf("distance %0d: tracking", distance));
    if (!tracking) return;
    read_counter("CNT_HDR", "HDR_MISS", misses);
    wait_frames(3, 100000);
    read_counter("CNT_ACQ", "CYCLE_SLIP", value);
    check(value == slips, $sformatf("distance %0d: no cycle slip (%0d)", distance, value - slips));
    read_counter("CNT_HDR", "HDR_MISS", value);
    check(value == misses, $sformatf("distance %0d: no header missed (%0d)", distance,
                                     value - misses));
    rd("ERR_STATUS", word);
    check(get(word, "ERR_CYCLE_SLIP") == 0, $sformatf("distance %0d: CYCLE_SLIP clear", distance));
    pass++;
  end
  settle_ber();
  wait_frames(4, 100000);
  check_ber("dr14", qpsk_ber(ebn0 - penalty_db));
endtask

// ===========================================================================
// prune: one N_samp, every tap count of the build committed in tracking
// ===========================================================================
// The link acquires with +nsamp positions and 8 taps, then the tap count
// steps up to MAX_TAPS and back, each step followed by a snapshot.
task automatic test_prune();
  bit            tracking;
  bit            done;
  taps_t         taps;
  logic   [15:0] seq;
  int            tap_list[$];
  want_model = 1;
  link_up(tracking);
  if (!tracking) return;
  for (int t = 8; t <= MAX_TAPS; t += 4) tap_list.push_back(t);
  for (int t = MAX_TAPS - 4; t >= 8; t -= 4) tap_list.push_back(t);
  foreach (tap_list[k]) begin
    if (tap_list[k] != taps) change_kept($sformatf("nsamp %0d taps %0d", nsamp, tap_list[k]),
                                         "EQ_CTRL", "EQ_CTRL_NUM_TAPS", tap_list[k]);
    wait_frames(2, 60000);
    snapshot_taps(done, taps, seq);
    check(done, $sformatf("nsamp %0d taps %0d: snapshot captured", nsamp, tap_list[k]));
    if (done) check_window($sformatf("nsamp %0d taps %0d", nsamp, tap_list[k]), taps, tap_list[k]);
  end
  settle_ber();
  wait_frames(6, 100000);
  check_kept($sformatf("prune nsamp %0d", nsamp));
  check_no_slip("prune");
  check_ber($sformatf("prune nsamp %0d", nsamp), qpsk_ber(ebn0 - penalty_db));
endtask

// ===========================================================================
// ingress_link: the ingress test with laser phase noise and a small
// frequency offset
// ===========================================================================
// The linewidth is +linewidth in Hz at the full build's symbol rate and is
// scaled to the same linewidth per symbol in the reduced build. The offset
// is +fo, a fraction of the symbol rate.
task automatic test_ingress_link();
  real linewidth;
  logic [31:0] word;
  if (!$value$plusargs("linewidth=%f", linewidth)) linewidth = 200.0e3;
  fiber.linewidth_hz = linewidth * real'(SYMBOLS) / 32.0;
  fiber.freq_offset  = freq_offset;
  $display("INFO ingress_link: linewidth %0.0f Hz at %0.3e Bd, offset %0.4f of the symbol rate",
           fiber.linewidth_hz, fiber.symbol_rate, freq_offset);
  rd("FOE_LOOP", word);
  wr("FOE_LOOP", (word & ~(mask_of("FOE_LOOP_KP_SHIFT") | mask_of("FOE_LOOP_KI_SHIFT"))) | put(
     "FOE_LOOP_KP_SHIFT", foe_kp) | put("FOE_LOOP_KI_SHIFT", foe_ki));
  test_ingress();
endtask

// ===========================================================================
// sing: polarization singularity under fast rotation
// ===========================================================================
// In tracking, under S3 rotation at +speed (100 krad/s per symbol of the
// full build by default, so 12.5 krad/s in the reduced build), a tap load
// copies the X row into the Y row, which is the singular point that CMA
// keeps. The guard must decide from the banks tagged L to L + 3 of the
// load block L and rebuild at R = L + 13 (Equalizer, Singularity guard).
// With +meet=1 a second load of the same taps targets R, which cancels
// that rebuild, and the guard rebuilds after its hold of D blocks instead.
function automatic taps_t mirror_of(taps_t bank, int reference);
  taps_t result;
  int    k;
  int    value;
  int    low;
  int    high;
  low    = MAX_TAPS / 2 - taps / 2;
  high   = MAX_TAPS / 2 + taps / 2 - 1;
  result = bank;
  for (int m = 0; m < MAX_TAPS; m++) begin
    k = 2 * reference - m;
    for (int j = 0; j < 2; j++) result[1][j][m] = '{re: '0, im: '0};
    if (m < low || m > high || k < low || k > high) continue;
    result[1][1][m].re = bank[0][0][k].re;
    value = -int'($signed(bank[0][0][k].im));
    result[1][1][m].im = TAP_W'(value > 511 ? 511 : value);
    value = -int'($signed(bank[0][1][k].re));
    result[1][0][m].re = TAP_W'(value > 511 ? 511 : value);
    result[1][0][m].im = bank[0][1][k].im;
  end
  return result;
endfunction

function automatic int on_time_reference(taps_t bank);
  int best;
  int best_m;
  int energy;
  best   = -1;
  best_m = 0;
  for (int m = MAX_TAPS / 2 - taps / 2; m < MAX_TAPS / 2 + taps / 2; m++) begin
    if ((m - MAX_TAPS / 2) % 2 != 0) continue;
    energy = tap_energy(bank, 0, 0, m) + tap_energy(bank, 0, 1, m);
    if (energy > best) begin
      best   = energy;
      best_m = m;
    end
  end
  return best_m;
endfunction

task automatic wait_status(string field, longint limit, output bit done);
  logic   [31:0] word;
  longint        start;
  start = cycle;
  done  = 0;
  while (!done && cycle - start < limit) begin
    rd("ERR_STATUS", word);
    done = get(word, field) != 0;
  end
endtask

task automatic test_sing();
  bit            tracking;
  bit            done;
  bit            locked;
  taps_t         taps_now;
  taps_t         singular;
  taps_t         rebuilt;
  logic   [15:0] seq;
  logic   [31:0] word;
  longint        released;
  longint        value;
  longint        load_block;
  longint        rebuild_block;
  real           speed;
  int            meet;
  int            reference;
  if (!$value$plusargs("speed=%f", speed)) speed = 100.0e3 * real'(SYMBOLS) / 32.0;
  if (!$value$plusargs("meet=%d", meet)) meet = 0;
  want_model = 1;
  wr("SING", put("SING_EN", 1) | put("SING_THRESH", 16));
  wr("IRQ_MASK", mask_of("ERR_SING"));
  link_up(tracking);
  if (!tracking) return;
  fiber.rotation_rad_s = speed;
  wait_frames(4, 100000);
  lock_baseline();
  read_counter("CNT_EQ", "SING", value);
  check(value == 0, $sformatf("no rebuild of a healthy bank (%0d)", value));
  check(irq === 1'b0, "irq low before the singularity");

  // Y row := X row of the current bank
  snapshot_taps(done, taps_now, seq);
  check(done, "snapshot before the load");
  singular = taps_now;
  singular[1] = taps_now[0];
  for (int i = 0; i < 2; i++)
    for (int j = 0; j < 2; j++)
      for (int m = 0; m < MAX_TAPS; m++)
        bus.write(addr_of("LOAD_TAP", (2 * i + j) * MAX_TAPS + m), {
                  6'd0, singular[i][j][m].im, 6'd0, singular[i][j][m].re});

  // Load at L, snapshot at R, or at R + 1 with the second load at R
  rd_field("SEQ", "SEQ_REL_SEQ", released);
  load_block    = (released + LEAD_K + 64) & 16'hffff;
  rebuild_block = (load_block + 13) & 16'hffff;
  wr("ERR_STATUS", 32'hffff_ffff);
  wr("LOAD_TARGET", put("LOAD_TARGET_SEQ", load_block));
  if (meet == 0) begin
    wr("SNAP_TARGET", put("SNAP_TARGET_SEQ", rebuild_block));
    wr("TAP_CTRL", put("TAP_CTRL_LOAD_REQ", 1) | put("TAP_CTRL_LOAD_AT", 1) | put(
       "TAP_CTRL_SNAP_REQ", 1) | put("TAP_CTRL_SNAP_AT", 1));
  end else begin
    wr("SNAP_TARGET", put("SNAP_TARGET_SEQ", (rebuild_block + 1) & 16'hffff));
    wr("TAP_CTRL", put("TAP_CTRL_LOAD_REQ", 1) | put("TAP_CTRL_LOAD_AT", 1));
    wr("LOAD_TARGET", put("LOAD_TARGET_SEQ", rebuild_block));
    do rd("STATUS", word); while (get(word, "STATUS_LOAD_PEND") == 1);
    wr("TAP_CTRL", put("TAP_CTRL_LOAD_REQ", 1) | put("TAP_CTRL_LOAD_AT", 1) | put(
       "TAP_CTRL_SNAP_REQ", 1) | put("TAP_CTRL_SNAP_AT", 1));
    rd("TAP_REQ_SEQ", word);
    check(get(word, "TAP_REQ_SEQ_LOAD") == rebuild_block, $sformatf(
          "second load aimed at the rebuild block %0d", rebuild_block));
  end
  $display("INFO sing: load at block %0d, rebuild block %0d", load_block, rebuild_block);
  wait_status("ERR_SNAP_DONE", 20000, done);
  check(done, "snapshot after the load taken");
  if (!done) return;
  read_snapshot(rebuilt, seq);
  if (meet == 0) begin
    check(seq == rebuild_block, $sformatf("snapshot of block %0d (%0d)", rebuild_block, seq));
    reference = on_time_reference(rebuilt);
    check(rebuilt == mirror_of(rebuilt, reference), $sformatf(
          "Y rows of block %0d are the mirror of its X rows about tap %0d", seq, reference));
    check(rebuilt[1] != singular[1], "Y rows rebuilt");
  end else begin
    check(rebuilt[1] == singular[1], $sformatf(
          "block %0d: Y rows of the second load kept, no rebuild at the load", seq));
  end

  // Counted once, sticky bit and interrupt, no restart
  wait_status("ERR_SING", 20000, done);
  check(done, "ERR_STATUS.SING set");
  check(irq === 1'b1, "irq raised by SING");
  wait_frames(6, 100000);
  read_counter("CNT_EQ", "SING", value);
  check(value == 1, $sformatf("one rebuild counted (%0d)", value));
  read_counter("CNT_ACQ", "RESTART", value);
  check(value == base_restarts, $sformatf("no acquisition restart (%0d)", value - base_restarts));
  read_counter("CNT_LOCK", "LOSS", value);
  check(value == base_losses, $sformatf("no loss of lock (%0d)", value - base_losses));
  wait_frame_lock(20000, locked);
  check(locked, "tracking with superframe lock after the rebuild");
  wr("ERR_STATUS", mask_of("ERR_SING"));
  wait_cycles(2);
  check(irq === 1'b0, "irq low after SING is cleared");

  // Both outputs recovered
  settle_ber();
  wait_frames(10, 200000);
  read_counter("CNT_EQ", "SING", value);
  check(value == 1, $sformatf("no further rebuild after recovery (%0d)", value));
  check_ber("sing", qpsk_ber(ebn0 - penalty_db));
endtask

// ===========================================================================
// Test processes
// ===========================================================================
`DL_TOP_TEST(reconf_eq)
`DL_TOP_TEST(reconf_ingress)
`DL_TOP_TEST(reconf_acq)
`DL_TOP_TEST(reconf_frame)
`DL_TOP_TEST(reconf_fmt)
`DL_TOP_TEST(reconf_restart)
`DL_TOP_TEST(reconf_length)
`DL_TOP_TEST(reset_edges)
`DL_TOP_TEST(dr14)
`DL_TOP_TEST(prune)
`DL_TOP_TEST(ingress_link)
`DL_TOP_TEST(sing)
