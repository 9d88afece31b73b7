// =============================================================================
// m71_da.sv : dl_foe_da behind the header weights of dl_foe_ksb
// =============================================================================

module m71_da
  import dl_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   step,
    input  sym_blk_t                               sym_in,
    input  ksb_blk_t                               ksb_in,
    input  logic        [        1:0][SYMBOLS-1:0] first_in,
    input  logic        [        1:0][SYMBOLS-1:0] last_in,
    input  hdr_weight_t [        1:0][SYMBOLS-1:0] weight_free,
    input  logic                                   live_in,
    input  logic                                   taken_in,
    input  logic                                   stamp_in,
    input  logic                                   qam_in,
    input  logic                                   freeze_in,
    input  logic        [        4:0]              kp_shift_in,
    input  logic        [        4:0]              ki_shift_in,
    input  logic        [        2:0]              hdr_avg_in,
    input  logic        [        2:0]              lock_len_in,
    input  logic        [        2:0]              lock_th_in,
    input  logic                                   load_made,
    input  logic                                   pilot_made,
    output logic                                   load,
    output logic                                   update,
    output phase_t                                 angle,
    output logic        [        4:0]              kp_shift,
    output logic        [        4:0]              ki_shift,
    output logic        [        2:0]              lock_len,
    output logic        [        2:0]              lock_th,
    output logic                                   loaded,
    output logic        [PHASE_W-1:0]              perr
);

  // The harness starts from power-up, so booted forces the first reset
  logic booted = 1'b0;
  logic rst_int;

  assign rst_int = rst_n && booted;

  always_ff @(posedge clk) booted <= 1'b1;

  // ===========================================================================
  // Source contract
  // ===========================================================================
  // dl_foe_ksb sets hdr_first only at header index 0, where weight_of gives
  // 0 * (HDR_LEN - 0) >> 4 = 0, and dl_foe delays both in one line. The
  // weights of the other lanes are left free.
  hdr_weight_t [1:0][SYMBOLS-1:0] weight_in;

  always_comb begin
    for (int o = 0; o < 2; o++) begin
      for (int i = 0; i < SYMBOLS; i++) weight_in[o][i] = first_in[o][i] ? '0 : weight_free[o][i];
    end
  end

  // ===========================================================================
  // Unit
  // ===========================================================================
  dl_foe_da u_da (
      .clk        (clk),
      .rst_n      (rst_int),
      .step       (step),
      .sym_in     (sym_in),
      .ksb_in     (ksb_in),
      .first_in   (first_in),
      .last_in    (last_in),
      .weight_in  (weight_in),
      .live_in    (live_in),
      .taken_in   (taken_in),
      .stamp_in   (stamp_in),
      .qam_in     (qam_in),
      .freeze_in  (freeze_in),
      .kp_shift_in(kp_shift_in),
      .ki_shift_in(ki_shift_in),
      .hdr_avg_in (hdr_avg_in),
      .lock_len_in(lock_len_in),
      .lock_th_in (lock_th_in),
      .load_made  (load_made),
      .pilot_made (pilot_made),
      .load       (load),
      .update     (update),
      .angle      (angle),
      .kp_shift   (kp_shift),
      .ki_shift   (ki_shift),
      .lock_len   (lock_len),
      .lock_th    (lock_th),
      .loaded     (loaded),
      .perr       (perr)
  );

endmodule
