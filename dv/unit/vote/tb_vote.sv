// =============================================================================
// tb_vote.sv : dl_frame_vote rotation votes in the full build
// =============================================================================

module tb_vote;
  import dl_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int S = SYMBOLS;
  localparam int BLOCKS = 3000;
  localparam int HEADER = 64;
  localparam int GAP_MIN = 40;
  localparam int VOTE_MIN = 32;
  localparam int COUNT_MAX = 127;
  localparam int LATENCY = 3;
  localparam int WATCHDOG_CYCLES = 4 * BLOCKS;

  logic                clk = 1'b0;
  logic                rst_n;
  logic                step;
  logic                live;
  logic                block_settled;
  sym_blk_t            r;
  ksb_blk_t            ksb;
  logic     [1:0][1:0] rot_new;
  logic     [1:0]      formed;
  logic     [1:0]      settled;

  always #5 clk = ~clk;

  dl_frame_vote u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .step         (step),
      .live         (live),
      .block_settled(block_settled),
      .r            (r),
      .ksb          (ksb),
      .tag          ('0),
      .rot_new      (rot_new),
      .formed       (formed),
      .settled      (settled)
  );

  // ===========================================================================
  // Results
  // ===========================================================================
  int passed = 0;
  int failed = 0;
  int cycles = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL block %0d: %s", blocks_done, what);
    end
  endtask

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == WATCHDOG_CYCLES)
      $fatal(1, "tb_vote watchdog: no finish after %0d cycles", cycles);
  end

  // ===========================================================================
  // Model of the votes, counts and candidate
  // ===========================================================================
  function automatic int idx(input logic [1:0] code);
    return 2 * code[1] + (code[1] ^ code[0]);
  endfunction

  function automatic logic [1:0] code_of(input int index);
    return {1'(index >> 1), 1'((index >> 1) ^ (index & 1))};
  endfunction

  int count_m     [2] [4];
  bit run_open_m  [2];
  int candidate_m [2];
  bit run_settled_m[2];
  bit settled_m   [2];
  // Candidates of both outputs, two bits each, and their settled flags above
  // them, one entry per block
  int history     [$];
  int blocks_done;
  int runs_ended;
  int runs_taken;
  int settled_taken;

  task automatic model_block();
    bit block_ok;
    block_ok = live && block_settled;
    for (int o = 0; o < 2; o++) begin
      int votes[4];
      bit any;
      bit last;
      bit run_end;
      bit taken;
      int best;
      votes = '{0, 0, 0, 0};
      any   = 0;
      for (int l = 0; l < S; l++) begin
        if (live && ksb[o][l].mark == MARK_HEADER) begin
          int v;
          v = (idx({r[o][l].im < 0, r[o][l].re < 0}) - idx(ksb[o][l].known) + 4) % 4;
          votes[v]++;
          any = 1;
        end
      end
      last = live && ksb[o][S-1].mark == MARK_HEADER;
      if (any) run_settled_m[o] = (!run_open_m[o] || run_settled_m[o]) && block_ok;
      if (any) begin
        for (int v = 0; v < 4; v++) begin
          count_m[o][v] = (run_open_m[o] ? count_m[o][v] : 0) + votes[v];
          if (count_m[o][v] > COUNT_MAX) count_m[o][v] = COUNT_MAX;
        end
      end
      run_end = any ? !last : run_open_m[o];
      taken   = 0;
      if (run_end) begin
        runs_ended++;
        best = 0;
        for (int v = 1; v < 4; v++) if (count_m[o][v] > count_m[o][best]) best = v;
        if (count_m[o][best] >= VOTE_MIN) begin
          candidate_m[o] = best;
          taken          = 1;
          runs_taken++;
        end
      end
      settled_m[o]  = (taken ? run_settled_m[o] : settled_m[o]) && block_ok;
      if (taken && settled_m[o]) settled_taken++;
      run_open_m[o] = any && last;
    end
    history.push_back(candidate_m[0] + 4 * candidate_m[1] + 16 * settled_m[0] + 32 * settled_m[1]);
  endtask

  // ===========================================================================
  // Stimulus: header runs at any lane with a random vote mix
  // ===========================================================================
  int until_header[2];
  int header_left [2];
  int header_pos  [2];
  int favourite   [2];
  int agree       [2];
  bit settle_phase;

  // Long settled and unsettled phases, with single unsettled blocks between
  task automatic make_block();
    if ($urandom % 150 == 0) settle_phase = !settle_phase;
    block_settled = settle_phase && ($urandom % 60 != 0);
    for (int o = 0; o < 2; o++) begin
      for (int l = 0; l < S; l++) begin
        logic [1:0] known;
        int         v;
        known = 2'($urandom);
        ksb[o][l].known = known;
        ksb[o][l].mark = MARK_DATA;
        v = $urandom % 4;
        if (header_left[o] == 0 && until_header[o] == 0) begin
          header_left[o] = HEADER;
          header_pos[o]  = 0;
          favourite[o]   = $urandom % 4;
          agree[o]       = $urandom % 101;
        end
        if (header_left[o] > 0) begin
          ksb[o][l].mark = MARK_HEADER;
          // Later lanes lean to the favourite more often than early ones
          if ($urandom % 100 < agree[o] + (l >= S / 2 ? 20 : -20)) v = favourite[o];
          header_left[o]--;
          header_pos[o]++;
          if (header_left[o] == 0) until_header[o] = GAP_MIN + $urandom % (3 * S);
        end else begin
          until_header[o]--;
        end
        r[o][l].re =
            SYM_W'(($urandom % 200 + 1) * ((code_of((idx(known) + v) % 4) & 2'b01) ? -1 : 1));
        r[o][l].im =
            SYM_W'(($urandom % 200 + 1) * ((code_of((idx(known) + v) % 4) & 2'b10) ? -1 : 1));
      end
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    void'($urandom(32'd29));
    rst_n = 1'b0;
    step  = 1'b0;
    live          = 1'b1;
    block_settled = 1'b0;
    settle_phase  = 1'b1;
    r             = '0;
    ksb           = '0;
    for (int o = 0; o < 2; o++) begin
      until_header[o]  = o * 17;
      header_left[o]   = 0;
      run_open_m[o]    = 0;
      candidate_m[o]   = 0;
      run_settled_m[o] = 0;
      settled_m[o]     = 0;
      for (int v = 0; v < 4; v++) count_m[o][v] = 0;
    end
    blocks_done   = 0;
    runs_ended    = 0;
    runs_taken    = 0;
    settled_taken = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    while (blocks_done < BLOCKS) begin
      @(negedge clk);
      step = ($urandom % 4) != 0;
      if (!step) continue;
      make_block();
      model_block();
      @(posedge clk);
      #1;
      blocks_done++;

      // The candidate of block m is seen after the step of block m + LATENCY
      if (history.size() > LATENCY) begin
        int packed_expected;
        int expected;
        packed_expected = history.pop_front();
        for (int o = 0; o < 2; o++) begin
          expected = (packed_expected >> (2 * o)) % 4;
          check(int'(rot_new[o]) == expected, $sformatf(
                "output %0d rotation %0d, expected %0d", o, rot_new[o], expected));
          expected = (packed_expected >> (4 + o)) % 2;
          check(int'(settled[o]) == expected, $sformatf(
                "output %0d settled %0d, expected %0d", o, settled[o], expected));
        end
      end
    end

    check(runs_taken > 20 && runs_taken < runs_ended, $sformatf(
          "%0d of %0d runs set a candidate", runs_taken, runs_ended));
    check(settled_taken > 10 && settled_taken < runs_taken, $sformatf(
          "%0d of %0d candidates settled", settled_taken, runs_taken));
    $display("TEST tb_vote: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_vote failed");
    $finish;
  end

endmodule
