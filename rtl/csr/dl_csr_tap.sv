// =============================================================================
// dl_csr_tap.sv : tap snapshot and tap load registers
// =============================================================================

module dl_csr_tap
  import dl_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  dp_hold,
    input  logic                                  dp_hold_next,
    input  logic                                  snap_go,
    input  seq_t                                  snap_at,
    input  logic                                  load_go,
    input  seq_t                                  load_at,
    input  logic                                  load_we,
    input  logic         [$clog2(4*MAX_TAPS)-1:0] load_index,
    input  tap_t                                  load_wdata,
    input  logic         [                   3:0] load_strb,
           dl_tap_if.csr                          tap,
    output logic                                  snap_pend,
    output logic                                  load_pend,
    output seq_t                                  snap_req_seq,
    output seq_t                                  load_req_seq,
    output seq_t                                  snap_seq,
    output taps_t                                 snap_taps,
    output taps_t                                 load_taps,
    output logic                                  snap_done,
    output logic                                  load_done,
    output logic                                  snap_cancel,
    output logic                                  load_cancel
);

  localparam int TAP_WORDS = 4 * MAX_TAPS;

  // ===========================================================================
  // Requests
  // ===========================================================================
  logic snap_pend_next;
  logic load_pend_next;

  assign snap_done      = snap_pend && tap.snap_done && !dp_hold;
  assign load_done      = load_pend && tap.load_done && !dp_hold;
  assign snap_pend_next = snap_go || (snap_pend && !snap_cancel && !snap_done);
  assign load_pend_next = load_go || (load_pend && !load_cancel && !load_done);

  // A cancel is a pending request under the hold, registered from the values
  // of the next cycle so that it leaves a flop in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_pend    <= 1'b0;
      load_pend    <= 1'b0;
      snap_cancel  <= 1'b0;
      load_cancel  <= 1'b0;
      snap_req_seq <= '0;
      load_req_seq <= '0;
    end else begin
      snap_pend   <= snap_pend_next;
      load_pend   <= load_pend_next;
      snap_cancel <= snap_pend_next && dp_hold_next;
      load_cancel <= load_pend_next && dp_hold_next;
      if (snap_go) snap_req_seq <= snap_at;
      if (load_go) load_req_seq <= load_at;
    end
  end

  assign tap.snap_req    = snap_pend;
  assign tap.snap_target = snap_req_seq;
  assign tap.load_req    = load_pend;
  assign tap.load_target = load_req_seq;
  assign tap.load_taps   = load_taps;

  // ===========================================================================
  // Snapshot capture, all words at once
  // ===========================================================================
  logic snap_clk;

  dl_clkgate u_snap_gate (
      .clk    (clk),
      .en     (snap_done || !rst_n),
      .test_en(1'b0),
      .gclk   (snap_clk)
  );

  // The gated build leaves the enable to the gate
  always_ff @(posedge snap_clk) begin
    if (!rst_n) begin
      snap_taps <= '0;
      snap_seq  <= '0;
    end else if (snap_done || CLOCK_GATING) begin
      snap_taps <= tap.snap_taps;
      snap_seq  <= tap.snap_seq;
    end
  end

  // ===========================================================================
  // Load words
  // ===========================================================================
  logic load_clk;

  dl_clkgate u_load_gate (
      .clk    (clk),
      .en     (load_we || !rst_n),
      .test_en(1'b0),
      .gclk   (load_clk)
  );

  // The gated build leaves the enable to the gate
  always_ff @(posedge load_clk) begin
    if (!rst_n) begin
      load_taps <= '0;
    end else if (load_we || CLOCK_GATING) begin
      for (int k = 0; k < TAP_WORDS; k++) begin
        if (load_index == k[$clog2(TAP_WORDS)-1:0]) begin
          tap_t word;
          word = load_taps[k/(2*MAX_TAPS)][(k/MAX_TAPS)%2][k%MAX_TAPS];
          if (load_strb[0]) word.re[7:0] = load_wdata.re[7:0];
          if (load_strb[1]) word.re[TAP_W-1:8] = load_wdata.re[TAP_W-1:8];
          if (load_strb[2]) word.im[7:0] = load_wdata.im[7:0];
          if (load_strb[3]) word.im[TAP_W-1:8] = load_wdata.im[TAP_W-1:8];
          load_taps[k/(2*MAX_TAPS)][(k/MAX_TAPS)%2][k%MAX_TAPS] <= word;
        end
      end
    end
  end

endmodule
