// =============================================================================
// tb_replay.sv : replays a model input file into dl_top
// =============================================================================

`timescale 1ns / 1ps

module tb_replay;
  import dl_pkg::*;

  logic                      clk = 0;
  logic                      rst_n;
  logic                      s_valid;
  logic [     IN_DATA_W-1:0] s_data;
  logic                      m_valid;
  logic                      m_ready;
  logic [SYMBOLS*SLOT_W-1:0] m_data;
  logic [       SYMBOLS-1:0] m_keep;
  logic                      m_last;
  logic [       TUSER_W-1:0] m_user;
  logic psel, penable, pwrite;
  logic [PADDR_W-1:0] paddr;
  logic [31:0] pwdata, prdata;
  logic [3:0] pstrb;
  logic pready, pslverr, irq;

  always #1.389 clk = ~clk;

  dl_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_valid),
      .s_axis_tdata(s_data),
      .m_axis_tvalid(m_valid),
      .m_axis_tready(m_ready),
      .m_axis_tdata(m_data),
      .m_axis_tkeep(m_keep),
      .m_axis_tlast(m_last),
      .m_axis_tuser(m_user),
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
      .irq(irq)
  );

  // Per-cycle stimulus, read ahead so a write's setup phase can lead it
  bit                   valid_q [$];
  logic [IN_DATA_W-1:0] data_q  [$];
  int                   ready_q [$];
  int                   wr_cycle[$];
  logic [  PADDR_W-1:0] wr_addr [$];
  logic [         31:0] wr_data [$];
  logic [          3:0] wr_strb [$];

  bit                   snap;

  task automatic apb_read(input logic [PADDR_W-1:0] addr, output logic [31:0] data);
    psel = 1;
    penable = 0;
    pwrite = 0;
    paddr = addr;
    @(posedge clk);
    #0.1;
    penable = 1;
    do @(posedge clk); while (!pready);
    data = prdata;
    #0.1 psel = 0;
    penable = 0;
  endtask

  initial begin
    string dir, line, kind;
    int fd, fo, fc, cycles, code, errors;
    logic [IN_DATA_W-1:0] word;
    logic [31:0] a, d, s;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    fd = $fopen({dir, "/input.txt"}, "r");
    cycles = 0;
    while ($fgets(
        line, fd
    )) begin
      code = $sscanf(line, "%s", kind);
      if (kind == "W") begin
        code = $sscanf(line, "W %h %h %h", a, d, s);
        if (a == 32'h200 && d[0]) snap = 1;
        wr_cycle.push_back(cycles);
        wr_addr.push_back(a[PADDR_W-1:0]);
        wr_data.push_back(d);
        wr_strb.push_back(s[3:0]);
      end else if (kind == "I") begin
        code = $sscanf(line, "I %h", word);
        valid_q.push_back(1);
        data_q.push_back(word);
        ready_q.push_back(-1);
        cycles++;
      end else if (kind == "G") begin
        valid_q.push_back(0);
        data_q.push_back('0);
        ready_q.push_back(-1);
        cycles++;
      end else if (kind == "T") begin
        code = $sscanf(line, "T %d", a);
        ready_q[cycles-1] = a;
      end
    end
    $fclose(fd);

    fo = $fopen({dir, "/beats.txt"}, "w");
    fc = $fopen({dir, "/beat_cycles.txt"}, "w");
    rst_n = 0;
    s_valid = 0;
    s_data = '0;
    m_ready = 1;
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    repeat (4) @(posedge clk);
    #0.1 rst_n = 1;
    errors = 0;
    for (int c = 0; c < cycles + 600; c++) begin
      // Drive cycle c just after the edge that starts it
      s_valid = c < cycles ? valid_q[c] : 1'b0;
      s_data  = c < cycles ? data_q[c] : '0;
      if (c < cycles && ready_q[c] >= 0) m_ready = ready_q[c][0];
      psel = 0;
      penable = 0;
      if (wr_cycle.size() > 0 && wr_cycle[0] == c + 1) begin
        psel   = 1;
        pwrite = 1;
        paddr  = wr_addr[0];
        pwdata = wr_data[0];
        pstrb  = wr_strb[0];
      end else if (wr_cycle.size() > 0 && wr_cycle[0] == c) begin
        psel = 1;
        penable = 1;
        pwrite = 1;
        paddr = wr_addr[0];
        pwdata = wr_data[0];
        pstrb = wr_strb[0];
        void'(wr_cycle.pop_front());
        void'(wr_addr.pop_front());
        void'(wr_data.pop_front());
        void'(wr_strb.pop_front());
      end
      @(posedge clk);
      if (psel && penable && !pready) errors++;
      if (m_valid && m_ready) begin
        $fwrite(fo, "%h %h %0d %h\n", m_data, m_keep, m_last, m_user);
        $fwrite(fc, "%0d\n", c);
      end
      #0.1;
    end
    $fclose(fo);
    $fclose(fc);

    // Read the last snapshot back over APB
    begin
      logic [31:0] rdata;
      int fs;
      taps_t taps;
      logic [15:0] snap_seq;
      fs = $fopen({dir, "/snapshots.txt"}, "w");
      apb_read(12'h210, rdata);
      snap_seq = rdata[15:0];
      for (int k = 0; k < 4 * MAX_TAPS; k++) begin
        apb_read(12'h400 + 12'(4 * k), rdata);
        taps[k/(2*MAX_TAPS)][(k/MAX_TAPS)%2][k%MAX_TAPS] = {rdata[25:16], rdata[9:0]};
      end
      if (snap) $fwrite(fs, "%h %h\n", snap_seq, taps);
      $fclose(fs);
    end
    $display("replay done, %0d cycles, %0d apb wait states", cycles, errors);
    $finish;
  end
endmodule
