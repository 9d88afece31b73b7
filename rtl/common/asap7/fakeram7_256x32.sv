// =============================================================================
// fakeram7_256x32.sv : simulation model of the ASAP7 256x32 one-port RAM
// =============================================================================

module fakeram7_256x32 #(
    localparam int WORDS = 256,
    localparam int WIDTH = 32,
    localparam int AW    = 8
) (
    input  logic             clk,
    input  logic             ce_in,
    input  logic             we_in,
    input  logic [   AW-1:0] addr_in,
    input  logic [WIDTH-1:0] wd_in,
    output logic [WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[WORDS];

  // A write leaves the read register unchanged
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      else rd_out <= mem[addr_in];
    end
  end

endmodule
