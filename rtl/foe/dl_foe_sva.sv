// =============================================================================
// dl_foe_sva.sv : dl_foe checker, bound into every instance
// =============================================================================

module dl_foe_sva
  import dl_pkg::*;
#(
    localparam int LEN_W = 17,
    localparam int PHASE_G = 10,
    localparam int COUNT_W = 9,
    localparam int AVG_W = 27,
    localparam logic signed [15:0] FREQ_MAX = 16'sd4095
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 step,
    input logic                                 live_in,
    input logic                                 update,
    input logic                                 run,
    input logic        [        4:0]            gear,
    input logic                                 avg_load,
    input logic        [  AVG_W-1:0]            avg_re,
    input logic        [  AVG_W-1:0]            avg_im,
    input logic signed [PHASE_W-1:0]            freq,
    input logic                                 da_load,
    input logic                                 da_update,
    input logic                                 load_made,
    input logic                                 pilot_made,
    input logic                                 loaded,
    input logic                                 settled,
    input logic                                 lock_set,
    input logic                                 lock_restart,
    input logic                                 lock_valid,
    input logic                                 mapped,
    input logic                                 map_taken,
    input logic                                 load,
    input logic                                 frame_change,
    input logic        [        1:0]            enter_header,
    input logic        [  POS_W-1:0]            first       [2],
    input logic signed [PHASE_G-1:0]            phase       [2],
    input logic        [COUNT_W-1:0]            count       [2],
    input logic        [  LEN_W-1:0]            length,
    input logic        [        7:0]            period,
    input logic        [        7:0]            groups,
    input logic                                 map_valid,
    input seq_t                                 map_target,
    input logic        [        1:0][POS_W-1:0] map_pos,
    input logic        [        1:0]            map_hdr_sel,
    input sym_blk_t                             out_data,
    input phase_t      [SYMBOLS-1:0]            out_phase,
    input ksb_blk_t                             out_ksb
);

  localparam int LEAD = 3;

  // ===========================================================================
  // Frequency loop
  // ===========================================================================
  a_freq_range :
  assert property (@(posedge clk) disable iff (!rst_n) (freq <= FREQ_MAX) && (freq >= -FREQ_MAX));

  a_freq_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !(step && (update || !run)) |=> $stable(
      freq
  ));

  a_stop_clears_loop :
  assert property (@(posedge clk) disable iff (!rst_n) step && !run |=> (freq == 0) && !loaded);

  a_void_no_update :
  assert property (@(posedge clk) disable iff (!rst_n) !live_in |-> !update);

  a_gear_steps_on_update :
  assert property (@(posedge clk) disable iff (!rst_n) !(step && (update || !run)) |=> $stable(
      gear
  ));

  a_average_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !avg_load |=> $stable(
      avg_re
  ) && $stable(
      avg_im
  ));

  // ===========================================================================
  // Data-aided path
  // ===========================================================================
  a_da_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) !(da_load && da_update));

  a_load_once :
  assert property (@(posedge clk) disable iff (!rst_n) load_made |-> !loaded);

  a_load_sets_flag :
  assert property (@(posedge clk) disable iff (!rst_n) load_made && !(step && map_taken) |=> loaded);

  a_pilot_after_load :
  assert property (@(posedge clk) disable iff (!rst_n) pilot_made |-> !load_made);

  a_stop_clears_tag :
  assert property (@(posedge clk) disable iff (!rst_n) step && !run |=> !settled);

  a_tag_kept :
  assert property (@(posedge clk) disable iff (!rst_n) settled && !(step && !run) |=> settled);

  // Only the second passing window in a row sets the tag
  a_tag_on_pass :
  assert property (@(posedge clk) disable iff (!rst_n) !settled ##1 settled |-> $past(lock_set));

  a_window_restart :
  assert property (@(posedge clk) disable iff (!rst_n) lock_restart |=> !lock_valid);

  c_tag_set :
  cover property (@(posedge clk) disable iff (!rst_n) !settled ##1 settled);

  c_coarse_loaded :
  cover property (@(posedge clk) disable iff (!rst_n) load_made);

  c_pilot_update :
  cover property (@(posedge clk) disable iff (!rst_n) pilot_made);

  c_settled_qam :
  cover property (@(posedge clk) disable iff (!rst_n) settled && loaded);

  logic [4:0] gear_last;

  always_ff @(posedge clk) gear_last <= gear;

  a_gear_rises_by_one :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && gear != gear_last |-> (gear == gear_last + 5'd1) || (gear == '0));

  // ===========================================================================
  // Superframe position counters
  // ===========================================================================
  for (genvar o = 0; o < 2; o++) begin : g_out
    a_first_in_frame :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && mapped && $stable(
        length
    ) |-> LEN_W'(first[o]) < length);

    a_phase_in_group :
    assert property (@(posedge clk) disable iff (!rst_n)
        mapped |-> (phase[o] >= -PHASE_G'(HDR_LEN)) && (phase[o] < $signed(
        {2'b00, period}
    )));

    a_count_in_frame :
    assert property (@(posedge clk) disable iff (!rst_n)
        mapped && (phase[o] >= 0) |-> count[o] < COUNT_W'(groups));
  end

  // A change of P or M outside the header of both outputs drops the mapping
  a_change_unmaps :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && frame_change && !(&enter_header) |=> !mapped);

  a_change_keeps :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && frame_change && (&enter_header) && (mapped || load) |=> mapped);

  c_change_unmaps :
  cover property (@(posedge clk) disable iff (!rst_n)
      step && frame_change && !(&enter_header) && mapped);

  c_change_keeps :
  cover property (@(posedge clk) disable iff (!rst_n)
      step && frame_change && (&enter_header) && mapped);

  // ===========================================================================
  // Marks follow the superframe order within a block
  // ===========================================================================
  // With P >= 16 a header is followed by a header or pilot 0, and a pilot by
  // data.
  for (genvar o = 0; o < 2; o++) begin : g_order
    for (genvar i = 1; i < SYMBOLS; i++) begin : g_lane
      a_after_header :
      assert property (@(posedge clk) disable iff (!rst_n)
          step |=> !((out_ksb[o][i-1].mark == MARK_HEADER) && (out_ksb[o][i].mark == MARK_DATA)));

      a_after_pilot :
      assert property (@(posedge clk) disable iff (!rst_n)
          step |=> !((out_ksb[o][i-1].mark == MARK_PILOT) && (out_ksb[o][i].mark != MARK_DATA)));
    end
  end

  // ===========================================================================
  // Mapping steady for the pilot count division
  // ===========================================================================
  logic [     1:0][POS_W-1:0] pos_hist   [LEAD];
  logic [     1:0]            sel_hist   [LEAD];
  logic [LEAD-1:0]            valid_hist;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_hist <= '0;
    end else if (step) begin
      valid_hist  <= {valid_hist[LEAD-2:0], map_valid};
      pos_hist[0] <= map_pos;
      sel_hist[0] <= map_hdr_sel;
      for (int i = 1; i < LEAD; i++) begin
        pos_hist[i] <= pos_hist[i-1];
        sel_hist[i] <= sel_hist[i-1];
      end
    end
  end

  for (genvar i = 0; i < LEAD; i++) begin : g_lead
    a_map_steady :
    assert property (@(posedge clk) disable iff (!rst_n)
        step && load |-> valid_hist[i] && (pos_hist[i] == map_pos));
  end

  a_target_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) step && load |-> &valid_hist);

  // ===========================================================================
  // Output held between steps
  // ===========================================================================
  a_output_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !step |=> $stable(
      out_data
  ) && $stable(
      out_phase
  ) && $stable(
      out_ksb
  ));

  c_mapping_taken :
  cover property (@(posedge clk) disable iff (!rst_n) step && load);

  c_clamped :
  cover property (@(posedge clk) disable iff (!rst_n) (freq == FREQ_MAX) || (freq == -FREQ_MAX));

  logic unused;
  assign unused = ^{map_target, sel_hist[LEAD-1]};

