// =============================================================================
// m10_gate.sv : centroid persistence count, gate side of mutant M10
// =============================================================================

module m10_persist (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       step,
    input  logic       counted,
    input  logic       behind,
    input  logic [7:0] persist_min,
    input  logic       req,
    output logic       fire,
    output logic [7:0] count_out
);

  logic [7:0] count;
  logic [7:0] count_next;
  logic       last_behind;
  // The harness starts from power-up, so booted forces the first reset
  logic       booted = 1'b0;
  logic       rst_int;

  assign rst_int = rst_n && booted;

  always_ff @(posedge clk) booted <= 1'b1;

  always_comb begin
    if (!counted) count_next = 8'd0;
    else if (count != 8'd0 && last_behind == behind)
      count_next = (count == 8'hff) ? count : count + 8'd1;
    else count_next = 8'd1;
  end

  assign fire = booted && step && counted && (count_next >= persist_min) && !req;
  assign count_out = booted ? count : 8'd0;

  always_ff @(posedge clk) begin
    if (!rst_int) begin
      count       <= '0;
      last_behind <= 1'b1;
    end else if (step) begin
      count <= fire ? 8'd0 : count_next;
      if (counted) last_behind <= behind;
    end
  end

endmodule
