// =============================================================================
// dl_tb_apb.svh : APB4 master tasks
// =============================================================================

class dl_apb_master;
  virtual dl_tb_apb_if vif;
  int                  timeout;
  int                  errors;
  string               first_error;

  function new(virtual dl_tb_apb_if bus);
    vif         = bus;
    timeout     = 64;
    errors      = 0;
    first_error = "";
  endfunction

  function void fail(string text);
    errors++;
    if (first_error == "") first_error = text;
    if (errors <= 10) $display("APB ERROR: %s", text);
  endfunction

  // Bus idle, driven while rst_n is low
  function void idle();
    vif.psel    <= 0;
    vif.penable <= 0;
    vif.pwrite  <= 0;
    vif.paddr   <= '0;
    vif.pwdata  <= '0;
    vif.pstrb   <= '0;
    vif.pprot   <= '0;
  endfunction

  // ---------------------------------------------------------------------------
  // One transfer, setup in the next cycle
  // ---------------------------------------------------------------------------
  // Call right after a clock edge. Returns after the edge that completed it,
  // so a following transfer starts its setup in the very next cycle.
  task transfer(bit write, logic [dl_pkg::PADDR_W-1:0] addr, logic [31:0] wdata, logic [3:0] strb,
                output logic [31:0] rdata, output logic slverr);
    int waited;
    vif.psel    <= 1;
    vif.penable <= 0;
    vif.pwrite  <= write;
    vif.paddr   <= addr;
    vif.pwdata  <= write ? wdata : 32'h0;
    vif.pstrb   <= write ? strb : 4'h0;
    vif.pprot   <= 3'b000;
    @(posedge vif.clk);
    vif.penable <= 1;
    waited = 0;
    do begin
      @(posedge vif.clk);
      waited++;
    end while (vif.pready !== 1'b1 && waited < timeout);
    if (vif.pready !== 1'b1) fail($sformatf("no pready at address %h", addr));
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    vif.psel    <= 0;
    vif.penable <= 0;
  endtask

  task write(logic [dl_pkg::PADDR_W-1:0] addr, logic [31:0] data, logic [3:0] strb = 4'hf);
    logic [31:0] rdata;
    logic        slverr;
    transfer(1, addr, data, strb, rdata, slverr);
    if (slverr !== 1'b0) fail($sformatf("write %h to %h: pslverr", data, addr));
  endtask

  task read(logic [dl_pkg::PADDR_W-1:0] addr, output logic [31:0] data);
    logic slverr;
    transfer(0, addr, 32'h0, 4'h0, data, slverr);
    if (slverr !== 1'b0) fail($sformatf("read %h: pslverr", addr));
  endtask

  task write_error(logic [dl_pkg::PADDR_W-1:0] addr, logic [31:0] data, logic [3:0] strb = 4'hf);
    logic [31:0] rdata;
    logic        slverr;
    transfer(1, addr, data, strb, rdata, slverr);
    if (slverr !== 1'b1) fail($sformatf("write %h to %h: pslverr expected", data, addr));
  endtask

  task read_error(logic [dl_pkg::PADDR_W-1:0] addr);
    logic [31:0] rdata;
    logic        slverr;
    transfer(0, addr, 32'h0, 4'h0, rdata, slverr);
    if (slverr !== 1'b1) fail($sformatf("read %h: pslverr expected", addr));
  endtask

  task expect_read(logic [dl_pkg::PADDR_W-1:0] addr, logic [31:0] value,
                   logic [31:0] mask = 32'hffff_ffff, string name = "");
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) !== (value & mask))
      fail($sformatf("read %s at %h: %h, expected %h (mask %h)", name, addr, data, value, mask));
  endtask
endclass
