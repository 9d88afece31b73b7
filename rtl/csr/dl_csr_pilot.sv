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

  // Each bank has its own gate, opened by a write to that bank
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic                  bank_en;
    logic                  bank_clk;
    logic [PILOT_BITS-1:0] bits;

    assign bank_en = we && (bank_sel == b[0]);

    dl_clkgate u_bank_gate (
        .clk    (clk),
        .en     (bank_en || !rst_n),
        .test_en(1'b0),
        .gclk   (bank_clk)
    );

    // The gated build leaves the enable to the gate
    always_ff @(posedge bank_clk) begin
      if (!rst_n) begin
        bits <= '0;
      end else if (bank_en || CLOCK_GATING) begin
        for (int w = 0; w < WORDS; w++) begin
          if (word == w[$clog2(WORDS)-1:0]) begin
            for (int s = 0; s < 4; s++) begin
              if (strb[s]) bits[32*w+8*s+:8] <= wdata[8*s+:8];
            end
          end
        end
      end
    end

    assign bank[b] = bits;
  end

endmodule
