// =============================================================================
// dl_tb_apb_if.sv : APB4 signals between testbench and dl_top
// =============================================================================

interface dl_tb_apb_if (
    input logic clk
);
  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic [dl_pkg::PADDR_W-1:0] paddr;
  logic [               31:0] pwdata;
  logic [                3:0] pstrb;
  logic [                2:0] pprot;
  logic [               31:0] prdata;
  logic                       pready;
  logic                       pslverr;
endinterface
