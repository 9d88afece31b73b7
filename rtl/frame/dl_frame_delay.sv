// =============================================================================
// dl_frame_delay.sv : step-enabled block delay line
// =============================================================================

module dl_frame_delay #(
    parameter  int WIDTH     = 32,
    parameter  int LENGTH    = 4,
    localparam int LINE_MAX  = 8,
    localparam int MEM_MAX   = 4096,
    localparam int ROWS      = (LENGTH > 2) ? LENGTH - 1 : 2,
    localparam int ROW_AW    = $clog2(ROWS),
    localparam int SLICE_MAX = (MEM_MAX / ROWS > 0) ? MEM_MAX / ROWS : 1,
    localparam int SLICES    = (WIDTH + SLICE_MAX - 1) / SLICE_MAX,
    localparam int SLICE_W   = (WIDTH + SLICES - 1) / SLICES,
    localparam int PADDED_W  = SLICES * SLICE_W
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

    always_ff @(posedge clk) begin
      if (step) begin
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
    // Circular buffer in RAM slices
    // =========================================================================
    // Every step writes and reads the same row. The registered read returns
    // the row written ROWS steps earlier, so the delay is ROWS + 1 steps.
    logic [  ROW_AW-1:0] row;
    logic [PADDED_W-1:0] wide_din;
    logic [PADDED_W-1:0] wide_dout;

    always_ff @(posedge clk) begin
      if (!rst_n) row <= '0;
      else if (step) row <= (int'(row) == ROWS - 1) ? '0 : row + 1'b1;
    end

    assign wide_din = PADDED_W'(din);

    for (genvar s = 0; s < SLICES; s++) begin : g_slice
      dl_ram_1r1w #(
          .WIDTH(SLICE_W),
          .DEPTH(ROWS)
      ) u_ram (
          .clk  (clk),
          .we   (step),
          .waddr(row),
          .wdata(wide_din[s*SLICE_W+:SLICE_W]),
          .re   (step),
          .raddr(row),
          .rdata(wide_dout[s*SLICE_W+:SLICE_W])
      );
    end

    // The slices round the width up, and the fill bits are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PADDED_W-1:0] unused_fill;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_fill = wide_dout;
    assign dout        = wide_dout[WIDTH-1:0];

  end

endmodule
