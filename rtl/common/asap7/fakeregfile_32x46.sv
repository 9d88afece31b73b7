// =============================================================================
// fakeregfile_32x46.sv : simulation model of the ASAP7 32x46 register file
// =============================================================================

module fakeregfile_32x46 #(
    localparam int WORDS = 32,
    localparam int WIDTH = 46,
    localparam int AW    = 5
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
