// =============================================================================
// dl_csr_pilot.sv : two pilot sequence banks in flops
// =============================================================================

module dl_csr_pilot
  import dl_pkg::*;
#(
    parameter int WORDS = PILOT_BITS / 32
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     we,
    input  logic                                     bank_sel,
    input  logic [$clog2(WORDS)-1:0]                 word,
    input  logic [             31:0]                 wdata,
    input  logic [              3:0]                 strb,
    output logic [              1:0][PILOT_BITS-1:0] bank
);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank <= '0;
    end else if (we) begin
      for (int b = 0; b < 2; b++) begin
        for (int w = 0; w < WORDS; w++) begin
          if ((bank_sel == b[0]) && (word == w[$clog2(WORDS)-1:0])) begin
            for (int s = 0; s < 4; s++) begin
              if (strb[s]) bank[b][32*w+8*s+:8] <= wdata[8*s+:8];
            end
          end
        end
      end
    end
  end

endmodule
