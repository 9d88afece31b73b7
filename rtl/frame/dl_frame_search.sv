// =============================================================================
// dl_frame_search.sv : differential header correlators, one block per step
// =============================================================================

module dl_frame_search
  import dl_pkg::*;
#(
    localparam int S        = SYMBOLS,
    localparam int HIST     = 62,
    localparam int WIN      = HIST + S,
    localparam int PAIRS    = 63,
    localparam int MATCH    = 2 * PAIRS,
    localparam int GROUP    = 15,
    localparam int NGROUP   = (MATCH + GROUP - 1) / GROUP,
    localparam int GROUP_W  = 4,
    localparam int TRUNC_W  = 6,
    localparam int PROD_W   = 2 * TRUNC_W + 1,
    localparam int METRIC_W = 7
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    step,
    input  logic                                                    live,
    input  seq_t                                                    seq,
    input  logic                                                    slip,
    input  logic     [SLIP_W-1:0]                                   slip_syms,
    input  sym_blk_t                                                data,
    input  logic     [       1:0][HDR_LEN-1:0][  1:0]               hdr,
    output logic     [       1:0][        1:0][S-1:0][METRIC_W-1:0] metric,
    output logic                                                    metric_live,
    output seq_t                                                    metric_seq,
    output logic                                                    metric_slip,
    output logic     [SLIP_W-1:0]                                   metric_slip_syms
);

  // ===========================================================================
  // Quadrant and differential codes
  // ===========================================================================
  typedef struct packed {
    logic signed [TRUNC_W-1:0] im;
    logic signed [TRUNC_W-1:0] re;
  } trunc_t;

  function automatic logic [1:0] quad_idx(input logic [1:0] code);
    return {code[1], code[1] ^ code[0]};
  endfunction

  function automatic logic [1:0] gray2(input logic [1:0] value);
    return {value[1], value[1] ^ value[0]};
  endfunction

  function automatic logic [1:0] diff_code(input logic [1:0] current, input logic [1:0] previous);
    return gray2(quad_idx(current) - quad_idx(previous));
  endfunction

  // ===========================================================================
  // Known differentials of both header sequences
  // ===========================================================================
  logic [1:0][PAIRS:1][1:0] known_diff;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      known_diff <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        for (int j = 1; j <= PAIRS; j++) begin
          known_diff[h][j] <= diff_code(hdr[h][j], hdr[h][j-1]);
        end
      end
    end
  end

  // ===========================================================================
  // Stage 1: truncated symbols
  // ===========================================================================
  trunc_t [1:0][     S-1:0] trunc_q;
  logic   [5:1]             live_pipe;
  seq_t   [5:1]             seq_pipe;
  logic   [5:1]             slip_pipe;
  logic   [5:1][SLIP_W-1:0] slip_syms_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trunc_q        <= '0;
      live_pipe      <= '0;
      seq_pipe       <= '0;
      slip_pipe      <= '0;
      slip_syms_pipe <= '0;
    end else if (step) begin
      for (int o = 0; o < 2; o++) begin
        for (int l = 0; l < S; l++) begin
          trunc_q[o][l].re <= data[o][l].re[SYM_W-1-:TRUNC_W];
          trunc_q[o][l].im <= data[o][l].im[SYM_W-1-:TRUNC_W];
        end
      end
      live_pipe[1]      <= live;
      seq_pipe[1]       <= seq;
      slip_pipe[1]      <= slip;
      slip_syms_pipe[1] <= slip_syms;
      for (int k = 2; k <= 5; k++) begin
        live_pipe[k]      <= live_pipe[k-1];
        seq_pipe[k]       <= seq_pipe[k-1];
        slip_pipe[k]      <= slip_pipe[k-1];
        slip_syms_pipe[k] <= slip_syms_pipe[k-1];
      end
    end
  end

  // ===========================================================================
  // Stage 2: products with the previous symbol
  // ===========================================================================
  trunc_t      [1:0]                    last_sym;
  logic signed [1:0][S-1:0][PROD_W-1:0] prod_re;
  logic signed [1:0][S-1:0][PROD_W-1:0] prod_im;

  function automatic logic signed [PROD_W-1:0] widen(input logic signed [TRUNC_W-1:0] value);
    return {{(PROD_W - TRUNC_W) {value[TRUNC_W-1]}}, value};
  endfunction

  function automatic logic signed [PROD_W-1:0] dot_re(input trunc_t a, input trunc_t b);
    return widen(a.re) * widen(b.re) + widen(a.im) * widen(b.im);
  endfunction

  function automatic logic signed [PROD_W-1:0] dot_im(input trunc_t a, input trunc_t b);
    return widen(a.im) * widen(b.re) - widen(a.re) * widen(b.im);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_sym <= '0;
      prod_re  <= '0;
      prod_im  <= '0;
    end else if (step) begin
      for (int o = 0; o < 2; o++) begin
        last_sym[o]   <= trunc_q[o][S-1];
        prod_re[o][0] <= dot_re(trunc_q[o][0], last_sym[o]);
        prod_im[o][0] <= dot_im(trunc_q[o][0], last_sym[o]);
        for (int l = 1; l < S; l++) begin
          prod_re[o][l] <= dot_re(trunc_q[o][l], trunc_q[o][l-1]);
          prod_im[o][l] <= dot_im(trunc_q[o][l], trunc_q[o][l-1]);
        end
      end
    end
  end

  // ===========================================================================
  // Stage 3: differential window
  // ===========================================================================
  logic [1:0][WIN-1:0][1:0] window;

  // The product turned by 45 degrees is sliced by sign, which gives the Gray
  // code of its quarter-turn count.
  function automatic logic [1:0] slice(input logic signed [PROD_W-1:0] re,
                                       input logic signed [PROD_W-1:0] im);
    logic signed [PROD_W:0] sum;
    logic signed [PROD_W:0] diff;
    sum  = (PROD_W + 1)'(re) + (PROD_W + 1)'(im);
    diff = (PROD_W + 1)'(re) - (PROD_W + 1)'(im);
    return {sum[PROD_W], diff[PROD_W]};
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window <= '0;
    end else if (step) begin
      for (int o = 0; o < 2; o++) begin
        for (int w = 0; w < HIST; w++) begin
          window[o][w] <= window[o][w+S];
        end
        for (int l = 0; l < S; l++) begin
          window[o][HIST+l] <= slice(prod_re[o][l], prod_im[o][l]);
        end
      end
    end
  end

  // ===========================================================================
  // Stage 4: agreement bits and group counts
  // ===========================================================================
  logic [1:0][1:0][S-1:0][MATCH-1:0] agree;

  always_comb begin
    for (int o = 0; o < 2; o++) begin
      for (int h = 0; h < 2; h++) begin
        for (int l = 0; l < S; l++) begin
          for (int j = 1; j <= PAIRS; j++) begin
            agree[o][h][l][2*(j-1)+:2] = ~(window[o][l+j-1] ^ known_diff[h][j]);
          end
        end
      end
    end
  end

  logic [1:0][1:0][S-1:0][NGROUP-1:0][GROUP_W-1:0] group_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_q <= '0;
    end else if (step) begin
      for (int o = 0; o < 2; o++) begin
        for (int h = 0; h < 2; h++) begin
          for (int l = 0; l < S; l++) begin
            for (int g = 0; g < NGROUP; g++) begin
              group_q[o][h][l][g] <= group_count(agree[o][h][l], g);
            end
          end
        end
      end
    end
  end

  // Both sums are balanced adder trees, pairs first
  function automatic logic [GROUP_W-1:0] group_count(input logic [MATCH-1:0] bits, input int g);
    logic [GROUP-1:0][GROUP_W-1:0] level;
    int                            count;
    for (int b = 0; b < GROUP; b++) begin
      level[b] = (g * GROUP + b < MATCH) ? GROUP_W'(bits[g*GROUP+b]) : '0;
    end
    count = GROUP;
    while (count > 1) begin
      for (int i = 0; i < count / 2; i++) level[i] = level[2*i] + level[2*i+1];
      if (count % 2 == 1) level[count/2] = level[count-1];
      count = (count + 1) / 2;
    end
    return level[0];
  endfunction

  // ===========================================================================
  // Stage 5: metrics
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      metric <= '0;
    end else if (step) begin
      for (int o = 0; o < 2; o++) begin
        for (int h = 0; h < 2; h++) begin
          for (int l = 0; l < S; l++) begin
            metric[o][h][l] <= total_sum(group_q[o][h][l]);
          end
        end
      end
    end
  end

  function automatic logic [METRIC_W-1:0] total_sum(input logic [NGROUP-1:0][GROUP_W-1:0] groups);
    logic [NGROUP-1:0][METRIC_W-1:0] level;
    int                              count;
    for (int g = 0; g < NGROUP; g++) level[g] = METRIC_W'(groups[g]);
    count = NGROUP;
    while (count > 1) begin
      for (int i = 0; i < count / 2; i++) level[i] = level[2*i] + level[2*i+1];
      if (count % 2 == 1) level[count/2] = level[count-1];
      count = (count + 1) / 2;
    end
    return level[0];
  endfunction

  assign metric_live      = live_pipe[5];
  assign metric_seq       = seq_pipe[5];
  assign metric_slip      = slip_pipe[5];
  assign metric_slip_syms = slip_syms_pipe[5];

endmodule
