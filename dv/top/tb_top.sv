// =============================================================================
// tb_top.sv : top-level testbench of dl_top
// =============================================================================

`timescale 1ns / 1ps

module tb_top;
  import dl_pkg::*;
  import dl_tb_pkg::*;

  // ===========================================================================
  // Clock, reset and ports
  // ===========================================================================
  logic                      clk;
  logic                      rst_n;
  logic                      in_valid;
  logic [     IN_DATA_W-1:0] in_data;
  logic                      out_valid;
  logic                      out_ready;
  logic [SYMBOLS*SLOT_W-1:0] out_data;
  logic [       SYMBOLS-1:0] out_keep;
  logic                      out_last;
  logic [       TUSER_W-1:0] out_user;
  logic                      irq;

  dl_tb_apb_if apb (.clk(clk));

  initial clk = 0;
  always #1.389 clk = ~clk;

  dl_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(in_valid),
      .s_axis_tdata (in_data),
      .m_axis_tvalid(out_valid),
      .m_axis_tready(out_ready),
      .m_axis_tdata (out_data),
      .m_axis_tkeep (out_keep),
      .m_axis_tlast (out_last),
      .m_axis_tuser (out_user),
      .psel         (apb.psel),
      .penable      (apb.penable),
      .pwrite       (apb.pwrite),
      .paddr        (apb.paddr),
      .pwdata       (apb.pwdata),
      .pstrb        (apb.pstrb),
      .pprot        (apb.pprot),
      .prdata       (apb.prdata),
      .pready       (apb.pready),
      .pslverr      (apb.pslverr),
      .irq          (irq)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  dl_tx         tx;
  dl_fiber      fiber;
  dl_frontend   front;
  dl_fec_sink   sink;
  dl_apb_master bus;
  dl_regmap     regs;
  dl_writer     writer;

  string        test_name;
  string        outdir;
  string        regs_path;
  int unsigned  seed;
  longint       max_cycles;
  longint       cycle;
  bit           stream_on;
  bit           logging;
  int           passed;
  int           failed;
  int           model_on;
  bit           reset_seen;

  // ===========================================================================
  // Checks and summary
  // ===========================================================================
  function automatic void check(bit condition, string name);
    if (condition) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
    $fflush();
  endfunction

  function automatic void finish();
    if (sink != null) begin
      check(sink.errors == 0, $sformatf(
            "sink protocol and framing (%0d errors) %s", sink.errors, sink.first_error));
    end
    if (bus != null) begin
      check(bus.errors == 0, $sformatf("APB responses (%0d errors) %s", bus.errors, bus.first_error
            ));
    end
    if (regs != null) check(regs.missing.size() == 0, "register names found in header");
    if (writer != null) writer.close();
    if (want_model && model_on) model_compare();
    else if (want_model) $display("NOT RUN model compare: +model=0");
    check_slip_spans(want_model && model_on);
    $display("TEST tb_top %s: %0d passed, %0d failed", test_name, passed, failed);
    if (failed != 0) $fatal(1, "tb_top %s failed", test_name);
    $finish;
  endfunction

  // ===========================================================================
  // Per-cycle monitor and stimulus
  // ===========================================================================
  // Sampled values are read right after the edge, before any update, and the
  // next cycle's inputs are driven with nonblocking assignments.
  always @(posedge clk) begin
    if (logging && rst_n === 1'b1) begin
      if (apb.psel && apb.penable && apb.pready && apb.pwrite)
        writer.write_apb(apb.paddr, apb.pwdata, apb.pstrb);
      writer.cycle(in_valid, in_data, out_ready);
      if (out_valid && out_ready) writer.beat(out_data, out_keep, out_last, out_user);
      sink.sample(cycle, out_valid, out_ready, out_data, out_keep, out_last, out_user);
    end
    if (rst_n === 1'b0 && reset_seen) begin
      if (out_valid !== 1'b0) check(0, $sformatf("cycle %0d: m_axis_tvalid high in rst_n", cycle));
      if (apb.pready === 1'b1) check(0, $sformatf("cycle %0d: pready high in rst_n", cycle));
    end
    reset_seen = rst_n === 1'b0;
    if (rst_n === 1'b1) cycle++;

    if (stream_on && front.want_block()) begin
      in_valid <= 1'b1;
      in_data  <= front.next_block(cycle);
    end else begin
      in_valid <= 1'b0;
    end
    out_ready <= sink.next_ready(cycle);
  end

  always @(posedge clk) begin
    if (max_cycles > 0 && cycle >= max_cycles) begin
      check(0, $sformatf("watchdog: test still running after %0d cycles", max_cycles));
      finish();
    end
  end

  `include "tb_top_tests.svh"
  `include "tb_top_cov_stim.svh"

  // ===========================================================================
  // Start
  // ===========================================================================
  // Checkers stay off until the first reset has reached every flop, because
  // the registered datapath reset holds a random value before the first edge.
  initial begin
    $assertoff;
    @(posedge clk iff rst_n === 1'b0);
    repeat (2) @(posedge clk);
    $asserton;
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    if (!$value$plusargs("regs=%s", regs_path)) regs_path = "sw/dl_regs.h";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("model=%d", model_on)) model_on = 1;
    passed    = 0;
    failed    = 0;
    cycle     = 0;
    stream_on = 0;
    logging   = 0;
    rst_n     = 0;
    in_valid  = 0;
    in_data   = '0;
    out_ready = 1;

    tx        = new(seed * 16 + 1);
    fiber     = new(tx, seed * 16 + 2);
    front     = new(fiber, seed * 16 + 3);
    sink      = new(tx, front, seed * 16 + 4);
    bus       = new(apb);
    regs      = new(regs_path);
    writer    = new(outdir);
    if ($test$plusargs("frame_log")) sink.open_frame_log({outdir, "/frames.txt"});
    bus.idle();

    setup_test();
    test_named = 1;
    #1;
    if (test_matches != 1) begin
      check(0, $sformatf("one test process for the name %s (%0d found)", test_name, test_matches));
      finish();
    end
    test_started = 1;
  end
endmodule
