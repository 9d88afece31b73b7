// =============================================================================
// tb_csr.sv : dl_csr and dl_mon register-level unit test
// =============================================================================

module tb_csr;
  import dl_pkg::*;

  // ===========================================================================
  // Register table, transcribed from the register map
  // ===========================================================================
  typedef enum int {
    K_RW,
    K_RO,
    K_W1C
  } kind_e;

  typedef struct {
    logic [11:0] addr;
    logic [31:0] reset;
    logic [31:0] mask;
    kind_e       kind;
  } reg_t;

  localparam int TAP_WORDS = 4 * MAX_TAPS;
  localparam int PILOT_WORDS = 24;

  reg_t table_regs[$];

  task automatic add(input logic [11:0] addr, input logic [31:0] reset, input logic [31:0] mask,
                     input kind_e kind);
    reg_t entry;
    entry.addr  = addr;
    entry.reset = reset;
    entry.mask  = mask;
    entry.kind  = kind;
    table_regs.push_back(entry);
  endtask

  task automatic build_table();
    add(12'h000, 32'h444C_0001, '0, K_RO);
    add(12'h004, {16'(LEAD_K), 8'(MAX_TAPS), 8'(LANES)}, '0, K_RO);
    add(12'h00C, 32'h0000_0008, '0, K_RO);
    add(12'h010, 32'h0, '0, K_RO);
    add(12'h014, 32'h0, '0, K_RO);
    add(12'h018, 32'h0, 32'h003F_1FFF, K_W1C);
    add(12'h01C, 32'h0, 32'h003F_1FFF, K_RW);
    add(12'h020, 32'h0, '0, K_RO);
    add(12'h040, 32'h0060_A1A1, 32'h00F1_F7F1, K_RW);
    add(12'h044, 32'h0, 32'h03FF_03FF, K_RW);
    add(12'h048, 32'h0, 32'h03FF_03FF, K_RW);
    add(12'h04C, 32'h0, 32'h0000_01FF, K_RW);
    add(12'h050, 32'h0000_1000, 32'h0000_FFFF, K_RW);
    add(12'h054, 32'h0000_8000, 32'h0000_FFFF, K_RW);
    add(12'h058, 32'h0000_0E08, 32'h0001_1F1F, K_RW);
    add(12'h05C, 32'h0B04_0800, 32'h1F3F_1F13, K_RW);
    add(12'h060, 32'h0000_1400, 32'h0000_1F01, K_RW);
    add(12'h064, 32'h0200_0000, 32'h0FFF_0013, K_RW);
    add(12'h068, 32'h1000_1000, 32'hFFFF_FF01, K_RW);
    add(12'h06C, 32'h0000_1000, 32'h0000_FF01, K_RW);
    add(12'h070, 32'h0000_126A, 32'h7071_1FFF, K_RW);
    add(12'h074, 32'h0000_0020, 32'h0000_017F, K_RW);
    add(12'h078, 32'h6C04_1F40, 32'h7F0F_FFFF, K_RW);
    add(12'h07C, 32'h0, 32'h0000_0001, K_RW);
    add(12'h080, 32'h2000_0000, 32'hFFFF_FFFF, K_RW);
    add(12'h084, 32'h0000_0400, 32'h0000_FFFF, K_RW);
    add(12'h088, 32'h0800_8020, 32'hFFFF_F1FF, K_RW);
    add(12'h0A0, 32'h1000_0040, 32'hFFFF_FFFF, K_RW);
    add(12'h0A4, 32'h2000_0100, 32'hFFFF_FFFF, K_RW);
    add(12'h0A8, 32'h0000_0400, 32'hFFFF_FFFF, K_RW);
    add(12'h0AC, 32'h0000_0400, 32'hFFFF_FFFF, K_RW);
    add(12'h0B0, 32'h4000_0000, 32'hFFFF_FFFF, K_RW);
    add(12'h0B4, 32'h0000_0100, 32'hFFFF_FFFF, K_RW);
    add(12'h0B8, 32'h0, 32'hFFFF_FFFF, K_RW);
    for (int a = 12'h100; a <= 12'h11C; a += 4) begin
      add(12'(a), (a == 12'h110) ? 32'h400 : 32'h0, '0, K_RO);
    end
    for (int a = 12'h120; a <= 12'h140; a += 4) add(12'(a), 32'h0, '0, K_RO);
    add(12'h208, 32'h0, 32'h0000_FFFF, K_RW);
    add(12'h20C, 32'h0, 32'h0000_FFFF, K_RW);
    add(12'h210, 32'h0, '0, K_RO);
    add(12'h214, 32'h0, '0, K_RO);
    for (int k = 0; k < TAP_WORDS; k++) begin
      add(12'h400 + 12'(4 * k), 32'h0, '0, K_RO);
      add(12'h600 + 12'(4 * k), 32'h0, 32'h03FF_03FF, K_RW);
    end
    for (int w = 0; w < PILOT_WORDS; w++) add(12'h880 + 12'(4 * w), 32'h0, 32'hFFFF_FFFF, K_RW);
  endtask

  // ===========================================================================
  // Device under test
  // ===========================================================================
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        dp_rst_n;
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '0;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;
  logic        dp_reset;

  always #5 clk = ~clk;

  dl_frm_if frm ();
  dl_err_if err ();
  dl_cpr_if cpr ();
  dl_stat_if stat ();
  dl_ctl_if ctl ();
  dl_cfg_if cfg_if ();
  dl_mon_if regs ();
  dl_tap_if tap ();
  dl_pilot_if pilot ();
  dl_form_if form ();

  always_ff @(posedge clk) dp_rst_n <= rst_n && !dp_reset;

  dl_mon u_mon (
      .clk     (clk),
      .rst_n   (rst_n),
      .dp_rst_n(dp_rst_n),
      .frm     (frm),
      .err     (err),
      .cpr     (cpr),
      .stat    (stat),
      .ctl     (ctl),
      .cfg_if  (cfg_if),
      .regs    (regs),
      .irq     (irq)
  );

  dl_csr u_csr (
      .clk     (clk),
      .rst_n   (rst_n),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .paddr   (paddr),
      .pwdata  (pwdata),
      .pstrb   (pstrb),
      .pprot   (3'd0),
      .prdata  (prdata),
      .pready  (pready),
      .pslverr (pslverr),
      .cfg_if  (cfg_if),
      .tap     (tap),
      .pilot   (pilot),
      .form    (form),
      .stat    (stat),
      .regs    (regs),
      .dp_reset(dp_reset)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================
  int passed = 0;
  int failed = 0;

  task automatic check(input logic ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endtask

  // ===========================================================================
  // APB master
  // ===========================================================================
  logic event_in_access = 1'b0;

  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? strb : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    #1;
    while (!pready) begin
      @(negedge clk);
      #1;
    end
    if (event_in_access) stat.eb_slip = 1'b1;
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    stat.eb_slip = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data, output logic err);
    logic [31:0] unused;
    apb(1'b1, addr, data, 4'hF, unused, err);
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data, output logic err);
    apb(1'b0, addr, '0, 4'h0, data, err);
  endtask

  task automatic wr_ok(input logic [11:0] addr, input logic [31:0] data);
    logic err;
    wr(addr, data, err);
    check(!err, $sformatf("write 0x%03h accepted", addr));
  endtask

  task automatic rd_expect(input logic [11:0] addr, input logic [31:0] expected, input string what);
    logic [31:0] data;
    logic        err;
    rd(addr, data, err);
    check(!err && (data == expected), $sformatf(
          "%s: read 0x%03h = 0x%08h, expected 0x%08h err %0d", what, addr, data, expected, err));
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // ===========================================================================
  // Datapath stand-ins
  // ===========================================================================
  task automatic clear_inputs();
    stat.agc_gain       = '0;
    stat.agc_settled    = 1'b0;
    stat.iq_gain_est    = '0;
    stat.iq_phase_est   = '0;
    stat.ted_clamp      = 1'b0;
    stat.ted_lock       = '0;
    stat.eb_slip        = 1'b0;
    stat.eb_slip_syms   = '0;
    stat.shift_done     = 1'b0;
    stat.cent_shift     = 1'b0;
    stat.sing_event     = 1'b0;
    stat.foe_clamp      = 1'b0;
    stat.foe_freq       = '0;
    stat.foe_loaded     = 1'b0;
    stat.foe_final      = 1'b1;
    stat.foe_perr       = '0;
    err.step            = 1'b0;
    err.seq             = '0;
    err.valid           = 1'b0;
    err.e               = '0;
    cpr.sb              = '0;
    cpr.r               = '0;
    stat.frame_lock     = 1'b0;
    stat.frame_hdr_seen = 1'b0;
    stat.frame_hdr_miss = 1'b0;
    stat.frame_loss     = 1'b0;
    stat.frame_swap     = 1'b0;
    stat.frame_rot      = '0;
    stat.frame_offset   = '0;
    stat.frame_cslip    = 1'b0;
    stat.sf_valid       = 1'b0;
    stat.sf_seq         = '0;
    stat.fifo_drop      = 1'b0;
    stat.demap_step     = 1'b0;
    stat.demap_seq      = '0;
    form.step           = 1'b0;
    form.start_cnt      = '0;
    form.start_seq      = '0;
    form.rel_seq        = '0;
    form.rel_valid      = 1'b0;
    frm.step            = 1'b0;
    frm.sb              = '0;
    frm.valid           = 1'b0;
    frm.sf_start        = 1'b0;
    frm.abort           = 1'b0;
    frm.r               = '0;
    frm.dec             = '0;
    frm.ksb             = '0;
    tap.snap_done       = 1'b0;
    tap.snap_seq        = '0;
    tap.snap_taps       = '0;
    tap.load_done       = 1'b0;
    pilot.foe_bank      = 1'b0;
  endtask

  // Symbol stage reaches the commit target
  task automatic demap_pass(input seq_t seq);
    @(negedge clk);
    stat.demap_step = 1'b1;
    stat.demap_seq  = seq;
    @(negedge clk);
    stat.demap_step = 1'b0;
  endtask

  // Gearbox starts blocks first .. first+count-1
  task automatic gearbox_start(input seq_t first, input logic [1:0] count);
    @(negedge clk);
    form.step      = 1'b1;
    form.start_seq = first;
    form.start_cnt = count;
    @(negedge clk);
    form.step = 1'b0;
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(2);
  endtask

  // Smallest start sf + n*len at or after base, by wrap-safe distance
  function automatic seq_t expected_target(input seq_t sf, input int len, input seq_t base);
    int distance;
    int n;
    distance = int'(seq_t'(base - sf));
    if (distance >= 32768) distance -= 65536;
    n = (distance <= 0) ? -((-distance) / len) : (distance + len - 1) / len;
    return seq_t'(sf + seq_t'(n * len));
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic test_reset_values();
    foreach (table_regs[i]) begin
      rd_expect(table_regs[i].addr, table_regs[i].reset, "reset value");
    end
  endtask

  task automatic test_access();
    logic [31:0] data;
    logic        err;
    foreach (table_regs[i]) begin
      reg_t r;
      r = table_regs[i];
      unique case (r.kind)
        K_RW: begin
          wr(r.addr, 32'hFFFF_FFFF, err);
          rd(r.addr, data, err);
          check(data == r.mask, $sformatf("RW ones 0x%03h = 0x%08h", r.addr, data));
          wr(r.addr, 32'h0, err);
          rd(r.addr, data, err);
          check(data == 32'h0, $sformatf("RW zero 0x%03h = 0x%08h", r.addr, data));
          apb(1'b1, r.addr, 32'hFFFF_FFFF, 4'b0101, data, err);
          rd(r.addr, data, err);
          check(data == (r.mask & 32'h00FF_00FF), $sformatf(
                "RW strobe 0x%03h = 0x%08h", r.addr, data));
          wr(r.addr, r.reset, err);
        end
        K_RO: begin
          wr(r.addr, ~r.reset, err);
          check(err, $sformatf("RO write error 0x%03h", r.addr));
          apb(1'b1, r.addr, 32'h0, 4'h0, data, err);
          check(err, $sformatf("RO write error without strobes 0x%03h", r.addr));
          rd_expect(r.addr, r.reset, "RO unchanged");
        end
        K_W1C: begin
          wr(r.addr, 32'hFFFF_FFFF, err);
          check(!err, "W1C write accepted");
          rd_expect(r.addr, 32'h0, "W1C stays zero");
        end
        default: ;
      endcase
    end
  endtask

  task automatic test_errors();
    logic [31:0] data;
    logic err;
    logic [11:0] unmapped[$] = '{
        12'h024,
        12'h03C,
        12'h08C,
        12'h0BC,
        12'h0FC,
        12'h144,
        12'h204,
        12'h218,
        12'h400 + 12'(4 * TAP_WORDS),
        12'h600 + 12'(4 * TAP_WORDS),
        12'h860,
        12'h8E0,
        12'hFFC
    };
    foreach (unmapped[i]) begin
      rd(unmapped[i], data, err);
      check(err && (data == 0), $sformatf("unmapped read 0x%03h", unmapped[i]));
      wr(unmapped[i], 32'h1, err);
      check(err, $sformatf("unmapped write 0x%03h", unmapped[i]));
    end

    // Unaligned: error and no effect
    wr(12'h051, 32'h1234, err);
    check(err, "unaligned write error");
    rd(12'h052, data, err);
    check(err && (data == 0), "unaligned read error");
    rd_expect(12'h050, 32'h1000, "unaligned write had no effect");

    // Active pilot bank is locked
    wr(12'h800, 32'hDEAD_BEEF, err);
    check(err, "active bank write error");
    rd_expect(12'h800, 32'h0, "active bank unchanged");
  endtask

  task automatic test_first_cycle();
    logic [31:0] data;
    int          waits;
    // Setup phase in the last reset cycle, access in the first cycle after it
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(3);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 12'h000;
    check(!pready, "pready low in reset");
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    waits   = 0;
    #1;
    while (!pready) begin
      waits++;
      @(negedge clk);
      #1;
    end
    data = prdata;
    check(waits == 1, $sformatf("one wait state after reset (%0d)", waits));
    check(data == 32'h444C_0001, "read after reset returns ID");
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    wait_cycles(2);
  endtask

  task automatic test_commit_unlocked();
    logic [31:0] data;
    logic        err;
    seq_t        expect_target;
    form.rel_valid = 1'b1;
    form.rel_seq   = 16'd100;
    wr_ok(12'h050, 32'h0000_2345);
    rd_expect(12'h00C, 32'h0000_8008, "status before commit");
    check(cfg_if.cfg.agc_target == 16'h1000, "committed set unchanged before commit");
    wr_ok(12'h008, 32'h1);
    expect_target = seq_t'(100 + LEAD_K);
    check(cfg_if.pend && !u_csr.waiting, "unlocked commit applied in its access cycle");
    wait_cycles(2);
    check(cfg_if.pend && cfg_if.smp_pend, "pend flags set");
    check(cfg_if.target == expect_target, "unlocked target");
    check(cfg_if.cfg.agc_target == 16'h2345, "committed set follows shadow");
    rd_expect(12'h010, 32'(expect_target), "COMMIT_SEQ");

    // Second commit while pending
    wr(12'h008, 32'h1, err);
    check(err, "commit while pending refused");
    wr_ok(12'h050, 32'h0000_3456);
    check(cfg_if.cfg.agc_target == 16'h2345, "shadow write does not touch pending set");

    // Sample pend clears when the gearbox starts the target
    gearbox_start(expect_target - 16'd2, 2'd2);
    check(cfg_if.smp_pend, "smp_pend kept before target");
    gearbox_start(expect_target - 16'd1, 2'd2);
    check(!cfg_if.smp_pend, "smp_pend cleared at target");
    demap_pass(expect_target - 16'd1);
    check(cfg_if.pend, "pend kept before target");
    demap_pass(expect_target);
    check(!cfg_if.pend, "pend cleared at target");
    rd(12'h018, data, err);
    check(data[20], "COMMIT_DONE set");
    wr_ok(12'h018, 32'h0010_0000);
    rd_expect(12'h018, 32'h0, "COMMIT_DONE cleared");
  endtask

  task automatic commit_and_finish(output seq_t target);
    wr_ok(12'h008, 32'h1);
    while (!cfg_if.pend) @(negedge clk);
    target = cfg_if.target;
    gearbox_start(target, 2'd1);
    demap_pass(target);
  endtask

  task automatic test_commit_locked();
    seq_t target;
    int   len;
    seq_t sf;
    seq_t rel;

    // Short superframe: P = 16, M = 2, L = 96 symbols
    wr_ok(12'h078, 32'h6C04_0210);
    commit_and_finish(target);
    len = 96 / SYMBOLS;

    for (int trial = 0; trial < 12; trial++) begin
      sf  = seq_t'($urandom);
      rel = seq_t'(sf + seq_t'($urandom_range(0, 300)));
      if (trial == 3) begin
        sf  = 16'hFFF0;
        rel = 16'h0005;
      end
      if (trial == 4) rel = seq_t'(sf - 16'd200);
      form.rel_seq  = rel;
      stat.sf_seq   = sf;
      stat.sf_valid = 1'b1;
      wait_cycles(1);
      commit_and_finish(target);
      check(target == expected_target(sf, len, seq_t'(rel + LEAD_K)), $sformatf(
            "locked target sf %0d rel %0d: %0d expected %0d",
            sf,
            rel,
            target,
            expected_target(
                sf, len, seq_t'(rel + LEAD_K)
            )
            ));
      stat.sf_valid = 1'b0;
      wait_cycles(1);
    end

    // Published start moves on by one superframe: no restart, target still exact
    sf            = 16'd1000;
    rel           = 16'd1010;
    form.rel_seq  = rel;
    stat.sf_seq   = sf;
    stat.sf_valid = 1'b1;
    wait_cycles(20);
    for (int i = 0; i < 30; i++) begin
      @(negedge clk);
      form.rel_seq = form.rel_seq + 16'd1;
      if (i % len == len - 1) stat.sf_seq = stat.sf_seq + seq_t'(len);
    end
    rel = form.rel_seq;
    commit_and_finish(target);
    check(target == expected_target(sf, len, seq_t'(rel + LEAD_K)), "target while releasing");
    stat.sf_valid = 1'b0;
    wr_ok(12'h078, 32'h6C04_1F40);
    commit_and_finish(target);
  endtask


  // Blocks released and superframe starts published every cycle
  logic moving = 1'b0;
  int   lattice_origin = 0;
  int   lattice_len = 1;
  seq_t applied_rel;
  seq_t applied_sf;

  always @(negedge clk) begin
    if (moving) begin
      int rel_int;
      if ($urandom_range(0, 3) != 0) form.rel_seq = form.rel_seq + 16'd1;
      rel_int = int'(form.rel_seq) - 20 - lattice_origin;
      if (rel_int < 0) rel_int += 65536;
      stat.sf_seq = seq_t'(lattice_origin + (rel_int / lattice_len) * lattice_len);
    end
  end

  // Inputs seen in the cycle in which a commit is applied
  always @(posedge clk) begin
    if (u_csr.u_commit.apply) begin
      applied_rel = form.rel_valid ? form.rel_seq : '0;
      applied_sf  = stat.sf_seq;
    end
  end

  task automatic test_commit_moving();
    seq_t target;
    wr_ok(12'h078, 32'h6C04_0210);
    commit_and_finish(target);
    lattice_len    = 96 / SYMBOLS;
    lattice_origin = 7;
    form.rel_seq   = 16'd300;
    stat.sf_valid  = 1'b1;
    moving         = 1'b1;
    for (int i = 0; i < 40; i++) begin
      wait_cycles($urandom_range(0, 40));
      if (i % 10 == 5) lattice_origin = $urandom_range(0, 1000);
      commit_and_finish(target);
      check(target == expected_target(applied_sf, lattice_len, seq_t'(applied_rel + LEAD_K)),
            $sformatf(
            "moving commit %0d: target %0d, sf %0d rel %0d", i, target, applied_sf, applied_rel));
      check(seq_ge(target, seq_t'(applied_rel + LEAD_K)) && !seq_ge(
            target - seq_t'(lattice_len), seq_t'(applied_rel + LEAD_K)),
            "moving commit target is the first start at or after B");
    end
    moving        = 1'b0;
    stat.sf_valid = 1'b0;
    wr_ok(12'h078, 32'h6C04_1F40);
    commit_and_finish(target);
  endtask

  task automatic test_pilot_lock();
    logic [31:0] data;
    logic        err;
    seq_t        target;

    wr_ok(12'h884, 32'h1111_2222);
    wr_ok(12'h07C, 32'h1);
    wr_ok(12'h008, 32'h1);
    wait_cycles(2);
    target = cfg_if.target;
    check(cfg_if.cfg.pilot_bank == 1'b1, "bank swap committed");
    rd(12'h00C, data, err);
    check(!data[3] && data[4], "idle bank locked after swap");
    wr(12'h884, 32'h3333_4444, err);
    check(err, "new active bank refuses write");
    wr(12'h804, 32'h5555_6666, err);
    check(err, "released bank refuses write before dl_foe switched");

    // dl_foe switches, commit still pending
    pilot.foe_bank = 1'b1;
    wr(12'h804, 32'h5555_6666, err);
    check(err, "released bank refuses write while pending");
    gearbox_start(target, 2'd1);
    demap_pass(target);
    rd(12'h00C, data, err);
    check(data[3], "idle bank writable");
    wr(12'h804, 32'h5555_6666, err);
    check(!err, "released bank writable");
    rd_expect(12'h804, 32'h5555_6666, "released bank written");
    rd_expect(12'h884, 32'h1111_2222, "active bank kept");
    check(pilot.bank[0][63:32] == 32'h5555_6666, "bank 0 on pilot port");
    check(pilot.bank[1][63:32] == 32'h1111_2222, "bank 1 on pilot port");
  endtask

  task automatic test_dp_reset();
    logic [31:0] data;
    logic        err;

    // Commit pending when the datapath reset arrives (CASE 4: bank goes with it)
    wr_ok(12'h07C, 32'h0);
    wr_ok(12'h050, 32'h0000_7777);
    wr_ok(12'h008, 32'h1);
    wait_cycles(2);
    check(cfg_if.pend, "commit pending before reset");
    wr_ok(12'h200, 32'h0000_0001);
    check(tap.snap_req, "snapshot pending before reset");
    wr_ok(12'h008, 32'h2);
    wait_cycles(2);
    check(!cfg_if.pend && !cfg_if.smp_pend, "reset clears pend");
    check(cfg_if.cfg.agc_target == 16'h7777 && cfg_if.cfg.pilot_bank == 1'b0,
          "reset applies the pending set with its bank");
    check(!tap.snap_req, "snapshot cancelled");
    rd(12'h018, data, err);
    check(data[18], "SNAP_CANCEL set");

    // Shadow writes under reset reach the committed set
    wr_ok(12'h050, 32'h0000_8888);
    wait_cycles(1);
    check(cfg_if.cfg.agc_target == 16'h8888, "committed set follows shadow in reset");
    wr(12'h008, 32'h3, err);
    check(!err, "commit under reset accepted");
    wait_cycles(2);
    check(!cfg_if.pend, "commit under reset sets no pend");
    wr_ok(12'h008, 32'h0);
    wait_cycles(3);
    check(dp_rst_n, "datapath out of reset");
    check(cfg_if.cfg.agc_target == 16'h8888, "set kept after reset");
    wr_ok(12'h018, 32'hFFFF_FFFF);
    pilot.foe_bank = 1'b0;

    // Bank swap pending at the reset: dl_foe leaves reset on the new bank, and
    // the released bank takes the first write after the reset
    wr_ok(12'h07C, 32'h1);
    wr_ok(12'h008, 32'h1);
    wait_cycles(2);
    check(cfg_if.pend && cfg_if.cfg.pilot_bank == 1'b1, "bank swap pending before reset");
    wr_ok(12'h008, 32'h2);
    pilot.foe_bank = 1'b1;
    wr_ok(12'h008, 32'h0);
    wr(12'h814, 32'h0BAD_F00D, err);
    check(!err, "released bank writable in the first access after the reset");
    wr(12'h894, 32'h0BAD_F00D, err);
    check(err, "new active bank refuses the write after the reset");
    check(!cfg_if.pend && cfg_if.cfg.pilot_bank == 1'b1, "swap applied by the reset");
    rd_expect(12'h814, 32'h0BAD_F00D, "released bank written after the reset");

    // Back to bank 0 through another reset
    wr_ok(12'h07C, 32'h0);
    wr_ok(12'h008, 32'h2);
    pilot.foe_bank = 1'b0;
    wr_ok(12'h008, 32'h0);
    wait_cycles(3);
    check(cfg_if.cfg.pilot_bank == 1'b0, "bank 0 restored");
    wr_ok(12'h018, 32'hFFFF_FFFF);
  endtask

  task automatic test_taps();
    logic  [31:0] data;
    logic         err;
    taps_t        taps;
    seq_t         target;

    for (int k = 0; k < TAP_WORDS; k++) begin
      taps[k/(2*MAX_TAPS)][(k/MAX_TAPS)%2][k%MAX_TAPS] = tap_t'($urandom);
    end

    // Snapshot LEAD_K ahead
    form.rel_seq = 16'd500;
    wr_ok(12'h200, 32'h0000_0001);
    check(tap.snap_req && (tap.snap_target == seq_t'(500 + LEAD_K)), "snapshot request");
    rd_expect(12'h214, 32'(seq_t'(500 + LEAD_K)), "TAP_REQ_SEQ snapshot");
    wr(12'h200, 32'h0000_0001, err);
    check(err, "second snapshot refused");
    wait_cycles(3);
    @(negedge clk);
    tap.snap_done = 1'b1;
    tap.snap_seq  = tap.snap_target;
    tap.snap_taps = taps;
    @(negedge clk);
    tap.snap_done = 1'b0;
    tap.snap_taps = '0;
    check(!tap.snap_req, "snapshot request dropped");
    rd_expect(12'h210, 32'(seq_t'(500 + LEAD_K)), "SNAP_SEQ");
    for (int k = 0; k < TAP_WORDS; k++) begin
      tap_t t;
      t = taps[k/(2*MAX_TAPS)][(k/MAX_TAPS)%2][k%MAX_TAPS];
      rd_expect(12'h400 + 12'(4 * k), {6'd0, t.im, 6'd0, t.re}, "snapshot word");
    end
    rd(12'h018, data, err);
    check(data[16], "SNAP_DONE set");

    // Load at a software target
    for (int k = 0; k < TAP_WORDS; k++) begin
      tap_t t;
      t = taps[k/(2*MAX_TAPS)][(k/MAX_TAPS)%2][k%MAX_TAPS];
      wr_ok(12'h600 + 12'(4 * k), {6'h3F, ~t.im, 6'h3F, ~t.re});
    end
    target = 16'd2000;
    wr_ok(12'h20C, 32'(target));
    wr_ok(12'h200, 32'h0000_0202);
    check(tap.load_req && (tap.load_target == target), "load request at software target");
    check(tap.load_taps == ~taps, "load taps on port");
    wr(12'h600, 32'h0, err);
    check(err, "load word refused while pending");

    // Snapshot at the same block as the pending load
    wr_ok(12'h208, 32'(target));
    wr(12'h200, 32'h0000_0301, err);
    check(err && !tap.snap_req, "snapshot at pending load target refused");
    @(negedge clk);
    tap.load_done = 1'b1;
    @(negedge clk);
    tap.load_done = 1'b0;
    check(!tap.load_req, "load request dropped");
    rd(12'h018, data, err);
    check(data[17], "LOAD_DONE set");
    wr_ok(12'h200, 32'h0);
    wr_ok(12'h018, 32'hFFFF_FFFF);
  endtask

  task automatic test_status_irq();
    logic [31:0] data;
    logic        err;

    stat.eb_slip_syms = 8'd3;
    @(negedge clk);
    stat.eb_slip = 1'b1;
    @(negedge clk);
    stat.eb_slip = 1'b0;
    wait_cycles(2);
    rd_expect(12'h018, 32'h1, "EB_SLIP sticky");
    rd_expect(12'h11C, 32'h3, "slipped symbols summed");
    rd_expect(12'h120, 32'h1, "EB_SLIP counted");
    check(!irq, "masked source gives no irq");
    wr_ok(12'h01C, 32'h1);
    wait_cycles(2);
    check(irq, "irq raised");
    rd_expect(12'h020, 32'h1, "IRQ_PEND");

    // Clear with a byte lane off does nothing
    apb(1'b1, 12'h018, 32'h1, 4'b1110, data, err);
    rd_expect(12'h018, 32'h1, "clear without strobe ignored");

    // Event in the cycle of the clearing write wins
    event_in_access = 1'b1;
    wr_ok(12'h018, 32'h1);
    event_in_access = 1'b0;
    rd_expect(12'h018, 32'h1, "set wins over clear");
    rd_expect(12'h120, 32'h2, "second slip counted");
    rd_expect(12'h11C, 32'h6, "slipped symbols of both slips");
    wr_ok(12'h018, 32'h1);
    rd_expect(12'h018, 32'h0, "cleared");
    wait_cycles(2);
    check(!irq, "irq dropped");

    // Counter clear
    wr_ok(12'h008, 32'h4);
    rd_expect(12'h120, 32'h0, "counters cleared");
    rd_expect(12'h11C, 32'h0, "slipped symbols cleared");
    stat.eb_slip_syms = 8'd0;
    wr_ok(12'h01C, 32'h0);
  endtask


  // ===========================================================================
  // Monitor: blocks on frm
  // ===========================================================================
  seq_t blk_seq = '0;

  task automatic frm_block(input logic valid, input logic sf, input logic slip,
                           input logic [LOCK_W-1:0] lock, input sym_blk_t r, input ksb_blk_t k);
    @(negedge clk);
    frm.step        = 1'b1;
    frm.sb.seq      = blk_seq;
    frm.sb.live     = 1'b1;
    frm.sb.slip     = slip;
    frm.sb.ted_lock = lock;
    frm.valid       = valid;
    frm.sf_start    = sf;
    frm.r           = r;
    frm.ksb         = k;
    @(negedge clk);
    frm.step = 1'b0;
    blk_seq  = blk_seq + 16'd1;
  endtask

  task automatic idle_block(input logic [LOCK_W-1:0] lock);
    frm_block(1'b0, 1'b0, 1'b0, lock, '0, '0);
  endtask

  // With the cpr inputs idle the first separation decision of ACQ_CMA, in
  // step 259 of the stay, finds the outputs separated, and ACQ_CMA ends in
  // the step after it (Monitor, Separation Test of ACQ_CMA).
  localparam int CMA_DECISION = 259;

  // Apply the shadow set through a datapath reset pulse
  task automatic apply_by_reset();
    wr_ok(12'h008, 32'h2);
    wait_cycles(2);
    wr_ok(12'h008, 32'h0);
    wait_cycles(2);
  endtask

  task automatic test_acquisition();
    logic [31:0] data;
    logic        err;
    seq_t        request_seq;

    wr_ok(12'h0A0, {16'd20, 16'd4});
    wr_ok(12'h0A4, {16'd10, 16'd3});
    wr_ok(12'h0A8, {16'd0, 16'd5});
    wr_ok(12'h0B0, {16'd30, 16'd2});
    wr_ok(12'h080, 32'h2002_0000);
    apply_by_reset();
    wr_ok(12'h008, 32'h4);
    wr_ok(12'h018, 32'hFFFF_FFFF);
    check(ctl.state == ACQ_AGC && ctl.agc_run && !ctl.ted_run && !ctl.smp_pend,
          "controls after datapath reset");

    // Void blocks are not steps
    stat.agc_settled = 1'b1;
    repeat (6) begin
      @(negedge clk);
      frm.step   = 1'b1;
      frm.sb     = '0;
      frm.sb.seq = 16'd77;
      @(negedge clk);
      frm.step = 1'b0;
    end
    check(ctl.state == ACQ_AGC && !ctl.smp_pend, "void blocks ignored");

    // AGC timeout at the 20th step
    stat.agc_settled = 1'b0;
    repeat (19) idle_block(8'd0);
    check(ctl.state == ACQ_AGC && regs.count[7] == 0, "no restart before timeout");
    idle_block(8'd0);
    check(ctl.state == ACQ_AGC && regs.count[7] == 1, "timeout restart counted");
    check(regs.status[10] && regs.status[8], "ACQ_TIMEOUT and ACQ_RESTART set");

    // AGC settles: advance at the 4th step
    stat.agc_settled = 1'b1;
    repeat (3) idle_block(8'd40);
    check(ctl.state == ACQ_AGC, "AGC dwell");
    request_seq = blk_seq;
    idle_block(8'd40);
    check(ctl.state == ACQ_TIMING, "enter timing");
    check(ctl.ted_run && ctl.smp_pend && (ctl.smp_target == seq_t'(request_seq + LEAD_K)),
          "ted_run request named LEAD_K ahead");

    // Timing lock metric above threshold: timeout after 10 steps
    repeat (9) idle_block(8'd40);
    check(ctl.state == ACQ_TIMING, "timing waits for lock");
    request_seq = blk_seq;
    idle_block(8'd40);
    check(ctl.state == ACQ_AGC && !ctl.ted_run, "timing timeout restarts");
    check(ctl.smp_pend && (ctl.smp_target == seq_t'(request_seq + LEAD_K)),
          "new request replaces pending one");
    gearbox_start(seq_t'(request_seq + LEAD_K - 1), 2'd1);
    check(ctl.smp_pend, "smp_pend kept before target");
    gearbox_start(seq_t'(request_seq + LEAD_K - 1), 2'd2);
    check(!ctl.smp_pend, "smp_pend cleared when gearbox starts target");

    // Through timing and CMA
    repeat (4) idle_block(8'd10);
    check(ctl.state == ACQ_TIMING, "timing again");
    repeat (2) idle_block(8'd10);
    check(ctl.state == ACQ_TIMING, "timing dwell");
    idle_block(8'd10);
    check(ctl.state == ACQ_CMA && ctl.eq_run && ctl.eq_init, "enter CMA with eq_init");
    idle_block(8'd10);
    check(!ctl.eq_init, "eq_init one step");
    repeat (3) idle_block(8'd10);
    check(ctl.state == ACQ_CMA, "CMA dwell");
    repeat (CMA_DECISION - 4) idle_block(8'd10);
    check(ctl.state == ACQ_CMA, "CMA waits for a separated decision");
    idle_block(8'd10);
    check(ctl.state == ACQ_FRAME && ctl.foe_run && ctl.frame_run && !ctl.track, "enter frame");

    // Frame lock
    repeat (3) idle_block(8'd10);
    check(ctl.state == ACQ_FRAME, "frame waits for lock");
    stat.frame_lock = 1'b1;
    idle_block(8'd10);
    check(ctl.state == ACQ_TRACK && ctl.track, "enter tracking");
    check(regs.count[2] == 1 && regs.status[9], "lock counted");

    // Loss pulse between steps restarts at the next step
    repeat (5) idle_block(8'd10);
    @(negedge clk);
    stat.frame_loss = 1'b1;
    @(negedge clk);
    stat.frame_loss = 1'b0;
    check(ctl.state == ACQ_TRACK, "loss waits for a step");
    idle_block(8'd10);
    check(ctl.state == ACQ_AGC, "loss restarts");
    check(regs.count[3] == 1 && regs.status[4], "loss counted");

    // Slip burst of two within the window
    repeat (4) idle_block(8'd10);
    repeat (3) idle_block(8'd10);
    idle_block(8'd10);
    repeat (CMA_DECISION - 4) idle_block(8'd10);
    repeat (5) idle_block(8'd10);
    idle_block(8'd10);
    check(ctl.state == ACQ_TRACK, "tracking again");
    frm_block(1'b0, 1'b0, 1'b1, 8'd10, '0, '0);
    check(ctl.state == ACQ_TRACK, "one slip tolerated");
    repeat (3) idle_block(8'd10);
    frm_block(1'b0, 1'b0, 1'b1, 8'd10, '0, '0);
    check(ctl.state == ACQ_AGC && regs.status[11], "slip burst restarts");
    rd(12'h12C, data, err);
    check(data[31:16] == 16'd4, $sformatf("restart count %0d", data[31:16]));
  endtask

  // ===========================================================================
  // Monitor: power estimates from the header
  // ===========================================================================
  localparam int TL = ($clog2(SYMBOLS) + 1) / 2;
  localparam int NV_LAT = 6 + TL;
  localparam int SNR_LAT = 7 + TL;
  localparam int HDR_BLOCKS = 64 / SYMBOLS;

  task automatic test_estimator();
    longint        corr            [2];
    longint        energy          [2];
    longint        sig_exp         [2];
    longint        noise_exp       [2];
    longint        nv_values       [$];
    int            ready_list      [$];
    int            handed;
    int            close_at;
    logic   [15:0] nv_expect;
    logic          nv_valid_expect;
    int            starts          [$];
    int            sf_index;
    int            blk_in_sf;
    int            est_seen;
    int            restart_at;

    // Superframe starts: handover just in time, one too early, then the newest
    starts.push_back(0);
    starts.push_back(3 * HDR_BLOCKS / 2);
    starts.push_back(starts[1] + HDR_BLOCKS - 1 + NV_LAT);
    starts.push_back(starts[2] + HDR_BLOCKS - 1 + NV_LAT - 1);
    starts.push_back(starts[3] + 3 * HDR_BLOCKS);

    wr_ok(12'h080, 32'h2000_0000);
    wr_ok(12'h0A0, {16'd0, 16'd0});
    wr_ok(12'h0A4, {16'd0, 16'd0});
    wr_ok(12'h0A8, {16'd0, 16'd0});
    wr_ok(12'h0B0, {16'd0, 16'd0});
    wr_ok(12'h084, 32'h0000_0123);
    apply_by_reset();
    check(ctl.nv == 16'h0123 && !regs.nv_valid, "nv_default before an estimate");
    repeat (4 + CMA_DECISION) idle_block(8'd0);
    check(ctl.state == ACQ_TRACK, "fast acquisition");

    nv_expect       = 16'h0123;
    nv_valid_expect = 1'b0;
    handed          = -1;
    close_at        = -1;
    est_seen        = 0;
    restart_at      = -1;
    sf_index        = -1;
    blk_in_sf       = 0;
    for (int q = 0; q < 2; q++) begin
      corr[q]   = 0;
      energy[q] = 0;
    end

    for (int b = 0; b < starts[4] + 10; b++) begin
      sym_blk_t r;
      ksb_blk_t k;
      logic     sf;
      logic     hdr;
      sf = 1'b0;
      foreach (starts[i]) if (starts[i] == b) sf = 1'b1;
      if (sf) begin
        blk_in_sf = 0;
        for (int q = 0; q < 2; q++) begin
          corr[q]   = 0;
          energy[q] = 0;
        end
      end
      hdr = (b >= starts[0]) && (blk_in_sf < HDR_BLOCKS);
      for (int q = 0; q < 2; q++) begin
        for (int s = 0; s < SYMBOLS; s++) begin
          int amp;
          amp           = (b < 60) ? 150 : 20;
          k[q][s].known = 2'($urandom);
          k[q][s].mark  = hdr ? MARK_HEADER : MARK_DATA;
          r[q][s].re    = SYM_W'((k[q][s].known[0] ? -amp : amp) + $urandom_range(0, 80) - 40);
          r[q][s].im    = SYM_W'((k[q][s].known[1] ? -amp : amp) + $urandom_range(0, 80) - 40);
          if (b == 7 && s == 0) r[q][s].re = -512;
          if (hdr) begin
            corr[q] += (k[q][s].known[0] ? -longint'(r[q][s].re) : longint'(r[q][s].re)) +
                       (k[q][s].known[1] ? -longint'(r[q][s].im) : longint'(r[q][s].im));
            energy[q] += longint'(r[q][s].re) * r[q][s].re + longint'(r[q][s].im) * r[q][s].im;
          end
        end
      end

      // Handover at a superframe start of a ready estimate
      if (sf) begin
        int newest;
        newest = -1;
        foreach (ready_list[i]) if (ready_list[i] <= b && i > handed) newest = i;
        if (newest >= 0) begin
          nv_expect       = 16'(nv_values[newest]);
          nv_valid_expect = 1'b1;
          handed          = newest;
        end
      end

      frm_block(1'b1, sf, 1'b0, 8'd0, r, k);

      if (hdr && blk_in_sf == HDR_BLOCKS - 1) begin
        longint total;
        for (int q = 0; q < 2; q++) begin
          sig_exp[q]   = (corr[q] * corr[q]) >>> 5;
          noise_exp[q] = (128 * energy[q] - corr[q] * corr[q]) >>> 5;
        end
        total = (128 * energy[0] - corr[0] * corr[0] + 128 * energy[1] - corr[1] * corr[1] +
                 (1 << 13)) >>> 14;
        if (total > 65535) total = 65535;
        if (total < 1) total = 1;
        nv_values.push_back(total);
        ready_list.push_back(b + NV_LAT);
        close_at = b;
        est_seen++;
        if (restart_at < 0) restart_at = b + SNR_LAT;
      end
      blk_in_sf++;

      check(ctl.nv == nv_expect && regs.nv_valid == nv_valid_expect, $sformatf(
            "nv at block %0d: %0d expected %0d", b, ctl.nv, nv_expect));
      if (close_at >= 0 && b == close_at + 4 + TL) begin
        check(
            regs.sig[0] == 32'(sig_exp[0]) && regs.noise[0] == 32'(noise_exp[0]) &&
              regs.sig[1] == 32'(sig_exp[1]) && regs.noise[1] == 32'(noise_exp[1]),
            $sformatf(
            "power estimate %0d: sig %0d/%0d noise %0d/%0d",
            est_seen,
            regs.sig[0],
            sig_exp[0],
            regs.noise[0],
            noise_exp[0]
            ));
        check(regs.est_count == 16'(est_seen), "estimate counted");
      end
      if (b == restart_at) check(ctl.state == ACQ_TRACK, "floor disabled, no restart");
    end
    begin
      int closes;
      closes = 0;
      foreach (starts[i]) if (starts[i] + HDR_BLOCKS - 1 < starts[4] + 10) closes++;
      check(est_seen == closes && closes >= 4, $sformatf("estimates %0d of %0d", est_seen, closes));
    end
  endtask

  // One superframe with a fixed header, in tracking, at a given SNR floor
  task automatic run_floor(input logic [15:0] floor, input sym_blk_t hdr_r[HDR_BLOCKS],
                           input ksb_blk_t hdr_k[HDR_BLOCKS], input logic expect_restart);
    wr_ok(12'h080, {16'h2000, floor});
    apply_by_reset();
    wr_ok(12'h018, 32'hFFFF_FFFF);
    repeat (4 + CMA_DECISION) idle_block(8'd0);
    check(ctl.state == ACQ_TRACK, "tracking before floor test");
    for (int b = 0; b < HDR_BLOCKS + SNR_LAT; b++) begin
      if (b < HDR_BLOCKS) frm_block(1'b1, b == 0, 1'b0, 8'd0, hdr_r[b], hdr_k[b]);
      else frm_block(1'b1, 1'b0, 1'b0, 8'd0, '0, '0);
      if (b == HDR_BLOCKS - 1 + SNR_LAT - 1) begin
        check(ctl.state == ACQ_TRACK, "no restart before SNR_LAT");
      end
    end
    check((ctl.state == ACQ_AGC) == expect_restart && regs.status[12] == expect_restart, $sformatf(
          "SNR floor 0x%04h restart %0d", floor, expect_restart));
  endtask

  task automatic test_snr_floor();
    sym_blk_t hdr_r       [HDR_BLOCKS];
    ksb_blk_t hdr_k       [HDR_BLOCKS];
    longint   corr        [         2];
    longint   energy      [         2];
    longint   ratio_floor;

    for (int q = 0; q < 2; q++) begin
      corr[q]   = 0;
      energy[q] = 0;
    end
    for (int b = 0; b < HDR_BLOCKS; b++) begin
      for (int q = 0; q < 2; q++) begin
        for (int s = 0; s < SYMBOLS; s++) begin
          hdr_k[b][q][s].known = 2'($urandom);
          hdr_k[b][q][s].mark = MARK_HEADER;
          hdr_r[b][q][s].re =
              SYM_W'((hdr_k[b][q][s].known[0] ? -60 : 60) + $urandom_range(0, 160) - 80);
          hdr_r[b][q][s].im =
              SYM_W'((hdr_k[b][q][s].known[1] ? -60 : 60) + $urandom_range(0, 160) - 80);
          corr[q] += (hdr_k[b][q][s].known[0] ? -longint'(hdr_r[b][q][s].re) :
                                                longint'(hdr_r[b][q][s].re)) +
                     (hdr_k[b][q][s].known[1] ? -longint'(hdr_r[b][q][s].im) :
                                                longint'(hdr_r[b][q][s].im));
          energy[q] += longint'(hdr_r[b][q][s].re) * hdr_r[b][q][s].re +
                       longint'(hdr_r[b][q][s].im) * hdr_r[b][q][s].im;
        end
      end
    end

    // Largest floor that both outputs pass
    ratio_floor = 65535;
    for (int q = 0; q < 2; q++) begin
      longint sig_q;
      longint noise_q;
      sig_q   = (corr[q] * corr[q]) >>> 5;
      noise_q = (128 * energy[q] - corr[q] * corr[q]) >>> 5;
      if ((sig_q * 256) / noise_q < ratio_floor) ratio_floor = (sig_q * 256) / noise_q;
    end
    check(ratio_floor > 0 && ratio_floor < 65535, $sformatf("floor in range %0d", ratio_floor));

    run_floor(16'(ratio_floor), hdr_r, hdr_k, 1'b0);
    run_floor(16'(ratio_floor + 1), hdr_r, hdr_k, 1'b1);
    run_floor(16'hFFFF, hdr_r, hdr_k, 1'b1);
    wr_ok(12'h080, 32'h2000_0000);
    apply_by_reset();
  endtask

  // rst_n low for exactly one cycle with a released set, an open commit and
  // a pending load
  task automatic test_short_reset();
    logic [31:0] data;
    logic        err;

    form.rel_valid = 1'b1;
    form.rel_seq   = 16'd300;
    stat.sf_valid  = 1'b0;
    wr_ok(12'h050, 32'h0000_2345);
    wr_ok(12'h008, 32'h2);
    wr_ok(12'h008, 32'h0);
    wait_cycles(3);
    check(cfg_if.cfg.agc_target == 16'h2345, "set released before the short reset");

    wr_ok(12'h050, 32'h0000_3456);
    wr_ok(12'h008, 32'h1);
    wr_ok(12'h20C, 32'h0000_0400);
    wr_ok(12'h200, 32'h0000_0202);
    check(cfg_if.pend && tap.load_req, "commit and load open before the short reset");

    for (int i = 0; i < 8; i++) begin
      @(negedge clk);
      form.rel_seq    = form.rel_seq + 16'd1;
      stat.demap_step = 1'b1;
      stat.demap_seq  = form.rel_seq - 16'd20;
    end
    @(negedge clk);
    stat.demap_step = 1'b0;

    // Single-cycle reset
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(4);
    check(!cfg_if.pend && !cfg_if.smp_pend && !tap.load_req, "short reset clears the requests");
    check(cfg_if.cfg.agc_target == 16'h1000, "short reset restores the committed set");
    rd_expect(12'h000, 32'h444C_0001, "ID after the short reset");
    rd(12'h018, data, err);
    check(!err && data[20] == 1'b0, "no commit reported after the short reset");
    form.rel_valid = 1'b0;
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    void'($urandom(32'd17));
    clear_inputs();
    build_table();
    wait_cycles(3);
    rst_n = 1'b1;
    wait_cycles(3);

    test_reset_values();
    test_access();
    do_reset();
    test_errors();
    test_first_cycle();
    test_commit_unlocked();
    test_commit_locked();
    test_commit_moving();
    test_pilot_lock();
    test_dp_reset();
    test_taps();
    test_status_irq();
    test_acquisition();
    test_estimator();
    test_snr_floor();
    test_short_reset();

    $display("TEST tb_csr: %0d passed, %0d failed in %0d cycles", passed, failed, cycles);
    if (failed != 0) $fatal(1, "tb_csr failed");
    $finish;
  end

  // ===========================================================================
  // Cycle watchdog
  // ===========================================================================
  // A hung handshake ends the run here rather than at the wall-clock limit.
  localparam int WATCHDOG_CYCLES = 20_000;
  int cycles = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == WATCHDOG_CYCLES) $fatal(1, "tb_csr watchdog: no finish after %0d cycles", cycles);
  end

endmodule
