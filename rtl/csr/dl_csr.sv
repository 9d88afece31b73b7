// =============================================================================
// dl_csr.sv : APB4 registers, shadow commit, taps and pilot memory
// =============================================================================

module dl_csr
  import dl_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         psel,
    input  logic                         penable,
    input  logic                         pwrite,
    input  logic           [PADDR_W-1:0] paddr,
    input  logic           [       31:0] pwdata,
    input  logic           [        3:0] pstrb,
    input  logic           [        2:0] pprot,
    output logic           [       31:0] prdata,
    output logic                         pready,
    output logic                         pslverr,
           dl_cfg_if.csr                 cfg_if,
           dl_tap_if.csr                 tap,
           dl_pilot_if.csr               pilot,
           dl_form_if.csr                form,
           dl_stat_if.mon                stat,
           dl_mon_if.csr                 regs,
    output logic                         dp_reset
);

  // ===========================================================================
  // Address map
  // ===========================================================================
  localparam logic [PADDR_W-1:0] A_ID = 12'h000;
  localparam logic [PADDR_W-1:0] A_BUILD = 12'h004;
  localparam logic [PADDR_W-1:0] A_CTRL = 12'h008;
  localparam logic [PADDR_W-1:0] A_STATUS = 12'h00C;
  localparam logic [PADDR_W-1:0] A_COMMIT_SEQ = 12'h010;
  localparam logic [PADDR_W-1:0] A_SEQ = 12'h014;
  localparam logic [PADDR_W-1:0] A_ERR_STATUS = 12'h018;
  localparam logic [PADDR_W-1:0] A_IRQ_MASK = 12'h01C;
  localparam logic [PADDR_W-1:0] A_IRQ_PEND = 12'h020;
  localparam logic [PADDR_W-1:0] A_SIG_X = 12'h100;
  localparam logic [PADDR_W-1:0] A_NOISE_X = 12'h104;
  localparam logic [PADDR_W-1:0] A_SIG_Y = 12'h108;
  localparam logic [PADDR_W-1:0] A_NOISE_Y = 12'h10C;
  localparam logic [PADDR_W-1:0] A_NV = 12'h110;
  localparam logic [PADDR_W-1:0] A_EST_COUNT = 12'h114;
  localparam logic [PADDR_W-1:0] A_CNT_HDR = 12'h118;
  localparam logic [PADDR_W-1:0] A_CNT_SHIFT = 12'h11C;
  localparam logic [PADDR_W-1:0] A_CNT_SLIP = 12'h120;
  localparam logic [PADDR_W-1:0] A_CNT_LOCK = 12'h124;
  localparam logic [PADDR_W-1:0] A_CNT_EQ = 12'h128;
  localparam logic [PADDR_W-1:0] A_CNT_ACQ = 12'h12C;
  localparam logic [PADDR_W-1:0] A_AGC_STAT = 12'h130;
  localparam logic [PADDR_W-1:0] A_FOE_STAT = 12'h134;
  localparam logic [PADDR_W-1:0] A_IQ_GAIN_EST = 12'h138;
  localparam logic [PADDR_W-1:0] A_IQ_PHASE_EST = 12'h13C;
  localparam logic [PADDR_W-1:0] A_FRAME_STAT = 12'h140;
  localparam logic [PADDR_W-1:0] A_CNT_CSLIP = 12'h148;
  localparam logic [PADDR_W-1:0] A_TAP_CTRL = 12'h200;
  localparam logic [PADDR_W-1:0] A_SNAP_TARGET = 12'h208;
  localparam logic [PADDR_W-1:0] A_LOAD_TARGET = 12'h20C;
  localparam logic [PADDR_W-1:0] A_SNAP_SEQ = 12'h210;
  localparam logic [PADDR_W-1:0] A_TAP_REQ_SEQ = 12'h214;
  localparam logic [PADDR_W-1:0] A_SNAP_TAP = 12'h400;
  localparam logic [PADDR_W-1:0] A_LOAD_TAP = 12'h600;
  localparam logic [PADDR_W-1:0] A_PILOT = 12'h800;

  localparam logic [31:0] ID_VALUE = 32'h444C_0001;
  localparam logic [31:0] STATUS_BITS = 32'h003F_1FFF;
  localparam int TAP_WORDS = 4 * MAX_TAPS;
  localparam int TAP_IDX_W = $clog2(TAP_WORDS);
  localparam int PILOT_WORDS = PILOT_BITS / 32;
  localparam int PILOT_IDX_W = $clog2(PILOT_WORDS);
  localparam int BANK_SPAN = 32;

  // CTRL and TAP_CTRL bits
  localparam int CTRL_COMMIT = 0;
  localparam int CTRL_DP_RESET = 1;
  localparam int CTRL_CNT_CLEAR = 2;
  localparam int TAP_SNAP_REQ = 0;
  localparam int TAP_LOAD_REQ = 1;
  localparam int TAP_SNAP_AT = 8;
  localparam int TAP_LOAD_AT = 9;

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] w;
    for (int b = 0; b < 4; b++) w[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    return w;
  endfunction

  function automatic logic [31:0] tap_word(input tap_t t);
    return {{(16 - TAP_W) {1'b0}}, t.im, {(16 - TAP_W) {1'b0}}, t.re};
  endfunction

  // ===========================================================================
  // APB phases
  // ===========================================================================
  logic ready_q;
  logic access;
  logic capture;
  logic write_ok;
  logic error;

  always_ff @(posedge clk) begin
    if (!rst_n) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  // Low during reset and in the first cycle after it
  assign pready   = ready_q && rst_n;
  assign access   = psel && penable && pready;
  assign capture  = psel && !access;
  assign write_ok = access && pwrite && !error;
  assign pslverr  = access && error;

  // ===========================================================================
  // Register state
  // ===========================================================================
  cfg_t                         shadow;
  cfg_t                         cfg_reset;
  logic                         is_config;
  logic  [31:0]                 config_value;
  logic                         dp_reset_d;
  logic                         dp_hold;
  logic                         dp_hold_next;
  logic  [31:0]                 irq_mask;
  logic                         snap_at_sel;
  logic                         load_at_sel;
  seq_t                         snap_target;
  seq_t                         load_target;

  // Live commit, tap and pilot state
  cfg_t                         cfg;
  seq_t                         commit_target;
  logic                         pend;
  logic                         smp_pend;
  logic                         waiting;
  seq_t                         commit_seq;
  logic                         commit_done;
  logic                         snap_pend;
  logic                         load_pend;
  seq_t                         snap_req_seq;
  seq_t                         load_req_seq;
  seq_t                         snap_seq;
  taps_t                        snap_taps;
  taps_t                        load_taps;
  logic  [ 1:0][PILOT_BITS-1:0] banks;
  logic                         idle_writable;
  seq_t                         rel;
  seq_t                         lead_target;

  assign dp_hold       = dp_reset || dp_reset_d;
  assign idle_writable = (pilot.foe_bank == cfg.pilot_bank) && !pend;
  assign rel           = form.rel_valid ? form.rel_seq : '0;
  assign lead_target   = rel + seq_t'(LEAD_K);

  // ===========================================================================
  // Address decode
  // ===========================================================================
  logic                   aligned;
  logic                   in_snap;
  logic                   in_load;
  logic                   in_pilot;
  logic [  TAP_IDX_W-1:0] tap_index;
  logic                   pilot_sel;
  logic [PILOT_IDX_W-1:0] pilot_word;
  logic                   mapped;
  logic                   read_only;
  logic [           31:0] read_value;

  assign aligned    = (paddr[1:0] == 2'b00);
  assign tap_index  = TAP_IDX_W'(paddr[9:2]);
  assign in_snap    = (paddr >= A_SNAP_TAP) && (paddr < A_SNAP_TAP + 12'(4 * TAP_WORDS));
  assign in_load    = (paddr >= A_LOAD_TAP) && (paddr < A_LOAD_TAP + 12'(4 * TAP_WORDS));
  assign pilot_sel  = paddr[7];
  assign pilot_word = PILOT_IDX_W'(paddr[6:2]);
  assign in_pilot   = (paddr[11:8] == A_PILOT[11:8]) && (paddr[6:2] < 5'(PILOT_WORDS));

  always_comb begin
    mapped     = 1'b1;
    read_only  = 1'b1;
    read_value = '0;
    if (is_config) begin
      read_only  = 1'b0;
      read_value = config_value;
    end else if (in_snap) begin
      for (int k = 0; k < TAP_WORDS; k++) begin
        if (tap_index == k[TAP_IDX_W-1:0]) begin
          read_value = tap_word(snap_taps[k/(2*MAX_TAPS)][(k/MAX_TAPS)%2][k%MAX_TAPS]);
        end
      end
    end else if (in_load) begin
      read_only = 1'b0;
      for (int k = 0; k < TAP_WORDS; k++) begin
        if (tap_index == k[TAP_IDX_W-1:0]) begin
          read_value = tap_word(load_taps[k/(2*MAX_TAPS)][(k/MAX_TAPS)%2][k%MAX_TAPS]);
        end
      end
    end else if (in_pilot) begin
      read_only  = 1'b0;
      read_value = banks[pilot_sel][BANK_SPAN*pilot_word+:32];
    end else begin
      unique case (paddr)
        A_ID:          read_value = ID_VALUE;
        A_BUILD:       read_value = {16'(LEAD_K), 8'(MAX_TAPS), 8'(LANES)};
        A_CTRL: begin
          read_only                 = 1'b0;
          read_value[CTRL_DP_RESET] = dp_reset;
        end
        A_STATUS: begin
          read_value[0]    = pend;
          read_value[1]    = smp_pend;
          read_value[2]    = waiting;
          read_value[3]    = idle_writable;
          read_value[4]    = cfg.pilot_bank;
          read_value[5]    = pilot.foe_bank;
          read_value[6]    = snap_pend;
          read_value[7]    = load_pend;
          read_value[10:8] = regs.state;
          read_value[11]   = stat.frame_lock;
          read_value[12]   = stat.sf_valid;
          read_value[13]   = regs.nv_valid;
          read_value[14]   = stat.agc_settled;
          read_value[15]   = form.rel_valid;
        end
        A_COMMIT_SEQ:  read_value[15:0] = commit_seq;
        A_SEQ:         read_value = {stat.sf_seq, form.rel_seq};
        A_ERR_STATUS: begin
          read_only  = 1'b0;
          read_value = regs.status;
        end
        A_IRQ_MASK: begin
          read_only  = 1'b0;
          read_value = irq_mask;
        end
        A_IRQ_PEND:    read_value = regs.status & irq_mask;
        A_SIG_X:       read_value = regs.sig[0];
        A_NOISE_X:     read_value = regs.noise[0];
        A_SIG_Y:       read_value = regs.sig[1];
        A_NOISE_Y:     read_value = regs.noise[1];
        A_NV:          read_value[NV_W-1:0] = regs.nv;
        A_EST_COUNT:   read_value[15:0] = regs.est_count;
        A_CNT_HDR:     read_value = {regs.count[9], regs.count[8]};
        A_CNT_SHIFT:   read_value = {regs.count[11], regs.count[10]};
        A_CNT_SLIP:    read_value = {regs.count[1], regs.count[0]};
        A_CNT_LOCK:    read_value = {regs.count[3], regs.count[2]};
        A_CNT_EQ:      read_value = {regs.count[5], regs.count[4]};
        A_CNT_ACQ:     read_value = {regs.count[7], regs.count[6]};
        A_CNT_CSLIP:   read_value = {regs.count[13], regs.count[12]};
        A_AGC_STAT: begin
          read_value[GAIN_W-1:0] = stat.agc_gain;
          read_value[16+:LOCK_W] = stat.ted_lock;
        end
        A_FOE_STAT:    read_value[15:0] = stat.foe_freq;
        A_IQ_GAIN_EST: begin
          read_value[9:0]   = stat.iq_gain_est[0];
          read_value[25:16] = stat.iq_gain_est[1];
        end
        A_IQ_PHASE_EST: begin
          read_value[9:0]   = stat.iq_phase_est[0];
          read_value[25:16] = stat.iq_phase_est[1];
        end
        A_FRAME_STAT: begin
          read_value[0]         = stat.frame_swap;
          read_value[3:2]       = stat.frame_rot[0];
          read_value[5:4]       = stat.frame_rot[1];
          read_value[8+:OFFS_W] = stat.frame_offset;
        end
        A_TAP_CTRL: begin
          read_only               = 1'b0;
          read_value[TAP_SNAP_AT] = snap_at_sel;
          read_value[TAP_LOAD_AT] = load_at_sel;
        end
        A_SNAP_TARGET: begin
          read_only        = 1'b0;
          read_value[15:0] = snap_target;
        end
        A_LOAD_TARGET: begin
          read_only        = 1'b0;
          read_value[15:0] = load_target;
        end
        A_SNAP_SEQ:    read_value[15:0] = snap_seq;
        A_TAP_REQ_SEQ: read_value = {load_req_seq, snap_req_seq};
        default: begin
          mapped    = 1'b0;
          read_only = 1'b0;
        end
      endcase
    end
    if (!aligned) begin
      mapped     = 1'b0;
      read_value = '0;
    end
  end

  // Read data is taken in the setup phase and in wait cycles
  logic [31:0] read_q;

  always_ff @(posedge clk) begin
    if (!rst_n) read_q <= '0;
    else if (capture) read_q <= mapped ? read_value : '0;
  end

  assign prdata = read_q;

  // ===========================================================================
  // Write requests and errors
  // ===========================================================================
  logic wr_ctrl;
  logic wr_tap_ctrl;
  logic commit_bit;
  logic dp_reset_next;
  logic snap_bit;
  logic load_bit;
  logic snap_at_next;
  logic load_at_next;
  seq_t snap_at;
  seq_t load_at;
  logic commit_error;
  logic tap_error;
  logic lock_error;

  assign wr_ctrl       = (paddr == A_CTRL);
  assign wr_tap_ctrl   = (paddr == A_TAP_CTRL);
  assign commit_bit    = pstrb[0] && pwdata[CTRL_COMMIT];
  assign dp_reset_next = pstrb[0] ? pwdata[CTRL_DP_RESET] : dp_reset;
  assign snap_bit      = pstrb[0] && pwdata[TAP_SNAP_REQ];
  assign load_bit      = pstrb[0] && pwdata[TAP_LOAD_REQ];
  assign snap_at_next  = pstrb[1] ? pwdata[TAP_SNAP_AT] : snap_at_sel;
  assign load_at_next  = pstrb[1] ? pwdata[TAP_LOAD_AT] : load_at_sel;
  assign snap_at       = snap_at_next ? snap_target : lead_target;
  assign load_at       = load_at_next ? load_target : lead_target;

  always_comb begin
    commit_error = wr_ctrl && commit_bit && !dp_reset && !dp_reset_next &&
                   (pend || smp_pend || waiting);
    commit_error = commit_error || (is_config && waiting);
    tap_error    = wr_tap_ctrl && ((snap_bit && snap_pend) || (load_bit && load_pend) ||
                                   (snap_bit && load_bit && (snap_at == load_at)) ||
                                   (snap_bit && load_pend && (snap_at == load_req_seq)) ||
                                   (load_bit && snap_pend && (load_at == snap_req_seq)));
    tap_error = tap_error || (in_load && load_pend);
    lock_error = in_pilot && ((pilot_sel == cfg.pilot_bank) || !idle_writable);
    error = !mapped || (pwrite && (read_only || commit_error || tap_error || lock_error));
  end

  // ===========================================================================
  // Register writes
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dp_reset    <= 1'b0;
      dp_reset_d  <= 1'b0;
      irq_mask    <= '0;
      snap_at_sel <= 1'b0;
      load_at_sel <= 1'b0;
      snap_target <= '0;
      load_target <= '0;
    end else begin
      dp_reset_d <= dp_reset;
      if (write_ok) begin
        if (wr_ctrl) dp_reset <= dp_reset_next;
        if (paddr == A_IRQ_MASK) irq_mask <= merge(irq_mask, pwdata, pstrb) & STATUS_BITS;
        if (wr_tap_ctrl) begin
          snap_at_sel <= snap_at_next;
          load_at_sel <= load_at_next;
        end
        if (paddr == A_SNAP_TARGET) begin
          snap_target <= seq_t'(merge(32'(snap_target), pwdata, pstrb));
        end
        if (paddr == A_LOAD_TARGET) begin
          load_target <= seq_t'(merge(32'(load_target), pwdata, pstrb));
        end
      end
    end
  end

  // Datapath hold of the next cycle, for the tap cancels
  assign dp_hold_next = dp_reset || ((write_ok && wr_ctrl) ? dp_reset_next : dp_reset);

  // One-cycle actions in the access phase
  logic [31:0] byte_mask;

  always_comb begin
    for (int b = 0; b < 4; b++) byte_mask[8*b+:8] = {8{pstrb[b]}};
  end

  // The clears leave flops, so they are decided in the setup phase and its
  // wait cycles. APB holds the address, data and strobes into the access
  // phase, which is the next cycle because dl_csr adds no wait state after
  // the first cycle out of reset. A CTRL write is refused in its access
  // phase by the pend flags of that cycle, hence busy_next.
  logic        write_setup;
  logic        commit_refused;
  logic        busy_next;
  logic [31:0] status_clear;
  logic        count_clear;

  assign write_setup    = capture && pwrite;
  assign commit_refused = commit_bit && !dp_reset && !dp_reset_next && busy_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_clear <= '0;
      count_clear  <= 1'b0;
    end else begin
      status_clear <= (write_setup && (paddr == A_ERR_STATUS)) ? (pwdata & byte_mask) : '0;
      count_clear  <= write_setup && wr_ctrl && pstrb[0] && pwdata[CTRL_CNT_CLEAR] &&
          !commit_refused;
    end
  end

  assign regs.status_clear = status_clear;
  assign regs.count_clear  = count_clear;
  assign regs.irq_mask     = irq_mask;

  // ===========================================================================
  // Shadow configuration
  // ===========================================================================
  dl_csr_shadow u_shadow (
      .clk      (clk),
      .rst_n    (rst_n),
      .addr     (paddr),
      .we       (write_ok),
      .wdata    (pwdata),
      .strb     (pstrb),
      .hit      (is_config),
      .value    (config_value),
      .shadow   (shadow),
      .reset_cfg(cfg_reset)
  );

  // ===========================================================================
  // Commit
  // ===========================================================================
  logic commit_go;

  // A commit with the datapath reset held is applied by the reset itself.
  assign commit_go = write_ok && wr_ctrl && commit_bit && !dp_reset && !dp_reset_next;

  dl_csr_commit u_commit (
      .clk        (clk),
      .rst_n      (rst_n),
      .reset_cfg  (cfg_reset),
      .shadow     (shadow),
      .commit_req (commit_go),
      .dp_hold    (dp_hold),
      .rel_seq    (rel),
      .sf_valid   (stat.sf_valid),
      .sf_seq     (stat.sf_seq),
      .demap_step (stat.demap_step),
      .demap_seq  (stat.demap_seq),
      .form_step  (form.step),
      .start_seq  (form.start_seq),
      .start_cnt  (form.start_cnt),
      .cfg        (cfg),
      .target     (commit_target),
      .pend       (pend),
      .smp_pend   (smp_pend),
      .waiting    (waiting),
      .commit_seq (commit_seq),
      .commit_done(commit_done),
      .busy_next  (busy_next)
  );

  assign cfg_if.cfg      = cfg;
  assign cfg_if.target   = commit_target;
  assign cfg_if.pend     = pend;
  assign cfg_if.smp_pend = smp_pend;

  // ===========================================================================
  // Tap snapshot and load
  // ===========================================================================
  logic snap_done;
  logic load_done;
  logic snap_cancel;
  logic load_cancel;
  tap_t tap_in;

  assign tap_in.re = pwdata[TAP_W-1:0];
  assign tap_in.im = pwdata[16+:TAP_W];

  dl_csr_tap u_tap (
      .clk         (clk),
      .rst_n       (rst_n),
      .dp_hold     (dp_hold),
      .dp_hold_next(dp_hold_next),
      .snap_go     (write_ok && wr_tap_ctrl && snap_bit),
      .snap_at     (snap_at),
      .load_go     (write_ok && wr_tap_ctrl && load_bit),
      .load_at     (load_at),
      .load_we     (write_ok && in_load),
      .load_index  (tap_index),
      .load_wdata  (tap_in),
      .load_strb   (pstrb),
      .tap         (tap),
      .snap_pend   (snap_pend),
      .load_pend   (load_pend),
      .snap_req_seq(snap_req_seq),
      .load_req_seq(load_req_seq),
      .snap_seq    (snap_seq),
      .snap_taps   (snap_taps),
      .load_taps   (load_taps),
      .snap_done   (snap_done),
      .load_done   (load_done),
      .snap_cancel (snap_cancel),
      .load_cancel (load_cancel)
  );

  // ===========================================================================
  // Pilot memory
  // ===========================================================================
  dl_csr_pilot u_pilot (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (write_ok && in_pilot),
      .bank_sel(pilot_sel),
      .word    (pilot_word),
      .wdata   (pwdata),
      .strb    (pstrb),
      .bank    (banks)
  );

  assign pilot.bank = banks;

  // ===========================================================================
  // Monitor link
  // ===========================================================================
  assign regs.snap_done = snap_done;
  assign regs.load_done = load_done;
  assign regs.snap_cancel = snap_cancel;
  assign regs.load_cancel = load_cancel;
  assign regs.commit_done = commit_done;
  assign regs.form_step = form.step;
  assign regs.start_seq = form.start_seq;
  assign regs.start_cnt = form.start_cnt;

  // PPROT carries no meaning for this block
  logic unused_prot;
  assign unused_prot = ^pprot;

endmodule
