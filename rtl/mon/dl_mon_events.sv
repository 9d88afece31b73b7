// =============================================================================
// dl_mon_events.sv : sticky status bits, counters and interrupt
// =============================================================================

module dl_mon_events #(
    parameter int NUM_COUNT = 8,
    parameter int COUNT_W   = 16
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic [         31:0]              status_set,
    input  logic [         31:0]              status_clear,
    input  logic [         31:0]              irq_mask,
    input  logic [NUM_COUNT-1:0][COUNT_W-1:0] count_add,
    input  logic                              count_clear,
    output logic [         31:0]              status,
    output logic [NUM_COUNT-1:0][COUNT_W-1:0] count,
    output logic                              irq
);

  // Sticky bits, set wins over clear
  always_ff @(posedge clk) begin
    if (!rst_n) status <= '0;
    else status <= (status & ~status_clear) | status_set;
  end

  // The counters change only on a count or a clear, so their clock is gated
  logic count_en;
  logic count_clk;

  assign count_en = count_clear || (|count_add);

  dl_clkgate u_count_gate (
      .clk    (clk),
      .en     (count_en || !rst_n),
      .test_en(1'b0),
      .gclk   (count_clk)
  );

  // Saturating counters, clear wins over count
  always_ff @(posedge count_clk) begin
    if (!rst_n) begin
      count <= '0;
    end else if (count_en || dl_pkg::CLOCK_GATING) begin
      for (int i = 0; i < NUM_COUNT; i++) begin
        logic [COUNT_W:0] total;
        total = {1'b0, count[i]} + {1'b0, count_add[i]};
        if (count_clear) count[i] <= '0;
        else count[i] <= total[COUNT_W] ? '1 : total[COUNT_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) irq <= 1'b0;
    else irq <= |(status & irq_mask);
  end

endmodule
