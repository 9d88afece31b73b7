// =============================================================================
// tb_top_cov.sv : top-level functional cover points
// =============================================================================

module tb_top_cov
  import dl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic dp_reset,
    input cfg_t cfg,
    input logic commit_done,
    input acq_e acq_state,
    input logic eq_run,
    input err_mode_e ctl_err_mode,
    input logic eb_slip,
    input logic shift_done,
    input logic cent_shift,
    input logic fifo_drop,
    input logic frame_lock,
    input logic frame_loss,
    input logic [1:0] frame_cslip,
    input logic snap_done,
    input logic snap_cancel,
    input logic tvalid,
    input logic tready,
    input logic tlast,
    input logic [TUSER_W-1:0] tuser
);

  logic       beat;
  logic       track_seen;
  logic       reacquired;
  acq_e       acq_last;
  logic [2:0] reset_history;
  logic       reset_left;
  logic [1:0] err_mode;
  logic       cpr_bps;

  assign beat = tvalid && tready;

  // Tracking after a loss of tracking
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acq_last   <= ACQ_AGC;
      track_seen <= 1'b0;
      reacquired <= 1'b0;
    end else begin
      acq_last   <= acq_state;
      reacquired <= 1'b0;
      if (acq_state == ACQ_TRACK && acq_last != ACQ_TRACK) begin
        reacquired <= track_seen;
        track_seen <= 1'b1;
      end
    end
  end

  // Datapath out of reset
  // The settings are sampled two cycles after dp_reset falls, because dl_csr
  // loads the shadow set into the configuration until the cycle after.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_history <= '1;
    end else begin
      reset_history <= {reset_history[1:0], dp_reset};
    end
  end

  assign reset_left = reset_history[2] && !reset_history[1];

  // Error mode and phase estimator in force
  assign err_mode = cfg.err_force ? cfg.err_mode : ctl_err_mode;
  assign cpr_bps = cfg.cpr_bps || cfg.fmt != FMT_QPSK;

  // ===========================================================================
  // Settings in force at each commit and when the datapath leaves reset
  // ===========================================================================
  covergroup cg_settings @(posedge clk iff (rst_n && (commit_done || reset_left)));
    cp_taps: coverpoint cfg.num_taps {
      bins taps_8 = {8};
      bins taps_12 = {12};
      bins taps_16 = {16};
      bins taps_20 = {20};
      bins taps_24 = {24};
    }
    cp_samp: coverpoint cfg.num_samp {
      bins samp_min = {4}; bins samp_mid = {[5 : 31]}; bins samp_all = {SYMBOLS};
    }
    cp_window: coverpoint cfg.cpr_window {
      bins window_8 = {8}; bins window_mid = {[9 : 63]}; bins window_64 = {64};
    }
    cp_mu: coverpoint cfg.mu_shift {
      bins mu_low = {[8 : 10]}; bins mu_mid = {[11 : 13]}; bins mu_high = {[14 : 16]};
    }
  endgroup

  // ===========================================================================
  // Events
  // ===========================================================================
  covergroup cg_events @(posedge clk iff rst_n);
    cp_slip: coverpoint eb_slip {bins hit = {1};}
    cp_shift: coverpoint shift_done {bins hit = {1};}
    cp_centroid: coverpoint cent_shift {bins hit = {1};}
    cp_abort: coverpoint (beat && tlast && tuser[2]) {bins hit = {1};}
    cp_discontinuity: coverpoint (beat && tuser[1]) {bins hit = {1};}
    cp_fifo_drop: coverpoint fifo_drop {bins hit = {1};}
    cp_dp_reset: coverpoint dp_reset {bins hit = {1};}
    cp_commit: coverpoint commit_done {bins hit = {1};}
    cp_snapshot: coverpoint snap_done {bins hit = {1};}
    cp_snap_cancel: coverpoint snap_cancel {bins hit = {1};}
    cp_lock: coverpoint frame_lock {bins hit = {1};}
    cp_loss: coverpoint frame_loss {bins hit = {1};}
    cp_reacquire: coverpoint reacquired {bins hit = {1};}
    cp_state: coverpoint acq_state {
      bins agc = {ACQ_AGC};
      bins timing = {ACQ_TIMING};
      bins cma = {ACQ_CMA};
      bins frame = {ACQ_FRAME};
      bins track = {ACQ_TRACK};
    }
  endgroup

  // ===========================================================================
  // Format, error mode, phase estimator and slips while the equalizer runs
  // ===========================================================================
  // The mode value 3 acts as CMA.
  covergroup cg_modes @(posedge clk iff (rst_n && eq_run));
    cp_format: coverpoint cfg.fmt {
      bins qpsk = {FMT_QPSK}; bins qam16 = {FMT_16QAM}; bins qam64 = {FMT_64QAM};
    }
    cp_err_mode: coverpoint err_mode {
      bins cma = {ERR_CMA, 2'd3}; bins rde = {ERR_RDE}; bins dd = {ERR_DD};
    }
    cp_cpr: coverpoint cpr_bps {bins vv = {0}; bins bps = {1};}
    cp_cycle_slip_x: coverpoint frame_cslip[0] {bins hit = {1};}
    cp_cycle_slip_y: coverpoint frame_cslip[1] {bins hit = {1};}
  endgroup

  cg_settings settings_cov = new;
  cg_events   events_cov = new;
  cg_modes    modes_cov = new;

endmodule

bind dl_top tb_top_cov u_tb_top_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .dp_reset    (dp_reset),
    .cfg         (cfg_link.cfg),
    .commit_done (mon_link.commit_done),
    .acq_state   (mon_link.state),
    .eq_run      (ctl_link.eq_run),
    .ctl_err_mode(ctl_link.err_mode),
    .eb_slip     (stat_link.eb_slip),
    .shift_done  (stat_link.shift_done),
    .cent_shift  (stat_link.cent_shift),
    .fifo_drop   (stat_link.fifo_drop),
    .frame_lock  (stat_link.frame_lock),
    .frame_loss  (stat_link.frame_loss),
    .frame_cslip (stat_link.frame_cslip),
    .snap_done   (mon_link.snap_done),
    .snap_cancel (mon_link.snap_cancel),
    .tvalid      (m_axis_tvalid),
    .tready      (m_axis_tready),
    .tlast       (m_axis_tlast),
    .tuser       (m_axis_tuser)
);
