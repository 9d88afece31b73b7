// =============================================================================
// fakeregfile_128x64.sv : simulation model of the ASAP7 128x64 register file
// =============================================================================

module fakeregfile_128x64 #(
    localparam int WORDS = 128,
    localparam int WIDTH = 64,
    localparam int AW    = 7
) (
    input  logic             rclk,
    input  logic             ren_in,
    input  logic [   AW-1:0] raddr_in,
    output logic [WIDTH-1:0] rdata_out,
    input  logic             wclk,
    input  logic             wen_in,
    input  logic [   AW-1:0] waddr_in,
    input  logic [WIDTH-1:0] wdata_in,
    input  logic [WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem[WORDS];

  // Write under mask
  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
  end

  // Registered read, old data on a shared address
  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule
