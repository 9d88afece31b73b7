// =============================================================================
// dl_frame_vote.sv : quarter-turn votes over each header
// =============================================================================

module dl_frame_vote
  import dl_pkg::*;
#(
    localparam int S        = SYMBOLS,
    localparam int GROUP    = (S < 8) ? S : 8,
    localparam int NGROUP   = S / GROUP,
    localparam int GROUP_W  = $clog2(GROUP + 1),
    localparam int TOTAL_W  = $clog2(S + 1),
    localparam int COUNT_W  = 7,
    localparam int VOTE_MIN = 32
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       step,
    input  logic                       live,
    input  logic                       block_settled,
    input  sym_blk_t                   r,
    input  ksb_blk_t                   ksb,
    input  logic     [1:0][S-1:0][1:0] tag,
    output logic     [1:0][  1:0]      rot_new,
    output logic     [1:0]             formed,
    output logic     [1:0]             settled
);

  function automatic logic [1:0] quad_idx(input logic [1:0] code);
    return {code[1], code[1] ^ code[0]};
  endfunction

  // ===========================================================================
  // Stage 1: one-hot votes of header symbols
  // ===========================================================================
  logic [1:0][3:0][S-1:0] vote_q;
  logic [1:0]             last1_q;
  logic                   settled1_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vote_q     <= '0;
      last1_q    <= '0;
      settled1_q <= 1'b0;
    end else if (step) begin
      settled1_q <= live && block_settled;
      for (int o = 0; o < 2; o++) begin
        last1_q[o] <= live && ksb[o][S-1].mark == MARK_HEADER;
        for (int l = 0; l < S; l++) begin
          logic [1:0] turn;
          turn = quad_idx({r[o][l].im[SYM_W-1], r[o][l].re[SYM_W-1]}) - quad_idx(ksb[o][l].known) -
              tag[o][l];
          for (int q = 0; q < 4; q++) begin
            vote_q[o][q][l] <= live && (ksb[o][l].mark == MARK_HEADER) && (turn == 2'(q));
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stage 2: group counts
  // ===========================================================================
  function automatic logic [GROUP_W-1:0] group_count(input logic [GROUP-1:0] bits);
    logic [GROUP-1:0][GROUP_W-1:0] level;
    int                            count;
    for (int b = 0; b < GROUP; b++) level[b] = GROUP_W'(bits[b]);
    count = GROUP;
    while (count > 1) begin
      for (int i = 0; i < count / 2; i++) level[i] = level[2*i] + level[2*i+1];
      if (count % 2 == 1) level[count/2] = level[count-1];
      count = (count + 1) / 2;
    end
    return level[0];
  endfunction

  function automatic logic [TOTAL_W-1:0] block_total(input logic [NGROUP-1:0][GROUP_W-1:0] groups);
    logic [NGROUP-1:0][TOTAL_W-1:0] level;
    int                             count;
    for (int g = 0; g < NGROUP; g++) level[g] = TOTAL_W'(groups[g]);
    count = NGROUP;
    while (count > 1) begin
      for (int i = 0; i < count / 2; i++) level[i] = level[2*i] + level[2*i+1];
      if (count % 2 == 1) level[count/2] = level[count-1];
      count = (count + 1) / 2;
    end
    return level[0];
  endfunction

  logic [1:0][3:0][NGROUP-1:0][GROUP_W-1:0] group_q;
  logic [1:0]                               any2_q;
  logic [1:0]                               last2_q;
  logic                                     settled2_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_q    <= '0;
      any2_q     <= '0;
      last2_q    <= '0;
      settled2_q <= 1'b0;
    end else if (step) begin
      last2_q    <= last1_q;
      settled2_q <= settled1_q;
      for (int o = 0; o < 2; o++) begin
        any2_q[o] <= |vote_q[o];
        for (int q = 0; q < 4; q++) begin
          for (int g = 0; g < NGROUP; g++) begin
            group_q[o][q][g] <= group_count(vote_q[o][q][g*GROUP+:GROUP]);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stage 3: block totals
  // ===========================================================================
  logic [1:0][3:0][TOTAL_W-1:0] total_q;
  logic [1:0]                   any3_q;
  logic [1:0]                   last3_q;
  logic                         settled3_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      total_q    <= '0;
      any3_q     <= '0;
      last3_q    <= '0;
      settled3_q <= 1'b0;
    end else if (step) begin
      any3_q     <= any2_q;
      last3_q    <= last2_q;
      settled3_q <= settled2_q;
      for (int o = 0; o < 2; o++) begin
        for (int q = 0; q < 4; q++) begin
          total_q[o][q] <= block_total(group_q[o][q]);
        end
      end
    end
  end

  // ===========================================================================
  // Header runs and majority
  // ===========================================================================
  logic [1:0]                   run_open;
  logic [1:0][3:0][COUNT_W-1:0] count_q;
  logic [1:0][3:0][COUNT_W-1:0] count_d;
  logic [1:0]                   run_end;
  logic [1:0][1:0]              majority;
  logic [1:0]                   win;
  logic [1:0]                   run_settled;
  logic [1:0]                   run_settled_d;

  function automatic logic [COUNT_W-1:0] sat_add(input logic [COUNT_W-1:0] a,
                                                 input logic [TOTAL_W-1:0] b);
    logic [COUNT_W:0] sum;
    sum = (COUNT_W + 1)'(a) + (COUNT_W + 1)'(b);
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  // A run ends inside a block whose last lane is no header symbol, or at the
  // first block without header marks. Two runs never share a block, because
  // headers are at least 32 symbols apart.
  always_comb begin
    for (int o = 0; o < 2; o++) begin
      logic [1:0] low_pick;
      logic [1:0] high_pick;
      for (int q = 0; q < 4; q++) begin
        count_d[o][q] = count_q[o][q];
        if (any3_q[o]) begin
          count_d[o][q] = sat_add(run_open[o] ? count_q[o][q] : '0, total_q[o][q]);
        end
      end
      run_end[o]  = any3_q[o] ? !last3_q[o] : run_open[o];
      low_pick    = (count_d[o][1] > count_d[o][0]) ? 2'd1 : 2'd0;
      high_pick   = (count_d[o][3] > count_d[o][2]) ? 2'd3 : 2'd2;
      majority[o] = (count_d[o][high_pick] > count_d[o][low_pick]) ? high_pick : low_pick;
      win[o]      = run_end[o] && count_d[o][majority[o]] >= COUNT_W'(VOTE_MIN);
    end
  end

  // Settled runs
  always_comb begin
    for (int o = 0; o < 2; o++) begin
      run_settled_d[o] = run_settled[o];
      if (any3_q[o]) run_settled_d[o] = (!run_open[o] || run_settled[o]) && settled3_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_open    <= '0;
      run_settled <= '0;
      count_q     <= '0;
      rot_new     <= '0;
      formed      <= '0;
      settled     <= '0;
    end else if (step) begin
      count_q     <= count_d;
      run_settled <= run_settled_d;
      for (int o = 0; o < 2; o++) begin
        run_open[o] <= any3_q[o] && last3_q[o];
        formed[o]   <= win[o];
        settled[o]  <= (win[o] ? run_settled_d[o] : settled[o]) && settled3_q;
        if (win[o]) rot_new[o] <= majority[o];
      end
    end
  end

endmodule
