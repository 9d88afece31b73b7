// =============================================================================
// fakeram7_2048x39.sv : simulation model of the ASAP7 2048x39 one-port RAM
// =============================================================================

module fakeram7_2048x39 #(
    localparam int WORDS = 2048,
    localparam int WIDTH = 39,
    localparam int AW    = 11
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
