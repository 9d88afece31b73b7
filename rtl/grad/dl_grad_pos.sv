// =============================================================================
// dl_grad_pos.sv : gradient positions of the error block
// =============================================================================

module dl_grad_pos
  import dl_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               step,
    input  seq_t               seq,
    input  logic [SYMBOLS-1:0] lane_base,
    output logic [SYMBOLS-1:0] lane_used
);

  localparam int LANE_BITS = $clog2(SYMBOLS);
  localparam seq_t POS_MUL = SEQ_W'(40503);

  // Offset from the block number. Only the top bits of the product and the
  // upper half of the doubled mask are used.
  /* verilator lint_off UNUSEDSIGNAL */
  seq_t                 pos_hash;
  logic [2*SYMBOLS-1:0] lane_pair;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LANE_BITS-1:0] pos_offset;

  assign pos_hash   = seq * POS_MUL;
  assign pos_offset = pos_hash[SEQ_W-1-:LANE_BITS];
  assign lane_pair  = {lane_base, lane_base} << pos_offset;

  // Lane k of the base set moves to lane (k + offset) mod S
  always_ff @(posedge clk) begin
    if (!rst_n) lane_used <= '0;
    else if (step) lane_used <= lane_pair[2*SYMBOLS-1-:SYMBOLS];
  end

endmodule
