// =============================================================================
// dl_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module dl_ram_1r1w #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 16,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             we,
    input  logic [   AW-1:0] waddr,
    input  logic [WIDTH-1:0] wdata,
    input  logic             re,
    input  logic [   AW-1:0] raddr,
    output logic [WIDTH-1:0] rdata
);

  // ===========================================================================
  // Sizing
  // ===========================================================================
  localparam int FLOP_MAX_BITS = 4096;
  localparam int BITS = WIDTH * DEPTH;
  localparam int MACRO_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam int MACRO_W = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam int MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int PADDED_W = COLUMNS * MACRO_W;

  // A read of the address being written returns the old word in both
  // branches. dl_frame_delay reads and writes one row on every step and
  // relies on this.
  if (BITS <= FLOP_MAX_BITS) begin : g_flop

    // =========================================================================
    // Flop array
    // =========================================================================
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (we) mem[waddr] <= wdata;
    end

    always_ff @(posedge clk) begin
      if (re) rdata <= mem[raddr];
    end

  end else begin : g_macro

    // =========================================================================
    // Register file columns
    // =========================================================================
    logic [PADDED_W-1:0] wide_wdata;
    logic [PADDED_W-1:0] wide_rdata;
    logic [MACRO_AW-1:0] macro_waddr;
    logic [MACRO_AW-1:0] macro_raddr;

    assign wide_wdata  = PADDED_W'(wdata);
    assign macro_waddr = MACRO_AW'(waddr);
    assign macro_raddr = MACRO_AW'(raddr);

    if (DEPTH > 128) begin : g_too_deep
      $error("dl_ram_1r1w: no register file macro holds %0d words", DEPTH);
    end

    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      if (MACRO_DEPTH == 32) begin : g_32x46
        fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .ren_in   (re),
            .raddr_in (macro_raddr),
            .rdata_out(wide_rdata[c*MACRO_W+:MACRO_W]),
            .wclk     (clk),
            .wen_in   (we),
            .waddr_in (macro_waddr),
            .wdata_in (wide_wdata[c*MACRO_W+:MACRO_W]),
            .wmask_in ('1)
        );
      end else if (MACRO_DEPTH == 64) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .ren_in   (re),
            .raddr_in (macro_raddr),
            .rdata_out(wide_rdata[c*MACRO_W+:MACRO_W]),
            .wclk     (clk),
            .wen_in   (we),
            .waddr_in (macro_waddr),
            .wdata_in (wide_wdata[c*MACRO_W+:MACRO_W]),
            .wmask_in ('1)
        );
      end else begin : g_128x64
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (re),
            .raddr_in (macro_raddr),
            .rdata_out(wide_rdata[c*MACRO_W+:MACRO_W]),
            .wclk     (clk),
            .wen_in   (we),
            .waddr_in (macro_waddr),
            .wdata_in (wide_wdata[c*MACRO_W+:MACRO_W]),
            .wmask_in ('1)
        );
      end
    end

    // Fill bits of the last column are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PADDED_W-1:0] unused_fill;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_fill = wide_rdata;
    assign rdata       = wide_rdata[WIDTH-1:0];

  end

endmodule
