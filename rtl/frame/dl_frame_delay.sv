// =============================================================================
// dl_frame_delay.sv : step-enabled block delay line
// =============================================================================

module dl_frame_delay #(
    parameter  int WIDTH    = 32,
    parameter  int LENGTH   = 4,
    localparam int LINE_MAX = 8,
    localparam int ROWS     = (LENGTH > 2) ? LENGTH - 1 : 2,
    localparam int ROW_AW   = $clog2(ROWS)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             step,
    input  logic [WIDTH-1:0] din,
    output logic [WIDTH-1:0] dout
);

  if (LENGTH <= LINE_MAX) begin : g_line

    // =========================================================================
    // Register chain
    // =========================================================================
    logic [LENGTH-1:0][WIDTH-1:0] line;
    logic                         line_clk;

    dl_clkgate u_line_gate (
        .clk    (clk),
        .en     (step),
        .test_en(1'b0),
        .gclk   (line_clk)
    );

    // The gated build leaves the enable to the gate
    always_ff @(posedge line_clk) begin
      if (step || dl_pkg::CLOCK_GATING) begin
        line[0] <= din;
        for (int i = 1; i < LENGTH; i++) line[i] <= line[i-1];
      end
    end

    assign dout = line[LENGTH-1];

    // The chain holds block data only and needs no reset
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_rst_n;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_rst_n = rst_n;

  end else begin : g_ram

    // =========================================================================
    // Circular buffer
    // =========================================================================
    // Every step writes and reads the same row. The registered read returns
    // the row written ROWS steps earlier, so the delay is ROWS + 1 steps.
    logic [ROW_AW-1:0] row;

    always_ff @(posedge clk) begin
      if (!rst_n) row <= '0;
      else if (step) row <= (int'(row) == ROWS - 1) ? '0 : row + 1'b1;
    end

    dl_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(ROWS)
    ) u_ram (
        .clk  (clk),
        .we   (step),
        .waddr(row),
        .wdata(din),
        .re   (step),
        .raddr(row),
        .rdata(dout)
    );

  end

endmodule
