// =============================================================================
// tb_itp_replay.sv : drives dl_interp from the model's unit vector format
// =============================================================================

`timescale 1ns / 1ps

module tb_itp_replay;
  import dl_pkg::*;

  logic clk = 0;
  logic rst_n;
  always #1.389 clk = ~clk;

  logic smp_step, sym_step, rel_next;

  dl_smp_if smp_if ();
  dl_nco_if nco_if ();
  dl_itp_if itp_if ();
  dl_form_if form_if ();
  dl_blk_if blk_if ();
  dl_shift_if shift_frame ();
  dl_shift_if shift_eq ();
  dl_cfg_if cfg_if ();
  dl_stat_if stat_if ();

  assign smp_if.step  = smp_step;
  assign nco_if.step  = smp_step;
  assign itp_if.step  = smp_step;
  assign form_if.step = smp_step;
  assign blk_if.step  = sym_step;

  dl_interp u_interp (
      .clk(clk),
      .rst_n(rst_n),
      .in(smp_if.dst),
      .nco(nco_if.dst),
      .itp(itp_if.src),
      .out(blk_if.src),
      .rel_next(rel_next),
      .shift_frame(shift_frame.gbx),
      .shift_eq(shift_eq.gbx),
      .form(form_if.gbx),
      .cfg_if(cfg_if.unit),
      .stat(stat_if.interp)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) sym_step <= 1'b0;
    else sym_step <= rel_next;
  end

  initial begin
    string dir, line, kind;
    int fd, fo, code, c;
    int port, direction;
    logic [SEQ_W-1:0] target;
    logic [1:0] drop_req;
    logic [$bits(smp_blk_t)-1:0] data;
    logic mark, on_time;
    logic [GAIN_W-1:0] gain;
    logic [CNT_W-1:0] count;
    logic [ITP_LANES*BASE_W-1:0] base;
    logic [ITP_LANES*MU_W-1:0] mu;
    logic [LOCK_W-1:0] lock;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    fd = $fopen({dir, "/itp_in.txt"}, "r");
    fo = $fopen({dir, "/itp_rtl.txt"}, "w");
    cfg_if.cfg = '0;
    cfg_if.pend = 0;
    cfg_if.smp_pend = 0;
    cfg_if.target = '0;
    shift_frame.req = 0;
    shift_frame.target = '0;
    shift_frame.dir = SHIFT_NONE;
    shift_eq.req = 0;
    shift_eq.target = '0;
    shift_eq.dir = SHIFT_NONE;
    smp_step = 0;
    smp_if.data = '0;
    smp_if.cfg_mark = 0;
    smp_if.agc_gain = '0;
    nco_if.count = '0;
    nco_if.on_time = 1;
    nco_if.base = '0;
    nco_if.mu = '0;
    nco_if.lock = '0;
    rst_n = 0;
    repeat (4) @(posedge clk);
    #0.1 rst_n = 1;
    c = 0;
    drop_req = '0;
    while ($fgets(
        line, fd
    )) begin
      code = $sscanf(line, "%s", kind);
      if (kind == "R") begin
        code = $sscanf(line, "R %d %h %d", port, target, direction);
        if (port == 0) begin
          shift_frame.req = 1;
          shift_frame.target = target;
          shift_frame.dir = shift_e'(direction);
        end else begin
          shift_eq.req = 1;
          shift_eq.target = target;
          shift_eq.dir = shift_e'(direction);
        end
        continue;
      end else if (kind == "S") begin
        code = $sscanf(line, "S %h %h %h %d %d %h %h %h", data, mark, gain, count, on_time, base,
                       mu, lock);
        smp_step = 1;
        smp_if.data = data;
        smp_if.cfg_mark = mark;
        smp_if.agc_gain = gain;
        nco_if.count = count;
        nco_if.on_time = on_time;
        nco_if.base = base;
        nco_if.mu = mu;
        nco_if.lock = lock;
      end else if (kind == "G") smp_step = 0;
      else continue;
      @(posedge clk);
      #0.1;
      if (sym_step) $fwrite(fo, "B %h %h\n", blk_if.sb, blk_if.data);

      // A requester drops req in the cycle after the answer
      if (drop_req[0]) shift_frame.req = 0;
      if (drop_req[1]) shift_eq.req = 0;
      drop_req[0] = shift_frame.req && (shift_frame.done || shift_frame.reject);
      drop_req[1] = shift_eq.req && (shift_eq.done || shift_eq.reject);
      c++;
    end
    $fclose(fo);
    $finish;
  end
endmodule
