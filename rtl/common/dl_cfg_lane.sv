// =============================================================================
// dl_cfg_lane.sv : per-lane setting at a superframe start
// =============================================================================

module dl_cfg_lane
  import dl_pkg::*;
#(
    parameter int WIDTH = 2
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              step,
    input  seq_t                                              seq,
           dl_cfg_if.unit                                     cfg_if,
           dl_sfs_if.unit                                     sfs,
    input  logic          [WIDTH-1:0]                         active_value,
    input  logic          [WIDTH-1:0]                         commit_value,
    output logic          [      1:0][SYMBOLS-1:0][WIDTH-1:0] value
);

  // ===========================================================================
  // First block of the new setting per output
  // ===========================================================================
  // The target and the start are quasi-static, so the block subtraction is
  // registered to keep a single compare in front of the lane registers.
  seq_t                      target_q;
  seq_t [1:0]                first_q;
  logic [1:0][SF_LANE_W-1:0] lane_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      target_q <= '0;
      first_q  <= '0;
      lane_q   <= '0;
    end else begin
      target_q <= cfg_if.target;
      for (int o = 0; o < 2; o++) begin
        first_q[o] <= cfg_if.target - seq_t'(sfs.start[o].back);
        lane_q[o]  <= sfs.start[o].lane;
      end
    end
  end

  // ===========================================================================
  // Lane select
  // ===========================================================================
  // The target block itself takes the committed set in every lane, because
  // the active set changes in the same step. Later blocks use the active set.
  logic                    at_target;
  logic                    before_target;
  logic [1:0]              at_first;
  logic [1:0]              after_first;
  logic [1:0][SYMBOLS-1:0] take;

  always_comb begin
    at_target     = seq == target_q;
    before_target = !seq_ge(seq, target_q);
    for (int o = 0; o < 2; o++) begin
      at_first[o]    = seq == first_q[o];
      after_first[o] = seq_ge(seq, first_q[o]) && !at_first[o];
      for (int l = 0; l < SYMBOLS; l++) begin
        take[o][l] = cfg_if.pend && (at_target || (before_target &&
            (after_first[o] || (at_first[o] && (SF_LANE_W'(l) >= lane_q[o])))));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      value <= {(2 * SYMBOLS) {commit_value}};
    end else if (step) begin
      for (int o = 0; o < 2; o++) begin
        for (int l = 0; l < SYMBOLS; l++) value[o][l] <= take[o][l] ? commit_value : active_value;
      end
    end
  end

endmodule
