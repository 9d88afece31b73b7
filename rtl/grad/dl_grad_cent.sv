// =============================================================================
// dl_grad_cent.sv : centroid imbalance and gearbox shift requests
// =============================================================================

module dl_grad_cent
  import dl_pkg::*;
#(
    localparam int TAP_IDX_W = $clog2(MAX_TAPS + 1)
) (
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    input  logic                                                          step,
    input  taps_t                                                         taps,
    input  seq_t                                                          tag,
    input  logic                                                          tag_valid,
    input  logic                                                          enable,
    input  logic                 [         15:0]                          thresh,
    input  logic                 [          7:0]                          persist,
    input  logic                 [TAP_IDX_W-1:0]                          num_taps,
    input  seq_t                                                          in_seq,
           dl_shift_if.requester                                          shift,
    output logic                                                          issue,
    output seq_t                                                          issue_target,
    output taps_t                                                         held_taps,
    output logic                 [          1:0][MAX_TAPS-1:0][2*TAP_W:0] x_energy
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int CENTRE = MAX_TAPS / 2;
  localparam int ENERGY_W = 2 * TAP_W + 1;
  localparam int SUM_W = ENERGY_W + $clog2(MAX_TAPS);
  localparam int DIFF_W = SUM_W + 2;
  localparam int DECIDE_STAGE = 7;
  localparam int TREE_LAT = tree_latency(MAX_TAPS);
  localparam int PAD = DECIDE_STAGE - 4 - TREE_LAT;

  if (PAD < 0) begin : g_latency_check
    $error("dl_grad_cent pipeline is longer than its decision stage");
  end

  typedef struct packed {
    seq_t        tag;
    logic        valid;
    logic        enable;
    logic [15:0] thresh;
    logic [7:0]  persist;
  } meta_t;

  // ===========================================================================
  // Evaluation settings per stage
  // ===========================================================================
  meta_t meta_pipe[DECIDE_STAGE];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < DECIDE_STAGE; k++) meta_pipe[k] <= '0;
    end else if (step) begin
      meta_pipe[0] <= '{
          tag: tag,
          valid: tag_valid,
          enable: enable,
          thresh: thresh,
          persist: persist
      };
      for (int k = 1; k < DECIDE_STAGE; k++) meta_pipe[k] <= meta_pipe[k-1];
    end
  end

  // ===========================================================================
  // Tap energies and half masks
  // ===========================================================================
  taps_t                                                  taps1;
  logic  [TAP_IDX_W-1:0]                                  num_taps1;
  logic  [ MAX_TAPS-1:0]                                  in_window;
  logic  [ MAX_TAPS-1:0]                                  in_front;
  logic  [ MAX_TAPS-1:0]                                  in_back;

  logic  [          1:0][1:0][MAX_TAPS-1:0][ENERGY_W-1:0] energy2;
  logic  [ MAX_TAPS-1:0]                                  window2;
  logic  [ MAX_TAPS-1:0]                                  front2;
  logic  [ MAX_TAPS-1:0]                                  back2;

  always_ff @(posedge clk) begin
    if (step) begin
      taps1     <= taps;
      num_taps1 <= num_taps;
    end
  end

  always_comb begin
    for (int m = 0; m < MAX_TAPS; m++) begin
      in_window[m] = (m + int'(num_taps1) / 2 >= CENTRE) && (m < CENTRE + int'(num_taps1) / 2);
      in_front[m]  = (m + int'(num_taps1) / 2 > CENTRE) && (m < CENTRE);
      in_back[m]   = (m > CENTRE) && (m < CENTRE + int'(num_taps1) / 2);
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      window2 <= in_window;
      front2  <= in_front;
      back2   <= in_back;
      for (int i = 0; i < 2; i++) begin
        for (int j = 0; j < 2; j++) begin
          for (int m = 0; m < MAX_TAPS; m++) begin
            energy2[i][j][m] <= ENERGY_W'(taps1[i][j][m].re * taps1[i][j][m].re)
                + ENERGY_W'(taps1[i][j][m].im * taps1[i][j][m].im);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Window, front and back sums per filter
  // ===========================================================================
  logic signed [1:0][1:0][SUM_W-1:0] total_sum;
  logic signed [1:0][1:0][SUM_W-1:0] front_sum;
  logic signed [1:0][1:0][SUM_W-1:0] back_sum;

  for (genvar i = 0; i < 2; i++) begin : g_out
    for (genvar j = 0; j < 2; j++) begin : g_in
      logic signed [MAX_TAPS-1:0][ENERGY_W-1:0] total_terms;
      logic signed [MAX_TAPS-1:0][ENERGY_W-1:0] front_terms;
      logic signed [MAX_TAPS-1:0][ENERGY_W-1:0] back_terms;

      for (genvar m = 0; m < MAX_TAPS; m++) begin : g_tap
        assign total_terms[m] = window2[m] ? energy2[i][j][m] : '0;
        assign front_terms[m] = front2[m] ? energy2[i][j][m] : '0;
        assign back_terms[m]  = back2[m] ? energy2[i][j][m] : '0;
      end

      dl_mimo_tree #(
          .NUM  (MAX_TAPS),
          .IN_W (ENERGY_W),
          .OUT_W(SUM_W)
      ) u_total (
          .clk  (clk),
          .step (step),
          .terms(total_terms),
          .sum  (total_sum[i][j])
      );

      dl_mimo_tree #(
          .NUM  (MAX_TAPS),
          .IN_W (ENERGY_W),
          .OUT_W(SUM_W)
      ) u_front (
          .clk  (clk),
          .step (step),
          .terms(front_terms),
          .sum  (front_sum[i][j])
      );

      dl_mimo_tree #(
          .NUM  (MAX_TAPS),
          .IN_W (ENERGY_W),
          .OUT_W(SUM_W)
      ) u_back (
          .clk  (clk),
          .step (step),
          .terms(back_terms),
          .sum  (back_sum[i][j])
      );
    end
  end

  // ===========================================================================
  // Dominant filter of each output and its imbalance
  // ===========================================================================
  logic signed [1:0][DIFF_W-1:0] side_diff;
  logic signed [DIFF_W-1:0] diff_pipe[PAD+1];

  always_ff @(posedge clk) begin
    if (step) begin
      for (int i = 0; i < 2; i++) begin
        if (total_sum[i][0] >= total_sum[i][1]) begin
          side_diff[i] <= DIFF_W'(back_sum[i][0]) - DIFF_W'(front_sum[i][0]);
        end else begin
          side_diff[i] <= DIFF_W'(back_sum[i][1]) - DIFF_W'(front_sum[i][1]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      diff_pipe[0] <= side_diff[0] + side_diff[1];
      for (int k = 1; k <= PAD; k++) diff_pipe[k] <= diff_pipe[k-1];
    end
  end

  // ===========================================================================
  // Persistence and request
  // ===========================================================================
  meta_t                    meta;
  logic signed [DIFF_W-1:0] diff;
  logic        [DIFF_W-1:0] magnitude;
  logic                     over;
  logic                     behind;
  logic                     held;
  logic                     counted;
  logic        [       7:0] count;
  logic        [       7:0] count_next;
  logic        [       7:0] persist_min;
  logic                     last_behind;
  logic                     hold;
  seq_t                     hold_until;
  logic                     fire;

  assign meta        = meta_pipe[DECIDE_STAGE-1];
  assign diff        = diff_pipe[PAD];
  assign magnitude   = diff[DIFF_W-1] ? DIFF_W'(-diff) : DIFF_W'(diff);
  assign over        = magnitude > DIFF_W'({meta.thresh, 4'b0000});
  assign behind      = !diff[DIFF_W-1];
  assign held        = hold && !seq_ge(meta.tag, hold_until);
  assign counted     = meta.valid && meta.enable && !held && over;
  assign persist_min = (meta.persist == 8'd0) ? 8'd1 : meta.persist;

  always_comb begin
    if (!counted) count_next = 8'd0;
    else if (count != 8'd0 && last_behind == behind)
      count_next = (count == 8'hff) ? count : count + 8'd1;
    else count_next = 8'd1;
  end

  assign fire = step && counted && (count_next >= persist_min) && !shift.req;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count       <= '0;
      last_behind <= 1'b0;
      hold        <= 1'b0;
      hold_until  <= '0;
    end else if (step) begin
      count <= fire ? 8'd0 : count_next;
      if (counted) last_behind <= behind;
      if (fire) begin
        hold       <= 1'b1;
        hold_until <= in_seq + seq_t'(LEAD_K + UPD_DELAY);
      end else if (!held) begin
        hold <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Request handshake
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shift.req    <= 1'b0;
      shift.target <= '0;
      shift.dir    <= SHIFT_NONE;
    end else if (fire) begin
      shift.req    <= 1'b1;
      shift.target <= in_seq + seq_t'(LEAD_K);
      shift.dir    <= behind ? SHIFT_REPEAT : SHIFT_DROP;
    end else if (shift.done || shift.reject) begin
      shift.req <= 1'b0;
    end
  end

  assign issue        = fire;
  assign issue_target = in_seq + seq_t'(LEAD_K);

  // The singularity guard evaluates the same bank
  assign held_taps    = taps1;
  assign x_energy     = energy2[0];

endmodule
