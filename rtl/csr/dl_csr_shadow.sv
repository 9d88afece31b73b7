// =============================================================================
// dl_csr_shadow.sv : shadow configuration registers
// =============================================================================

module dl_csr_shadow
  import dl_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic [PADDR_W-1:0] addr,
    input  logic               we,
    input  logic [       31:0] wdata,
    input  logic [        3:0] strb,
    output logic               hit,
    output logic [       31:0] value,
    output cfg_t               shadow,
    output cfg_t               reset_cfg
);

  // ===========================================================================
  // Address map
  // ===========================================================================
  localparam logic [PADDR_W-1:0] A_INGRESS = 12'h040;
  localparam logic [PADDR_W-1:0] A_IQ_GAIN = 12'h044;
  localparam logic [PADDR_W-1:0] A_IQ_PHASE = 12'h048;
  localparam logic [PADDR_W-1:0] A_SKEW = 12'h04C;
  localparam logic [PADDR_W-1:0] A_AGC_TARGET = 12'h050;
  localparam logic [PADDR_W-1:0] A_TED_SPS = 12'h054;
  localparam logic [PADDR_W-1:0] A_TED_LOOP = 12'h058;
  localparam logic [PADDR_W-1:0] A_EQ_CTRL = 12'h05C;
  localparam logic [PADDR_W-1:0] A_EQ_LEAK = 12'h060;
  localparam logic [PADDR_W-1:0] A_ERR_CTRL = 12'h064;
  localparam logic [PADDR_W-1:0] A_CENTROID = 12'h068;
  localparam logic [PADDR_W-1:0] A_SING = 12'h06C;
  localparam logic [PADDR_W-1:0] A_FOE_LOOP = 12'h070;
  localparam logic [PADDR_W-1:0] A_CPR = 12'h074;
  localparam logic [PADDR_W-1:0] A_FRAME = 12'h078;
  localparam logic [PADDR_W-1:0] A_PILOT_SEL = 12'h07C;
  localparam logic [PADDR_W-1:0] A_ACQ_LIMIT = 12'h080;
  localparam logic [PADDR_W-1:0] A_NV_DEFAULT = 12'h084;
  localparam logic [PADDR_W-1:0] A_ACQ_LOCK = 12'h088;
  localparam logic [PADDR_W-1:0] A_ACQ_TIME = 12'h0A0;

  // ===========================================================================
  // Configuration words
  // ===========================================================================
  function automatic cfg_t reset_config();
    cfg_t c;
    c                     = '0;
    c.dc_en               = 1'b1;
    c.dc_shift            = 4'd10;
    c.iq_en               = 1'b1;
    c.iq_shift            = 4'd10;
    c.agc_target          = 16'h1000;
    c.agc_shift           = 4'd6;
    c.sps                 = 16'h8000;
    c.ted_kp_shift        = 5'd8;
    c.ted_ki_shift        = 5'd14;
    c.fmt                 = FMT_QPSK;
    c.num_taps            = 5'd8;
    c.num_samp            = 6'd4;
    c.mu_shift            = 5'd11;
    c.leak_shift          = 5'd20;
    c.err_mode            = ERR_CMA;
    c.cma_radius          = 12'h200;
    c.centroid_thresh     = 16'h1000;
    c.centroid_persist    = 8'd16;
    c.sing_thresh         = 8'd16;
    c.foe_kp_shift        = 5'd10;
    c.foe_ki_shift        = 5'd18;
    c.foe_lock_len        = 3'd0;
    c.foe_lock_th         = 3'd3;
    c.cpr_window          = 7'd32;
    c.pilot_period        = 8'd64;
    c.pilot_groups        = 8'd31;
    c.miss_limit          = 4'd4;
    c.hdr_thresh          = 7'd108;
    c.dwell[ACQ_AGC]      = 16'd64;
    c.timeout[ACQ_AGC]    = 16'd4096;
    c.dwell[ACQ_TIMING]   = 16'd256;
    c.timeout[ACQ_TIMING] = 16'd8192;
    c.dwell[ACQ_CMA]      = 16'd1024;
    c.dwell[ACQ_RDE]      = 16'd1024;
    c.timeout[ACQ_FRAME]  = 16'd16384;
    c.dwell[ACQ_FOE_DA]   = 16'd256;
    c.nv_default          = 16'h0400;
    c.ted_lock_thresh     = 8'd32;
    c.rde_thresh          = 9'd32;
    c.rde_window          = 4'd8;
    c.da_bound            = 16'd2048;
    return c;
  endfunction

  function automatic logic config_hit(input logic [PADDR_W-1:0] where);
    return ((where >= A_INGRESS) && (where <= A_ACQ_LOCK)) ||
           ((where >= A_ACQ_TIME) && (where < A_ACQ_TIME + 12'(4 * NUM_ACQ)));
  endfunction

  function automatic logic [31:0] config_word(input cfg_t c, input logic [PADDR_W-1:0] where);
    logic [31:0] w;
    w = '0;
    unique case (where)
      A_INGRESS: begin
        w[0]     = c.dc_en;
        w[7:4]   = c.dc_shift;
        w[8]     = c.iq_en;
        w[9]     = c.iq_freeze;
        w[10]    = c.iq_override;
        w[15:12] = c.iq_shift;
        w[16]    = c.agc_freeze;
        w[23:20] = c.agc_shift;
      end
      A_IQ_GAIN: begin
        w[9:0]   = c.iq_gain[0];
        w[25:16] = c.iq_gain[1];
      end
      A_IQ_PHASE: begin
        w[9:0]   = c.iq_phase[0];
        w[25:16] = c.iq_phase[1];
      end
      A_SKEW:       w[8:0] = c.skew;
      A_AGC_TARGET: w[15:0] = c.agc_target;
      A_TED_SPS:    w[15:0] = c.sps;
      A_TED_LOOP: begin
        w[4:0]  = c.ted_kp_shift;
        w[12:8] = c.ted_ki_shift;
        w[16]   = c.ted_freeze;
      end
      A_EQ_CTRL: begin
        w[1:0]   = c.fmt;
        w[4]     = c.eq_freeze;
        w[12:8]  = c.num_taps;
        w[21:16] = c.num_samp;
        w[28:24] = c.mu_shift;
      end
      A_EQ_LEAK: begin
        w[0]    = c.leak_en;
        w[12:8] = c.leak_shift;
      end
      A_ERR_CTRL: begin
        w[1:0]   = c.err_mode;
        w[4]     = c.err_force;
        w[27:16] = c.cma_radius;
      end
      A_CENTROID: begin
        w[0]     = c.centroid_en;
        w[15:8]  = c.centroid_persist;
        w[31:16] = c.centroid_thresh;
      end
      A_SING: begin
        w[0]    = c.sing_en;
        w[15:8] = c.sing_thresh;
      end
      A_FOE_LOOP: begin
        w[4:0]   = c.foe_kp_shift;
        w[7:5]   = c.foe_lock_th;
        w[12:8]  = c.foe_ki_shift;
        w[16]    = c.foe_freeze;
        w[22:20] = c.foe_hdr_avg;
        w[30:28] = c.foe_lock_len;
      end
      A_CPR: begin
        w[6:0] = c.cpr_window;
        w[8]   = c.cpr_bps;
      end
      A_FRAME: begin
        w[7:0]   = c.pilot_period;
        w[15:8]  = c.pilot_groups;
        w[19:16] = c.miss_limit;
        w[30:24] = c.hdr_thresh;
      end
      A_PILOT_SEL:  w[0] = c.pilot_bank;
      A_ACQ_LIMIT: begin
        w[15:0]  = c.snr_floor;
        w[23:16] = c.slip_burst;
        w[31:24] = c.ted_lock_thresh;
      end
      A_NV_DEFAULT: w[15:0] = c.nv_default;
      A_ACQ_LOCK: begin
        w[8:0]   = c.rde_thresh;
        w[15:12] = c.rde_window;
        w[31:16] = c.da_bound;
      end
      default: begin
        for (int s = 0; s < NUM_ACQ; s++) begin
          if (where == A_ACQ_TIME + 12'(4 * s)) begin
            w[15:0]  = c.dwell[s];
            w[31:16] = c.timeout[s];
          end
        end
      end
    endcase
    return w;
  endfunction

  function automatic cfg_t config_write(input cfg_t c, input logic [PADDR_W-1:0] where,
                                        input logic [31:0] w);
    cfg_t n;
    n = c;
    unique case (where)
      A_INGRESS: begin
        n.dc_en       = w[0];
        n.dc_shift    = w[7:4];
        n.iq_en       = w[8];
        n.iq_freeze   = w[9];
        n.iq_override = w[10];
        n.iq_shift    = w[15:12];
        n.agc_freeze  = w[16];
        n.agc_shift   = w[23:20];
      end
      A_IQ_GAIN: begin
        n.iq_gain[0] = w[9:0];
        n.iq_gain[1] = w[25:16];
      end
      A_IQ_PHASE: begin
        n.iq_phase[0] = w[9:0];
        n.iq_phase[1] = w[25:16];
      end
      A_SKEW:       n.skew = w[8:0];
      A_AGC_TARGET: n.agc_target = w[15:0];
      A_TED_SPS:    n.sps = w[15:0];
      A_TED_LOOP: begin
        n.ted_kp_shift = w[4:0];
        n.ted_ki_shift = w[12:8];
        n.ted_freeze   = w[16];
      end
      A_EQ_CTRL: begin
        n.fmt       = fmt_e'(w[1:0]);
        n.eq_freeze = w[4];
        n.num_taps  = w[12:8];
        n.num_samp  = w[21:16];
        n.mu_shift  = w[28:24];
      end
      A_EQ_LEAK: begin
        n.leak_en    = w[0];
        n.leak_shift = w[12:8];
      end
      A_ERR_CTRL: begin
        n.err_mode   = err_mode_e'(w[1:0]);
        n.err_force  = w[4];
        n.cma_radius = w[27:16];
      end
      A_CENTROID: begin
        n.centroid_en      = w[0];
        n.centroid_persist = w[15:8];
        n.centroid_thresh  = w[31:16];
      end
      A_SING: begin
        n.sing_en     = w[0];
        n.sing_thresh = w[15:8];
      end
      A_FOE_LOOP: begin
        n.foe_kp_shift = w[4:0];
        n.foe_lock_th  = w[7:5];
        n.foe_ki_shift = w[12:8];
        n.foe_freeze   = w[16];
        n.foe_hdr_avg  = w[22:20];
        n.foe_lock_len = w[30:28];
      end
      A_CPR: begin
        n.cpr_window = w[6:0];
        n.cpr_bps    = w[8];
      end
      A_FRAME: begin
        n.pilot_period = w[7:0];
        n.pilot_groups = w[15:8];
        n.miss_limit   = w[19:16];
        n.hdr_thresh   = w[30:24];
      end
      A_PILOT_SEL:  n.pilot_bank = w[0];
      A_ACQ_LIMIT: begin
        n.snr_floor       = w[15:0];
        n.slip_burst      = w[23:16];
        n.ted_lock_thresh = w[31:24];
      end
      A_NV_DEFAULT: n.nv_default = w[15:0];
      A_ACQ_LOCK: begin
        n.rde_thresh = w[8:0];
        n.rde_window = w[15:12];
        n.da_bound   = w[31:16];
      end
      default: begin
        for (int s = 0; s < NUM_ACQ; s++) begin
          if (where == A_ACQ_TIME + 12'(4 * s)) begin
            n.dwell[s]   = w[15:0];
            n.timeout[s] = w[31:16];
          end
        end
      end
    endcase
    return n;
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================
  assign reset_cfg = reset_config();
  assign hit       = config_hit(addr);
  assign value     = config_word(shadow, addr);

  // The shadow set changes only on a register write, so its clock is gated
  logic shadow_en;
  logic shadow_clk;

  assign shadow_en = we && hit;

  dl_clkgate u_shadow_gate (
      .clk    (clk),
      .en     (shadow_en || !rst_n),
      .test_en(1'b0),
      .gclk   (shadow_clk)
  );

  // The gated build leaves the enable to the gate
  always_ff @(posedge shadow_clk) begin
    if (!rst_n) begin
      shadow <= reset_cfg;
    end else if (shadow_en || CLOCK_GATING) begin
      logic [31:0] merged;
      for (int b = 0; b < 4; b++) merged[8*b+:8] = strb[b] ? wdata[8*b+:8] : value[8*b+:8];
      shadow <= config_write(shadow, addr, merged);
    end
  end

endmodule
