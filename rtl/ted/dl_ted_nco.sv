// =============================================================================
// dl_ted_nco.sv : timing NCO with interpolant bases and intervals
// =============================================================================

module dl_ted_nco
  import dl_pkg::*;
  import dl_ted_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              step,
    input  step_t                             step_size,
    output logic  [    CNT_W-1:0]             count,
    output logic                              on_time,
    output logic  [ITP_LANES-1:0][BASE_W-1:0] base,
    output logic  [ITP_LANES-1:0][  MU_W-1:0] mu
);

  localparam cand_t BLOCK_SPAN = cand_t'(LANES) <<< NCO_FRAC;
  localparam res_t RES_START = res_t'(2) << NCO_FRAC;

  // Step multiples
  mult_t                 mult_high     [    MULT_HI+1];
  mult_t                 mult_low      [            8];
  mult_t                 multiple      [     CNT_HI+1];
  cand_t                 beyond        [CNT_LO:CNT_HI];

  // Recurrence
  res_t                  residual;
  logic                  next_on_time;
  logic                  started;
  logic  [   FILL_W-1:0] fill;
  logic                  emit;
  cand_t                 cand          [CNT_LO:CNT_HI];
  logic  [CNT_HI:CNT_LO] reached;
  logic  [    CNT_W-1:0] count_next;
  res_t                  residual_next;
  mult_t                 instant       [    ITP_LANES];
  logic  [ITP_LANES-1:0] lane_used;

  // ===========================================================================
  // P1, P2: multiples of the step, split as 8a + b
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int a = 0; a <= MULT_HI; a++) mult_high[a] <= '0;
      for (int b = 0; b < 8; b++) mult_low[b] <= '0;
      for (int c = 0; c <= CNT_HI; c++) multiple[c] <= '0;
      for (int c = CNT_LO; c <= CNT_HI; c++) beyond[c] <= '0;
    end else if (step) begin
      for (int a = 0; a <= MULT_HI; a++) mult_high[a] <= mult_t'(step_size) * mult_t'(a);
      for (int b = 0; b < 8; b++) mult_low[b] <= mult_t'(step_size) * mult_t'(b);
      for (int c = 0; c <= CNT_HI; c++) begin
        multiple[c] <= (mult_high[c/8] << 3) + mult_low[c%8];
      end
      for (int c = CNT_LO; c <= CNT_HI; c++) begin
        beyond[c] <= cand_t'({1'b0, mult_high[c/8] << 3}) + cand_t'({1'b0, mult_low[c%8]})
            - BLOCK_SPAN;
      end
    end
  end

  // ===========================================================================
  // Count: the first candidate whose instant passes the block end
  // ===========================================================================
  always_comb begin
    for (int c = CNT_LO; c <= CNT_HI; c++) begin
      cand[c]    = cand_t'({1'b0, residual}) + beyond[c];
      reached[c] = !cand[c][MULT_W];
    end

    count_next    = CNT_W'(CNT_HI);
    residual_next = res_t'(cand[CNT_HI]);
    for (int c = CNT_HI; c >= CNT_LO; c--) begin
      if (reached[c]) begin
        count_next    = CNT_W'(c);
        residual_next = res_t'(cand[c]);
      end
    end

    for (int m = 0; m < ITP_LANES; m++) begin
      instant[m]   = mult_t'(residual) + multiple[m];
      lane_used[m] = (m < CNT_LO) ? 1'b1 : !reached[m];
    end
  end

  // ===========================================================================
  // Output registers, in step with the ingress output
  // ===========================================================================
  assign emit = started || (fill == FILL_W'(LAT_INGRESS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      residual     <= RES_START;
      next_on_time <= 1'b1;
      started      <= 1'b0;
      fill         <= '0;
      count        <= '0;
      on_time      <= 1'b1;
      base         <= '0;
      mu           <= '0;
    end else if (step) begin
      if (!started) fill <= fill + 1'b1;
      if (emit) begin
        started      <= 1'b1;
        residual     <= residual_next;
        next_on_time <= next_on_time ^ count_next[0];
        count        <= count_next;
        on_time      <= next_on_time;
        for (int m = 0; m < ITP_LANES; m++) begin
          base[m] <= lane_used[m] ? instant[m][NCO_FRAC+:BASE_W] : '0;
          mu[m]   <= lane_used[m] ? instant[m][NCO_FRAC-1-:MU_W] : '0;
        end
      end
    end
  end

endmodule
