// =============================================================================
// dl_mon_snr.sv : header-based signal and noise power estimator
// =============================================================================

module dl_mon_snr
  import dl_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      dp_rst_n,
    input  logic                      step,
    input  logic                      valid,
    input  logic                      sf_start,
    input  sym_blk_t                  r,
    input  ksb_blk_t                  ksb,
    input  logic     [    15:0]       snr_floor,
    input  logic                      nv_take,
    output logic     [     1:0][31:0] sig,
    output logic     [     1:0][31:0] noise,
    output logic     [    15:0]       est_count,
    output logic     [NV_W-1:0]       nv_cand,
    output logic                      nv_ready,
    output logic                      snr_low
);

  // ===========================================================================
  // Widths
  // ===========================================================================
  localparam int CORR_W = SYM_W + 2;
  localparam int SQ_W = 2 * SYM_W - 1;
  localparam int ENERGY_W = SQ_W + 1;
  localparam int C_W = 18;
  localparam int E_W = 26;
  localparam int H_W = 8;
  localparam int RAW_W = 33;
  localparam int PWR_SH = 5;
  localparam int NV_SH = 14;
  localparam int HDR_SYMS = 64;
  localparam int TREE_LAT = ($clog2(SYMBOLS) + 1) / 2;
  localparam int PWR_W = RAW_W - PWR_SH;
  localparam int FLOOR_W = 16 + PWR_W;

  // ===========================================================================
  // S1: per-symbol correlation and energy
  // ===========================================================================
  logic [ 1:0][SYMBOLS-1:0][CORR_W-1:0] corr_s1;
  logic [ 1:0][SYMBOLS-1:0][  SQ_W-1:0] sq_i_s1;
  logic [ 1:0][SYMBOLS-1:0][  SQ_W-1:0] sq_q_s1;
  logic [ 1:0][SYMBOLS-1:0]             hdr_s1;
  logic                                 sf_s1;
  logic [15:0]                          floor_s1;

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      hdr_s1 <= '0;
      sf_s1  <= 1'b0;
    end else if (step) begin
      sf_s1 <= valid && sf_start;
      for (int q = 0; q < 2; q++) begin
        for (int s = 0; s < SYMBOLS; s++) begin
          hdr_s1[q][s] <= valid && (ksb[q][s].mark == MARK_HEADER);
        end
      end
    end
  end

  // The per-symbol terms load on the step, so their clock is gated
  logic step_clk;

  dl_clkgate u_step_gate (
      .clk    (clk),
      .en     (step),
      .test_en(1'b0),
      .gclk   (step_clk)
  );

  // The gated build leaves the enable to the gate
  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      for (int q = 0; q < 2; q++) begin
        for (int s = 0; s < SYMBOLS; s++) begin
          logic signed [CORR_W-1:0] part_i;
          logic signed [CORR_W-1:0] part_q;
          part_i = ksb[q][s].known[0] ? -CORR_W'(r[q][s].re) : CORR_W'(r[q][s].re);
          part_q = ksb[q][s].known[1] ? -CORR_W'(r[q][s].im) : CORR_W'(r[q][s].im);
          corr_s1[q][s] <= part_i + part_q;
          sq_i_s1[q][s] <= SQ_W'(r[q][s].re * r[q][s].re);
          sq_q_s1[q][s] <= SQ_W'(r[q][s].im * r[q][s].im);
        end
      end
      floor_s1 <= snr_floor;
    end
  end

  // ===========================================================================
  // S2: masked terms
  // ===========================================================================
  logic [ 1:0][SYMBOLS-1:0][  CORR_W-1:0] corr_s2;
  logic [ 1:0][SYMBOLS-1:0][ENERGY_W-1:0] energy_s2;
  logic [ 1:0][SYMBOLS-1:0][         0:0] hdr_s2;
  logic                                   sf_s2;
  logic [15:0]                            floor_s2;

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      hdr_s2 <= '0;
      sf_s2  <= 1'b0;
    end else if (step) begin
      hdr_s2 <= hdr_s1;
      sf_s2  <= sf_s1;
    end
  end

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      for (int q = 0; q < 2; q++) begin
        for (int s = 0; s < SYMBOLS; s++) begin
          corr_s2[q][s] <= hdr_s1[q][s] ? corr_s1[q][s] : '0;
          energy_s2[q][s] <= hdr_s1[q][s] ?
              ENERGY_W'(sq_i_s1[q][s]) + ENERGY_W'(sq_q_s1[q][s]) : '0;
        end
      end
      floor_s2 <= floor_s1;
    end
  end

  // ===========================================================================
  // Block sums
  // ===========================================================================
  logic [1:0][C_W-1:0] corr_blk;
  logic [1:0][E_W-1:0] energy_blk;
  logic [1:0][H_W-1:0] hdr_blk;

  for (genvar q = 0; q < 2; q++) begin : g_pol
    dl_mon_sum #(
        .N     (SYMBOLS),
        .IN_W  (CORR_W),
        .OUT_W (C_W),
        .SIGNED(1'b1)
    ) u_corr_sum (
        .clk (clk),
        .step(step),
        .in  (corr_s2[q]),
        .sum (corr_blk[q])
    );

    dl_mon_sum #(
        .N     (SYMBOLS),
        .IN_W  (ENERGY_W),
        .OUT_W (E_W),
        .SIGNED(1'b0)
    ) u_energy_sum (
        .clk (clk),
        .step(step),
        .in  (energy_s2[q]),
        .sum (energy_blk[q])
    );

    dl_mon_sum #(
        .N     (SYMBOLS),
        .IN_W  (1),
        .OUT_W (H_W),
        .SIGNED(1'b0)
    ) u_hdr_sum (
        .clk (clk),
        .step(step),
        .in  (hdr_s2[q]),
        .sum (hdr_blk[q])
    );
  end

  // Superframe start, aligned with the tree output
  logic [TREE_LAT:0] sf_tree;

  assign sf_tree[0] = sf_s2;

  always_ff @(posedge clk) begin
    if (!dp_rst_n) sf_tree[TREE_LAT:1] <= '0;
    else if (step) sf_tree[TREE_LAT:1] <= sf_tree[TREE_LAT-1:0];
  end

  // The floor travels with the block, so that an estimate is tested against
  // the value active at its closing block and a commit after it waits for
  // the next estimate.
  logic [TREE_LAT:0][15:0] floor_tree;

  assign floor_tree[0] = floor_s2;

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) floor_tree[TREE_LAT:1] <= floor_tree[TREE_LAT-1:0];
  end

  // ===========================================================================
  // Superframe accumulation and close
  // ===========================================================================
  logic [1:0][C_W-1:0] corr_acc;
  logic [1:0][E_W-1:0] energy_acc;
  logic [1:0][H_W-1:0] hdr_acc;
  logic                closed;
  logic [1:0][C_W-1:0] corr_next;
  logic [1:0][E_W-1:0] energy_next;
  logic [1:0][H_W-1:0] hdr_next;
  logic                closed_kept;
  logic                close_now;
  logic                close_ok;

  always_comb begin
    for (int q = 0; q < 2; q++) begin
      logic [H_W:0] hdr_total;
      corr_next[q] = sf_tree[TREE_LAT] ? corr_blk[q] : corr_acc[q] + corr_blk[q];
      energy_next[q] = sf_tree[TREE_LAT] ? energy_blk[q] : energy_acc[q] + energy_blk[q];
      hdr_total      = sf_tree[TREE_LAT] ? (H_W + 1)'(hdr_blk[q])
                                           : (H_W + 1)'(hdr_acc[q]) + (H_W + 1)'(hdr_blk[q]);
      hdr_next[q] = hdr_total[H_W] ? '1 : hdr_total[H_W-1:0];
    end
    closed_kept = closed && !sf_tree[TREE_LAT];
    close_now = !closed_kept && (hdr_next[0] >= H_W'(HDR_SYMS)) && (hdr_next[1] >= H_W'(HDR_SYMS));
    close_ok = (hdr_next[0] == H_W'(HDR_SYMS)) && (hdr_next[1] == H_W'(HDR_SYMS));
  end

  logic                 close_q;
  logic [ 1:0][C_W-1:0] corr_fin;
  logic [ 1:0][E_W-1:0] energy_fin;
  logic [15:0]          floor_fin;

  logic                 acc_clk;

  dl_clkgate u_acc_gate (
      .clk    (clk),
      .en     (step || !dp_rst_n),
      .test_en(1'b0),
      .gclk   (acc_clk)
  );

  always_ff @(posedge acc_clk) begin
    if (!dp_rst_n) begin
      corr_acc   <= '0;
      energy_acc <= '0;
      hdr_acc    <= '0;
      closed     <= 1'b0;
      close_q    <= 1'b0;
    end else if (step || CLOCK_GATING) begin
      corr_acc   <= corr_next;
      energy_acc <= energy_next;
      hdr_acc    <= hdr_next;
      closed     <= closed_kept || close_now;
      close_q    <= close_now && close_ok;
    end
  end

  // The final sums and the stages after them load once per superframe
  logic fin_en;
  logic fin_clk;

  assign fin_en = step && close_now;

  dl_clkgate u_fin_gate (
      .clk    (clk),
      .en     (fin_en),
      .test_en(1'b0),
      .gclk   (fin_clk)
  );

  always_ff @(posedge fin_clk) begin
    if (fin_en || CLOCK_GATING) begin
      corr_fin   <= corr_next;
      energy_fin <= energy_next;
      floor_fin  <= floor_tree[TREE_LAT];
    end
  end

  // ===========================================================================
  // F1: correlation squared
  // ===========================================================================
  logic                   f1;
  logic [ 1:0][RAW_W-1:0] csq_f1;
  logic [ 1:0][  E_W-1:0] energy_f1;
  logic [15:0]            floor_f1;

  always_ff @(posedge clk) begin
    if (!dp_rst_n) f1 <= 1'b0;
    else if (step) f1 <= close_q;
  end

  logic f1_en;
  logic f1_clk;

  assign f1_en = step && close_q;

  dl_clkgate u_f1_gate (
      .clk    (clk),
      .en     (f1_en),
      .test_en(1'b0),
      .gclk   (f1_clk)
  );

  always_ff @(posedge f1_clk) begin
    if (f1_en || CLOCK_GATING) begin
      for (int q = 0; q < 2; q++) begin
        // The square of an 18-bit value fits in 33 bits
        /* verilator lint_off UNUSEDSIGNAL */
        logic signed [2*C_W-1:0] square;
        /* verilator lint_on UNUSEDSIGNAL */
        square = signed'(corr_fin[q]) * signed'(corr_fin[q]);
        csq_f1[q]    <= RAW_W'(square);
        energy_f1[q] <= energy_fin[q];
      end
      floor_f1 <= floor_fin;
    end
  end

  // ===========================================================================
  // F2: noise, power registers
  // ===========================================================================
  logic                      f2;
  logic [RAW_W:0]            noise_sum_f2;
  logic [    1:0][RAW_W-1:0] noise_raw;
  logic [   15:0]            floor_f2;

  always_comb begin
    for (int q = 0; q < 2; q++) begin
      noise_raw[q] = (RAW_W'(energy_f1[q]) << 7) - csq_f1[q];
    end
  end

  always_ff @(posedge clk) begin
    if (!dp_rst_n) f2 <= 1'b0;
    else if (step) f2 <= f1;
  end

  logic f2_en;
  logic f2_clk;
  logic power_en;
  logic power_clk;

  assign f2_en    = step && f1;
  assign power_en = dp_rst_n && f2_en;

  dl_clkgate u_f2_gate (
      .clk    (clk),
      .en     (f2_en),
      .test_en(1'b0),
      .gclk   (f2_clk)
  );

  always_ff @(posedge f2_clk) begin
    if (f2_en || CLOCK_GATING) begin
      noise_sum_f2 <= (RAW_W + 1)'(noise_raw[0]) + (RAW_W + 1)'(noise_raw[1]);
      floor_f2     <= floor_f1;
    end
  end

  dl_clkgate u_power_gate (
      .clk    (clk),
      .en     (power_en || !rst_n),
      .test_en(1'b0),
      .gclk   (power_clk)
  );

  // Kept over a datapath reset, like the counters
  always_ff @(posedge power_clk) begin
    if (!rst_n) begin
      sig       <= '0;
      noise     <= '0;
      est_count <= '0;
    end else if (power_en || CLOCK_GATING) begin
      for (int q = 0; q < 2; q++) begin
        sig[q]   <= 32'(csq_f1[q] >> PWR_SH);
        noise[q] <= 32'(noise_raw[q] >> PWR_SH);
      end
      est_count <= est_count + 16'd1;
    end
  end

  // ===========================================================================
  // F3: noise variance candidate, floor products
  // ===========================================================================
  localparam logic [RAW_W:0] NV_HALF = (RAW_W + 1)'(1) << (NV_SH - 1);

  logic [ RAW_W:0] nv_round;
  logic [NV_W-1:0] nv_value;

  always_comb begin
    nv_round = (noise_sum_f2 + NV_HALF) >> NV_SH;
    if (nv_round > (RAW_W + 1)'({NV_W{1'b1}})) nv_value = '1;
    else if (nv_round == '0) nv_value = NV_W'(1);
    else nv_value = nv_round[NV_W-1:0];
  end

  logic                    f3;
  logic [1:0][FLOOR_W-1:0] floor_prod;
  logic [1:0][  PWR_W-1:0] sig_f3;
  logic                    floor_on;

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      f3       <= 1'b0;
      nv_ready <= 1'b0;
      nv_cand  <= '0;
    end else if (step) begin
      f3 <= f2;
      if (f2) begin
        nv_cand  <= nv_value;
        nv_ready <= 1'b1;
      end else if (nv_take) begin
        nv_ready <= 1'b0;
      end
    end
  end

  logic f3_en;
  logic f3_clk;

  assign f3_en = step && f2;

  dl_clkgate u_f3_gate (
      .clk    (clk),
      .en     (f3_en),
      .test_en(1'b0),
      .gclk   (f3_clk)
  );

  always_ff @(posedge f3_clk) begin
    if (f3_en || CLOCK_GATING) begin
      floor_on <= floor_f2 != '0;
      for (int q = 0; q < 2; q++) begin
        floor_prod[q] <= floor_f2 * noise[q][PWR_W-1:0];
        sig_f3[q]     <= sig[q][PWR_W-1:0];
      end
    end
  end

  // ===========================================================================
  // F4: SNR floor test
  // ===========================================================================
  logic [1:0] below;

  always_comb begin
    for (int q = 0; q < 2; q++) below[q] = (FLOOR_W'({sig_f3[q], 8'd0}) < floor_prod[q]);
  end

  always_ff @(posedge clk) begin
    if (!dp_rst_n) snr_low <= 1'b0;
    else if (step) snr_low <= f3 && floor_on && (|below);
  end

endmodule
