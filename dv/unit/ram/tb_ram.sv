// =============================================================================
// tb_ram.sv : RAM wrapper unit testbench
// =============================================================================

module tb_ram;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int CASES = 10;
  localparam int CYCLES = 20000;

  // Sizes on both sides of the 4,096-bit flop limit and one per macro
  localparam int WIDTHS[CASES] = '{124, 249, 200, 576, 40, 16, 72, 40, 20, 8};
  localparam int DEPTHS[CASES] = '{32, 16, 32, 64, 128, 64, 64, 128, 256, 1024};
  localparam bit ONE_PORT[CASES] = '{0, 0, 0, 0, 0, 1, 1, 1, 1, 1};

  logic clk = 1'b0;
  logic run = 1'b0;
  int checked[CASES];
  int failed[CASES];

  always #1 clk = ~clk;

  // ===========================================================================
  // Wrappers under test
  // ===========================================================================
  for (genvar i = 0; i < CASES; i++) begin : g_case
    tb_ram_port #(
        .WIDTH   (WIDTHS[i]),
        .DEPTH   (DEPTHS[i]),
        .ONE_PORT(ONE_PORT[i]),
        .SEED    (i + 1)
    ) u_port (
        .clk    (clk),
        .run    (run),
        .checked(checked[i]),
        .failed (failed[i])
    );
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    int total_failed;

    repeat (4) @(posedge clk);
    run = 1'b1;
    repeat (CYCLES) @(posedge clk);
    run = 1'b0;
    repeat (4) @(posedge clk);

    total_failed = 0;
    for (int i = 0; i < CASES; i++) begin
      $display("ram %0dx%0d %s: %0d reads checked, %0d failed", DEPTHS[i], WIDTHS[i],
               ONE_PORT[i] ? "1p" : "1r1w", checked[i], failed[i]);
      if (checked[i] < CYCLES / 8) begin
        $display("FAIL ram %0dx%0d: too few reads checked", DEPTHS[i], WIDTHS[i]);
        total_failed++;
      end
      total_failed += failed[i];
    end
    if (total_failed != 0) $fatal(1, "tb_ram failed");
    $display("PASS tb_ram");
    $finish;
  end

endmodule
