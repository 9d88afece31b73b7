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
    input logic [TUSER_W-1:0] tuser,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [PADDR_W-1:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic pready,
    input logic pslverr,
    input logic irq,
    input logic [31:0] err_status,
    input logic [13:0][15:0] count
);

  // Register offsets and counter indices of the register map
  localparam int A_CTRL = 'h008;
  localparam int A_ERR_STATUS = 'h018;
  localparam int A_IRQ_MASK = 'h01C;
  localparam int A_SHADOW_FIRST = 'h040;
  localparam int A_SHADOW_LAST = 'h088;
  localparam int A_ACQ_TIME_FIRST = 'h0A0;
  localparam int A_ACQ_TIME_LAST = 'h0B8;
  localparam int SHADOW_WORDS = 32;
  localparam int GROUPS = 20;
  localparam int COUNTERS = 14;
  localparam logic [31:0] ERR_ALL = 32'h003F_1FFF;

  logic       beat;
  logic       track_seen;
  logic       reacquired;
  acq_e       acq_last;
  logic [2:0] reset_history;
  logic       reset_left;
  logic [1:0] err_mode;
  logic       cpr_bps;
  logic [1:0] estimator;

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
  assign estimator = (cfg.fmt == FMT_16QAM) ? 2'd2 : (cfg.fmt == FMT_64QAM) ? 2'd3 : {1'b0, cpr_bps};

  // ===========================================================================
  // Register writes seen on the APB port
  // ===========================================================================
  logic                    apb_write;
  int                      write_addr;
  logic [            31:0] byte_mask;
  logic [            31:0] shadow_word    [SHADOW_WORDS];
  logic [SHADOW_WORDS-1:0] shadow_known;
  logic [      GROUPS-1:0] changed;
  logic [      GROUPS-1:0] committed;
  logic                    commit_locked;
  logic [            31:0] irq_mask;
  int                      last_write_reg;
  int                      since_write;

  assign apb_write  = psel && penable && pready && pwrite && !pslverr;
  assign write_addr = int'(paddr);
  assign byte_mask  = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

  // Shadow group of a register offset, -1 outside the shadowed registers
  function automatic int group_of(int addr);
    if (addr >= A_SHADOW_FIRST && addr <= A_SHADOW_LAST) return (addr - A_SHADOW_FIRST) / 4;
    if (addr >= A_ACQ_TIME_FIRST && addr <= A_ACQ_TIME_LAST) return GROUPS - 1;
    return -1;
  endfunction

  function automatic bit commit_written();
    return apb_write && write_addr == A_CTRL && pstrb[0] && pwdata[0];
  endfunction

  // A group counts as changed when a write gives one of its registers a value
  // other than the last one written. The first write after rst_n counts as a
  // change, because the port shows no reset values.
  always_ff @(posedge clk) begin
    int word;
    logic [31:0] value;
    if (!rst_n) begin
      shadow_known   <= '0;
      changed        <= '0;
      committed      <= '0;
      commit_locked  <= 1'b0;
      irq_mask       <= '0;
      last_write_reg <= -1;
      since_write    <= 1000;
    end else begin
      since_write <= (since_write < 1000) ? since_write + 1 : since_write;
      if (apb_write) begin
        last_write_reg <= write_addr;
        since_write    <= 0;
      end
      if (apb_write && group_of(write_addr) >= 0) begin
        word  = (write_addr - A_SHADOW_FIRST) / 4;
        value = (shadow_word[word] & ~byte_mask) | (pwdata & byte_mask);
        if (!shadow_known[word] || value != shadow_word[word])
          changed[group_of(write_addr)] <= 1'b1;
        shadow_word[word]  <= value;
        shadow_known[word] <= 1'b1;
      end
      if (apb_write && write_addr == A_IRQ_MASK)
        irq_mask <= (irq_mask & ~byte_mask) | (pwdata & byte_mask & ERR_ALL);

      // A commit under DP_RESET or with DP_RESET set has no effect of its own
      if (dp_reset || (apb_write && write_addr == A_CTRL && pstrb[0] && pwdata[1])) begin
        changed   <= '0;
        committed <= '0;
      end else if (commit_written()) begin
        committed     <= changed;
        commit_locked <= acq_state == ACQ_TRACK;
        changed       <= '0;
      end
      if (commit_done) committed <= '0;
    end
  end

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
    x_taps_samp: cross cp_taps, cp_samp;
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
    x_format_mode: cross cp_format, cp_err_mode;
    cp_estimator: coverpoint estimator {
      bins qpsk_vv = {0}; bins qpsk_bps = {1}; bins qam16_bps = {2}; bins qam64_bps = {3};
    }
    cp_cycle_slip_x: coverpoint frame_cslip[0] {bins hit = {1};}
    cp_cycle_slip_y: coverpoint frame_cslip[1] {bins hit = {1};}
  endgroup

  // ===========================================================================
  // Acquisition paths from STATUS.ACQ_STATE and ERR_STATUS
  // ===========================================================================
  // Outside a datapath reset the machine enters ACQ_AGC only by a restart, so
  // a restart from any other state is its change to ACQ_AGC. A timeout in
  // ACQ_AGC leaves the state unchanged and is taken from a rise of
  // ERR_STATUS.ACQ_TIMEOUT with the state held for more than four cycles.
  localparam int ERR_ACQ_TIMEOUT = 10;

  int          since_change;
  logic [15:0] count_last   [COUNTERS];
  logic [31:0] status_last;
  logic        irq_last;
  int          event_index;

  covergroup cg_acq_entry;
    cp_entered: coverpoint event_index {
      bins agc = {ACQ_AGC};
      bins timing = {ACQ_TIMING};
      bins cma = {ACQ_CMA};
      bins rde = {ACQ_RDE};
      bins frame = {ACQ_FRAME};
      bins foe_da = {ACQ_FOE_DA};
      bins track = {ACQ_TRACK};
    }
  endgroup

  covergroup cg_acq_restart;
    cp_restart_from: coverpoint event_index {
      bins timeout_agc = {ACQ_AGC};
      bins timeout_timing = {ACQ_TIMING};
      bins timeout_cma = {ACQ_CMA};
      bins timeout_rde = {ACQ_RDE};
      bins timeout_frame = {ACQ_FRAME};
      bins timeout_foe_da = {ACQ_FOE_DA};
      bins lost_in_track = {ACQ_TRACK};
    }
  endgroup

  // ===========================================================================
  // Shadow groups changed by a commit made and landed in tracking
  // ===========================================================================
  covergroup cg_traffic;
    cp_group: coverpoint event_index {
      bins ingress = {0};
      bins iq_gain = {1};
      bins iq_phase = {2};
      bins skew = {3};
      bins agc_target = {4};
      bins ted_sps = {5};
      bins ted_loop = {6};
      bins eq_ctrl = {7};
      bins eq_leak = {8};
      bins err_ctrl = {9};
      bins centroid = {10};
      bins sing = {11};
      bins foe_loop = {12};
      bins cpr = {13};
      bins frame = {14};
      bins pilot_sel = {15};
      bins acq_limit = {16};
      bins nv_default = {17};
      bins acq_lock = {18};
      bins acq_time = {19};
    }
  endgroup

  // ===========================================================================
  // Sticky bits, interrupt and counters of the monitor
  // ===========================================================================
  covergroup cg_status_set;
    cp_bit: coverpoint event_index {
      bins eb_slip = {0};
      bins fifo_drop = {1};
      bins ted_clamp = {2};
      bins foe_clamp = {3};
      bins frame_loss = {4};
      bins cycle_slip = {5};
      bins sing = {6};
      bins cent_shift = {7};
      bins acq_restart = {8};
      bins track = {9};
      bins acq_timeout = {10};
      bins slip_burst = {11};
      bins snr_low = {12};
      bins snap_done = {16};
      bins load_done = {17};
      bins snap_cancel = {18};
      bins load_cancel = {19};
      bins commit_done = {20};
      bins nv_update = {21};
    }
  endgroup

  // Any counter at its limit, whichever it is
  covergroup cg_counter_full;
    cp_counter: coverpoint event_index {bins saturated = {1};}
  endgroup

  // Interrupt raised, dropped by a W1C or by its mask, kept by another
  // pending bit, and raised by a mask write over a set bit
  covergroup cg_irq;
    cp_irq: coverpoint event_index {
      bins raised = {0};
      bins dropped_by_clear = {1};
      bins dropped_by_mask = {2};
      bins kept_by_other_bit = {3};
      bins raised_by_mask = {4};
      bins counters_cleared = {5};
    }
  endgroup

  always_ff @(posedge clk) begin
    logic [31:0] pending;
    if (!rst_n) begin
      since_change <= 1000;
      status_last  <= '0;
      irq_last     <= 1'b0;
      for (int i = 0; i < COUNTERS; i++) count_last[i] <= '0;
    end else begin
      status_last <= err_status;
      irq_last    <= irq;
      for (int i = 0; i < COUNTERS; i++) count_last[i] <= count[i];
      since_change <= (since_change < 1000) ? since_change + 1 : since_change;
      if (acq_state != acq_last) begin
        since_change <= 0;
        if (!dp_reset && reset_history == '0) begin
          event_index = int'(acq_state);
          acq_entry_cov.sample();
          if (acq_state == ACQ_AGC) begin
            event_index = int'(acq_last);
            acq_restart_cov.sample();
          end
        end
      end else if (acq_state == ACQ_AGC && since_change > 4 && err_status[ERR_ACQ_TIMEOUT] &&
                   !status_last[ERR_ACQ_TIMEOUT]) begin
        event_index = int'(ACQ_AGC);
        acq_restart_cov.sample();
      end

      if (commit_done && commit_locked && acq_state == ACQ_TRACK) begin
        for (int g = 0; g < GROUPS; g++) begin
          if (committed[g]) begin
            event_index = g;
            traffic_cov.sample();
          end
        end
      end

      for (int b = 0; b < 32; b++) begin
        if (ERR_ALL[b] && err_status[b] && !status_last[b]) begin
          event_index = b;
          status_cov.sample();
        end
      end
      for (int i = 0; i < COUNTERS; i++) begin
        if (count[i] == 16'hFFFF && count_last[i] != 16'hFFFF) begin
          event_index = 1;
          counter_cov.sample();
        end
      end

      pending = err_status & irq_mask;
      if (irq && !irq_last) begin
        event_index = 0;
        irq_cov.sample();
      end
      if (!irq && irq_last && since_write <= 4 && last_write_reg == A_ERR_STATUS) begin
        event_index = 1;
        irq_cov.sample();
      end
      if (!irq && irq_last && since_write <= 4 && last_write_reg == A_IRQ_MASK) begin
        event_index = 2;
        irq_cov.sample();
      end
      if (apb_write && write_addr == A_ERR_STATUS && (pending & pwdata & byte_mask) != '0 &&
          (pending & ~(pwdata & byte_mask)) != '0) begin
        event_index = 3;
        irq_cov.sample();
      end
      if (apb_write && write_addr == A_IRQ_MASK && pending == '0 &&
          (err_status & pwdata & byte_mask & ERR_ALL) != '0) begin
        event_index = 4;
        irq_cov.sample();
      end
      if (apb_write && write_addr == A_CTRL && pstrb[0] && pwdata[2] && count != '0) begin
        event_index = 5;
        irq_cov.sample();
      end
    end
  end

  cg_settings settings_cov = new;
  cg_events   events_cov = new;
  cg_modes    modes_cov = new;
  cg_acq_entry acq_entry_cov = new;
  cg_acq_restart acq_restart_cov = new;
  cg_traffic traffic_cov = new;
  cg_status_set status_cov = new;
  cg_counter_full counter_cov = new;
  cg_irq irq_cov = new;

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
    .tuser       (m_axis_tuser),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .paddr       (paddr),
    .pwdata      (pwdata),
    .pstrb       (pstrb),
    .pready      (pready),
    .pslverr     (pslverr),
    .irq         (irq),
    .err_status  (mon_link.status),
    .count       (mon_link.count)
);
