// =============================================================================
// tb_demap_reset.sv : dl_demap packer state after a datapath reset
// =============================================================================

`timescale 1ns / 1ps

module tb_demap_reset;
  import dl_pkg::*;

  localparam int S = SYMBOLS;
  localparam int GAP_W = $clog2(S + 1);
  localparam int BEAT_W = S * SLOT_W;

  logic clk = 1'b0;

  always #1 clk = ~clk;

  // ===========================================================================
  // Packer under test
  // ===========================================================================
  logic                           rst_n;
  logic                           step;
  logic [      S-1:0][SLOT_W-1:0] pair;
  logic [      S-1:0]             data;
  logic [      S-1:0][ GAP_W-1:0] gap;
  logic                           usable;
  logic                           sf_start;
  logic                           offer_valid;
  logic [ BEAT_W-1:0]             offer_data;
  logic [      S-1:0]             offer_keep;
  logic                           offer_last;
  logic [TUSER_W-1:0]             offer_user;

  dl_demap_pack u_pack (
      .clk        (clk),
      .rst_n      (rst_n),
      .step       (step),
      .pair       (pair),
      .data       (data),
      .gap        (gap),
      .usable     (usable),
      .sf_start   (sf_start),
      .offer_valid(offer_valid),
      .offer_data (offer_data),
      .offer_keep (offer_keep),
      .offer_last (offer_last),
      .offer_user (offer_user)
  );

  // ===========================================================================
  // Beats offered after the reset
  // ===========================================================================
  bit           watching = 1'b0;
  int           beats = 0;
  logic [S-1:0] first_keep;
  logic         first_last;

  always @(posedge clk) begin
    if (watching && offer_valid) begin
      if (beats == 0) begin
        first_keep = offer_keep;
        first_last = offer_last;
      end
      beats++;
    end
  end

  // One step with the first count lanes of the block holding data
  task automatic block(input bit use_it, input bit start, input int count);
    @(negedge clk);
    step     = 1'b1;
    usable   = use_it;
    sf_start = start;
    for (int l = 0; l < S; l++) begin
      data[l] = (l < count);
      gap[l]  = GAP_W'((l < count) ? 0 : l - count + 1);
      pair[l] = SLOT_W'(l + 1);
    end
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================
  initial begin
    int failed;
    failed   = 0;
    rst_n    = 1'b0;
    step     = 1'b0;
    usable   = 1'b0;
    sf_start = 1'b0;
    data     = '0;
    gap      = '0;
    pair     = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Open superframe with one pair per block in the rotation stages
    block(1'b1, 1'b1, 0);
    for (int k = 0; k < 8; k++) block(1'b1, 1'b0, 1);

    // Datapath reset without steps, as when the gearbox is held as well
    @(negedge clk);
    step  = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n    = 1'b1;
    watching = 1'b1;

    // Void blocks, then a superframe aborted before it holds any pair
    for (int k = 0; k < 8; k++) block(1'b0, 1'b0, 0);
    block(1'b1, 1'b1, 0);
    block(1'b0, 1'b0, 0);
    for (int k = 0; k < 8; k++) block(1'b0, 1'b0, 0);
    @(negedge clk);
    step = 1'b0;
    repeat (4) @(negedge clk);

    if (beats != 1) begin
      failed++;
      $display("FAIL: %0d beats after the reset, expected the one abort beat", beats);
    end else begin
      if (first_keep != '0) begin
        failed++;
        $display("FAIL: abort beat of an empty superframe has tkeep %b, expected 0", first_keep);
      end
      if (!first_last) begin
        failed++;
        $display("FAIL: abort beat without tlast");
      end
    end
    $display("TEST tb_demap_reset: %0d failed", failed);
    if (failed != 0) $fatal(1, "tb_demap_reset failed");
    $finish;
  end

endmodule
