// =============================================================================
// tb_top_tests_reset.svh : short resets and tap loads right after reset
// =============================================================================

// Update delay D of the equalizer per build
`ifdef DL_REDUCED
localparam int UPDATE_DELAY = 56;
`else
localparam int UPDATE_DELAY = 52;
`endif

// ===========================================================================
// Register reset values in traffic
// ===========================================================================
// Only the RW, WO and shadowed registers are compared, because status
// fields and counters may move with the input in the first cycles after
// the reset.
task automatic check_config_reset(string label);
  logic   [31:0] value;
  logic   [31:0] mask;
  logic   [31:0] data;
  string         name;
  int            compared;
  field_t        list     [$];
  if (doc == null) doc = new({root, "/doc/include/register_map.rst"});
  compared = 0;
  foreach (doc.summary[i]) begin
    name = doc.summary[i].name;
    if (doc.summary[i].offset.len() != 5 || doc.summary[i].access == "RO") continue;
    doc.fields_of(name, list);
    if (list.size() == 0) continue;
    if (access_mask(name, "W1C") != 0) continue;
    expected_reset(name, value, mask);
    rd(name, data);
    check((data & mask) === (value & mask), $sformatf(
          "%s: %s reads %h, reset %h mask %h", label, name, data, value, mask));
    compared++;
  end
  check(compared > 15, $sformatf("%s: %0d registers compared", label, compared));
  bus.expect_read(addr_of("COMMIT_SEQ"), 0, '1, {label, ": COMMIT_SEQ"});
  bus.expect_read(addr_of("IRQ_MASK"), 0, '1, {label, ": IRQ_MASK"});
  for (int s = 0; s < NUM_ACQ; s++)
    bus.expect_read(addr_of("ACQ_TIME", s), 32'(doc.acq_dwell[s]) | (32'(doc.acq_timeout[s]) << 16),
                    '1, $sformatf("%s: ACQ_TIME[%0d]", label, s));
  for (int k = 0; k < 4 * MAX_TAPS; k++)
    bus.expect_read(addr_of("LOAD_TAP", k), 0, '1, $sformatf("%s: LOAD_TAP[%0d]", label, k));
  for (int b = 0; b < 2; b++)
    for (int w = 0; w < PILOT_BITS / 32; w++)
      bus.expect_read(addr_of("PILOT", b, w), 0, '1, $sformatf("%s: PILOT[%0d][%0d]", label, b, w));
endtask

// ===========================================================================
// reset_short: rst_n low for exactly one cycle in mid-traffic
// ===========================================================================
// Every register that the reset clears is first given a value other than
// its reset value, so that a register left alone by a one-cycle reset
// shows up in the reads after it.
task automatic test_reset_short();
  bit    tracking;
  string first_dir;
  want_model = 1;
  wr("IRQ_MASK", mask_of("ERR_TRACK"));
  bus.write(addr_of("ACQ_TIME", int'(regs.get("DL_ACQ_TRACK"))), 32'h0123_0456);
  link_up(tracking);
  if (!tracking) return;
  wr("SNAP_TARGET", put("SNAP_TARGET_SEQ", 16'h1234));
  wr("LOAD_TARGET", put("LOAD_TARGET_SEQ", 16'h4321));
  for (int k = 0; k < 4 * MAX_TAPS; k++)
    bus.write(addr_of("LOAD_TAP", k), {6'd0, 10'(k + 1), 6'd0, 10'(-k - 1)});
  wait_frames(2, 60000);

  // One reset cycle, input flowing
  wait_mid_frame();
  @(posedge clk);
  rst_n <= 1'b0;
  bus.idle();
  @(posedge clk);
  rst_n <= 1'b1;
  writer.marker("rst_n");
  first_dir = outdir;
  outdir    = writer.next_segment();
  sink.reset_state();
  sink.bit_count  = 0;
  sink.bit_errors = 0;
  bus.expect_read(addr_of("ID"), regs.get("DL_ID_VALUE"), '1,
                  "read in the first cycle after rst_n");
  bus.expect_read(addr_of("CNT_LOCK"), 0, '1, "counters cleared by one cycle of rst_n");
  check_config_reset("one cycle of rst_n");
  check(irq === 1'b0, "irq low after one cycle of rst_n");
  model_compare_dir(first_dir);

  // Programmed again, back to tracking
  configure_link();
  wait_track(80000, tracking);
  check(tracking, "tracking again after one cycle of rst_n");
  if (!tracking) return;
  settle_ber();
  wait_frames(6, 100000);
  check_ber("reset_short", qpsk_ber(ebn0 - penalty_db));
  check_no_slip("reset_short");
endtask

// ===========================================================================
// load_early: tap loads at the first D blocks after a datapath reset
// ===========================================================================
// The acquisition is held in ACQ_AGC by a long dwell, so that eq_run and
// eq_init stay low and a loaded bank is kept until the next reset. The input
// is held off across each reset, so block 0 is the first block formed from
// the input that follows the request. Each pass loads at target t, takes a
// snapshot of block t - 1 with the same write and one more LEAD_K ahead
// once the load is done. The gearbox releases a block at least LEAD_K
// blocks before dl_grad has passed it, which bounds REL_SEQ at LOAD_DONE.
function automatic taps_t zero_bank();
  taps_t bank;
  for (int i = 0; i < 2; i++)
  for (int j = 0; j < 2; j++)
  for (int m = 0; m < MAX_TAPS; m++) begin
    bank[i][j][m].re = '0;
    bank[i][j][m].im = '0;
  end
  return bank;
endfunction

function automatic taps_t early_bank(int target);
  taps_t bank;
  int    centre;
  centre                  = MAX_TAPS / 2;
  bank                    = zero_bank();
  bank[0][0][centre].re   = 10'(200 + target);
  bank[0][0][centre].im   = 10'(target - 30);
  bank[1][1][centre].re   = 10'(240 - target);
  bank[1][1][centre].im   = 10'(-target);
  bank[0][1][centre].re   = 10'(target % 16);
  bank[1][0][centre].im   = 10'(-3);
  bank[0][0][centre-1].re = 10'(24);
  bank[0][0][centre+1].re = 10'(24);
  bank[1][1][centre-1].im = 10'(-12);
  bank[1][1][centre+1].im = 10'(-12);
  return bank;
endfunction

task automatic test_load_early();
  bit            done;
  bit            missed;
  taps_t         loaded;
  taps_t         prior;
  taps_t         held;
  logic   [15:0] seq;
  logic   [31:0] word;
  logic   [31:0] status;
  longint        released;
  bit            rel_valid;
  int            first;
  int            last;
  int            waited;
  if (!$value$plusargs("load_from=%d", first)) first = 1;
  if (!$value$plusargs("load_to=%d", last)) last = UPDATE_DELAY;
  want_model = 1;
  bus.write(addr_of("ACQ_TIME", 0), put("ACQ_TIME_DWELL", 16'hffff) | put("ACQ_TIME_TIMEOUT", 0));
  configure_link();
  start_link(1);
  wait_cycles(200);

  for (int target = first; target <= last; target++) begin
    loaded = early_bank(target);
    for (int i = 0; i < 2; i++)
    for (int j = 0; j < 2; j++)
    for (int m = 0; m < MAX_TAPS; m++)
    bus.write(addr_of("LOAD_TAP", (2 * i + j) * MAX_TAPS + m), {
              6'd0, loaded[i][j][m].im, 6'd0, loaded[i][j][m].re});
    wr("LOAD_TARGET", put("LOAD_TARGET_SEQ", target));
    wr("SNAP_TARGET", put("SNAP_TARGET_SEQ", target - 1));

    // Reset with the input held off, then the request
    stream_on = 0;
    wr("CTRL", put("CTRL_DP_RESET", 1));
    wait_cycles(4);
    wr("CTRL", 32'h0);
    wait_cycles(2);
    wr("ERR_STATUS", 32'hffff_ffff);
    wr("TAP_CTRL", put("TAP_CTRL_LOAD_REQ", 1) | put("TAP_CTRL_LOAD_AT", 1) | put(
       "TAP_CTRL_SNAP_REQ", 1) | put("TAP_CTRL_SNAP_AT", 1));
    rd("TAP_REQ_SEQ", word);
    check(get(word, "TAP_REQ_SEQ_LOAD") == target && get(word, "TAP_REQ_SEQ_SNAP") == target - 1,
          $sformatf("target %0d: TAP_REQ_SEQ %h", target, word));
    stream_on = 1;

    // LOAD_DONE before the gearbox is LEAD_K blocks past the target
    done    = 0;
    missed  = 0;
    waited  = 0;
    while (!done && !missed && waited < 400) begin
      rd("SEQ", word);
      released = get(word, "SEQ_REL_SEQ");
      rd("STATUS", word);
      rel_valid = get(word, "STATUS_REL_VALID") != 0;
      rd("ERR_STATUS", status);
      done   = get(status, "ERR_LOAD_DONE") != 0;
      missed = !done && rel_valid && released >= target + LEAD_K;
      waited++;
    end
    check(done, $sformatf(
          "target %0d: LOAD_DONE before REL_SEQ %0d reached the target + LEAD_K", target, released
          ));
    if (!done) return;
    rd("SEQ", word);
    released = get(word, "SEQ_REL_SEQ");
    check(released + 1 >= target, $sformatf(
          "target %0d: block %0d released by the gearbox at LOAD_DONE", target, released));
    check(get(status, "ERR_LOAD_CANCEL") == 0, $sformatf("target %0d: no LOAD_CANCEL", target));
    wait_status("ERR_SNAP_DONE", 4000, done);
    check(done, $sformatf("target %0d: snapshot of block %0d taken", target, target - 1));
    if (!done) return;
    read_snapshot(prior, seq);
    check(seq == 16'(target - 1), $sformatf("target %0d: SNAP_SEQ %0d", target, seq));
    check(prior == zero_bank(), $sformatf(
          "target %0d: block %0d keeps the reset bank", target, target - 1));

    // The loaded bank is held in ACQ_AGC
    snapshot_taps(done, held, seq);
    check(done, $sformatf("target %0d: snapshot after the load taken", target));
    if (!done) return;
    check(held == loaded, $sformatf("target %0d: block %0d holds the loaded bank", target, seq));
  end
  rd_field("STATUS", "STATUS_ACQ_STATE", released);
  check(released == 0, "acquisition held in ACQ_AGC throughout");
endtask

// ===========================================================================
// Test processes
// ===========================================================================
`DL_TOP_TEST(reset_short)
`DL_TOP_TEST(load_early)
