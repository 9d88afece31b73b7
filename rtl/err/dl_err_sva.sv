// =============================================================================
// dl_err_sva.sv : assertions for dl_err
// =============================================================================

module dl_err_sva
  import dl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic step,
    input seq_t cpr_seq,
    input seq_t err_seq,
    input logic err_valid,
    input logic eq_run,
    input err_mode_e [1:0][SYMBOLS-1:0] mode,
    input fmt_e [1:0][SYMBOLS-1:0] fmt_now,
    input logic forced,
    input logic track,
    input sym_blk_t r1,
    input logic [1:0][SYMBOLS-1:0] known1,
    input logic [1:0][SYMBOLS-1:0][SYM_W:0] diff_re2,
    input logic [1:0][SYMBOLS-1:0][SYM_W:0] diff_im2
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Block numbers and run flags seen on cpr, by step
  // ===========================================================================
  seq_t seen    [LAT_ERR];
  logic run_seen[LAT_ERR];
  int   count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= 0;
    end else if (step) begin
      seen[0]     <= cpr_seq;
      run_seen[0] <= eq_run;
      for (int k = 1; k < LAT_ERR; k++) begin
        seen[k]     <= seen[k-1];
        run_seen[k] <= run_seen[k-1];
      end
      if (count < LAT_ERR) count <= count + 1;
    end
  end

  // ===========================================================================
  // Latency and valid
  // ===========================================================================
  a_latency :
  assert property (step && count == LAT_ERR |-> err_seq == seen[LAT_ERR-1]);

  a_valid :
  assert property (step && count == LAT_ERR |-> err_valid == run_seen[LAT_ERR-1]);

  a_valid_reset :
  assert property (step && count < LAT_ERR |-> !err_valid);

  // ===========================================================================
  // Every error mode keeps the same latency
  // ===========================================================================
  // The mode is taken from stage 2, so mode_seen[k] belongs to seen[k + 2].
  localparam int MODE_AT = LAT_ERR - 3;

  logic [1:0] mode_seen[LAT_ERR];

  always_ff @(posedge clk) begin
    if (step) begin
      mode_seen[0] <= mode[0][0];
      for (int k = 1; k < LAT_ERR; k++) mode_seen[k] <= mode_seen[k-1];
    end
  end

  for (genvar m = 0; m < 3; m++) begin : g_mode
    a_latency_mode :
    assert property (step && count == LAT_ERR && mode_seen[MODE_AT] == 2'(m)
        |-> err_seq == seen[LAT_ERR-1]);

    c_mode :
    cover property (step && count == LAT_ERR && mode_seen[MODE_AT] == 2'(m));
  end

  // ===========================================================================
  // Header and pilot symbols are decided to the reference point
  // ===========================================================================
  function automatic logic [SYM_W:0] to_reference(input logic signed [SYM_W-1:0] value);
    return (SYM_W + 1)'(value) - (value[SYM_W-1] ? -(SYM_W + 1)'(REF_LEVEL) :
                                                 (SYM_W + 1)'(REF_LEVEL));
  endfunction

  for (genvar i = 0; i < 2; i++) begin : g_known_out
    for (genvar n = 0; n < SYMBOLS; n++) begin : g_known_lane
      a_known_reference :
      assert property (step && known1[i][n] |=>
          diff_re2[i][n] == to_reference($past(r1[i][n].re)) &&
          diff_im2[i][n] == to_reference($past(r1[i][n].im)));
    end
  end

  c_mode_change :
  cover property (step && count == LAT_ERR && mode_seen[MODE_AT] != mode_seen[MODE_AT+1]);

  // ===========================================================================
  // Mode of a symbol follows the format of its lane
  // ===========================================================================
  for (genvar i = 0; i < 2; i++) begin : g_mode_out
    for (genvar n = 0; n < SYMBOLS; n++) begin : g_mode_lane
      a_mode_qpsk :
      assert property (step && !forced && !fmt_is_qam(fmt_now[i][n]) |=>
          mode[i][n] == ERR_CMA);

      a_mode_qam_track :
      assert property (step && !forced && track &&
          fmt_is_qam(fmt_now[i][n]) |=> mode[i][n] == ERR_DD);
    end
  end

  c_mode_mixed :
  cover property (step && count == LAT_ERR && mode[0][0] != mode[1][SYMBOLS-1]);

endmodule

bind dl_err dl_err_sva u_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .step     (cpr.step),
    .cpr_seq  (cpr.sb.seq),
    .err_seq  (err.seq),
    .err_valid(err.valid),
    .eq_run   (ctl.eq_run),
    .mode     (mode2),
    .fmt_now  (fmt_now),
    .forced   (cfg_active.err_force),
    .track    (track1),
    .r1       (r1),
    .known1   (known1),
    .diff_re2 (diff_re2),
    .diff_im2 (diff_im2)
);
