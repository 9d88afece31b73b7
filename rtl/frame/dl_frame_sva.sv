// =============================================================================
// dl_frame_sva.sv : dl_frame handshake and invariant checks
// =============================================================================

module dl_frame_sva
  import dl_pkg::*;
#(
    localparam int DS         = 5,
    localparam int CTRL_DELAY = LAT_CPR + SEG_BLOCKS + 1 - DS,
    localparam int NEVENT     = (SYMBOLS + 15) / 16,
    localparam int IDX_W      = $clog2((SEG_BLOCKS + 1) * SYMBOLS),
    localparam int SPAN       = 128
) (
    input logic clk,
    input logic rst_n,
    input logic search_step,
    input logic in_step,

    // Gearbox requests
    input logic   req,
    input seq_t   target,
    input shift_e dir,
    input logic   done,
    input logic   reject,

    // Mapping
    input logic                   map_valid,
    input seq_t                   map_target,
    input logic [ 1:0]            map_hdr_sel,
    input logic [ 1:0][POS_W-1:0] map_pos,
    input logic [15:0]            sf_len,

    // Output flags
    input logic out_valid,
    input logic out_sf_start,
    input logic out_abort,
    input logic out_settled,

    // Controller internals
    input logic [ 2:0] state,
    input logic [ 4:0] delay,
    input logic [12:0] sf_cnt,
    input logic [12:0] sf_blocks,
    input logic        relock,
    input seq_t        eval_seq_held,
    input logic        ctl_valid,
    input seq_t        seg_seq,

    // Cycle-slip decisions
    input logic [1:0][NEVENT-1:0]            slip_on,
    input logic [1:0][NEVENT-1:0][IDX_W-1:0] slip_start,
    input logic [1:0][NEVENT-1:0][IDX_W-1:0] slip_pilot,
    input logic [1:0]                        pilot_any,
    input logic [1:0]                        pilot_over,
    input logic [1:0]                        slip,
    input logic                              stage1_valid,
    input seq_t                              stage1_seq
);

  localparam logic [2:0] TRACK = 3'd5;

  default clocking cb @(posedge clk);
  endclocking

  // ===========================================================================
  // Checks start after the first reset
  // ===========================================================================
  // The datapath reset is itself a register in the top, so it can read high
  // in the first cycle before any reset was applied. The initial value holds
  // the checks off until rst_n has been seen low once.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  default disable iff (!rst_n || !reset_seen);

  // ===========================================================================
  // Shift request handshake
  // ===========================================================================
  a_req_hold :
  assert property (req && !done && !reject |=> req && $stable(target) && $stable(dir));

  a_req_gap :
  assert property (req && (done || reject) |=> !req);

  a_req_dir :
  assert property (req |-> dir == SHIFT_DROP || dir == SHIFT_REPEAT);

  // ===========================================================================
  // Mapping
  // ===========================================================================
  a_map_steady :
  assert property ($past(
      rst_n
  ) && map_valid && $past(
      map_valid
  ) |-> $stable(
      map_target
  ) && $stable(
      map_hdr_sel
  ) && $stable(
      map_pos
  ));

  a_map_sel :
  assert property (map_valid |-> map_hdr_sel[0] != map_hdr_sel[1]);

  a_map_pos :
  assert property (map_valid |-> 16'(map_pos[0]) < sf_len && 16'(map_pos[1]) < sf_len);

  // ===========================================================================
  // Controller invariants
  // ===========================================================================
  a_state_legal :
  assert property (state <= TRACK);

  a_delay_range :
  assert property (delay <= 5'd16);

  a_sf_cnt_range :
  assert property (state == TRACK && !relock |-> sf_cnt < sf_blocks);

  a_map_track :
  assert property (map_valid == (state == TRACK));

  // ===========================================================================
  // Output flags
  // ===========================================================================
  a_start_valid :
  assert property (out_sf_start |-> out_valid);

  a_abort_invalid :
  assert property (out_abort |-> !out_valid);

  // Release at a superframe start of a block decided with a settled frequency
  a_release_start :
  assert property ($rose(out_valid) |-> out_sf_start && out_settled);

  // ===========================================================================
  // Block flags meet their block at the alignment stage
  // ===========================================================================
  seq_t [CTRL_DELAY:1] seq_line;
  logic [CTRL_DELAY:1] seq_known;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_known <= '0;
    end else if (in_step) begin
      seq_line[1]  <= eval_seq_held;
      seq_known[1] <= 1'b1;
      for (int i = 2; i <= CTRL_DELAY; i++) begin
        seq_line[i]  <= seq_line[i-1];
        seq_known[i] <= seq_known[i-1];
      end
    end
  end

  a_flag_block :
  assert property (in_step && ctl_valid && seq_known[CTRL_DELAY] |-> seg_seq == seq_line[CTRL_DELAY]);

  // ===========================================================================
  // Cycle slips
  // ===========================================================================
  for (genvar o = 0; o < 2; o++) begin : g_slip
    for (genvar e = 0; e < NEVENT; e++) begin : g_event
      a_slip_span :
      assert property (slip_on[o][e] |-> slip_start[o][e] >= slip_pilot[o][e] &&
                       slip_start[o][e] - slip_pilot[o][e] <= IDX_W'(SPAN - 1));
    end

    a_slip_at_pilot :
    assert property ($past(rst_n) && slip[o] |-> $past(in_step && pilot_any[o]));

    // Every pilot of a decided block has a decision slot
    a_slip_slots :
    assert property (in_step |-> !pilot_over[o]);
  end

  // The block flag that gates the pilot decisions belongs to the stage 1 block
  a_stage1_flag :
  assert property (in_step && stage1_valid && seq_known[LAT_CPR-DS] |-> stage1_seq == seq_line[LAT_CPR-DS]);

  // Both symbol-domain step copies are equal in every cycle
  a_step_copies :
  assert property (search_step == in_step);

endmodule

bind dl_frame dl_frame_sva u_frame_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .search_step  (search.step),
    .in_step      (in.step),
    .req          (shift.req),
    .target       (shift.target),
    .dir          (shift.dir),
    .done         (shift.done),
    .reject       (shift.reject),
    .map_valid    (map.valid),
    .map_target   (map.target),
    .map_hdr_sel  (map.hdr_sel),
    .map_pos      (map.pos),
    .sf_len       (u_ctl.sf_len),
    .out_valid    (out.valid),
    .out_sf_start (out.sf_start),
    .out_abort    (out.abort),
    .out_settled  (out.sb.fo_final),
    .state        (u_ctl.state_q),
    .delay        (u_ctl.delay_q),
    .sf_cnt       (u_ctl.sf_cnt_q),
    .sf_blocks    (u_ctl.sf_blocks),
    .relock       (u_ctl.relock),
    .eval_seq_held(u_ctl.eval_seq_q),
    .ctl_valid    (u_path.ctl_now.valid),
    .seg_seq      (u_path.seg_sb.seq),
    .slip_on      (u_path.u_slip.event_on),
    .slip_start   (u_path.u_slip.event_start),
    .slip_pilot   (u_path.u_slip.event_pilot),
    .pilot_any    (u_path.u_slip.pilot_any),
    .pilot_over   (u_path.u_slip.pilot_over),
    .slip         (u_path.slip),
    .stage1_valid (u_path.ctl_line[dl_pkg::LAT_CPR-5].valid),
    .stage1_seq   (u_path.in_sb_q.seq)
);
