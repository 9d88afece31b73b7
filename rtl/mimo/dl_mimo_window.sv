// =============================================================================
// dl_mimo_window.sv : true-stream sample window around each block
// =============================================================================

module dl_mimo_window
  import dl_pkg::*;
#(
    localparam int CENTRE = MAX_TAPS / 2,
    localparam int HIST = CENTRE - 1,
    localparam int LOOK = CENTRE - 1,
    localparam int TAIL = HIST + 2,
    localparam int WIN = LANES + MAX_TAPS - 2
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    step,
    input  smp_blk_t                data,
    input  blk_sb_t                 sb,
    output smp_t     [1:0][WIN-1:0] window,
    output blk_sb_t                 window_sb
);

  // The repeat lookahead reads lanes 2..LOOK+1 of the next block.
  if (LANES < LOOK + 2) begin : g_size_check
    $error("dl_mimo_window needs LANES >= MAX_TAPS/2 + 1");
  end

  // ===========================================================================
  // State
  // ===========================================================================
  smp_t     [1:0][TAIL-1:0] tail;
  smp_t     [1:0][HIST-1:0] hist_q;
  smp_blk_t                 data_q;
  blk_sb_t                  sb_q;

  smp_t     [1:0][HIST-1:0] hist;
  smp_t     [1:0][TAIL-1:0] tail_next;
  smp_t     [1:0][LOOK-1:0] look;

  // ===========================================================================
  // History of the arriving block
  // ===========================================================================
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int k = 0; k < HIST; k++) begin
        unique case (sb.shift)
          SHIFT_DROP: hist[p][k] = (k < HIST - 2) ? tail[p][k+4] : sb.dropped[p][k-(HIST-2)];
          SHIFT_REPEAT: hist[p][k] = tail[p][k];
          default: hist[p][k] = tail[p][k+2];
        endcase
      end
    end
  end

  // Tail before the next block: last TAIL samples of history then data
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int k = 0; k < TAIL; k++) begin
        if (LANES - 2 + k < HIST) tail_next[p][k] = hist[p][LANES-2+k];
        else tail_next[p][k] = data[p][LANES-2+k-HIST];
      end
    end
  end

  logic window_clk;

  dl_clkgate u_window_gate (
      .clk    (clk),
      .en     (step),
      .test_en(1'b0),
      .gclk   (window_clk)
  );

  always_ff @(posedge window_clk) begin
    if (step || CLOCK_GATING) begin
      tail   <= tail_next;
      hist_q <= hist;
      data_q <= data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) sb_q <= '0;
    else if (step) sb_q <= sb;
  end

  // ===========================================================================
  // Lookahead from the arriving block
  // ===========================================================================
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int k = 0; k < LOOK; k++) begin
        unique case (sb.shift)
          SHIFT_DROP: look[p][k] = (k < 2) ? sb.dropped[p][k] : data[p][k-2];
          SHIFT_REPEAT: look[p][k] = data[p][k+2];
          default: look[p][k] = data[p][k];
        endcase
      end
    end
  end

  // ===========================================================================
  // Window of the held block
  // ===========================================================================
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int w = 0; w < WIN; w++) begin
        if (w < HIST) window[p][w] = hist_q[p][w];
        else if (w < HIST + LANES) window[p][w] = data_q[p][w-HIST];
        else window[p][w] = look[p][w-HIST-LANES];
      end
    end
  end

  assign window_sb = sb_q;

endmodule
