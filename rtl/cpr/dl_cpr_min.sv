// =============================================================================
// dl_cpr_min.sv : pipelined minimum search over the test phases
// =============================================================================

module dl_cpr_min
  import dl_pkg::*;
#(
    parameter  int COUNT   = 32,
    parameter  int VALUE_W = 17,
    localparam int INDEX_W = $clog2(COUNT)
) (
    input  logic                                              clk,
    input  logic                                              step,
    input  logic [1:0][SYMBOLS-1:0][  COUNT-1:0][VALUE_W-1:0] value,
    output logic [1:0][SYMBOLS-1:0][INDEX_W-1:0]              index
);

  // Two tree levels per stage
  localparam int LEVELS = INDEX_W;
  localparam int STAGES = (LEVELS + 1) / 2;

  typedef struct packed {
    logic [VALUE_W-1:0] value;
    logic [INDEX_W-1:0] index;
  } entry_t;

  typedef entry_t [COUNT-1:0] row_t;

  // One level halves the row. The upper entry wins only when it is strictly
  // smaller, so ties keep the lowest index.
  function automatic row_t reduce_level(input row_t row, input int level);
    row_t result;
    result = row;
    for (int i = 0; i < (COUNT >> (level + 1)); i++) begin
      if (row[2*i+1].value < row[2*i].value) result[i] = row[2*i+1];
      else result[i] = row[2*i];
    end
    return result;
  endfunction

  row_t row_in[2][SYMBOLS];

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int n = 0; n < SYMBOLS; n++) begin
        for (int i = 0; i < COUNT; i++) begin
          row_in[p][n][i].value = value[p][n][i];
          row_in[p][n][i].index = INDEX_W'(i);
        end
      end
    end
  end

  // The pipeline registers load on the step, so their clock is gated
  logic step_clk;

  dl_clkgate u_step_gate (
      .clk    (clk),
      .en     (step),
      .test_en(1'b0),
      .gclk   (step_clk)
  );

  // One register array per stage, because Yosys took the array of all
  // stages for a memory and stopped on it in memory mapping.
  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    row_t row_q[2][SYMBOLS];
    row_t row_d[2][SYMBOLS];

    if (s == 0) begin : g_first
      assign row_d = row_in;
    end else begin : g_next
      assign row_d = g_stage[s-1].row_q;
    end

    // The gated build leaves the enable to the gate
    always_ff @(posedge step_clk) begin
      if (step || CLOCK_GATING) begin
        for (int p = 0; p < 2; p++) begin
          for (int n = 0; n < SYMBOLS; n++) begin
            row_t next;
            next = reduce_level(row_d[p][n], 2 * s);
            if (2 * s + 1 < LEVELS) next = reduce_level(next, 2 * s + 1);
            row_q[p][n] <= next;
          end
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int n = 0; n < SYMBOLS; n++) index[p][n] = g_stage[STAGES-1].row_q[p][n][0].index;
    end
  end

endmodule
