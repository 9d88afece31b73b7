// =============================================================================
// dl_interp_gbx_fv.sv : proof harness of the gearbox with tagged symbols
// =============================================================================

module dl_interp_gbx_fv
  import dl_pkg::*;
(
    input logic                clk,
    input logic                step,
    input logic   [ CNT_W-1:0] itp_count,
    input logic   [       3:0] strobe_seed,
    input logic                cfg_mark,
    input logic   [GAIN_W-1:0] agc_gain,
    input logic   [LOCK_W-1:0] ted_lock,
    input logic                frame_req,
    input seq_t                frame_target,
    input shift_e              frame_dir,
    input logic                eq_req,
    input seq_t                eq_target,
    input shift_e              eq_dir
);

  localparam int S = SYMBOLS;
  localparam int TAG_W = 4;
  localparam int INDEX_W = TAG_W - 1;

  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [INDEX_W-1:0] index_t;

  // ===========================================================================
  // Reset in the first cycle only
  // ===========================================================================
  logic rst_n = 1'b0;

  always @(posedge clk) rst_n <= 1'b1;

  // ===========================================================================
  // Interpolants tagged with their strobe number
  // ===========================================================================
  // The strobe counter starts from a free value during reset, so both start
  // phases are covered while every other register may start at zero.
  // Only the real rail of pol 0 carries the tag, because every rail takes the
  // same path and the other rails only slow the solver. The tag is the strobe
  // number modulo 16, so symbols are numbered modulo 8, which keeps the solver
  // off wide adders. A run of exactly eight unreported symbols would escape the
  // order check, but not the symbol balance.
  tag_t     strobe;
  logic     itp_on_time;
  itp_blk_t itp_data;

  always @(posedge clk) begin
    if (!rst_n) strobe <= strobe_seed;
    else if (step) strobe <= strobe + tag_t'(itp_count);
  end

  assign itp_on_time = !strobe[0];

  always_comb begin
    itp_data = '0;
    for (int m = 0; m < ITP_LANES; m++) begin
      for (int pol = 0; pol < 2; pol++) begin
        if (CNT_W'(m) < itp_count && pol == 0) begin
          itp_data[pol][m].re = SMP_W'(tag_t'(strobe + tag_t'(m)));
        end
      end
    end
  end

  always_comb assume (itp_count <= CNT_W'(ITP_LANES));

  // ===========================================================================
  // Requesters hold a request until it is answered
  // ===========================================================================
  logic                  rel_next;
  smp_blk_t              out_data;
  blk_sb_t               out_sb;
  logic     [       1:0] start_cnt;
  seq_t                  start_seq;
  seq_t                  rel_seq;
  logic                  rel_valid;
  logic                  eb_slip;
  logic     [SLIP_W-1:0] eb_slip_syms;
  logic                  shift_done;
  logic                  frame_done;
  logic                  frame_reject;
  logic                  eq_done;
  logic                  eq_reject;
  logic                  frame_wait;
  seq_t                  frame_last_target;
  shift_e                frame_last_dir;
  logic                  eq_wait;
  seq_t                  eq_last_target;
  shift_e                eq_last_dir;

  always @(posedge clk) begin
    frame_wait        <= rst_n && frame_req && !frame_done && !frame_reject;
    frame_last_target <= frame_target;
    frame_last_dir    <= frame_dir;
    eq_wait           <= rst_n && eq_req && !eq_done && !eq_reject;
    eq_last_target    <= eq_target;
    eq_last_dir       <= eq_dir;
  end

  // Targets stay a few blocks ahead, well inside half the sequence range. The
  // gain and lock fields only ride along, so they are held at zero.
  localparam seq_t REACH = seq_t'(32);

  always_comb begin
    assume (agc_gain == '0 && ted_lock == '0);
`ifdef FV_NO_SHIFT
    assume (!frame_req && !eq_req);
`endif
    if (frame_req) assume (seq_t'(frame_target - start_seq) < REACH);
    if (eq_req) assume (seq_t'(eq_target - start_seq) < REACH);
    if (frame_wait)
      assume (frame_req && frame_target == frame_last_target && frame_dir == frame_last_dir);
    if (eq_wait) assume (eq_req && eq_target == eq_last_target && eq_dir == eq_last_dir);
  end

  // ===========================================================================
  // Design
  // ===========================================================================

  dl_interp_gbx u_gbx (
      .clk         (clk),
      .rst_n       (rst_n),
      .step        (step),
      .itp_count   (itp_count),
      .itp_on_time (itp_on_time),
      .itp_data    (itp_data),
      .cfg_mark    (cfg_mark),
      .agc_gain    (agc_gain),
      .ted_lock    (ted_lock),
      .frame_req   (frame_req),
      .frame_target(frame_target),
      .frame_dir   (frame_dir),
      .frame_done  (frame_done),
      .frame_reject(frame_reject),
      .eq_req      (eq_req),
      .eq_target   (eq_target),
      .eq_dir      (eq_dir),
      .eq_done     (eq_done),
      .eq_reject   (eq_reject),
      .rel_next    (rel_next),
      .out_data    (out_data),
      .out_sb      (out_sb),
      .start_cnt   (start_cnt),
      .start_seq   (start_seq),
      .rel_seq     (rel_seq),
      .rel_valid   (rel_valid),
      .eb_slip     (eb_slip),
      .eb_slip_syms(eb_slip_syms),
      .shift_done  (shift_done)
  );

`ifndef FV_NO_DATA
  // ===========================================================================
  // Released stream follows the strobes
  // ===========================================================================
  // Each released symbol must be the next strobe pair after the one released
  // before it, apart from the gaps that the slip marking counts, the dropped
  // symbol and the repeated one.
  logic out_valid;
  logic have_next;
  index_t next_index;
  logic have_last;
  index_t last_index;

  logic [S-1:0] pair_ok;
  index_t [S-1:0] index;
  logic dropped_ok;
  index_t dropped_index;
  logic order_ok;
  index_t expect_index;
  logic [TAG_W:0] gaps;
  logic [INDEX_W-1:0] gap;

  always @(posedge clk) out_valid <= rst_n && rel_next;

  function automatic logic sample_ok(input smp_t a, input smp_t b, input tag_t tag);
    return (a.re == SMP_W'(tag)) && (a.im == '0) && (b == '0);
  endfunction

  always_comb begin
    for (int j = 0; j < S; j++) begin
      tag_t on_tag;
      on_tag = tag_t'(out_data[0][2*j].re);
      index[j] = on_tag[TAG_W-1:1];
      pair_ok[j] = !on_tag[0] && sample_ok(out_data[0][2*j], out_data[1][2*j], on_tag) &&
          sample_ok(out_data[0][2*j+1], out_data[1][2*j+1], on_tag + tag_t'(1));
    end
    begin
      tag_t drop_tag;
      drop_tag = tag_t'(out_sb.dropped[0][0].re);
      dropped_index = drop_tag[TAG_W-1:1];
      dropped_ok = !drop_tag[0] && sample_ok(out_sb.dropped[0][0], out_sb.dropped[1][0], drop_tag)
          && sample_ok(out_sb.dropped[0][1], out_sb.dropped[1][1], drop_tag + tag_t'(1));
    end

    order_ok = 1'b1;
    gaps = '0;
    expect_index = next_index;
    if (out_sb.shift == SHIFT_DROP) begin
      gap  = dropped_index - expect_index;
      gaps = gaps + (TAG_W + 1)'(gap);
      order_ok &= dropped_ok && !gap[INDEX_W-1];
      expect_index = dropped_index + index_t'(1);
    end
    for (int j = 0; j < S; j++) begin
      if (j == 0 && out_sb.shift == SHIFT_REPEAT) begin
        order_ok &= have_last && (index[0] == last_index);
      end else begin
        gap  = index[j] - expect_index;
        gaps = gaps + (TAG_W + 1)'(gap);
        order_ok &= !gap[INDEX_W-1];
        expect_index = index[j] + index_t'(1);
      end
    end
    if (!have_next) begin
      order_ok = 1'b1;
      gaps = (TAG_W + 1)'(out_sb.slip ? out_sb.slip_syms : '0);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      have_next <= 1'b0;
      have_last <= 1'b0;
    end else if (out_valid) begin
      have_next  <= 1'b1;
      next_index <= index[S-1] + index_t'(1);
      have_last  <= 1'b1;
      last_index <= index[S-1];
    end
  end

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      assert (&pair_ok);
      assert (order_ok);
      assert (index_t'(gaps) == index_t'(out_sb.slip ? out_sb.slip_syms : '0));
      assert (out_sb.slip == (out_sb.slip_syms != '0));
    end
  end
`endif

endmodule
