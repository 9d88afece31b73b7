// =============================================================================
// tb_top_tests.svh : top-level tests selected by +test
// =============================================================================

string root;
string model_limit;
bit want_model;
bit check_signs;
logic [31:0] scratch;

// ===========================================================================
// Register access by name
// ===========================================================================
function automatic logic [PADDR_W-1:0] addr_of(string name, int first = 0, int second = 0);
  longint unsigned base;
  base = regs.get({"DL_", name});
  if (regs.has({"DL_", name, "#1"})) base += regs.get({"DL_", name, "#1"}) * first;
  if (regs.has({"DL_", name, "#2"})) base += regs.get({"DL_", name, "#2"}) * second;
  return PADDR_W'(base);
endfunction

// Field mask and shift, as DL_<REG>_<FIELD>_MASK in the header
function automatic logic [31:0] mask_of(string field);
  return 32'(regs.get({"DL_", field, "_MASK"}));
endfunction

function automatic int shift_of(string field);
  return int'(regs.get({"DL_", field, "_SHIFT"}));
endfunction

function automatic logic [31:0] put(string field, longint value);
  return (32'(value) << shift_of(field)) & mask_of(field);
endfunction

function automatic longint get(logic [31:0] word, string field);
  return longint'((word & mask_of(field)) >> shift_of(field));
endfunction

task automatic wr(string name, logic [31:0] data);
  bus.write(addr_of(name), data);
endtask

task automatic rd(string name, output logic [31:0] data);
  bus.read(addr_of(name), data);
endtask

task automatic rd_field(string name, string field, output longint value);
  logic [31:0] data;
  bus.read(addr_of(name), data);
  value = get(data, field);
endtask

task automatic wait_cycles(int count);
  repeat (count) @(posedge clk);
endtask

// ===========================================================================
// Reset and link setup
// ===========================================================================
// rst_n is driven after an edge so that it changes between edges, like
// every other input.
task automatic apply_reset(int cycles);
  rst_n <= 1'b0;
  bus.idle();
  wait_cycles(cycles);
  rst_n <= 1'b1;
endtask

task automatic dp_reset_pulse(int cycles);
  wr("CTRL", put("CTRL_DP_RESET", 1));
  wait_cycles(cycles);
  wr("CTRL", 32'h0);
endtask

// Pilot image into one bank
task automatic load_bank(int bank, bit use_next);
  logic [PILOT_BITS-1:0] image;
  image = tx.bank_image(use_next);
  for (int w = 0; w < PILOT_BITS / 32; w++) bus.write(addr_of("PILOT", bank, w), image[32*w+:32]);
endtask

// Frame and equalizer setup from plusargs, applied through a datapath
// reset so that it is active before the first block
int period;
int groups;
int taps;
int nsamp;
int window;
int mu;

// The bank that dl_foe holds is made active first, so that the other bank
// is idle and writable whatever dl_foe held before, then the loaded bank
// is made active.
int active_bank;

task automatic configure_link();
  logic   [31:0] word;
  longint        foe_bank;
  rd_field("STATUS", "STATUS_FOE_BANK", foe_bank);
  wr("PILOT_SEL", put("PILOT_SEL_BANK", foe_bank));
  dp_reset_pulse(4);
  wait_cycles(4);
  active_bank = 1 - int'(foe_bank);
  load_bank(active_bank, 0);
  wr("PILOT_SEL", put("PILOT_SEL_BANK", active_bank));
  rd("FRAME", word);
  word = (word & ~(mask_of("FRAME_PILOT_PERIOD") | mask_of("FRAME_PILOT_GROUPS"))) |
      put("FRAME_PILOT_PERIOD", period) | put("FRAME_PILOT_GROUPS", groups);
  wr("FRAME", word);
  rd("EQ_CTRL", word);
  word = (word & ~(mask_of("EQ_CTRL_NUM_TAPS") | mask_of("EQ_CTRL_NUM_SAMP") |
                   mask_of("EQ_CTRL_MU_SHIFT"))) | put("EQ_CTRL_NUM_TAPS", taps) |
      put("EQ_CTRL_NUM_SAMP", nsamp) | put("EQ_CTRL_MU_SHIFT", mu);
  wr("EQ_CTRL", word);
  rd("CPR", word);
  wr("CPR", (word & ~mask_of("CPR_WINDOW")) | put("CPR_WINDOW", window));
  dp_reset_pulse(4);
endtask

// Poll the acquisition state, true once in tracking
task automatic wait_track(longint limit, output bit tracking);
  longint start;
  longint state;
  start    = cycle;
  tracking = 0;
  while (cycle - start < limit) begin
    rd_field("STATUS", "STATUS_ACQ_STATE", state);
    if (state == longint'(regs.get("DL_ACQ_TRACK"))) begin
      tracking = 1;
      return;
    end
    wait_cycles(256);
  end
endtask

task automatic wait_frames(int count, longint limit);
  longint target;
  longint start;
  target = sink.frames_ok + count;
  start  = cycle;
  while (sink.frames_ok < target && cycle - start < limit) wait_cycles(64);
endtask

// Half of the data pairs of the open superframe delivered, so that a reset
// that follows finds the other half still upstream of dl_demap. Polling in
// steps of whole superframes would otherwise always land at the same phase.
// A superframe already past its middle when the task is called is let go,
// because a reset near its end finds the rest beyond dl_demap.
task automatic wait_mid_frame();
  while (sink.in_frame && sink.frame_slots.size() >= tx.data_per_frame / 2) @(posedge clk);
  while (!sink.in_frame || sink.frame_slots.size() < tx.data_per_frame / 2) @(posedge clk);
endtask

// Snapshot LEAD_K ahead, read back and logged for the model
task automatic take_snapshot(output bit done);
  logic  [31:0] word;
  logic  [31:0] seq;
  taps_t        taps;
  int           waited;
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
  rd("SNAP_SEQ", seq);
  for (int i = 0; i < 2; i++)
    for (int j = 0; j < 2; j++)
      for (int m = 0; m < MAX_TAPS; m++) begin
        bus.read(addr_of("SNAP_TAP", (2 * i + j) * MAX_TAPS + m), word);
        taps[i][j][m].re = word[9:0];
        taps[i][j][m].im = word[25:16];
      end
  writer.snapshot(seq[SEQ_W-1:0], taps);
endtask

// ===========================================================================
// Shared checks
// ===========================================================================
real penalty_db;
real ebn0;

function automatic void check_ber(string label, real bound);
  sink.log_window(label, sink.bit_count, sink.bit_errors);
  $display("INFO %s: %0d bit errors in %0d bits, BER %e, bound %e", label, sink.bit_errors,
           sink.bit_count, sink.ber(), bound);
  check(sink.bit_count > 0, {label, ": LLR bits compared"});
  check(sink.bit_count > 0 && sink.ber() <= bound, $sformatf(
        "%s: BER %e within %e", label, sink.ber(), bound));
endfunction

// Where the errors fall: delivered superframes are indexed from the first
// one, and their errors are summed over windows of ERROR_WINDOW superframes
localparam int ERROR_WINDOW = 50;

function automatic void log_error_spread(string label);
  int    first;
  int    last;
  int    sum;
  string windows;
  first   = -1;
  last    = -1;
  windows = "";
  foreach (sink.frame_wrong[i]) begin
    if (sink.frame_wrong[i] == 0) continue;
    if (first < 0) first = i;
    last = i;
  end
  for (int start = 0; start < sink.frame_wrong.size(); start += ERROR_WINDOW) begin
    sum = 0;
    for (int i = start; i < start + ERROR_WINDOW && i < sink.frame_wrong.size(); i++)
      sum += sink.frame_wrong[i];
    windows = {windows, $sformatf(" %0d", sum)};
  end
  $display("INFO %s: %0d superframes delivered, first errored superframe %0d, last %0d", label,
           sink.frame_wrong.size(), first, last);
  $display("INFO %s: bit errors per %0d superframes:%s", label, ERROR_WINDOW, windows);
endfunction

// A run of a few superframes cannot test the curve itself, so it fails only
// far above it: more errors than b*n + 6*sqrt(b*n) + 6 of n bits at bound b
function automatic real far_limit(real bound, longint bits);
  real expected;
  expected = bound * real'(bits);
  return expected + 6.0 * $sqrt(expected) + 6.0;
endfunction

function automatic void check_ber_far(string label, real bound);
  real limit;
  sink.log_window(label, sink.bit_count, sink.bit_errors);
  limit = far_limit(bound, sink.bit_count);
  $display("INFO %s: %0d bit errors in %0d bits, BER %e, bound %e, at most %0d errors", label,
           sink.bit_errors, sink.bit_count, sink.ber(), bound, longint'($floor(limit)));
  check(sink.bit_count > 0, {label, ": LLR bits compared"});
  check(sink.bit_count > 0 && real'(sink.bit_errors) <= limit, $sformatf(
        "%s: %0d bit errors not far above the bound", label, sink.bit_errors));
endfunction

// Steady state: counting starts after the equalizer has settled
int settle;

task automatic settle_ber();
  wait_frames(settle, 200000);
  sink.bit_count  = 0;
  sink.bit_errors = 0;
endtask

task automatic check_no_slip(string label);
  logic [31:0] word;
  rd("ERR_STATUS", word);
  check(get(word, "ERR_EB_SLIP") == 0, {label, ": no elastic-buffer slip flagged"});
  rd("CNT_SLIP", word);
  check(get(word, "CNT_SLIP_EB_SLIP") == 0, $sformatf(
        "%s: slip counter %0d", label, get(word, "CNT_SLIP_EB_SLIP")));
endtask

// Model run on the files of this test, after the writer closed them
function automatic void model_compare();
  string run_model;
  string compare;
  int    fd;
  int    status;
  run_model = {root, "/dv/model/run_model.py"};
  compare = {root, "/dv/model/compare.py"};
  fd = $fopen(compare, "r");
  if (fd == 0) begin
    check(0, {"model comparison found at ", compare});
    return;
  end
  $fclose(fd);
  status = $system({"timeout ", model_limit, " python3 ", run_model, " ", outdir});
  check(status == 0, "bit-true model ran");
  if (status != 0) return;
  status = $system({"timeout ", model_limit, " python3 ", compare, " ", outdir});
  check(status == 0, "beats and snapshots equal to the bit-true model");
  if (!check_signs) return;
  status = $system({"timeout ", model_limit, " python3 ", compare, " ", outdir, " --signs"});
  check(status == 0, "every LLR sign equal to the hard decision on its symbol");
endfunction

// Link under test with the settings of the plusargs
task automatic start_link(bit with_noise);
  fiber.noise_on = with_noise;
  fiber.ebn0_db  = ebn0;
  fiber.start();
  stream_on = 1;
endtask

// ===========================================================================
// smoke: end to end acquisition and BER
// ===========================================================================
task automatic test_smoke();
  bit tracking;
  bit done;
  int frames;
  if (!$value$plusargs("frames=%d", frames)) frames = 40;
  want_model = 1;
  configure_link();
  start_link(1);
  wait_track(60000, tracking);
  check(tracking, "acquisition reaches tracking");
  if (!tracking) return;
  take_snapshot(done);
  check(done, "tap snapshot captured");
  settle_ber();
  wait_frames(frames, 400000);
  check(sink.frames_ok >= frames, $sformatf("%0d superframes received", sink.frames_ok));
  take_snapshot(done);
  check_ber("smoke", qpsk_ber(ebn0 - penalty_db));
  check_no_slip("smoke");
endtask

// ===========================================================================
// regs: reset values, access types and error responses
// ===========================================================================
dl_regdoc doc;

// Expected reset word and compare mask from the field tables
function automatic void expected_reset(string name, output logic [31:0] value,
                                       output logic [31:0] mask);
  field_t        list  [$];
  bit            known;
  longint        reset;
  logic   [31:0] bits;
  doc.fields_of(name, list);
  value = 0;
  mask  = '1;
  foreach (list[i]) begin
    bits  = (32'hffff_ffff >> (31 - list[i].hi)) & (32'hffff_ffff << list[i].lo);
    reset = dl_regdoc::reset_value(list[i].reset, known);
    if (known) value |= (32'(reset) << list[i].lo) & bits;
    else mask &= ~bits;
  end
endfunction

// Mask of the fields of one access type
function automatic logic [31:0] access_mask(string name, string access);
  field_t list[$];
  logic [31:0] result;
  doc.fields_of(name, list);
  result = 0;
  foreach (list[i])
  if (list[i].access == access)
    result |= (32'hffff_ffff >> (31 - list[i].hi)) & (32'hffff_ffff << list[i].lo);
  return result;
endfunction

task automatic test_regs();
  logic            [31:0] value;
  logic            [31:0] mask;
  logic            [31:0] data;
  logic            [31:0] rw;
  logic            [31:0] wo;
  logic            [31:0] slverr_data;
  logic                   slverr;
  string                  name;
  int                     plain;
  longint unsigned        offset;
  field_t                 list        [$];

  doc = new({root, "/doc/include/register_map.rst"});
  check(doc.summary.size() > 40, $sformatf("register summary read (%0d rows)", doc.summary.size()));

  // Header against the summary
  foreach (doc.summary[i]) begin
    name = doc.summary[i].name;
    if (doc.summary[i].offset.len() == 5) begin
      void'($sscanf(doc.summary[i].offset.substr(2, 4), "%h", offset));
      check(regs.has({"DL_", name}) && regs.get({"DL_", name}) == offset, $sformatf(
            "%s at %s in header and map", name, doc.summary[i].offset));
    end
  end

  // Reset values of the plain registers, read before any write
  plain = 0;
  foreach (doc.summary[i]) begin
    name = doc.summary[i].name;
    if (doc.summary[i].offset.len() != 5) continue;
    doc.fields_of(name, list);
    if (list.size() == 0) continue;
    expected_reset(name, value, mask);
    rd(name, data);
    check((data & mask) === (value & mask), $sformatf(
          "%s reset %h, expected %h mask %h", name, data, value, mask));
    plain++;
  end
  check(plain > 25, $sformatf("%0d registers with field tables checked", plain));

  // Registers described in prose
  bus.expect_read(addr_of("ID"), regs.get("DL_ID_VALUE"), '1, "ID");
  bus.expect_read(addr_of("COMMIT_SEQ"), 0, '1, "COMMIT_SEQ");
  bus.expect_read(addr_of("IRQ_MASK"), 0, '1, "IRQ_MASK");
  bus.expect_read(addr_of("IRQ_PEND"), 0, '1, "IRQ_PEND");
  bus.expect_read(addr_of("SIG_X"), 0, '1, "SIG_X");
  bus.expect_read(addr_of("NOISE_X"), 0, '1, "NOISE_X");
  bus.expect_read(addr_of("SIG_Y"), 0, '1, "SIG_Y");
  bus.expect_read(addr_of("NOISE_Y"), 0, '1, "NOISE_Y");
  check(irq === 1'b0, "irq low after reset");
  for (int s = 0; s < NUM_ACQ; s++) begin
    bus.expect_read(addr_of("ACQ_TIME", s), 32'(doc.acq_dwell[s]) | (32'(doc.acq_timeout[s]) << 16),
                    '1, $sformatf("ACQ_TIME[%0d]", s));
  end
  for (int k = 0; k < 4 * MAX_TAPS; k++) begin
    bus.expect_read(addr_of("SNAP_TAP", k), 0, '1, $sformatf("SNAP_TAP[%0d]", k));
    bus.expect_read(addr_of("LOAD_TAP", k), 0, '1, $sformatf("LOAD_TAP[%0d]", k));
  end
  for (int b = 0; b < 2; b++)
    for (int w = 0; w < PILOT_BITS / 32; w++)
      bus.expect_read(addr_of("PILOT", b, w), 0, '1, $sformatf("PILOT[%0d][%0d]", b, w));
  check(bus.errors == 0, "reset values of every register");

  // RW fields hold ones and zeros, WO fields read zero, RO registers refuse writes
  foreach (doc.summary[i]) begin
    name = doc.summary[i].name;
    if (doc.summary[i].offset.len() != 5 || name == "CTRL" || name == "TAP_CTRL") continue;
    doc.fields_of(name, list);
    rw = access_mask(name, "RW");
    if (doc.summary[i].access == "RO") begin
      rd(name, value);
      bus.write_error(addr_of(name), 32'hffff_ffff);
      bus.write_error(addr_of(name), 32'h0000_0000, 4'h0);
      rd(name, data);
      if (name != "SEQ" && name != "AGC_STAT" && name != "IQ_GAIN_EST" &&
            name != "IQ_PHASE_EST" && name != "FOE_STAT" && name != "FRAME_STAT" &&
            name != "STATUS")
        check(data === value, $sformatf("%s unchanged by a refused write", name));
    end else if (rw != 0) begin
      rd(name, value);
      wr(name, 32'hffff_ffff);
      rd(name, data);
      check(data === rw, $sformatf("%s all ones reads %h, RW mask %h", name, data, rw));
      wr(name, 32'h0);
      rd(name, data);
      check(data === 32'h0, $sformatf("%s all zeros reads %h", name, data));
      wr(name, 32'hffff_ffff);
      bus.write(addr_of(name), 32'h0, 4'b0001);
      rd(name, data);
      check(data === (rw & 32'hffff_ff00), $sformatf("%s byte strobe 0 only: %h", name, data));
      wr(name, value);
    end
  end

  // IRQ_MASK has the ERR_STATUS layout
  wr("IRQ_MASK", 32'hffff_ffff);
  bus.expect_read(addr_of("IRQ_MASK"), regs.get("DL_ERR_ALL_MASK"), '1, "IRQ_MASK ones");
  wr("IRQ_MASK", 32'h0);
  wr("ERR_STATUS", 32'hffff_ffff);
  bus.expect_read(addr_of("ERR_STATUS"), 0, '1, "ERR_STATUS after W1C of zeros");

  // CTRL and TAP_CTRL
  wo = access_mask("TAP_CTRL", "RW");
  wr("TAP_CTRL", wo);
  bus.expect_read(addr_of("TAP_CTRL"), wo, '1, "TAP_CTRL RW bits");
  wr("TAP_CTRL", 32'h0);
  bus.expect_read(addr_of("TAP_CTRL"), 0, '1, "TAP_CTRL cleared");
  wr("CTRL", put("CTRL_DP_RESET", 1));
  bus.expect_read(addr_of("CTRL"), put("CTRL_DP_RESET", 1), '1, "CTRL DP_RESET reads back");
  wr("CTRL", 32'h0);
  bus.expect_read(addr_of("CTRL"), 0, '1, "CTRL cleared");

  // LOAD_TAP and the idle pilot bank are RW, the active bank refuses writes
  bus.write(addr_of("LOAD_TAP", 1), 32'hffff_ffff);
  bus.expect_read(addr_of("LOAD_TAP", 1), 32'h03ff_03ff, '1, "LOAD_TAP RW bits");
  bus.write(addr_of("LOAD_TAP", 1), 32'h0);
  bus.write(addr_of("PILOT", 1, 5), 32'hdead_beef);
  bus.expect_read(addr_of("PILOT", 1, 5), 32'hdead_beef, '1, "idle pilot bank written");
  bus.write_error(addr_of("PILOT", 0, 5), 32'h1234_5678);
  bus.expect_read(addr_of("PILOT", 0, 5), 32'h0, '1, "active pilot bank unchanged");

  // Unmapped and unaligned addresses
  bus.write_error(addr_of("ID") + 2, 32'h1);
  bus.read_error(addr_of("CTRL") + 1);
  bus.read_error(PADDR_W'(12'h024));
  bus.write_error(PADDR_W'(12'h024), 32'h1);
  bus.read_error(PADDR_W'(12'h0BC));
  bus.read_error(PADDR_W'(12'h144));
  bus.read_error(PADDR_W'(12'h204));
  bus.read_error(addr_of("SNAP_TAP", 4 * MAX_TAPS));
  bus.write_error(addr_of("LOAD_TAP", 4 * MAX_TAPS), 32'h1);
  bus.read_error(addr_of("PILOT", 0, PILOT_BITS / 32));
  bus.read_error(addr_of("PILOT", 1, PILOT_BITS / 32));
  bus.read_error(PADDR_W'(12'hFFC));

  // COMMIT while pending, and its strobe
  bus.write(addr_of("CTRL"), put("CTRL_COMMIT", 1), 4'h0);
  bus.expect_read(addr_of("STATUS"), 0, mask_of("STATUS_COMMIT_PEND"), "COMMIT without strobe");
  wr("CTRL", put("CTRL_COMMIT", 1));
  bus.expect_read(addr_of("STATUS"), mask_of("STATUS_COMMIT_PEND"), mask_of("STATUS_COMMIT_PEND"),
                  "COMMIT_PEND after COMMIT");
  bus.expect_read(addr_of("COMMIT_SEQ"), LEAD_K, '1, "COMMIT_SEQ is LEAD_K without traffic");
  bus.write_error(addr_of("CTRL"), put("CTRL_COMMIT", 1));
  check(bus.errors == 0, "register access checks");

  // Snapshot and load requests meeting
  wr("TAP_CTRL", put("TAP_CTRL_SNAP_REQ", 1));
  bus.expect_read(addr_of("STATUS"), mask_of("STATUS_SNAP_PEND"), mask_of("STATUS_SNAP_PEND"),
                  "SNAP_PEND after request");
  bus.write_error(addr_of("TAP_CTRL"), put("TAP_CTRL_SNAP_REQ", 1));
  bus.write_error(addr_of("TAP_CTRL"), put("TAP_CTRL_LOAD_REQ", 1));
  wr("LOAD_TARGET", 32'h0000_1234);
  wr("TAP_CTRL", put("TAP_CTRL_LOAD_REQ", 1) | put("TAP_CTRL_LOAD_AT", 1));
  bus.expect_read(addr_of("TAP_REQ_SEQ"), 32'h1234_0000 | LEAD_K, '1, "TAP_REQ_SEQ targets");
  bus.write_error(addr_of("LOAD_TAP", 0), 32'h1);

  // DP_RESET cancels both and applies the pending commit
  wr("CTRL", put("CTRL_DP_RESET", 1));
  wait_cycles(3);
  rd("STATUS", data);
  check(get(data, "STATUS_COMMIT_PEND") == 0 && get(data, "STATUS_SNAP_PEND") == 0 && get(
        data, "STATUS_LOAD_PEND") == 0, $sformatf("DP_RESET clears pend bits (%h)", data));
  rd("ERR_STATUS", data);
  check(get(data, "ERR_SNAP_CANCEL") == 1 && get(data, "ERR_LOAD_CANCEL") == 1, $sformatf(
        "SNAP_CANCEL and LOAD_CANCEL set (%h)", data));
  bus.expect_read(addr_of("COMMIT_SEQ"), LEAD_K, '1, "COMMIT_SEQ kept by DP_RESET");
  wr("CTRL", put("CTRL_DP_RESET", 1) | put("CTRL_COMMIT", 1));
  bus.expect_read(addr_of("STATUS"), 0, mask_of("STATUS_COMMIT_PEND"), "COMMIT under DP_RESET");

  // Access in the first cycle after DP_RESET ends
  bus.write(addr_of("CTRL"), 32'h0);
  bus.expect_read(addr_of("ID"), regs.get("DL_ID_VALUE"), '1, "read right after DP_RESET");
  bus.write(addr_of("ERR_STATUS"), mask_of("ERR_SNAP_CANCEL"));
  bus.expect_read(addr_of("ERR_STATUS"), 0, mask_of("ERR_SNAP_CANCEL"), "W1C of SNAP_CANCEL");
  bus.expect_read(addr_of("ERR_STATUS"), mask_of("ERR_LOAD_CANCEL"), mask_of("ERR_LOAD_CANCEL"),
                  "LOAD_CANCEL kept by W1C of another bit");
  check(bus.errors == 0, "request and reset checks");

  // Access phase in the first cycle after rst_n, setup in the last reset cycle
  rst_n <= 1'b0;
  wait_cycles(4);
  apb.psel    <= 1'b1;
  apb.penable <= 1'b0;
  apb.pwrite  <= 1'b0;
  apb.paddr   <= addr_of("ID");
  @(posedge clk);
  rst_n       <= 1'b1;
  apb.penable <= 1'b1;
  begin
    int waited;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (apb.pready !== 1'b1 && waited < 8);
    check(waited == 2, $sformatf("access in the first cycle after rst_n: %0d cycles", waited));
    check(apb.prdata === 32'(regs.get("DL_ID_VALUE")) && apb.pslverr === 1'b0, $sformatf(
          "read in the first cycle after rst_n returns ID (%h)", apb.prdata));
  end
  apb.psel    <= 1'b0;
  apb.penable <= 1'b0;
  @(posedge clk);
  bus.expect_read(addr_of("CTRL"), 0, '1, "CTRL after rst_n");
  bus.expect_read(addr_of("ERR_STATUS"), 0, '1, "ERR_STATUS after rst_n");
  bus.expect_read(addr_of("COMMIT_SEQ"), 0, '1, "COMMIT_SEQ after rst_n");
  bus.expect_read(addr_of("PILOT", 1, 5), 0, '1, "pilot bank after rst_n");

  // Write in the first cycle after rst_n
  rst_n <= 1'b0;
  wait_cycles(4);
  rst_n <= 1'b1;
  bus.write(addr_of("IRQ_MASK"), 32'h0000_0003);
  bus.expect_read(addr_of("IRQ_MASK"), 32'h0000_0003, '1, "write in the first cycle after rst_n");
endtask

// ===========================================================================
// backpressure: FEC stalls, FIFO overflow, drop and discontinuity
// ===========================================================================
task automatic test_backpressure();
  bit            tracking;
  logic   [31:0] word;
  longint        aborted;
  longint        discont;
  longint        errors_before;
  want_model = 1;
  configure_link();
  start_link(1);
  wait_track(60000, tracking);
  check(tracking, "acquisition reaches tracking");
  if (!tracking) return;
  settle_ber();

  // Random ready with room to spare: no drop
  sink.pattern   = READY_RANDOM;
  sink.ready_pct = 92;
  wait_frames(10, 100000);
  rd("CNT_SLIP", word);
  check(get(word, "CNT_SLIP_FIFO_DROP") == 0, $sformatf(
        "no drop at 92%% ready (%0d)", get(word, "CNT_SLIP_FIFO_DROP")));

  // Long stall: the FIFO fills and beats are dropped
  sink.pattern    = READY_ALWAYS;
  aborted         = sink.frames_aborted;
  discont         = sink.discont_seen;
  sink.hold_from  = cycle + 2;
  sink.hold_until = cycle + 2 + 120;
  wait_cycles(130);
  wait_frames(6, 100000);
  rd("CNT_SLIP", word);
  check(get(word, "CNT_SLIP_FIFO_DROP") > 0, $sformatf(
        "beats dropped in a long stall (%0d)", get(word, "CNT_SLIP_FIFO_DROP")));
  rd("ERR_STATUS", word);
  check(get(word, "ERR_FIFO_DROP") == 1, "FIFO_DROP sticky bit set");
  check(sink.frames_aborted > aborted, "superframe with the drop closed with abort");
  check(sink.discont_seen > discont, "discontinuity flagged after the drop");

  // Bursty ready after recovery, stream still aligned
  errors_before = sink.errors;
  sink.pattern  = READY_BURSTY;
  wait_frames(6, 100000);
  sink.pattern = READY_ALWAYS;
  check(sink.errors == errors_before, "framing intact under bursty ready");
  check_ber("backpressure", qpsk_ber(ebn0 - penalty_db));
  check_no_slip("backpressure");
endtask

// ===========================================================================
// reset_rst and reset_dp: each reset alone in mid-traffic
// ===========================================================================
task automatic test_reset_rst();
  bit          tracking;
  logic [31:0] word;
  string       first_dir;
  want_model = 1;
  configure_link();
  start_link(1);
  wait_track(60000, tracking);
  check(tracking, "acquisition reaches tracking before rst_n");
  wait_frames(3, 60000);

  // rst_n in mid-traffic, input keeps flowing
  @(posedge clk);
  rst_n <= 1'b0;
  bus.idle();
  wait_cycles(6);
  writer.marker("rst_n");
  first_dir = outdir;
  outdir    = writer.next_segment();
  sink.reset_state();
  rst_n <= 1'b1;
  bus.expect_read(addr_of("ID"), regs.get("DL_ID_VALUE"), '1,
                  "read in the first cycle after rst_n");
  bus.expect_read(addr_of("FRAME"), put("FRAME_PILOT_PERIOD", 64) | put("FRAME_PILOT_GROUPS", 31),
                  mask_of("FRAME_PILOT_PERIOD") | mask_of("FRAME_PILOT_GROUPS"),
                  "FRAME back to its reset value");
  bus.expect_read(addr_of("CNT_LOCK"), 0, '1, "counters cleared by rst_n");
  model_compare_dir(first_dir);

  // The transmitter keeps its structure, so program it again
  configure_link();
  wait_track(60000, tracking);
  check(tracking, "acquisition reaches tracking after rst_n");
  settle_ber();
  wait_frames(10, 100000);
  check(sink.frames_ok >= 10, "superframes after rst_n");
  check_ber("reset_rst", qpsk_ber(ebn0 - penalty_db));
endtask

task automatic test_reset_dp();
  bit            tracking;
  logic   [31:0] word;
  longint        aborted;
  bit            open_frame;
  want_model = 1;
  configure_link();
  start_link(1);
  wait_track(60000, tracking);
  check(tracking, "acquisition reaches tracking before DP_RESET");
  wait_frames(3, 60000);

  // DP_RESET in the middle of a superframe
  wait_mid_frame();
  aborted = sink.frames_aborted;
  wr("CTRL", put("CTRL_DP_RESET", 1));
  wait_cycles(20);
  rd("STATUS", word);
  check(get(word, "STATUS_ACQ_STATE") == 0, "acquisition held in ACQ_AGC under DP_RESET");
  check(get(word, "STATUS_REL_VALID") == 0, "no block released under DP_RESET");
  bus.write(addr_of("CTRL"), 32'h0);
  bus.expect_read(addr_of("ID"), regs.get("DL_ID_VALUE"), '1,
                  "read in the first cycles after DP_RESET");
  bus.expect_read(addr_of("CTRL"), 32'h0, '1, "CTRL after DP_RESET");
  bus.expect_read(addr_of("FRAME"), put("FRAME_PILOT_PERIOD", period) | put(
                  "FRAME_PILOT_GROUPS", groups), mask_of("FRAME_PILOT_PERIOD") | mask_of(
                  "FRAME_PILOT_GROUPS"), "registers kept by DP_RESET");
  check(sink.frames_aborted > aborted, "open superframe closed with abort by DP_RESET");
  rd("CNT_LOCK", word);
  check(get(word, "CNT_LOCK_LOCK") >= 1, "lock counter kept by DP_RESET");

  wait_track(60000, tracking);
  check(tracking, "acquisition reaches tracking after DP_RESET");
  settle_ber();
  wait_frames(10, 100000);
  rd("CNT_LOCK", word);
  check(get(word, "CNT_LOCK_LOCK") >= 2, "second entry into tracking counted");
  check_ber("reset_dp", qpsk_ber(ebn0 - penalty_db));
endtask

// ===========================================================================
// dr6: commit pending, then DP_RESET
// ===========================================================================
task automatic test_dr6();
  bit          tracking;
  logic [31:0] word;
  logic [31:0] commit_seq;
  int          new_period;
  int          new_groups;
  want_model = 1;
  configure_link();
  start_link(1);
  wait_track(60000, tracking);
  check(tracking, "acquisition reaches tracking");
  if (!tracking) return;
  wait_frames(2, 60000);

  // New structure and pilot sequence into the idle bank
  new_period = period == 16 ? 32 : 16;
  new_groups = (groups * period) / new_period;
  tx.change_frame(new_period, new_groups, seed * 16 + 9);
  rd("STATUS", word);
  check(get(word, "STATUS_IDLE_BANK_WR") == 1, "idle bank writable in tracking");
  load_bank(1 - active_bank, 1);
  wr("PILOT_SEL", put("PILOT_SEL_BANK", 1 - active_bank));
  rd("FRAME", word);
  wr("FRAME", (word & ~(mask_of("FRAME_PILOT_PERIOD") | mask_of("FRAME_PILOT_GROUPS"))) | put(
     "FRAME_PILOT_PERIOD", new_period) | put("FRAME_PILOT_GROUPS", new_groups));
  wr("CPR", put("CPR_WINDOW", window == 32 ? 16 : 32));
  wr("CTRL", put("CTRL_COMMIT", 1));
  wr("TAP_CTRL", put("TAP_CTRL_SNAP_REQ", 1));
  rd("STATUS", word);
  check(get(word, "STATUS_COMMIT_PEND") == 1 || get(word, "STATUS_COMMIT_WAIT") == 1,
        "commit pending before DP_RESET");
  check(get(word, "STATUS_SNAP_PEND") == 1, "snapshot pending before DP_RESET");
  rd("COMMIT_SEQ", commit_seq);

  // DP_RESET applies it at once in every unit
  wr("CTRL", put("CTRL_DP_RESET", 1));
  wait_cycles(4);
  rd("STATUS", word);
  check(get(word, "STATUS_COMMIT_PEND") == 0 && get(word, "STATUS_SMP_PEND") == 0 && get(
        word, "STATUS_COMMIT_WAIT") == 0, "pend flags cleared by DP_RESET");
  check(get(word, "STATUS_ACTIVE_BANK") == 1 - active_bank, "new pilot bank active");
  check(get(word, "STATUS_SNAP_PEND") == 0, "snapshot cancelled");
  rd("ERR_STATUS", word);
  check(get(word, "ERR_SNAP_CANCEL") == 1, "SNAP_CANCEL flag set");
  bus.expect_read(addr_of("COMMIT_SEQ"), commit_seq, '1, "COMMIT_SEQ kept");
  wr("CTRL", 32'h0);

  // Only the new structure can lock, and the demapper must drop the new pilots
  wait_track(80000, tracking);
  check(tracking, "tracking with the committed structure after DP_RESET");
  rd("STATUS", word);
  check(get(word, "STATUS_FOE_BANK") == 1 - active_bank, "dl_foe reads the new bank");
  settle_ber();
  wait_frames(10, 100000);
  check(sink.frames_ok >= 10, "superframes of the new structure received");
  check_ber("dr6", qpsk_ber(ebn0 - penalty_db));
endtask

// ===========================================================================
// dr7: DP_RESET while a beat waits for tready
// ===========================================================================
task automatic test_dr7();
  bit     tracking;
  longint aborted;
  longint hold_start;
  want_model = 1;
  configure_link();
  start_link(1);
  wait_track(60000, tracking);
  check(tracking, "acquisition reaches tracking");
  if (!tracking) return;
  wait_frames(2, 60000);

  // Stall inside a superframe until a beat is presented
  while (!sink.in_frame) @(posedge clk);
  aborted         = sink.frames_aborted;
  hold_start      = cycle + 1;
  sink.hold_from  = hold_start;
  sink.hold_until = hold_start + 1000000;
  wait_cycles(4);
  while (out_valid !== 1'b1) @(posedge clk);
  wr("CTRL", put("CTRL_DP_RESET", 1));
  wait_cycles(40);
  check(out_valid === 1'b1, "presented beat still valid under DP_RESET");
  wr("CTRL", 32'h0);
  wait_cycles(20);
  sink.hold_until = cycle + 1;
  wait_cycles(40);
  check(sink.frames_aborted > aborted, "open superframe closed with tlast and abort");

  wait_track(60000, tracking);
  check(tracking, "tracking again after DP_RESET");
  settle_ber();
  wait_frames(6, 100000);
  check(sink.discont_seen > 0, "output resumed with the discontinuity flag");
  check_ber("dr7", qpsk_ber(ebn0 - penalty_db));
endtask

// ===========================================================================
// dr1: sample clock 100 ppm slow with input gaps, no slip
// ===========================================================================
task automatic test_dr1();
  bit tracking;
  int frames;
  if (!$value$plusargs("frames=%d", frames)) frames = 60;
  want_model       = 1;
  fiber.clock_ppm  = 100.0;
  front.pattern    = GAP_RANDOM;
  front.random_pct = 3;
  configure_link();
  start_link(1);
  wait_track(60000, tracking);
  check(tracking, "acquisition reaches tracking 100 ppm slow");
  if (!tracking) return;
  settle_ber();
  front.pattern = GAP_BURSTY;
  wait_frames(frames / 2, 400000);
  front.pattern = GAP_LONG;
  wait_frames(frames / 2, 400000);
  check(sink.frames_ok >= frames, $sformatf(
        "%0d superframes over %0d input blocks", sink.frames_ok, front.block_count));
  check_no_slip("dr1");
  check_ber("dr1", qpsk_ber(ebn0 - penalty_db));
endtask

// ===========================================================================
// ingress: DC, IQ, skew, AGC and timing with a clock offset
// ===========================================================================
real dc_level;
real iq_level;
real skew;
real ppm;
real freq_offset;
int foe_kp;
int foe_ki;

task automatic test_ingress();
  bit            tracking;
  logic   [31:0] word;
  longint        value;
  real           power;
  real           gain;
  real           phase_x;
  real           gain_x;
  want_model         = 1;
  fiber.dc_offset    = '{'{6.0 * dc_level, -4.0 * dc_level}, '{-3.0 * dc_level, 5.0 * dc_level}};
  fiber.iq_gain      = '{1.0 + 0.05 * iq_level, 1.0 - 0.03 * iq_level};
  fiber.iq_angle     = '{iq_level * 3.0 * 3.14159265 / 180.0, -iq_level * 2.0 * 3.14159265 / 180.0};
  fiber.skew_samples = skew;
  fiber.clock_ppm    = ppm;
  configure_link();
  wr("SKEW", put("SKEW_SKEW", longint'(-skew * 16.0)));
  dp_reset_pulse(4);
  start_link(1);
  wait_track(80000, tracking);
  check(tracking, "acquisition reaches tracking with front-end impairments");
  if (!tracking) return;
  settle_ber();
  wait_frames(20, 200000);

  // AGC against the programmed target
  rd("STATUS", word);
  check(get(word, "STATUS_AGC_SETTLED") == 1, "AGC settled");
  rd_field("AGC_STAT", "AGC_STAT_AGC_GAIN", value);
  power = 32.0 * fiber.full_scale_rms * fiber.full_scale_rms *
            (1.0 + fiber.noise_sigma * fiber.noise_sigma);
  gain = 256.0 * $sqrt(4096.0 / power);
  check(real'(value) > 0.92 * gain && real'(value) < 1.08 * gain, $sformatf(
        "AGC gain %0d near %0.1f", value, gain));

  // Blind IQ estimates of X, lane 0
  if (iq_level != 0.0) begin
    gain_x  = 512.0 * (1.0 / (fiber.iq_gain[0] * $cos(fiber.iq_angle[0])) - 1.0);
    phase_x = 512.0 * fiber.iq_gain[0] * $sin(fiber.iq_angle[0]);
    rd("IQ_GAIN_EST", word);
    value = longint'($signed(word[9:0]));
    check(real'(value) > gain_x - 8.0 && real'(value) < gain_x + 8.0, $sformatf(
          "IQ gain estimate X %0d near %0.1f", value, gain_x));
    rd("IQ_PHASE_EST", word);
    value = longint'($signed(word[9:0]));
    check(real'(value) > phase_x - 8.0 && real'(value) < phase_x + 8.0, $sformatf(
          "IQ phase estimate X %0d near %0.1f", value, phase_x));
  end

  // Timing lock
  rd_field("AGC_STAT", "AGC_STAT_TED_LOCK", value);
  check(value < 32, $sformatf("timing lock metric %0d below the threshold", value));
  rd("ERR_STATUS", word);
  check(get(word, "ERR_TED_CLAMP") == 0, "timing loop not at its range limit");
  check_ber("ingress", qpsk_ber(ebn0 - penalty_db));
  check_no_slip("ingress");
endtask

// ===========================================================================
// foe: frequency acquisition at a fraction of the symbol rate
// ===========================================================================
task automatic test_foe();
  bit            tracking;
  logic   [31:0] word;
  longint        value;
  real           freq;
  want_model = 1;
  fiber.freq_offset = freq_offset;
  configure_link();
  rd("FOE_LOOP", word);
  wr("FOE_LOOP", (word & ~(mask_of("FOE_LOOP_KP_SHIFT") | mask_of("FOE_LOOP_KI_SHIFT"))) | put(
     "FOE_LOOP_KP_SHIFT", foe_kp) | put("FOE_LOOP_KI_SHIFT", foe_ki));
  dp_reset_pulse(4);
  start_link(1);
  wait_track(80000, tracking);
  check(tracking, "acquisition reaches tracking with a frequency offset");
  if (!tracking) return;
  settle_ber();
  wait_frames(20, 200000);
  rd("FOE_STAT", word);
  value = longint'($signed(word[15:0]));
  freq  = freq_offset * 65536.0;
  $display("INFO foe: FOE_STAT %0d for an offset of %0.4f of the symbol rate (%0.1f)", value,
           freq_offset, freq);
  check(real'(value) > 0.95 * freq - 16.0 && real'(value) < 1.05 * freq + 16.0, $sformatf(
        "frequency estimate %0d near %0.1f", value, freq));
  rd("ERR_STATUS", word);
  check(get(word, "ERR_FOE_CLAMP") == 0, "frequency loop not at its range limit");
  check_ber("foe", qpsk_ber(ebn0 - penalty_db));
endtask

// ===========================================================================
// latency: marked sample to LLR in each mode
// ===========================================================================
task automatic test_latency();
  bit tracking;
  int mode_taps  [$];
  int mode_window[$];
  int mode_nsamp [$];
  for (int t = 8; t <= MAX_TAPS; t += 8) begin
    mode_taps.push_back(t);
    mode_window.push_back(8 * t / 8);
    mode_nsamp.push_back(4);
  end
  mode_taps.push_back(MAX_TAPS);
  mode_window.push_back(64);
  mode_nsamp.push_back(SYMBOLS);
  mode_taps.push_back(8);
  mode_window.push_back(32);
  mode_nsamp.push_back(SYMBOLS > 8 ? 8 : SYMBOLS);
  want_model = 1;
  ebn0       = 12.0;
  start_link(1);
  foreach (mode_taps[i]) begin
    taps   = mode_taps[i];
    window = mode_window[i];
    nsamp  = mode_nsamp[i];
    configure_link();
    sink.reset_state();
    sink.latency_of.delete();
    sink.latency_min   = 1 << 30;
    sink.latency_max   = -1;
    sink.latency_drift = 0;
    wait_track(60000, tracking);
    check(tracking, $sformatf("taps %0d window %0d nsamp %0d: tracking", taps, window, nsamp));
    if (!tracking) continue;
    sink.bit_count  = 0;
    sink.bit_errors = 0;
    wait_frames(6, 60000);
    $display("INFO latency taps %0d window %0d nsamp %0d: %0d to %0d cycles", taps, window, nsamp,
             sink.latency_min, sink.latency_max);
    check_ber_far($sformatf("taps %0d window %0d nsamp %0d", taps, window, nsamp), qpsk_ber(
                  ebn0 - penalty_db));
    check(sink.latency_max >= 0 && sink.latency_max <= 200, $sformatf(
          "taps %0d window %0d nsamp %0d: latency at most 200 (%0d)",
          taps,
          window,
          nsamp,
          sink.latency_max
          ));
    check(sink.latency_drift == 0, $sformatf(
          "taps %0d window %0d nsamp %0d: latency fixed", taps, window, nsamp));
  end
endtask

// ===========================================================================
// tracking: BER at rest and at 100 krad/s rotation about S3
// ===========================================================================
int err_mode;

// Error mode forced by a commit in tracking, so that acquisition runs on CMA
task automatic force_error_mode(int mode);
  logic [31:0] word;
  bit          done;
  rd("ERR_CTRL", word);
  word = (word & ~(mask_of("ERR_CTRL_ERR_MODE") | mask_of("ERR_CTRL_ERR_FORCE"))) |
      put("ERR_CTRL_ERR_MODE", mode) | put("ERR_CTRL_ERR_FORCE", 1);
  wr("ERR_CTRL", word);
  wr("CTRL", put("CTRL_COMMIT", 1));
  wait_commit(20000, done);
  check(done, $sformatf("error mode %0d forced by a commit in tracking", mode));
endtask

task automatic test_tracking();
  bit     tracking;
  longint bits;
  longint errors;
  real    ber_run     [2];
  real    speed;
  longint target_bits;
  if (!$value$plusargs("bits=%d", target_bits)) target_bits = 1 << 21;
  if (!$value$plusargs("speed=%f", speed)) speed = 100.0e3;
  ebn0 = 7.0;
  configure_link();
  start_link(1);
  wait_track(80000, tracking);
  check(tracking, "acquisition reaches tracking at rest");
  if (!tracking) return;
  if ($value$plusargs("err_mode=%d", err_mode)) force_error_mode(err_mode);
  settle_ber();

  // At rest, then at speed on the same stream after the taps have followed
  for (int run = 0; run < 2; run++) begin
    if (run == 1) begin
      fiber.rotation_rad_s = speed;
      wait_frames(settle, 200000);
    end
    bits   = sink.bit_count;
    errors = sink.bit_errors;
    while (sink.bit_count - bits < target_bits) wait_cycles(256);
    ber_run[run] = real'(sink.bit_errors - errors) / real'(sink.bit_count - bits);
    $display("INFO tracking %0.0f rad/s nsamp %0d mu %0d: %0d errors in %0d bits, BER %e",
             fiber.rotation_rad_s, nsamp, mu, sink.bit_errors - errors, sink.bit_count - bits,
             ber_run[run]);
  end
  rd("CNT_LOCK", scratch);
  check(get(scratch, "CNT_LOCK_LOSS") == 0, "no loss of lock under rotation");
  check(ber_run[1] <= 1.1 * ber_run[0], $sformatf(
        "BER %e at %0.0f rad/s within 10%% of %e at rest", ber_run[1], speed, ber_run[0]));
  check(ber_run[0] <= qpsk_ber(ebn0 - penalty_db), $sformatf(
        "BER at rest %e within bound %e", ber_run[0], qpsk_ber(ebn0 - penalty_db)));
endtask

// ===========================================================================
// env: the transmitter and channel against an ideal receiver
// ===========================================================================
// Matched filter at the symbol centres of the quantized samples, without
// the design, so the noise scale, shaping and Gray map are checked alone.
// Each rail is sliced on the grid of the format and labelled as the Soft
// Demapping chapter gives, and the header and pilot symbols are measured
// against the mean data power.
task automatic test_env();
  localparam int SYMS = 24000;
  real               rail         [2][2] [$];
  real               acc          [2][2];
  real               scale;
  logic signed [7:0] value        [2][2];
  int                first;
  int                center;
  int                bits;
  int                half;
  int                levels;
  int                index;
  int                label;
  int                position;
  longint            errors;
  longint            count;
  real               ber;
  real               theory;
  real               data_power;
  real               known_power;
  real               known_ratio;
  real               noise_rail;
  int                data_count;
  int                known_count;
  half   = tx.bits_per_symbol / 2;
  levels = 1 << half;
  case (tx.bits_per_symbol)
    4:       ebn0 = 10.0;
    6:       ebn0 = 14.0;
    default: ebn0 = 6.0;
  endcase
  fiber.rotation_start = 0.0;
  fiber.phase_start    = 0.0;
  fiber.noise_on = 1;
  fiber.ebn0_db  = ebn0;
  fiber.start();
  for (int n = 0; n < 2 * SYMS; n++) begin
    fiber.adc_sample(value);
    for (int p = 0; p < 2; p++) begin
      rail[p][0].push_back(real'(value[p][0]));
      rail[p][1].push_back(real'(value[p][1]));
    end
  end

  // Matched filter gain and rail scale, in grid steps of the format
  scale = 0.0;
  for (int k = 0; k < dl_tx::RRC_LEN; k++) scale += tx.rrc[k] * tx.rrc[k];
  scale *= fiber.full_scale_rms * $sqrt(2.0) * dl_tx::norm_scale(tx.bits_per_symbol);

  errors      = 0;
  count       = 0;
  data_power  = 0.0;
  known_power = 0.0;
  data_count  = 0;
  known_count = 0;
  for (int c = dl_tx::RRC_SPAN; c + dl_tx::RRC_SPAN < SYMS; c++) begin
    center = 2 * c;
    first  = center - 2 * dl_tx::RRC_SPAN;
    for (int p = 0; p < 2; p++)
    for (int r = 0; r < 2; r++) begin
      acc[p][r] = 0.0;
      for (int k = 0; k < dl_tx::RRC_LEN; k++) acc[p][r] += rail[p][r][first+k] * tx.rrc[k];
      acc[p][r] /= scale;
    end
    position = c % tx.frame_len;
    if (position < HDR_LEN || (position - HDR_LEN) % tx.pilot_period == 0) begin
      foreach (acc[p, r]) known_power += acc[p][r] * acc[p][r];
      known_count += 4;
    end else begin
      foreach (acc[p, r]) data_power += acc[p][r] * acc[p][r];
      data_count += 4;
    end
  end

  foreach (tx.data_index[i]) begin
    center = 2 * int'(tx.data_index[i]);
    first  = center - 2 * dl_tx::RRC_SPAN;
    if (first < 0 || center + 2 * dl_tx::RRC_SPAN >= 2 * SYMS) continue;
    bits = 0;
    for (int p = 0; p < 2; p++)
    for (int r = 0; r < 2; r++) begin
      acc[p][r] = 0.0;
      for (int k = 0; k < dl_tx::RRC_LEN; k++) acc[p][r] += rail[p][r][first+k] * tx.rrc[k];
      index = int'($floor((acc[p][r] / scale + real'(levels)) / 2.0));
      if (index < 0) index = 0;
      if (index > levels - 1) index = levels - 1;
      label = (index ^ (index >> 1)) ^ (levels / 2);
      for (int b = 0; b < half; b++)
      if (label[half-1-b]) bits |= 1 << (p * tx.bits_per_symbol + r * half + b);
    end
    errors += $countones(bits ^ tx.data_log[i]);
    count += 2 * tx.bits_per_symbol;
  end
  ber    = real'(errors) / real'(count);
  theory = qam_ber(tx.bits_per_symbol, ebn0);
  $display("INFO env: %0d bits per symbol, %0d errors in %0d bits, BER %e, theory %e, %0d clipped",
           tx.bits_per_symbol, errors, count, ber, theory, fiber.clip_count);
  check(ber > 0.75 * theory && ber < 1.25 * theory, "channel BER on the AWGN curve");
  check(fiber.clip_count < SYMS / 100, "quantizer clips under 1% of samples");

  // Known symbols at the data power, both powers less the noise per rail,
  // 1/(2*m*Eb/N0) at unit mean data power
  noise_rail = 1.0 / (2.0 * real'(tx.bits_per_symbol) * (10.0 ** (ebn0 / 10.0)) *
                      dl_tx::norm_scale(tx.bits_per_symbol) ** 2);
  known_ratio = $sqrt((known_power / real'(known_count) - noise_rail) /
                      (data_power / real'(data_count) - noise_rail));
  $display("INFO env: header and pilot amplitude %0.3f of the data RMS", known_ratio);
  check(magnitude_within(known_ratio, 1.0, 0.02), "header and pilots at the mean data power");
endtask

function automatic bit magnitude_within(real value, real reference, real fraction);
  return value > reference * (1.0 - fraction) && value < reference * (1.0 + fraction);
endfunction

// ===========================================================================
// Block and superframe bookkeeping
// ===========================================================================
// Cycles from an input block on s_axis to the first cycle in which REL_SEQ
// shows the block that its symbols complete: LAT_INGRESS, dl_interp and the
// top step registers. Every full block waiting in the elastic buffer adds a
// cycle, so the estimate is then one block (SYMBOLS symbols) late for each
// of them. In the full build a block is an eighth of the default superframe,
// and the quarter superframe that the checks allow holds about one waiting
// block.
localparam int RELEASE_LAG = 25;

function automatic longint seq_ahead(longint later, longint earlier);
  return (later - earlier) & 16'hffff;
endfunction

// Cycle in which REL_SEQ first showed block SF_SEQ, from a SEQ read that
// returned in read_cycle. The read data is the register value in the setup
// phase, one cycle before the read returns, and one block is released per
// cycle since SF_SEQ.
function automatic longint sf_release_cycle(longint read_cycle, logic [31:0] seq_word);
  return read_cycle - 1 - seq_ahead(get(seq_word, "SEQ_REL_SEQ"), get(seq_word, "SEQ_SF_SEQ"));
endfunction

// Transmitted superframe whose first symbol sits in the superframe start
// block released in release_cycle, with input valid in every cycle since
// that block
function automatic longint frame_of_release(longint release_cycle, output real residual);
  longint in_cycle;
  longint index;
  real    symbol;
  real    later;
  longint frame;
  in_cycle = release_cycle - RELEASE_LAG;
  index    = front.block_cycle.size() - 1;
  while (index > 0 && front.block_cycle[index] > in_cycle) index--;

  // Lane 0 of the block lies 0 to SYMBOLS - 1 symbols ahead of the input
  // block that completes it, so the middle of that span is taken. SF_SEQ
  // marks the start of the later output, pol_offset symbols behind.
  later    = real'(tx.pol_offset < 0 ? -tx.pol_offset : tx.pol_offset);
  symbol   = fiber.adc_time((index + front.cycle_base) * LANES) / 2.0 - real'(SYMBOLS) / 2.0 - later;
  frame    = longint'($floor(symbol / real'(tx.frame_len) + 0.5));
  residual = symbol - real'(frame * tx.frame_len);
  return frame;
endfunction

// Pilot and header change committed in traffic. The new sequences go into
// the idle bank and the bank swap is committed. The transmitter switches at
// the superframe that the commit targets, found from SEQ after the commit.
task automatic pilot_prepare(int unsigned draw_seed);
  logic [31:0] word;
  tx.change_frame(period, groups, draw_seed, 64'h7fff_ffff_ffff);
  rd("STATUS", word);
  check(get(word, "STATUS_IDLE_BANK_WR") == 1, "idle bank writable in tracking");
  load_bank(1 - active_bank, 1);
  wr("PILOT_SEL", put("PILOT_SEL_BANK", 1 - active_bank));
endtask

// Target of the COMMIT just written, once applied, and the transmitted
// superframe of the last superframe start released (SEQ.SF_SEQ) with its
// residual in symbols. The target lies frames_ahead superframes later.
task automatic commit_applied(output logic [15:0] target, output longint rel_seq,
                              output longint start_frame, output longint frames_ahead,
                              output real residual);
  logic   [31:0] word;
  logic   [31:0] seq_word;
  longint        read_cycle;
  longint        ahead;
  longint        blocks_per_frame;
  for (int poll = 0; poll < 64; poll++) begin
    rd("STATUS", word);
    if (get(word, "STATUS_COMMIT_WAIT") == 0) break;
  end
  check(get(word, "STATUS_COMMIT_PEND") == 1, "commit pending after the COMMIT write");
  rd("COMMIT_SEQ", word);
  target = word[15:0];
  rd("SEQ", seq_word);
  read_cycle = cycle;

  // Superframe starts lie LB blocks apart from SF_SEQ on
  blocks_per_frame = tx.frame_len / SYMBOLS;
  ahead = seq_ahead(target, get(seq_word, "SEQ_SF_SEQ"));
  check(ahead % blocks_per_frame == 0, $sformatf("target %0d on the superframe grid", target));
  rel_seq = get(seq_word, "SEQ_REL_SEQ");
  start_frame = frame_of_release(sf_release_cycle(read_cycle, seq_word), residual);
  frames_ahead = ahead / blocks_per_frame;
endtask

function automatic void check_residual(real residual);
  check(residual > -real'(tx.frame_len) / 4.0 && residual < real'(tx.frame_len) / 4.0, $sformatf(
        "superframe start block matched to a transmitted superframe (%0.1f symbols)", residual));
endfunction

task automatic pilot_commit(output logic [15:0] target);
  longint rel_seq;
  longint start_frame;
  longint frames_ahead;
  real    residual;
  wr("CTRL", put("CTRL_COMMIT", 1));
  commit_applied(target, rel_seq, start_frame, frames_ahead, residual);
  $display("INFO commit target %0d at REL_SEQ %0d, superframe %0d, residual %0.1f symbols", target,
           rel_seq, start_frame + frames_ahead, residual);
  check_residual(residual);
  tx.next_frame = start_frame + frames_ahead;
  check(tx.frame_count < tx.next_frame, "target superframe not yet transmitted");
  active_bank = 1 - active_bank;
endtask

// Wait for a commit to pass the last symbol stage
task automatic wait_commit(longint limit, output bit done);
  logic   [31:0] word;
  longint        start;
  start = cycle;
  done  = 0;
  while (!done && cycle - start < limit) begin
    wait_cycles(32);
    rd("STATUS", word);
    done = get(word, "STATUS_COMMIT_PEND") == 0 && get(word, "STATUS_SMP_PEND") == 0;
  end
endtask

task automatic read_counter(string name, string field, output longint value);
  rd_field(name, {name, "_", field}, value);
endtask

// Poll for tracking with superframe lock
task automatic wait_frame_lock(longint limit, output bit locked);
  logic   [31:0] word;
  longint        start;
  start  = cycle;
  locked = 0;
  while (!locked && cycle - start < limit) begin
    rd("STATUS", word);
    locked = get(word, "STATUS_FRAME_LOCK") == 1 &&
        get(word, "STATUS_ACQ_STATE") == longint'(regs.get("DL_ACQ_TRACK"));
    if (!locked) wait_cycles(256);
  end
endtask

// Tracking held and no lock event since the counters were read
task automatic check_lock_kept(string label, longint misses, longint losses);
  longint value;
  rd_field("STATUS", "STATUS_ACQ_STATE", value);
  check(value == longint'(regs.get("DL_ACQ_TRACK")), {label, ": still in tracking"});
  read_counter("CNT_HDR", "HDR_MISS", value);
  check(value == misses, $sformatf("%s: no header missed (%0d)", label, value - misses));
  read_counter("CNT_LOCK", "LOSS", value);
  check(value == losses, $sformatf("%s: no loss of lock (%0d)", label, value - losses));
  read_counter("CNT_ACQ", "CYCLE_SLIP", value);
  check(value == 0, $sformatf("%s: no cycle slip counted (%0d)", label, value));
  rd("ERR_STATUS", scratch);
  check(get(scratch, "ERR_CYCLE_SLIP") == 0 && get(scratch, "ERR_FRAME_LOSS") == 0, {
        label, ": CYCLE_SLIP and FRAME_LOSS clear"});
endtask

// Front-end stall, catch-up at full input, then a gap that drains the
// elastic buffer and the ordinary gap pattern again. With the sample clock
// fast the front end is never behind, so the catch-up is given the time it
// would take at the same offset with the clock slow.
task automatic stall_and_catch_up(int stall);
  longint start;
  longint limit;
  real    delta;
  delta = fiber.clock_ppm * 1.0e-6;
  limit = stall;
  if (delta != 0.0) limit += longint'(real'(stall) / (delta < 0.0 ? -delta : delta));
  front.pattern     = GAP_NONE;
  front.backlog_max = real'(stall) + 1.0;
  front.stall(stall);
  start = cycle;
  wait_cycles(stall + 2);
  while (front.credit >= 1.0 && cycle - start < limit) wait_cycles(16);
  $display("INFO catch-up of %0d blocks from cycle %0d to %0d", stall, start, cycle);
  front.backlog_max = 1.0;
  front.stall(40);
  wait_cycles(60);
  front.backlog_max = 2.0;
  front.pattern     = GAP_RANDOM;
endtask

// ===========================================================================
// slip: front-end stall and catch-up at full input
// ===========================================================================
// The front end holds blocks back in a stall and then sends one in every
// cycle until it has caught up. With the sample clock slow the catch-up
// writes more than SYMBOLS symbols per cycle on average, so the elastic
// buffer overflows. With the clock fast it cannot.
task automatic test_slip();
  bit            tracking;
  logic   [31:0] word;
  longint        value;
  longint        slips;
  longint        slip_symbols;
  longint        shifts;
  logic   [31:0] mapping;
  longint        aborted;
  longint        discont;
  longint        frames;
  int            stall;
  bit            overflow;
  if (!$value$plusargs("stall=%d", stall)) stall = 6;
  want_model       = 1;
  overflow         = ppm > 0.0;
  fiber.clock_ppm  = ppm;
  front.pattern    = GAP_RANDOM;
  front.random_pct = 3;
  configure_link();
  wr("IRQ_MASK", mask_of("ERR_EB_SLIP"));
  start_link(1);
  wait_track(60000, tracking);
  check(tracking, $sformatf("acquisition reaches tracking at %0.0f ppm", ppm));
  if (!tracking) return;
  settle_ber();
  wait_frames(4, 100000);
  check_no_slip("slip, before the stall");
  check(irq === 1'b0, "irq low before the stall");
  rd("FRAME_STAT", mapping);
  mapping &= mask_of("FRAME_STAT_SWAP") | mask_of("FRAME_STAT_OFFSET");
  read_counter("CNT_SHIFT", "SHIFT_DONE", shifts);

  // Stall, catch up and drain
  aborted = sink.frames_aborted;
  discont = sink.discont_seen;
  stall_and_catch_up(stall);

  // Reporting
  read_counter("CNT_SLIP", "EB_SLIP", slips);
  read_counter("CNT_SHIFT", "SLIP_SYMS", slip_symbols);
  rd("ERR_STATUS", word);
  $display("INFO slip: %0d slips, %0d symbols lost, %0d superframes aborted", slips, slip_symbols,
           sink.frames_aborted - aborted);
  if (overflow) begin
    check(slips > 0, $sformatf("elastic-buffer slips counted (%0d)", slips));
    check(slip_symbols >= slips, $sformatf("lost symbols counted (%0d)", slip_symbols));
    check(get(word, "ERR_EB_SLIP") == 1, "EB_SLIP sticky bit set");
    rd("IRQ_PEND", word);
    check(get(word, "ERR_EB_SLIP") == 1 && irq === 1'b1, "EB_SLIP interrupt pending and irq high");
    wr("ERR_STATUS", mask_of("ERR_EB_SLIP"));
    wait_cycles(2);
    check(irq === 1'b0, "irq low after EB_SLIP is cleared");
    check(sink.frames_aborted > aborted, "open superframe closed with the abort flag");
    check(sink.abort_pairs > 0 && sink.abort_pairs < tx.data_per_frame, $sformatf(
          "superframe aborted in its middle (%0d of %0d pairs)", sink.abort_pairs, tx.data_per_frame
          ));
  end else begin
    check(slips == 0 && get(word, "ERR_EB_SLIP") == 0, $sformatf(
          "no slip with the sample clock fast (%0d)", slips));
    check(irq === 1'b0, "irq low without a slip");
    check(sink.frames_aborted == aborted, "no superframe aborted");
  end

  // Realignment and resumed output
  wait_frame_lock(60000, tracking);
  check(tracking, "tracking with superframe lock after the catch-up");
  rd("FRAME_STAT", word);
  word &= mask_of("FRAME_STAT_SWAP") | mask_of("FRAME_STAT_OFFSET");
  check(word === mapping, $sformatf("swap and X/Y offset kept (%h, before %h)", word, mapping));
  read_counter("CNT_SHIFT", "SHIFT_DONE", value);
  if (overflow)
    check(value > shifts, $sformatf("realigning shifts executed (%0d)", value - shifts));
  else check(value == shifts, "no gearbox shift without a slip");
  read_counter("CNT_SLIP", "EB_SLIP", value);
  frames = sink.frames_ok;
  wait_frames(10, 200000);
  check(sink.frames_ok >= frames + 10, $sformatf(
        "aligned superframes after the realignment (%0d)", sink.frames_ok - frames));
  if (overflow) check(sink.discont_seen > discont, "output resumed with the discontinuity flag");
  read_counter("CNT_SLIP", "EB_SLIP", slips);
  check(slips == value, "no slip after the buffer has drained");
  check_ber("slip", qpsk_ber(ebn0 - penalty_db));
endtask

// ===========================================================================
// dr7_burst: slip burst restart in the middle of a superframe
// ===========================================================================
task automatic test_dr7_burst();
  bit            tracking;
  logic   [31:0] word;
  longint        value;
  longint        aborted;
  longint        discont;
  longint        restarts;
  longint        locks;
  int            stall;
  if (!$value$plusargs("stall=%d", stall)) stall = 6;
  want_model       = 1;
  fiber.clock_ppm  = ppm;
  front.pattern    = GAP_RANDOM;
  front.random_pct = 3;
  configure_link();
  rd("ACQ_LIMIT", word);
  wr("ACQ_LIMIT", (word & ~mask_of("ACQ_LIMIT_SLIP_BURST")) | put("ACQ_LIMIT_SLIP_BURST", 1));
  dp_reset_pulse(4);
  start_link(1);
  wait_track(60000, tracking);
  check(tracking, "acquisition reaches tracking");
  if (!tracking) return;
  wait_frames(4, 100000);
  read_counter("CNT_ACQ", "RESTART", restarts);
  read_counter("CNT_LOCK", "LOCK", locks);
  aborted = sink.frames_aborted;
  discont = sink.discont_seen;

  // The first slip in the catch-up restarts the acquisition
  stall_and_catch_up(stall);

  read_counter("CNT_SLIP", "EB_SLIP", value);
  check(value > 0, $sformatf("elastic-buffer slips counted (%0d)", value));
  rd("ERR_STATUS", word);
  check(get(word, "ERR_SLIP_BURST") == 1 && get(word, "ERR_ACQ_RESTART") == 1,
        "SLIP_BURST and ACQ_RESTART set");
  read_counter("CNT_ACQ", "RESTART", value);
  check(value > restarts, $sformatf("restart counted (%0d)", value - restarts));
  check(sink.frames_aborted > aborted, "open superframe closed with tlast and abort");
  check(sink.abort_pairs > 0 && sink.abort_pairs < tx.data_per_frame, $sformatf(
        "restart in the middle of a superframe (%0d of %0d pairs)",
        sink.abort_pairs,
        tx.data_per_frame
        ));

  wait_track(80000, tracking);
  check(tracking, "tracking again after the restart");
  read_counter("CNT_LOCK", "LOCK", value);
  check(value > locks, "new entry into tracking counted");
  settle_ber();
  wait_frames(6, 100000);
  check(sink.discont_seen > discont, "output resumed with the discontinuity flag");
  check_ber("dr7_burst", qpsk_ber(ebn0 - penalty_db));
endtask

// ===========================================================================
// dr8_pilot: pilot and header sequence changes under traffic
// ===========================================================================
task automatic test_dr8_pilot();
  bit            tracking;
  bit            done;
  logic   [31:0] word;
  logic   [15:0] target;
  longint        misses;
  longint        losses;
  int            old_bank;
  want_model = 1;
  configure_link();
  start_link(1);
  wait_track(60000, tracking);
  check(tracking, "acquisition reaches tracking");
  if (!tracking) return;
  settle_ber();
  wait_frames(2, 60000);
  read_counter("CNT_HDR", "HDR_MISS", misses);
  read_counter("CNT_LOCK", "LOSS", losses);

  for (int change = 0; change < 2; change++) begin
    old_bank = active_bank;
    pilot_prepare(seed * 16 + 9 + change);
    pilot_commit(target);

    // The released bank stays read only until dl_foe has switched
    bus.write_error(addr_of("PILOT", old_bank, 3), 32'h5a5a_5a5a);
    rd("STATUS", word);
    check(get(word, "STATUS_IDLE_BANK_WR") == 0,
          "released bank locked while the commit is pending");
    wait_commit(20000, done);
    check(done, $sformatf("commit %0d passed the last stage", change));
    rd("STATUS", word);
    check(get(word, "STATUS_ACTIVE_BANK") == active_bank && get(word, "STATUS_FOE_BANK"
          ) == active_bank, $sformatf("bank %0d active and read by dl_foe", active_bank));
    check(get(word, "STATUS_IDLE_BANK_WR") == 1, "released bank writable again");
    wait_frames(3, 60000);
    check_lock_kept($sformatf("pilot change %0d", change), misses, losses);
  end
  wait_frames(6, 100000);
  check_no_slip("dr8_pilot");
  check_ber("dr8_pilot", qpsk_ber(ebn0 - penalty_db));
endtask

// ===========================================================================
// dr6_wrap: block sequence number wraps while a commit is pending
// ===========================================================================
task automatic test_dr6_wrap();
  bit            tracking;
  bit            done;
  logic   [31:0] word;
  logic   [15:0] target;
  longint        value;
  longint        misses;
  longint        losses;
  longint        released;
  longint        waited;
  want_model = 1;
  configure_link();
  start_link(1);
  wait_track(60000, tracking);
  check(tracking, "acquisition reaches tracking");
  if (!tracking) return;
  read_counter("CNT_HDR", "HDR_MISS", misses);
  read_counter("CNT_LOCK", "LOSS", losses);

  // Commit less than LEAD_K blocks before the wrap
  pilot_prepare(seed * 16 + 9);
  waited = 0;
  do begin
    wait_cycles(8);
    rd_field("SEQ", "SEQ_REL_SEQ", released);
    waited++;
  end while ((released < 65536 - LEAD_K || released > 65536 - LEAD_K + 30) && waited < 20000);
  check(waited < 20000, $sformatf("REL_SEQ %0d reached before the wrap", released));
  pilot_commit(target);
  rd_field("SEQ", "SEQ_REL_SEQ", released);
  $display("INFO dr6_wrap: commit target %0d with REL_SEQ %0d", target, released);
  check(target < released && seq_ahead(target, released) < 2 * LEAD_K, $sformatf(
        "commit target %0d lies beyond the wrap", target));
  wait_commit(20000, done);
  check(done, "commit passed the last stage after the wrap");
  rd_field("SEQ", "SEQ_REL_SEQ", released);
  check(released < 4 * LEAD_K, $sformatf("REL_SEQ wrapped (%0d)", released));
  rd("ERR_STATUS", word);
  check(get(word, "ERR_COMMIT_DONE") == 1, "COMMIT_DONE set");
  rd("STATUS", word);
  check(get(word, "STATUS_ACTIVE_BANK") == active_bank && get(word, "STATUS_FOE_BANK"
        ) == active_bank, "new bank active and read by dl_foe");
  wait_frames(6, 100000);
  check_lock_kept("dr6_wrap", misses, losses);
  check_no_slip("dr6_wrap");
  check_ber("dr6_wrap", qpsk_ber(ebn0 - penalty_db));
endtask

// ===========================================================================
// dr2_shift: centroid shifts forced in tracking
// ===========================================================================
// A threshold of zero makes every evaluation count, so the centroid control
// shifts the taps as often as its hold allows.
task automatic test_dr2_shift();
  bit            tracking;
  bit            done;
  logic   [31:0] word;
  longint        shifts;
  longint        misses;
  longint        losses;
  longint        errors;
  longint        start;
  int            wanted;
  if (!$value$plusargs("shifts=%d", wanted)) wanted = 3;
  want_model = 1;
  configure_link();
  start_link(1);
  wait_track(60000, tracking);
  check(tracking, "acquisition reaches tracking");
  if (!tracking) return;
  settle_ber();
  wait_frames(2, 60000);
  read_counter("CNT_HDR", "HDR_MISS", misses);
  read_counter("CNT_LOCK", "LOSS", losses);
  errors = sink.errors;

  // Centroid control on with no threshold
  wr("CENTROID", put("CENTROID_EN", 1) | put("CENTROID_PERSIST", 1) | put("CENTROID_THRESH", 0));
  wr("CTRL", put("CTRL_COMMIT", 1));
  start = cycle;
  do begin
    wait_cycles(256);
    read_counter("CNT_EQ", "CENT_SHIFT", shifts);
  end while (shifts < wanted && cycle - start < 100000);
  wait_commit(20000, done);
  wr("CENTROID", put("CENTROID_EN", 0) | put("CENTROID_PERSIST", 16) | put(
     "CENTROID_THRESH", 16'h1000));
  wr("CTRL", put("CTRL_COMMIT", 1));
  wait_commit(20000, done);
  check(done, "centroid control switched off");
  read_counter("CNT_EQ", "CENT_SHIFT", shifts);
  $display("INFO dr2_shift: %0d centroid shifts", shifts);
  check(shifts >= wanted, $sformatf("%0d centroid shifts executed", shifts));
  rd("ERR_STATUS", word);
  check(get(word, "ERR_CENT_SHIFT") == 1, "CENT_SHIFT sticky bit set");

  // Symbol stream continuous through the shifts
  wait_frames(6, 100000);
  check(sink.errors == errors, "superframes aligned and complete through the shifts");
  check_lock_kept("dr2_shift", misses, losses);
  check_no_slip("dr2_shift");
  check_ber("dr2_shift", qpsk_ber(ebn0 - penalty_db));
endtask

// ===========================================================================
// throughput: input every cycle and the FEC always ready
// ===========================================================================
// The window runs from one closing beat to a later one, so it holds whole
// superframes, header and pilot positions included.
task automatic test_throughput();
  bit     tracking;
  longint target;
  longint start_frames;
  longint start_close;
  longint start_cycle;
  longint start_blocks;
  longint start_beats;
  longint start_aborted;
  longint frames;
  longint cycles;
  longint symbols;
  longint beats;
  longint beats_per_frame;
  real    rate;
  if (!$value$plusargs("symbols=%d", target)) target = 1 << 17;
  want_model = 1;
  configure_link();
  start_link(1);
  wait_track(80000, tracking);
  check(tracking, "acquisition reaches tracking");
  if (!tracking) return;
  settle_ber();

  // Window start at a closing beat
  start_frames = sink.frames_ok;
  while (sink.frames_ok == start_frames) @(posedge clk);
  start_frames  = sink.frames_ok;
  start_close   = sink.close_cycle;
  start_cycle   = cycle;
  start_blocks  = front.block_count;
  start_beats   = sink.close_beats;
  start_aborted = sink.frames_aborted;
  while ((sink.frames_ok - start_frames) * tx.frame_len < target && cycle - start_cycle < 4 * target)
    @(posedge clk);

  // Window end at the latest closing beat
  frames          = sink.frames_ok - start_frames;
  cycles          = sink.close_cycle - start_close;
  symbols         = frames * tx.frame_len;
  rate            = cycles > 0 ? real'(symbols) / real'(cycles) : 0.0;
  beats           = sink.close_beats - start_beats;
  beats_per_frame = (tx.data_per_frame + SYMBOLS - 1) / SYMBOLS;
  $display(
      "INFO throughput: %0d symbols in %0d superframes over %0d cycles, %0.4f symbols per clock",
      symbols, frames, cycles, rate);
  check(symbols >= target, $sformatf("%0d symbols measured, at least %0d", symbols, target));
  check(front.block_count - start_blocks == cycle - start_cycle, $sformatf(
        "input valid in every cycle (%0d blocks in %0d cycles)",
        front.block_count - start_blocks,
        cycle - start_cycle
        ));
  check(cycles > 0 && cycles <= symbols / SYMBOLS + 4, $sformatf(
        "%0d symbols per clock sustained (%0.4f)", SYMBOLS, rate));
  check(
      beats == frames * beats_per_frame, $sformatf(
      "%0d full beats per superframe outside header and pilots (%0d beats)", beats_per_frame, beats
      ));
  check(sink.frames_aborted == start_aborted, "no superframe aborted");
  check_no_slip("throughput");
  rd("CNT_SLIP", scratch);
  check(get(scratch, "CNT_SLIP_FIFO_DROP") == 0, "no output beat dropped");
  check_ber("throughput", qpsk_ber(ebn0 - penalty_db));
endtask

// ===========================================================================
// QAM formats: acquisition, tracking, slips and format changes
// ===========================================================================
int fmt_code;

function automatic int format_code(string name);
  case (name)
    "16qam": return 1;
    "64qam": return 2;
    default: return 0;
  endcase
endfunction

// Format and CMA radius into the shadow registers
task automatic write_format(int code);
  logic [31:0] word;
  rd("EQ_CTRL", word);
  wr("EQ_CTRL", (word & ~mask_of("EQ_CTRL_FMT")) | put("EQ_CTRL_FMT", code));
  rd("ERR_CTRL", word);
  wr("ERR_CTRL", (word & ~mask_of("ERR_CTRL_CMA_RADIUS")) | put(
     "ERR_CTRL_CMA_RADIUS", tx.cma_radius(dl_tx::format_bits(code))));
endtask

// Acquisition with every state change seen on STATUS.ACQ_STATE
task automatic wait_track_path(longint limit, output bit tracking, ref int path[$]);
  longint start;
  longint state;
  start    = cycle;
  tracking = 0;
  path.delete();
  while (cycle - start < limit) begin
    rd_field("STATUS", "STATUS_ACQ_STATE", state);
    if (path.size() == 0 || path[$] != int'(state)) path.push_back(int'(state));
    if (state == longint'(regs.get("DL_ACQ_TRACK"))) begin
      tracking = 1;
      return;
    end
    wait_cycles(16);
  end
endtask

// The last states before tracking are CMA, RDE, frame and data-aided FOE
function automatic bit qam_path(int path[$]);
  string names[5] = '{"DL_ACQ_CMA", "DL_ACQ_RDE", "DL_ACQ_FRAME", "DL_ACQ_FOE_DA", "DL_ACQ_TRACK"};
  if (path.size() < 5) return 0;
  for (int k = 0; k < 5; k++) if (path[path.size()-5+k] != int'(regs.get(names[k]))) return 0;
  return 1;
endfunction

function automatic string path_text(int path[$]);
  string text;
  text = "";
  foreach (path[i]) text = {text, $sformatf("%0s%0d", i == 0 ? "" : " ", path[i])};
  return text;
endfunction

// qam: the format of +fmt from reset to tracking, BER and model match
task automatic test_qam();
  bit tracking;
  bit done;
  int frames;
  int path[$];
  if (!$value$plusargs("frames=%d", frames)) frames = 40;
  want_model  = 1;
  check_signs = 1;
  write_format(fmt_code);
  configure_link();
  start_link(1);
  wait_track_path(80000, tracking, path);
  $display("INFO qam: %0d bits per symbol, acquisition states %s", tx.bits_per_symbol, path_text(
           path));
  check(tracking, "acquisition reaches tracking");
  if (!tracking) return;
  check(qam_path(path), "CMA, RDE, frame lock and data-aided FOE ahead of tracking");
  take_snapshot(done);
  check(done, "tap snapshot captured");
  settle_ber();
  wait_frames(frames, 400000);
  check(sink.frames_ok >= frames, $sformatf("%0d superframes received", sink.frames_ok));
  take_snapshot(done);
  check(done, "second tap snapshot captured");
  check_ber("qam", qam_ber(tx.bits_per_symbol, ebn0 - penalty_db));
  rd("CNT_LOCK", scratch);
  check(get(scratch, "CNT_LOCK_LOSS") == 0, "no loss of lock");
  check(sink.frames_aborted == 0, "no superframe aborted");
  check_no_slip("qam");
endtask

// ---------------------------------------------------------------------------
// cycle_slip: a quarter turn forced between two pilots in a phase-noise burst
// ---------------------------------------------------------------------------
// The turn lands in the middle of a pilot group of a superframe a few ahead
// of the transmitter. With correction the slip is found at the next pilot
// and the symbols from the last jump flag on are turned back, so no pair
// after that pilot may be wrong, at an Eb/N0 where the link is error free.
task automatic test_cycle_slip();
  bit            tracking;
  int            path          [$];
  longint        slip_frame;
  longint        slip_symbol;
  longint        group;
  longint        slips_before;
  longint        slips_after;
  longint        x_before;
  longint        x_after;
  longint        y_before;
  longint        y_after;
  longint        frames_before;
  longint        first_clean;
  real           burst;
  logic   [31:0] word;
  if (!$value$plusargs("burst=%f", burst)) burst = 300.0e3;
  if (!$value$plusargs("group=%d", group)) group = 5;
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
  wr("ERR_STATUS", mask_of("ERR_CYCLE_SLIP"));

  // Jump and burst in the channel, in channel samples
  slip_frame = tx.frame_count + 3;
  slip_symbol = slip_frame * tx.frame_len + HDR_LEN + group * tx.pilot_period + tx.pilot_period / 2;
  fiber.jump_at = 2 * slip_symbol;
  fiber.jump_quarters = 1;
  fiber.burst_linewidth_hz = burst;
  fiber.burst_from = 2 * (slip_symbol - 2 * tx.pilot_period);
  fiber.burst_until = 2 * (slip_symbol + 2 * tx.pilot_period);
  sink.track_frame = slip_frame;
  $display("INFO cycle_slip: quarter turn at symbol %0d, superframe %0d, pilot group %0d",
           slip_symbol, slip_frame, group);
  frames_before = sink.frames_ok;
  wait_frames(6, 100000);
  check(sink.frames_ok - frames_before >= 6, "superframes received after the slip");

  // Pairs of the slipped superframe from the pilot after the turn on
  first_clean = (group + 1) * (tx.pilot_period - 1);
  check(sink.tracked_seen, $sformatf("superframe %0d of the slip received", slip_frame));
  $display("INFO cycle_slip: %0d wrong pairs in the slipped superframe, first at %0d, last at %0d",
           sink.tracked_wrong, sink.tracked_first, sink.tracked_last);
  check(sink.tracked_seen && (sink.tracked_wrong == 0 || sink.tracked_last < first_clean),
        $sformatf("no wrong pair from pair %0d on (after the next pilot)", first_clean));
  check(sink.frames_aborted == 0, "no superframe aborted");

  // The turn hits both polarizations, and CNT_ACQ.CYCLE_SLIP is their sum
  read_counter("CNT_ACQ", "CYCLE_SLIP", slips_after);
  read_counter("CNT_CSLIP", "X", x_after);
  read_counter("CNT_CSLIP", "Y", y_after);
  x_after -= x_before;
  y_after -= y_before;
  slips_after -= slips_before;
  check(x_after == 1, $sformatf("one cycle slip counted in X (%0d)", x_after));
  check(y_after == 1, $sformatf("one cycle slip counted in Y (%0d)", y_after));
  check(slips_after == x_after + y_after, $sformatf(
        "CNT_ACQ.CYCLE_SLIP counts both polarizations (%0d)", slips_after));
  rd("ERR_STATUS", word);
  check(get(word, "ERR_CYCLE_SLIP") == 1, "CYCLE_SLIP set");
  rd("CNT_LOCK", scratch);
  check(get(scratch, "CNT_LOCK_LOSS") == 0, "no loss of lock");
  check_no_slip("cycle_slip");
endtask

// ---------------------------------------------------------------------------
// fmt_switch: QPSK to 64QAM committed in traffic, Y 16 symbols behind X
// ---------------------------------------------------------------------------
// The commit lands on a superframe start of the later output, so the first
// 16 symbols of the earlier output's superframe reach the units ahead of
// the alignment with the old setting unless the format is taken per lane.
// The transmitter sends Y 16 symbols late. A skew that large at the
// receiver is beyond the skew correction and the equalizer span.
task automatic format_commit(int code, output logic [15:0] target);
  longint rel_seq;
  longint start_frame;
  longint frames_ahead;
  real    residual;
  write_format(code);
  wr("CTRL", put("CTRL_COMMIT", 1));
  commit_applied(target, rel_seq, start_frame, frames_ahead, residual);
  check_residual(residual);
  $display("INFO format commit to %0d: target %0d, superframe %0d", code, target,
           start_frame + frames_ahead);
  tx.change_format(code, start_frame + frames_ahead);
  check(tx.frame_count < start_frame + frames_ahead, "target superframe not yet transmitted");
endtask

task automatic test_fmt_switch();
  bit            tracking;
  bit            done;
  int            path          [$];
  int            to_code;
  logic   [15:0] target;
  longint        misses;
  longint        losses;
  longint        errors_before;
  longint        bits_before;
  string         to_name;
  if (!$value$plusargs("to=%s", to_name)) to_name = "64qam";
  to_code            = format_code(to_name);
  want_model         = 1;
  tx.pol_offset      = 16;
  write_format(fmt_code);
  configure_link();
  start_link(1);
  wait_track_path(80000, tracking, path);
  check(tracking, "acquisition reaches tracking");
  if (!tracking) return;
  rd("FRAME_STAT", scratch);
  $display("INFO fmt_switch: X/Y offset %0d symbols", $signed(6'(get(scratch, "FRAME_STAT_OFFSET"
                                                                  ))));
  check($signed(6'(get(scratch, "FRAME_STAT_OFFSET"))) == 16 || $signed(
        6'(get(scratch, "FRAME_STAT_OFFSET"))) == -16, "X/Y offset of 16 symbols found");
  settle_ber();
  wait_frames(2, 60000);
  read_counter("CNT_HDR", "HDR_MISS", misses);
  read_counter("CNT_LOCK", "LOSS", losses);
  check(sink.bit_errors == 0, $sformatf("%0d bit errors before the change", sink.bit_errors));

  format_commit(to_code, target);
  wait_commit(20000, done);
  check(done, "format commit passed the last stage");
  errors_before = sink.bit_errors;
  bits_before   = sink.bit_count;
  wait_frames(8, 200000);
  check_lock_kept("format change", misses, losses);
  check(sink.frames_aborted == 0, "no superframe aborted across the change");
  check(
      sink.format_frames(dl_tx::format_bits(to_code)) >= 6, $sformatf(
      "%0d superframes received in the new format", sink.format_frames(dl_tx::format_bits(to_code))
      ));
  $display("INFO fmt_switch: %0d bit errors in %0d bits after the change",
           sink.bit_errors - errors_before, sink.bit_count - bits_before);
  check(sink.bit_errors - errors_before == 0, "no bit decided on the wrong grid after the change");
  check_no_slip("fmt_switch");
endtask

// ===========================================================================
// frame_loss: superframe lock lost through missed headers
// ===========================================================================
// The transmitter sends random headers in as many consecutive superframes as
// the miss limit, so the lock controller loses lock at the last of them.
task automatic test_frame_loss();
  bit            locked;
  logic   [31:0] word;
  longint        miss_limit;
  longint        losses;
  longint        locks;
  longint        misses;
  longint        restarts;
  longint        value;
  longint        start;
  int            frames;
  if (!$value$plusargs("frames=%d", frames)) frames = 20;
  want_model = 1;
  configure_link();
  wr("IRQ_MASK", mask_of("ERR_FRAME_LOSS"));
  start_link(1);
  wait_frame_lock(80000, locked);
  check(locked, "superframe lock before the corrupted headers");
  if (!locked) return;
  wait_frames(4, 100000);

  // Counters before the loss
  rd_field("FRAME", "FRAME_MISS_LIMIT", miss_limit);
  if (miss_limit < 1) miss_limit = 1;
  read_counter("CNT_LOCK", "LOSS", losses);
  read_counter("CNT_LOCK", "LOCK", locks);
  read_counter("CNT_HDR", "HDR_MISS", misses);
  read_counter("CNT_ACQ", "RESTART", restarts);
  wr("ERR_STATUS", 32'hFFFF_FFFF);
  wait_cycles(2);
  check(irq === 1'b0, "irq low before the corrupted headers");

  // Headers missed up to the limit
  tx.corrupt_headers(int'(miss_limit));
  start = cycle;
  while (irq !== 1'b1 && cycle - start < 100000) @(posedge clk);
  $display("INFO frame_loss: irq %0d cycles after the first corrupted header was queued",
           cycle - start);
  check(irq === 1'b1, "irq raised by FRAME_LOSS");
  if (irq !== 1'b1) return;
  rd("STATUS", word);
  check(get(word, "STATUS_FRAME_LOCK") == 0, "STATUS.FRAME_LOCK clear after the loss");
  check(get(word, "STATUS_ACQ_STATE") != longint'(regs.get("DL_ACQ_TRACK")), $sformatf(
        "acquisition left tracking (state %0d)", get(word, "STATUS_ACQ_STATE")));
  rd("ERR_STATUS", word);
  check(get(word, "ERR_FRAME_LOSS") == 1, "ERR_STATUS.FRAME_LOSS set");
  check(get(word, "ERR_ACQ_RESTART") == 1, "ERR_STATUS.ACQ_RESTART set");
  read_counter("CNT_LOCK", "LOSS", value);
  check(value == losses + 1, $sformatf("one loss counted in CNT_LOCK.LOSS (%0d)", value - losses));
  read_counter("CNT_HDR", "HDR_MISS", value);
  check(value == misses + miss_limit, $sformatf(
        "%0d header misses counted (%0d)", miss_limit, value - misses));
  read_counter("CNT_ACQ", "RESTART", value);
  check(value == restarts + 1, $sformatf(
        "one restart counted in CNT_ACQ.RESTART (%0d)", value - restarts));
  wr("ERR_STATUS", mask_of("ERR_FRAME_LOSS"));
  wait_cycles(2);
  check(irq === 1'b0, "irq low after FRAME_LOSS is cleared");

  // Acquisition again on clean headers
  wait_frame_lock(80000, locked);
  check(locked, "superframe lock again after the restart");
  if (!locked) return;
  read_counter("CNT_LOCK", "LOCK", value);
  check(value == locks + 1, $sformatf("one more lock counted in CNT_LOCK.LOCK (%0d)", value - locks
        ));
  read_counter("CNT_LOCK", "LOSS", value);
  check(value == losses + 1, "no further loss after the restart");
  settle_ber();
  start = sink.frames_ok;
  wait_frames(frames, 200000);
  check(sink.frames_ok - start >= frames, $sformatf(
        "%0d superframes received after the restart", sink.frames_ok - start));
  check_ber("frame_loss", qpsk_ber(ebn0 - penalty_db));
  check_no_slip("frame_loss");
endtask

// ===========================================================================
// Test selection
// ===========================================================================
// Every test runs in its own initial process, released by test_started and
// enabled by its name. Verilator inlines each task into its caller, and a
// single process calling every test became one C++ function too large for
// gcc to compile in reasonable time and memory. A process counts its name in
// test_matches once test_named is set, and tb_top fails a name that no
// process takes.
bit test_named;
bit test_started;
int test_matches;

`define DL_TOP_TEST(NAME) \
  initial begin : process_``NAME \
    wait (test_named); \
    if (test_name == `"NAME`") begin \
      test_matches++; \
      wait (test_started); \
      apply_reset(8); \
      test_``NAME(); \
      finish(); \
    end \
  end

// Plusargs and stream format, ahead of the reset
task automatic setup_test();
  string fmt_name;
  real   pol_angle;
  real   pol_phase;
  dl_rng pol_draw;
  if (!$value$plusargs("root=%s", root)) root = ".";
  if (!$value$plusargs("model_limit=%s", model_limit)) model_limit = "900";
  if (!$value$plusargs("verbose=%d", sink.verbose)) sink.verbose = 0;
  if (!$value$plusargs("period=%d", period)) period = 16;
  if (!$value$plusargs("groups=%d", groups)) groups = 12;
  if (!$value$plusargs("taps=%d", taps)) taps = 8;
  if (!$value$plusargs("nsamp=%d", nsamp)) nsamp = SYMBOLS;
  if (!$value$plusargs("window=%d", window)) window = 32;
  if (!$value$plusargs("mu=%d", mu)) mu = 11;
  if (!$value$plusargs("ebn0=%f", ebn0)) ebn0 = 7.0;
  if (!$value$plusargs("penalty=%f", penalty_db)) penalty_db = 1.5;
  if (!$value$plusargs("settle=%d", settle)) settle = 10;
  if (!$value$plusargs("dc=%f", dc_level)) dc_level = 1.0;
  if (!$value$plusargs("iq=%f", iq_level)) iq_level = 1.0;
  if (!$value$plusargs("skew=%f", skew)) skew = 2.5;
  if (!$value$plusargs("ppm=%f", ppm)) ppm = -50.0;
  if (!$value$plusargs("fo=%f", freq_offset)) freq_offset = 0.01;
  if (!$value$plusargs("foe_kp=%d", foe_kp)) foe_kp = 6;
  if (!$value$plusargs("foe_ki=%d", foe_ki)) foe_ki = 12;
  if (!$value$plusargs("pol_angle=%f", pol_angle)) pol_angle = 0.3;
  if (!$value$plusargs("pol_phase=%f", pol_phase)) pol_phase = 0.0;

  // Polarization state uniform on the Poincare sphere and carrier phase of
  // the seed, from a generator of their own
  if ($test$plusargs("random_pol")) begin
    pol_draw          = new(seed * 16 + 5);
    pol_angle         = 0.5 * $acos(2.0 * pol_draw.uniform() - 1.0);
    pol_phase         = 2.0 * dl_fiber::PI * pol_draw.uniform();
    fiber.phase_start = 2.0 * dl_fiber::PI * pol_draw.uniform();
    $display("INFO setup: Jones rotation %0.4f rad, phase %0.4f rad, carrier phase %0.4f rad",
             pol_angle, pol_phase, fiber.phase_start);
  end
  fiber.rotation_start = pol_angle;
  fiber.rotation_phase = pol_phase;
  if ($value$plusargs("fmt=%s", fmt_name)) fmt_code = format_code(fmt_name);
  else fmt_code = 0;
  tx.set_format(fmt_code);
  check_signs = 0;
  tx.set_frame(period, groups);
  want_model = 0;
  logging    = 1;
endtask

// ===========================================================================
// Test processes
// ===========================================================================
`DL_TOP_TEST(env)
`DL_TOP_TEST(regs)
`DL_TOP_TEST(smoke)
`DL_TOP_TEST(backpressure)
`DL_TOP_TEST(reset_rst)
`DL_TOP_TEST(reset_dp)
`DL_TOP_TEST(dr6)
`DL_TOP_TEST(dr7)
`DL_TOP_TEST(dr1)
`DL_TOP_TEST(ingress)
`DL_TOP_TEST(foe)
`DL_TOP_TEST(latency)
`DL_TOP_TEST(tracking)
`DL_TOP_TEST(throughput)
`DL_TOP_TEST(slip)
`DL_TOP_TEST(dr2_shift)
`DL_TOP_TEST(dr6_wrap)
`DL_TOP_TEST(dr7_burst)
`DL_TOP_TEST(dr8_pilot)
`DL_TOP_TEST(qam)
`DL_TOP_TEST(cycle_slip)
`DL_TOP_TEST(fmt_switch)
`DL_TOP_TEST(frame_loss)

// Tests of the format change, the rate and frequency range, the equalizer,
// the short resets and the DC estimate
`include "tb_top_tests_format.svh"
`include "tb_top_tests_rate.svh"
`include "tb_top_tests_eq.svh"
`include "tb_top_tests_mon.svh"
`include "tb_top_tests_lock.svh"
`include "tb_top_tests_reset.svh"
`include "tb_top_tests_dc.svh"
`include "tb_top_tests_settle.svh"
