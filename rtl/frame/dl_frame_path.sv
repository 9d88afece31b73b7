// =============================================================================
// dl_frame_path.sv : segment buffer, X/Y alignment, rotation and swap
// =============================================================================

module dl_frame_path
  import dl_pkg::*;
#(
    localparam int S          = SYMBOLS,
    localparam int DS         = 5,
    localparam int WAIT       = (16 + S - 1) / S,
    localparam int CTRL_DELAY = LAT_CPR + SEG_BLOCKS + 1 - DS,
    localparam int STAGE1_TAP = LAT_CPR - DS,
    localparam int PAD        = LAT_FRAME - SEG_BLOCKS - 4,
    localparam int DLY_W      = 5,
    localparam int SYM_REC_W  = 2 * SYM_W + DEC_W + $bits(ksb_t),
    localparam int BLK_W      = 2 * S * SYM_REC_W,
    localparam int SB_W       = $bits(blk_sb_t),
    localparam int BLOCK_W    = BLK_W + SB_W
) (
    input logic clk,
    input logic rst_n,
    input logic step,

    // From dl_cpr
    input blk_sb_t                          in_sb,
    input sym_blk_t                         in_r,
    input logic     [1:0][S-1:0][DEC_W-1:0] in_dec,
    input ksb_blk_t                         in_ksb,
    input logic     [1:0][S-1:0]            in_jump,

    // Block flags from the lock controller
    input logic             blk_valid,
    input logic             blk_sf_start,
    input logic             blk_abort,
    input logic             blk_swap,
    input logic             blk_ref,
    input logic [DLY_W-1:0] blk_delay,

    // Format of the block at the rotator, from the block entering alignment
    output seq_t align_seq,
    output logic align_live,
    input  fmt_e turn_fmt,

    // To dl_demap and dl_mon
    output blk_sb_t                          out_sb,
    output logic                             out_valid,
    output logic                             out_sf_start,
    output logic                             out_abort,
    output sym_blk_t                         out_r,
    output logic     [1:0][S-1:0][DEC_W-1:0] out_dec,
    output ksb_blk_t                         out_ksb,
    output logic     [1:0][  1:0]            frame_rot,
    output logic     [1:0]                   slip
);

  typedef struct packed {
    ksb_t             ksb;
    logic [DEC_W-1:0] dec;
    sym_t             r;
  } sym_rec_t;

  typedef sym_rec_t [1:0][S-1:0] rec_blk_t;

  typedef logic [1:0][S-1:0][1:0] tag_blk_t;

  typedef struct packed {
    logic             valid;
    logic             sf_start;
    logic             aborted;
    logic             swap;
    logic             ref_out;
    logic [DLY_W-1:0] delay;
  } blk_ctl_t;

  typedef struct packed {
    logic valid;
    logic sf_start;
    logic aborted;
  } blk_flag_t;

  typedef struct packed {
    blk_flag_t flag;
    logic      swap;
  } turn_ctl_t;

  // ===========================================================================
  // Stage 1: input register
  // ===========================================================================
  rec_blk_t              in_rec_q;
  blk_sb_t               in_sb_q;
  logic     [1:0][S-1:0] in_jump_q;

  always_ff @(posedge clk) begin
    if (!rst_n) in_jump_q <= '0;
    else if (step) in_jump_q <= in_jump;
  end

  // The block registers of the path load on the step, so their clock is gated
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
      in_sb_q <= in_sb;
      for (int o = 0; o < 2; o++) begin
        for (int l = 0; l < S; l++) begin
          in_rec_q[o][l].r   <= in_r[o][l];
          in_rec_q[o][l].dec <= in_dec[o][l];
          in_rec_q[o][l].ksb <= in_ksb[o][l];
        end
      end
    end
  end

  logic [1:0][1:0] rot_new;
  logic [1:0]      rot_settled;

  // Only the candidate and its settled flag are taken from here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] rot_formed;
  /* verilator lint_on UNUSEDSIGNAL */

  dl_frame_vote u_vote (
      .clk          (clk),
      .rst_n        (rst_n),
      .step         (step),
      .live         (in_sb.live),
      .block_settled(in_sb.fo_final),
      .r            (in_r),
      .ksb          (in_ksb),
      .tag          ('0),
      .rot_new      (rot_new),
      .formed       (rot_formed),
      .settled      (rot_settled)
  );

  // ===========================================================================
  // Cycle-slip decisions at the pilots
  // ===========================================================================
  // The pilots of a block count only when the controller made it valid,
  // because dl_foe keeps marking with a stale mapping after a slip.
  blk_ctl_t [CTRL_DELAY:1] ctl_line;

  sym_blk_t stage_r;
  ksb_blk_t stage_ksb;
  tag_blk_t seg_tag;

  always_comb begin
    for (int o = 0; o < 2; o++) begin
      for (int l = 0; l < S; l++) begin
        stage_r[o][l]   = in_rec_q[o][l].r;
        stage_ksb[o][l] = in_rec_q[o][l].ksb;
      end
    end
  end

  dl_frame_slip u_slip (
      .clk    (clk),
      .rst_n  (rst_n),
      .step   (step),
      .run    (ctl_line[STAGE1_TAP].valid),
      .live   (in_sb_q.live),
      .r      (stage_r),
      .ksb    (stage_ksb),
      .jump   (in_jump_q),
      .seg_tag(seg_tag),
      .slip   (slip)
  );

  // ===========================================================================
  // Segment buffer
  // ===========================================================================
  logic     [BLOCK_W-1:0] seg_data;
  rec_blk_t               seg_rec;
  blk_sb_t                seg_sb;

  dl_frame_delay #(
      .WIDTH (BLOCK_W),
      .LENGTH(SEG_BLOCKS + 1)
  ) u_seg_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .step (step),
      .din  ({in_sb_q, in_rec_q}),
      .dout (seg_data)
  );

  assign {seg_sb, seg_rec} = seg_data;

  // The segment buffer is not reset, so its sideband names no block until the
  // first record has passed through it.
  logic [$clog2(LAT_FRAME+1)-1:0] fill_cnt;
  logic                           seg_filled;

  assign seg_filled = int'(fill_cnt) >= SEG_BLOCKS + 3;
  assign align_seq  = seg_sb.seq;
  assign align_live = seg_filled && seg_sb.live;

  // ===========================================================================
  // Block flags, delayed to the alignment stage
  // ===========================================================================
  blk_ctl_t ctl_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl_line <= '0;
    end else if (step) begin
      ctl_line[1] <= '{
          valid: blk_valid,
          sf_start: blk_sf_start,
          aborted: blk_abort,
          swap: blk_swap,
          ref_out: blk_ref,
          delay: blk_delay
      };
      for (int i = 2; i <= CTRL_DELAY; i++) ctl_line[i] <= ctl_line[i-1];
    end
  end

  assign ctl_now = ctl_line[CTRL_DELAY];

  // ===========================================================================
  // Stage SEG+3: X/Y alignment
  // ===========================================================================
  rec_blk_t  [WAIT:1] seg_hist;
  tag_blk_t  [WAIT:1] tag_hist;
  rec_blk_t           align_rec;
  tag_blk_t           align_tag;
  blk_sb_t            align_sb;
  turn_ctl_t          align_ctl;

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      seg_hist[1] <= seg_rec;
      for (int i = 2; i <= WAIT; i++) seg_hist[i] <= seg_hist[i-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_hist <= '0;
    end else if (step) begin
      tag_hist[1] <= seg_tag;
      for (int i = 2; i <= WAIT; i++) tag_hist[i] <= tag_hist[i-1];
    end
  end

  // Window position WAIT*S + l is lane l of the current block.
  function automatic sym_rec_t window_pick(input rec_blk_t now, input rec_blk_t [WAIT:1] hist,
                                           input int o, input int pos);
    if (pos >= WAIT * S) return now[o][pos-WAIT*S];
    return hist[WAIT-pos/S][o][pos%S];
  endfunction

  function automatic logic [1:0] tag_pick(input tag_blk_t now, input tag_blk_t [WAIT:1] hist,
                                          input int o, input int pos);
    if (pos >= WAIT * S) return now[o][pos-WAIT*S];
    return hist[WAIT-pos/S][o][pos%S];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      align_ctl <= '0;
    end else if (step) begin
      align_ctl <= '{
          flag: '{valid: ctl_now.valid, sf_start: ctl_now.sf_start, aborted: ctl_now.aborted},
          swap: ctl_now.swap
      };
    end
  end

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      align_sb <= seg_sb;
      for (int o = 0; o < 2; o++) begin
        for (int l = 0; l < S; l++) begin
          if (o == int'(ctl_now.ref_out)) begin
            align_rec[o][l] <= seg_rec[o][l];
          end else begin
            align_rec[o][l] <=
                window_pick(seg_rec, seg_hist, o, WAIT * S + l - int'(ctl_now.delay));
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      align_tag <= '0;
    end else if (step) begin
      for (int o = 0; o < 2; o++) begin
        for (int l = 0; l < S; l++) begin
          if (o == int'(ctl_now.ref_out)) begin
            align_tag[o][l] <= seg_tag[o][l];
          end else begin
            align_tag[o][l] <= tag_pick(seg_tag, tag_hist, o, WAIT * S + l - int'(ctl_now.delay));
          end
        end
      end
    end
  end

  // ===========================================================================
  // Header votes with final correction tags
  // ===========================================================================
  // Every later header resolves the quarter turn again from its own symbols,
  // so an anchor taken while the carrier settled does not persist.
  sym_blk_t            align_r;
  ksb_blk_t            align_ksb;
  logic     [1:0][1:0] rot_tagged;
  logic     [1:0]      tagged_formed;
  logic     [1:0]      tagged_fresh;
  logic     [1:0][1:0] tagged_prev;
  logic     [1:0]      tagged_prev_ok;
  logic     [1:0]      tagged_agree;

  // Released blocks are all settled, so the later headers need no flag
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [1:0]      tagged_settled;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int o = 0; o < 2; o++) begin
      for (int l = 0; l < S; l++) begin
        align_r[o][l]   = align_rec[o][l].r;
        align_ksb[o][l] = align_rec[o][l].ksb;
      end
    end
  end

  dl_frame_vote u_tagged_vote (
      .clk          (clk),
      .rst_n        (rst_n),
      .step         (step),
      .live         (align_sb.live && align_ctl.flag.valid),
      .block_settled(1'b1),
      .r            (align_r),
      .ksb          (align_ksb),
      .tag          (align_tag),
      .rot_new      (rot_tagged),
      .formed       (tagged_formed),
      .settled      (tagged_settled)
  );

  // A vote re-anchors only when it repeats the previous one, because a slip
  // taken far behind a header leaves that header's tags without it.
  always_comb begin
    for (int o = 0; o < 2; o++) begin
      tagged_agree[o] = tagged_formed[o] && tagged_prev_ok[o] && (rot_tagged[o] == tagged_prev[o]);
    end
  end

  // ===========================================================================
  // Stage SEG+4: rotation and swap
  // ===========================================================================
  logic      [1:0][  1:0]      rot_cur;
  logic      [1:0][  1:0]      rot_base;
  logic      [1:0][  1:0]      tag_base;
  logic      [1:0][  1:0]      tag_use;
  logic      [1:0][S-1:0][1:0] turn;
  logic                        anchor;
  logic                        released;
  logic      [1:0]             retake;
  rec_blk_t                    turn_rec;
  blk_sb_t                     turn_sb;
  blk_flag_t                   turn_flag;

  function automatic logic signed [SYM_W-1:0] sat_neg(input logic signed [SYM_W-1:0] value);
    if (value == {1'b1, {(SYM_W - 1) {1'b0}}}) return {1'b0, {(SYM_W - 1) {1'b1}}};
    return -value;
  endfunction

  // A negated rail mirrors its level index, i to L - 1 - i
  logic [2:0] level_mask;

  always_comb begin
    unique case (turn_fmt)
      FMT_16QAM: level_mask = 3'd3;
      FMT_64QAM: level_mask = 3'd7;
      default:   level_mask = 3'd1;
    endcase
  end

  function automatic sym_rec_t rotate(input sym_rec_t rec, input logic [1:0] quarter,
                                      input logic [2:0] mask);
    sym_rec_t       result;
    logic     [2:0] dec_i;
    logic     [2:0] dec_q;
    result = rec;
    dec_i  = rec.dec[2:0];
    dec_q  = rec.dec[5:3];
    unique case (quarter)
      2'd1: begin
        result.r.re     = rec.r.im;
        result.r.im     = sat_neg(rec.r.re);
        result.dec[2:0] = dec_q;
        result.dec[5:3] = dec_i ^ mask;
      end
      2'd2: begin
        result.r.re     = sat_neg(rec.r.re);
        result.r.im     = sat_neg(rec.r.im);
        result.dec[2:0] = dec_i ^ mask;
        result.dec[5:3] = dec_q ^ mask;
      end
      2'd3: begin
        result.r.re     = sat_neg(rec.r.im);
        result.r.im     = rec.r.re;
        result.dec[2:0] = dec_q ^ mask;
        result.dec[5:3] = dec_i;
      end
      default: ;
    endcase
    return result;
  endfunction

  // The header rotation is taken at every superframe start until one is
  // released, and the pilot tags carry every later change.
  assign anchor = align_ctl.flag.sf_start && !turn_flag.valid;

  // Release only from an anchor whose headers passed after the frequency settled
  assign released = align_ctl.flag.valid &&
      (turn_flag.valid || (align_ctl.flag.sf_start && (&rot_settled)));

  always_comb begin
    for (int o = 0; o < 2; o++) begin
      retake[o] = !anchor && align_ctl.flag.sf_start && (tagged_fresh[o] || tagged_agree[o]);
      if (anchor) begin
        rot_base[o] = rot_new[o];
        tag_use[o]  = align_tag[o][0];
      end else if (retake[o]) begin
        rot_base[o] = rot_tagged[o];
        tag_use[o]  = 2'd0;
      end else begin
        rot_base[o] = rot_cur[o];
        tag_use[o]  = tag_base[o];
      end
      for (int l = 0; l < S; l++) turn[o][l] = rot_base[o] + align_tag[o][l] - tag_use[o];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rot_cur        <= '0;
      tag_base       <= '0;
      tagged_fresh   <= '0;
      tagged_prev    <= '0;
      tagged_prev_ok <= '0;
      frame_rot      <= '0;
      turn_flag      <= '0;
    end else if (step) begin
      rot_cur  <= rot_base;
      tag_base <= tag_use;
      for (int o = 0; o < 2; o++) begin
        tagged_fresh[o] <= !anchor && (tagged_fresh[o] || tagged_agree[o]) && !retake[o];
        if (anchor) begin
          tagged_prev_ok[o] <= 1'b0;
        end else if (tagged_formed[o]) begin
          tagged_prev[o]    <= rot_tagged[o];
          tagged_prev_ok[o] <= 1'b1;
        end
      end
      turn_flag <= '{
          valid: released,
          sf_start: align_ctl.flag.sf_start && released,
          aborted: align_ctl.flag.aborted && turn_flag.valid
      };
      if (align_ctl.flag.sf_start) begin
        frame_rot[0] <= turn[align_ctl.swap][0];
        frame_rot[1] <= turn[!align_ctl.swap][0];
      end
    end
  end

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      turn_sb <= align_sb;
      for (int o = 0; o < 2; o++) begin
        for (int l = 0; l < S; l++) begin
          turn_rec[o][l] <= rotate(align_rec[o^int'(align_ctl.swap)][l],
                                   turn[o^int'(align_ctl.swap)][l], level_mask);
        end
      end
    end
  end

  // ===========================================================================
  // Output delay
  // ===========================================================================
  logic      [BLOCK_W-1:0] pad_data;
  blk_flag_t [      PAD:1] flag_line;
  logic                    filled;
  rec_blk_t                pad_rec;
  blk_sb_t                 pad_sb;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flag_line <= '0;
      fill_cnt  <= '0;
    end else if (step) begin
      flag_line[1] <= turn_flag;
      for (int i = 2; i <= PAD; i++) flag_line[i] <= flag_line[i-1];
      if (!filled) fill_cnt <= fill_cnt + 1'b1;
    end
  end

  assign filled = int'(fill_cnt) == LAT_FRAME;

  dl_frame_delay #(
      .WIDTH (BLOCK_W),
      .LENGTH(PAD)
  ) u_pad_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .step (step),
      .din  ({turn_sb, turn_rec}),
      .dout (pad_data)
  );

  assign {pad_sb, pad_rec} = pad_data;

  // Block data is unknown until the pipeline has filled once after a reset.
  // The sequence number is forced to zero so that no commit target matches.
  assign out_sb            = filled ? pad_sb : '0;
  assign out_valid         = flag_line[PAD].valid;
  assign out_sf_start      = flag_line[PAD].sf_start;
  assign out_abort         = flag_line[PAD].aborted;

  always_comb begin
    for (int o = 0; o < 2; o++) begin
      for (int l = 0; l < S; l++) begin
        out_r[o][l]   = pad_rec[o][l].r;
        out_dec[o][l] = pad_rec[o][l].dec;
        out_ksb[o][l] = filled ? pad_rec[o][l].ksb : '0;
      end
    end
  end

endmodule
