// =============================================================================
// tb_csr_replay.sv : commit and target logic of dl_csr under a fixed script
// =============================================================================

`timescale 1ns / 1ps

module tb_csr_replay;
  import dl_pkg::*;

  logic clk = 0;
  logic rst_n;
  always #1.389 clk = ~clk;

  logic psel, penable, pwrite, pready, pslverr, dp_reset;
  logic [PADDR_W-1:0] paddr;
  logic [31:0] pwdata, prdata;
  logic [3:0] pstrb;

  dl_cfg_if cfg_if ();
  dl_tap_if tap_if ();
  dl_pilot_if pilot_if ();
  dl_form_if form_if ();
  dl_stat_if stat_if ();
  dl_mon_if regs_if ();

  dl_csr dut (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(3'b0),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .cfg_if(cfg_if.csr),
      .tap(tap_if.csr),
      .pilot(pilot_if.csr),
      .form(form_if.csr),
      .stat(stat_if.mon),
      .regs(regs_if.csr),
      .dp_reset(dp_reset)
  );

  // One script line per cycle: W <addr> <data> marks a write whose access
  // phase ends in that cycle, then C <rel> <rel_valid> <sf_valid> <sf_seq>
  // <demap_step> <demap_seq> <form_step> <start_seq> <start_cnt>.
  initial begin
    string dir, line, kind;
    int fd, fo, code, cyc;
    logic [31:0] v[10];
    logic [31:0] wa[$], wd[$];
    int wc[$];
    string lines[$];
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    fd  = $fopen({dir, "/csr_in.txt"}, "r");
    fo  = $fopen({dir, "/csr_rtl.txt"}, "w");
    cyc = 0;
    while ($fgets(
        line, fd
    )) begin
      code = $sscanf(line, "%s", kind);
      if (kind == "W") begin
        code = $sscanf(line, "W %h %h", v[0], v[1]);
        wc.push_back(cyc);
        wa.push_back(v[0]);
        wd.push_back(v[1]);
      end else if (kind == "C") begin
        lines.push_back(line);
        cyc++;
      end
    end
    stat_if.agc_gain = '0;
    stat_if.agc_settled = 0;
    stat_if.iq_gain_est = '0;
    stat_if.iq_phase_est = '0;
    stat_if.ted_clamp = 0;
    stat_if.ted_lock = '0;
    stat_if.eb_slip = 0;
    stat_if.eb_slip_syms = '0;
    stat_if.shift_done = 0;
    stat_if.cent_shift = 0;
    stat_if.sing_event = 0;
    stat_if.foe_clamp = 0;
    stat_if.foe_freq = '0;
    stat_if.frame_lock = 0;
    stat_if.frame_hdr_seen = 0;
    stat_if.frame_hdr_miss = 0;
    stat_if.frame_loss = 0;
    stat_if.frame_swap = 0;
    stat_if.frame_rot = '0;
    stat_if.frame_offset = '0;
    stat_if.frame_cslip = 0;
    stat_if.fifo_drop = 0;
    regs_if.state = ACQ_AGC;
    regs_if.status = '0;
    regs_if.nv = '0;
    regs_if.nv_valid = 0;
    regs_if.sig = '0;
    regs_if.noise = '0;
    regs_if.est_count = '0;
    regs_if.count = '0;
    tap_if.snap_done = 0;
    tap_if.snap_seq = '0;
    tap_if.snap_taps = '0;
    tap_if.load_done = 0;
    pilot_if.foe_bank = 0;
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    rst_n = 0;
    repeat (4) @(posedge clk);
    #0.1 rst_n = 1;
    for (int c = 0; c < lines.size(); c++) begin
      code = $sscanf(
          lines[c],
          "C %h %h %h %h %h %h %h %h %h",
          v[0],
          v[1],
          v[2],
          v[3],
          v[4],
          v[5],
          v[6],
          v[7],
          v[8]
      );
      form_if.rel_seq = v[0];
      form_if.rel_valid = v[1];
      stat_if.sf_valid = v[2];
      stat_if.sf_seq = v[3];
      stat_if.demap_step = v[4];
      stat_if.demap_seq = v[5];
      form_if.step = v[6];
      form_if.start_seq = v[7];
      form_if.start_cnt = v[8];
      psel = 0;
      penable = 0;
      if (wc.size() > 0 && wc[0] == c + 1) begin
        psel   = 1;
        pwrite = 1;
        paddr  = wa[0];
        pwdata = wd[0];
        pstrb  = 4'hf;
      end else if (wc.size() > 0 && wc[0] == c) begin
        psel = 1;
        penable = 1;
        pwrite = 1;
        paddr = wa[0];
        pwdata = wd[0];
        pstrb = 4'hf;
        void'(wc.pop_front());
        void'(wa.pop_front());
        void'(wd.pop_front());
      end
      @(posedge clk);
      if (psel && penable) $fwrite(fo, "E %0d %0d\n", c, pslverr);
      #0.1;
      $fwrite(fo, "S %0d %0d %0d %h %0d\n", c, cfg_if.pend, cfg_if.smp_pend, cfg_if.target,
              cfg_if.cfg.num_taps);
    end
    $fclose(fo);
    $finish;
  end
endmodule
