// =============================================================================
// dl_stat_if.sv : status and events from the datapath units
// =============================================================================

interface dl_stat_if;
  import dl_pkg::*;

  // Sample domain
  logic        [GAIN_W-1:0]      agc_gain;
  logic                          agc_settled;
  logic signed [       1:0][9:0] iq_gain_est;
  logic signed [       1:0][9:0] iq_phase_est;
  logic                          ted_clamp;
  logic        [LOCK_W-1:0]      ted_lock;
  logic                          eb_slip;
  logic        [SLIP_W-1:0]      eb_slip_syms;
  logic                          shift_done;

  // Symbol domain
  logic                          cent_shift;
  logic                          sing_event;
  logic                          foe_clamp;
  logic signed [      15:0]      foe_freq;
  logic                          foe_loaded;
  logic        [      15:0]      foe_perr;
  logic                          foe_final;
  logic                          frame_lock;
  logic                          frame_hdr_seen;
  logic                          frame_hdr_miss;
  logic                          frame_loss;
  logic                          frame_swap;
  logic        [       1:0][1:0] frame_rot;
  logic signed [OFFS_W-1:0]      frame_offset;
  logic        [       1:0]      frame_cslip;
  logic                          sf_valid;
  seq_t                          sf_seq;
  logic                          fifo_drop;
  logic                          demap_step;
  seq_t                          demap_seq;

  modport ingress(
      output agc_gain,
      output agc_settled,
      output iq_gain_est,
      output iq_phase_est,
      input sf_valid,
      input sf_seq
  );
  modport ted(output ted_clamp, output ted_lock);
  modport interp(output eb_slip, output eb_slip_syms, output shift_done);
  modport grad(output cent_shift, output sing_event);
  modport foe(
      output foe_clamp,
      output foe_freq,
      output foe_loaded,
      output foe_perr,
      output foe_final
  );
  modport frame(
      output frame_lock,
      output frame_hdr_seen,
      output frame_hdr_miss,
      output frame_loss,
      output frame_swap,
      output frame_rot,
      output frame_offset,
      output frame_cslip,
      output sf_valid,
      output sf_seq
  );
  modport demap(output fifo_drop, output demap_step, output demap_seq);
  modport mon(
      input agc_gain,
      input agc_settled,
      input iq_gain_est,
      input iq_phase_est,
      input ted_clamp,
      input ted_lock,
      input eb_slip,
      input eb_slip_syms,
      input shift_done,
      input cent_shift,
      input sing_event,
      input foe_clamp,
      input foe_freq,
      input foe_loaded,
      input foe_perr,
      input foe_final,
      input frame_lock,
      input frame_hdr_seen,
      input frame_hdr_miss,
      input frame_loss,
      input frame_swap,
      input frame_rot,
      input frame_offset,
      input frame_cslip,
      input sf_valid,
      input sf_seq,
      input fifo_drop,
      input demap_step,
      input demap_seq
  );
endinterface
