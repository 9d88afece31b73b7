// =============================================================================
// dl_ram_1p.sv : one-port RAM wrapper
// =============================================================================

module dl_ram_1p #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 16,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [   AW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  // ===========================================================================
  // Sizing
  // ===========================================================================
  localparam int FLOP_MAX_BITS = 4096;
  localparam int BITS = WIDTH * DEPTH;
  localparam int MACRO_DEPTH =
      (DEPTH <= 64) ? 64 : (DEPTH <= 128) ? 128 : (DEPTH <= 256) ? 256 : 2048;
  localparam int MACRO_W =
      (MACRO_DEPTH == 64) ? 256 : (MACRO_DEPTH == 128) ? 64 : (MACRO_DEPTH == 256) ? 32 : 39;
  localparam int MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int PADDED_W = COLUMNS * MACRO_W;

  // A write leaves rdata unchanged in both branches
  if (BITS <= FLOP_MAX_BITS) begin : g_flop

    // =========================================================================
    // Flop array
    // =========================================================================
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) mem[addr] <= wdata;
        else rdata <= mem[addr];
      end
    end

  end else begin : g_macro

    // =========================================================================
    // RAM columns
    // =========================================================================
    logic [PADDED_W-1:0] wide_wdata;
    logic [PADDED_W-1:0] wide_rdata;
    logic [MACRO_AW-1:0] macro_addr;

    assign wide_wdata = PADDED_W'(wdata);
    assign macro_addr = MACRO_AW'(addr);

    if (DEPTH > 2048) begin : g_too_deep
      $error("dl_ram_1p: no RAM macro holds %0d words", DEPTH);
    end

    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      if (MACRO_DEPTH == 64) begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wide_wdata[c*MACRO_W+:MACRO_W]),
            .rd_out (wide_rdata[c*MACRO_W+:MACRO_W])
        );
      end else if (MACRO_DEPTH == 128) begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wide_wdata[c*MACRO_W+:MACRO_W]),
            .rd_out (wide_rdata[c*MACRO_W+:MACRO_W])
        );
      end else if (MACRO_DEPTH == 256) begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wide_wdata[c*MACRO_W+:MACRO_W]),
            .rd_out (wide_rdata[c*MACRO_W+:MACRO_W])
        );
      end else begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wide_wdata[c*MACRO_W+:MACRO_W]),
            .rd_out (wide_rdata[c*MACRO_W+:MACRO_W])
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