endmodule

bind dl_foe dl_foe_sva u_foe_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .step        (in.step),
    .live_in     (live_in),
    .update      (u_det.update_q),
    .run         (ctl.foe_run),
    .gear        (u_det.gear_q),
    .avg_load    (u_det.step && u_det.live_sum),
    .avg_re      (u_det.avg_re_q),
    .avg_im      (u_det.avg_im_q),
    .freq        (freq),
    .da_load     (u_da.load),
    .da_update   (u_da.update),
    .load_made   (load_made),
    .pilot_made  (pilot_made),
    .loaded      (loaded),
    .settled     (settled),
    .lock_set    (u_det.lock_pass && u_det.pass_prev_q),
    .lock_restart((u_det.step && !u_det.run) || load_made),
    .lock_valid  (u_det.mean_valid_q),
    .map_taken   (da_restart),
    .mapped      (mapped),
    .load        (u_ksb.load),
    .frame_change(frame_change),
    .enter_header(u_ksb.enter_header),
    .first       (u_ksb.first_q),
    .phase       (u_ksb.phase_q),
    .count       (u_ksb.count_q),
    .length      (u_ksb.length_q),
    .period      (active.pilot_period),
    .groups      (active.pilot_groups),
    .map_valid   (map.valid),
    .map_target  (map.target),
    .map_pos     (map.pos),
    .map_hdr_sel (map.hdr_sel),
    .out_data    (out.data),
    .out_phase   (out.foe_phase),
    .out_ksb     (out.ksb)
);
