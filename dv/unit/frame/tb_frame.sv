// =============================================================================
// tb_frame.sv : dl_frame unit testbench
// =============================================================================

module tb_frame;
  import dl_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int S = SYMBOLS;
  localparam int P = 16;
  localparam int M = 6;
  localparam int L = HDR_LEN + M * P;
  localparam int LB = L / S;
  localparam int MISS_LIMIT = 2;
  localparam int THRESH = 100;
  localparam int GBX_LEAD = 20;
  localparam int RING = 1024;
  localparam int MAG_BASE = 200;
  localparam int CORNER = 300;
  // One-symbol alignment requests take about SHIFT_LEAD blocks each
  localparam int LOCK_LIMIT = 12 * LB + (S / 2 + 2) * (LEAD_K + 10) + 400;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  // ===========================================================================
  // Device under test
  // ===========================================================================
  dl_ksym_if search_if ();
  dl_cpr_if cpr_if ();
  dl_frm_if frm_if ();
  dl_map_if map_if ();
  dl_pilot_if pilot_if ();
  dl_shift_if shift_if ();
  dl_cfg_if cfg_link ();
  dl_ctl_if ctl_link ();
  dl_stat_if stat_link ();
  dl_sfs_if sfs_link ();

  dl_frame u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .search(search_if),
      .in    (cpr_if),
      .out   (frm_if),
      .map   (map_if),
      .pilot (pilot_if),
      .shift (shift_if),
      .cfg_if(cfg_link),
      .ctl   (ctl_link),
      .stat  (stat_link),
      .sfs   (sfs_link)
  );

  // ===========================================================================
  // Results
  // ===========================================================================
  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 400) $display("FAIL %0t: %s", $time, what);
    end
  endtask

  // ===========================================================================
  // Known sequences
  // ===========================================================================
  logic [1:0][HDR_LEN-1:0][1:0]    hdr_seq;
  logic [1:0][MAX_PILOTS-1:0][1:0] pilot_seq;

  function automatic int unsigned mix(input int unsigned a);
    int unsigned x;
    x = a * 32'h9e3779b1;
    x = x ^ (x >> 15);
    x = x * 32'h85ebca77;
    x = x ^ (x >> 13);
    return x;
  endfunction

  // ===========================================================================
  // Channel and stream knobs
  // ===========================================================================
  int swap_cfg;
  int delay[2];
  int rot[2];
  int phase0;
  real phi;
  real omega;
  int corrupt_lo;
  int corrupt_hi;
  int duty;

  // Format of the symbols before and from a transmitted index on
  int fmt_old;
  int fmt_new;
  int t_change;
  int fmt_seen[3];

  // Cycle slips after dl_cpr, per polarization and transmitted symbol index
  typedef struct {
    int t;
    int quarters;
    bit flag;
  } slip_ev_t;

  typedef struct {
    int lo;
    int hi;
    int quarters;
  } resid_t;

  // Pilots turned off their point by a fixed angle, on both polarizations
  typedef struct {
    int  t;
    real degrees;
  } tilt_t;

  slip_ev_t slip_evs  [2] [$];
  tilt_t    tilts     [$];
  slip_ev_t noise_evs [2] [$];
  int       flag_only [2] [$];
  resid_t   resid     [2] [$];
  int       cslip_seen[2];
  int       cslip_want[2];
  int       slip_total[2];

  function automatic int phase_quarters(input int t, input int pol);
    int total;
    total = 0;
    foreach (slip_evs[pol][i]) if (t >= slip_evs[pol][i].t) total += slip_evs[pol][i].quarters;
    foreach (noise_evs[pol][i]) if (t == noise_evs[pol][i].t) total += noise_evs[pol][i].quarters;
    return total % 4;
  endfunction

  function automatic bit jump_at(input int t, input int pol);
    foreach (slip_evs[pol][i]) if (slip_evs[pol][i].flag && slip_evs[pol][i].t == t) return 1;
    foreach (flag_only[pol][i]) if (flag_only[pol][i] == t) return 1;
    return 0;
  endfunction

  // Every pilot before tilt_until is tilted by PRIME_TILT degrees, past the
  // quadrant boundary and outside the cone. The value 32'h3fffffff stands
  // for two superframes after the lock.
  localparam real PRIME_TILT = 52.0;
  int tilt_until = -1;

  function automatic bit pilot_at(input int t);
    int position;
    position = sf_pos(t);
    return t >= 0 && position >= HDR_LEN && (position - HDR_LEN) % P == 0;
  endfunction

  function automatic bit tilted(input int t);
    if (t < tilt_until && pilot_at(t)) return 1;
    foreach (tilts[i]) if (tilts[i].t == t) return 1;
    return 0;
  endfunction

  // Header symbols decided before the carrier settled, after the first block
  // of the header, in every superframe before garbage_until
  int garbage_until = -1;

  // Blocks before settle_seq carry no settled-frequency tag and are turned
  // by a quarter turn, as dl_cpr decides them before the loop has pulled in
  int settle_seq = 0;

  function automatic bit garbled(input int t);
    int position;
    position = sf_pos(t);
    return sf_index(t) < garbage_until && position >= S && position < HDR_LEN;
  endfunction

  function automatic real tilt_angle(input int t);
    if (t < tilt_until && pilot_at(t)) return PRIME_TILT * 3.141592653589793 / 180.0;
    foreach (tilts[i]) if (tilts[i].t == t) return tilts[i].degrees * 3.141592653589793 / 180.0;
    return 0.0;
  endfunction

  function automatic int residual(input int t, input int pol);
    int total;
    total = 0;
    foreach (resid[pol][i]) begin
      if (t >= resid[pol][i].lo && t < resid[pol][i].hi) total += resid[pol][i].quarters;
    end
    return total % 4;
  endfunction

  function automatic int fmt_at(input int t);
    return t >= t_change ? fmt_new : fmt_old;
  endfunction

  // Level index on the square grid of the reference power, halfway values to
  // the upper level
  function automatic logic [2:0] level_of(input int value, input int fmt);
    int  levels;
    real step;
    int  index;
    levels = (fmt == 1) ? 4 : (fmt == 2) ? 8 : 2;
    step   = (fmt == 1) ? $sqrt(32768.0 / 10.0) : (fmt == 2) ? $sqrt(32768.0 / 42.0) : 128.0;
    index  = $rtoi($floor((real'(value) + real'(levels) * step) / (2.0 * step)));
    if (index < 0) index = 0;
    if (index > levels - 1) index = levels - 1;
    return 3'(index);
  endfunction

  function automatic int sf_pos(input int t);
    return (t + phase0) % L;
  endfunction

  function automatic int sf_index(input int t);
    return (t + phase0) / L;
  endfunction

  function automatic logic [1:0] tx_code(input int t, input int pol);
    int j;
    int k;
    j = sf_pos(t);
    k = sf_index(t);
    if (j < HDR_LEN) begin
      if (k >= corrupt_lo && k < corrupt_hi) return 2'(mix(t * 2 + pol + 77777));
      return hdr_seq[pol][j];
    end
    if ((j - HDR_LEN) % P == 0) return pilot_seq[pol][(j-HDR_LEN)/P];
    return 2'(mix(t * 2 + pol));
  endfunction

  // Magnitudes carry the symbol index and polarization, signs carry the code.
  function automatic sym_t tx_sym(input int t, input int pol);
    sym_t       value;
    logic [1:0] code;
    int         re_mag;
    int         im_mag;
    code     = tx_code(t, pol);
    re_mag   = MAG_BASE + (t % 64);
    im_mag   = MAG_BASE + 2 * ((t / 64) % 32) + pol;
    value.re = SYM_W'(code[0] ? -re_mag : re_mag);
    value.im = SYM_W'(code[1] ? -im_mag : im_mag);
    return value;
  endfunction

  function automatic sym_t quarter(input sym_t value, input int turns);
    sym_t result;
    result = value;
    for (int i = 0; i < turns; i++) begin
      sym_t next;
      next.re = -result.im;
      next.im = result.re;
      result  = next;
    end
    return result;
  endfunction

  function automatic sym_t turn_real(input sym_t value, input real angle);
    real  re;
    real  im;
    sym_t result;
    re = real'(value.re) * $cos(angle) - real'(value.im) * $sin(angle);
    im = real'(value.re) * $sin(angle) + real'(value.im) * $cos(angle);
    result.re = SYM_W'($rtoi(re >= 0.0 ? re + 0.5 : re - 0.5));
    result.im = SYM_W'($rtoi(im >= 0.0 ? im + 0.5 : im - 0.5));
    return result;
  endfunction

  // Constellation corner of a symbol, so that a tilt sets the exact angle
  function automatic sym_t corner(input sym_t value);
    sym_t result;
    result.re = value.re < 0 ? -SYM_W'(CORNER) : SYM_W'(CORNER);
    result.im = value.im < 0 ? -SYM_W'(CORNER) : SYM_W'(CORNER);
    return result;
  endfunction

  function automatic ksb_t expect_ksb(input int position, input int pol);
    ksb_t value;
    value = '0;
    if (position < HDR_LEN) begin
      value.mark  = MARK_HEADER;
      value.known = hdr_seq[pol][position];
    end else if ((position - HDR_LEN) % P == 0) begin
      value.mark  = MARK_PILOT;
      value.known = pilot_seq[pol][(position-HDR_LEN)/P];
    end else begin
      value.mark = MARK_DATA;
    end
    return value;
  endfunction

  // ===========================================================================
  // Stream state
  // ===========================================================================
  int                                  seq;
  int                                  base;
  int                                  base0;
  int unsigned                         lcg;

  // Gearbox
  int                                  busy;
  int                                  busy_target;
  shift_e                              busy_dir;
  int                                  apply_target     [   $];
  shift_e                              apply_dir        [   $];
  int                                  done_count;
  int                                  drop_count;
  int                                  repeat_count;
  int                                  reject_next;
  int                                  slip_at;
  int                                  slip_syms;

  // dl_foe marks
  int                                  map_taken;
  int                                  map_taken_target;
  int                                  pend_valid;
  int                                  pend_target;
  logic        [1:0]                   pend_sel;
  int                                  pend_pos         [   2];
  int                                  mapped;
  logic        [1:0]                   map_sel;
  int                                  map_count        [   2];

  // Delayed blocks for the dl_cpr output
  sym_blk_t                            ring_r           [RING];
  logic        [1:0][S-1:0][DEC_W-1:0] ring_dec         [RING];
  ksb_blk_t                            ring_ksb         [RING];
  blk_sb_t                             ring_sb          [RING];
  logic        [1:0][S-1:0]            ring_jump        [RING];

  // Output checker
  int                                  prev_valid;
  int                                  prev_t;
  int                                  valid_blocks;
  int                                  sf_starts;
  int                                  aborts;
  int                                  slip_aborts;
  int                                  losses;
  int                                  out_errors;
  int                                  last_abort_seq;
  int                                  first_valid_seq;
  int                                  first_valid_sf;

  // sf_seq at the confirmation and its first update after it
  logic                                sf_valid_q;
  int                                  confirm_seq;
  int                                  sf_updates;

  task automatic stream_reset();
    seq              = 0;
    base0            = 1000;
    base             = base0;
    busy             = 0;
    apply_target     = {};
    apply_dir        = {};
    done_count       = 0;
    drop_count       = 0;
    repeat_count     = 0;
    reject_next      = 0;
    slip_at          = -1;
    slip_syms        = 0;
    map_taken        = 0;
    map_taken_target = -1;
    pend_valid       = 0;
    mapped           = 0;
    prev_valid       = 0;
    prev_t           = 0;
    valid_blocks     = 0;
    sf_starts        = 0;
    sf_valid_q       = 1'b0;
    sf_updates       = 0;
    aborts           = 0;
    slip_aborts      = 0;
    losses           = 0;
    out_errors       = 0;
    first_valid_seq  = -1;
    first_valid_sf   = -1;
    tilts.delete();
    fmt_seen = '{0, 0, 0};
    for (int p = 0; p < 2; p++) begin
      slip_evs[p].delete();
      noise_evs[p].delete();
      flag_only[p].delete();
      resid[p].delete();
      cslip_seen[p] = 0;
      cslip_want[p] = 0;
      slip_total[p] = 0;
    end
  endtask

  // ===========================================================================
  // Output check of one block
  // ===========================================================================
  task automatic check_out(input int expect_seq);
    int         t_out  [2];
    int         pol_out[2];
    int         ok;
    logic [1:0] code;

    if (expect_seq >= 0) begin
      check(frm_if.sb.seq == seq_t'(expect_seq), $sformatf(
            "out seq %0d expected %0d", frm_if.sb.seq, expect_seq));
    end

    if (frm_if.abort) begin
      aborts++;
      last_abort_seq = int'(frm_if.sb.seq);
      if (frm_if.sb.slip) slip_aborts++;
      check(prev_valid == 1, "abort without a valid block before it");
    end

    if (!frm_if.valid) begin
      prev_valid = 0;
      return;
    end

    if (!prev_valid) check(frm_if.sf_start == 1'b1, "first valid block is no superframe start");

    ok = 1;
    for (int l = 0; l < S; l++) begin
      sym_t seen [2];
      bit   skip;
      skip = 0;
      for (int o = 0; o < 2; o++) begin
        int re_mag;
        int im_mag;
        seen[o] = frm_if.r[o][l];
        // A symbol left rotated by the correction rule is turned back here,
        // at the index that follows the previous symbol
        if (l > 0 || prev_valid) begin
          int t_next;
          t_next = base - 4096 + (((prev_t + 1) % 2048 - (base - 4096)) % 2048 + 2048) % 2048;
          while (t_next + 2048 < base) t_next += 2048;
          seen[o] = quarter(seen[o], (4 - residual(t_next, o)) % 4);
          skip = tilted(t_next) || garbled(t_next);
        end
        re_mag     = seen[o].re < 0 ? -int'(seen[o].re) : int'(seen[o].re);
        im_mag     = seen[o].im < 0 ? -int'(seen[o].im) : int'(seen[o].im);
        t_out[o]   = ((im_mag - MAG_BASE) / 2) * 64 + (re_mag - MAG_BASE);
        pol_out[o] = (im_mag - MAG_BASE) % 2;

        // A tilted pilot carries no index, so it takes the next one
        if (skip) begin
          t_out[o]   = (prev_t + 1) % 2048;
          pol_out[o] = o;
        end
      end

      if (pol_out[0] != 0 || pol_out[1] != 1) ok = 0;
      if (t_out[0] != t_out[1]) ok = 0;
      if (l > 0 || prev_valid) begin
        if (t_out[0] != (prev_t + 1) % 2048) ok = 0;
      end
      prev_t = t_out[0];

      for (int o = 0; o < 2; o++) begin
        int t_full;
        int position;
        // Full index from the decoded low bits and the current stream point
        t_full = base - 4096 + ((t_out[o] - (base - 4096)) % 2048 + 2048) % 2048;
        while (t_full + 2048 < base) t_full += 2048;
        position = sf_pos(t_full);
        code     = tx_code(t_full, o);
        if (l == 0 && !prev_valid) seen[o] = quarter(seen[o], (4 - residual(t_full, o)) % 4);
        if (!skip && seen[o].re < 0 != code[0]) ok = 0;
        if (!skip && seen[o].im < 0 != code[1]) ok = 0;
        if (frm_if.ksb[o][l] != expect_ksb(position, o)) ok = 0;
        if (frm_if.dec[o][l][2:0] != level_of(frm_if.r[o][l].re, fmt_at(t_full))) ok = 0;
        if (fmt_at(t_full) < 3) fmt_seen[fmt_at(t_full)]++;
        if (frm_if.dec[o][l][5:3] != level_of(frm_if.r[o][l].im, fmt_at(t_full))) ok = 0;
        if (l == 0 && o == 0) begin
          if (frm_if.sf_start != (position == 0)) ok = 0;
          if (first_valid_sf < 0) begin
            first_valid_sf  = sf_index(t_full);
            first_valid_seq = int'(frm_if.sb.seq);
          end
        end
      end
    end

    if (!ok) out_errors++;
    if (out_errors < 4 || ok) begin
      check(ok == 1, $sformatf(
            "valid block %0d content: t %0d/%0d pol %0d/%0d sf_start %0d",
            frm_if.sb.seq,
            t_out[0],
            t_out[1],
            pol_out[0],
            pol_out[1],
            frm_if.sf_start
            ));
    end else begin
      failed++;
    end
    valid_blocks++;
    if (frm_if.sf_start) sf_starts++;
    prev_valid = 1;
  endtask

  // ===========================================================================
  // One cycle of stimulus, driven at the falling edge
  // ===========================================================================
  task automatic drive_cycle();
    logic                             step;
    sym_blk_t                         search_blk;
    sym_blk_t                         cpr_blk;
    logic     [1:0][S-1:0][DEC_W-1:0] dec_blk;
    ksb_blk_t                         ksb_blk;
    logic     [1:0][S-1:0]            jump_blk;
    blk_sb_t                          sb;
    int                               cpr_seq;

    shift_if.done   = 1'b0;
    shift_if.reject = 1'b0;

    if (stat_link.frame_loss) losses++;

    // The carrier settles three superframes after the lock
    if (garbage_until == 32'h3fffffff && stat_link.frame_lock) begin
      garbage_until = sf_index(base) + 3;
    end
    if (tilt_until == 32'h3fffffff && stat_link.frame_lock) begin
      tilt_until = t_of(sf_index(base) + 2, 0);
    end
    for (int p = 0; p < 2; p++) if (stat_link.frame_cslip[p]) cslip_seen[p]++;

    // Gearbox requests
    if (shift_if.req && !busy) begin
      busy        = 1;
      busy_target = int'(shift_if.target);
      busy_dir    = shift_if.dir;
      check(seq_ge(shift_if.target, seq_t'(seq + GBX_LEAD + 1)), "shift target lead");
    end
    if (busy && reject_next) begin
      shift_if.reject = 1'b1;
      busy            = 0;
      reject_next     = 0;
    end else if (busy && seq_ge(seq_t'(seq), seq_t'(busy_target - GBX_LEAD))) begin
      shift_if.done = 1'b1;
      busy          = 0;
      done_count++;
      if (busy_dir == SHIFT_DROP) drop_count++;
      else repeat_count++;
      apply_target.push_back(busy_target);
      apply_dir.push_back(busy_dir);
    end

    lcg  = lcg * 1103515245 + 12345;
    step = ((lcg >> 16) % 100) < duty;

    search_if.step = step;
    cpr_if.step    = step;
    frm_if.step    = step;

    if (!step) return;

    // Output of this step
    check_out(seq - LAT_CPR - LAT_FRAME >= 0 ? (seq - LAT_CPR - LAT_FRAME) % 65536 : -1);

    // dl_foe takes a mapping when its target is at its input
    if (map_if.valid && int'(map_if.target) == (seq + LAT_FOE) % 65536 &&
        !(map_taken && map_taken_target == int'(map_if.target))) begin
      map_taken        = 1;
      map_taken_target = int'(map_if.target);
      pend_valid       = 1;
      pend_target      = int'(map_if.target);
      pend_sel         = map_if.hdr_sel;
      pend_pos[0]      = int'(map_if.pos[0]);
      pend_pos[1]      = int'(map_if.pos[1]);
    end

    // Shifts and slips that land on this block
    sb = '0;
    if (apply_target.size() > 0 && apply_target[0] % 65536 == seq % 65536) begin
      base = (apply_dir[0] == SHIFT_DROP) ? base + 1 : base - 1;
      sb.shift = apply_dir[0];
      void'(apply_target.pop_front());
      void'(apply_dir.pop_front());
    end
    if (seq == slip_at) begin
      base = base + slip_syms;
      sb.slip = 1'b1;
      sb.slip_syms = SLIP_W'(slip_syms);
    end
    sb.seq      = seq_t'(seq);
    sb.live     = 1'b1;
    sb.fo_final = seq >= settle_seq;

    if (pend_valid && pend_target % 65536 == seq % 65536) begin
      pend_valid   = 0;
      mapped       = 1;
      map_sel      = pend_sel;
      map_count[0] = pend_pos[0];
      map_count[1] = pend_pos[1];
    end

    for (int o = 0; o < 2; o++) begin
      for (int l = 0; l < S; l++) begin
        int   n;
        int   t;
        int   pol;
        sym_t tx;
        n = base + l;
        t = n - delay[o];
        pol = o ^ swap_cfg;
        tx = tx_sym(t, pol);
        search_blk[o][l] =
            turn_real(tx, real'(rot[o]) * 1.5707963267948966 + phi + omega * real'(n));
        cpr_blk[o][l] = quarter(tx, rot[o] + phase_quarters(t, pol));
        if (tilted(t)) begin
          cpr_blk[o][l] =
              turn_real(quarter(corner(tx), rot[o] + phase_quarters(t, pol)), tilt_angle(t));
        end
        // Every quarter turn equally often, so no vote reaches 32
        if (garbled(t)) cpr_blk[o][l] = quarter(cpr_blk[o][l], (sf_pos(t) + pol) % 4);
        if (seq < settle_seq) cpr_blk[o][l] = quarter(cpr_blk[o][l], 1);
        jump_blk[o][l] = jump_at(t, pol);
        dec_blk[o][l] = {
          level_of(cpr_blk[o][l].im, fmt_at(t)), level_of(cpr_blk[o][l].re, fmt_at(t))
        };
        if (mapped) ksb_blk[o][l] = expect_ksb((map_count[o] + l) % L, int'(map_sel[o]));
        else ksb_blk[o][l] = '0;
      end
      if (mapped) map_count[o] = (map_count[o] + S) % L;
    end
    base                = base + S;

    search_if.data      = search_blk;
    search_if.sb        = sb;
    search_if.ksb       = '0;
    search_if.foe_phase = '0;

    ring_r[seq%RING]    = cpr_blk;
    ring_dec[seq%RING]  = dec_blk;
    ring_ksb[seq%RING]  = ksb_blk;
    ring_sb[seq%RING]   = sb;
    ring_jump[seq%RING] = jump_blk;

    cpr_seq             = seq - LAT_CPR;
    if (cpr_seq >= 0) begin
      cpr_if.r = ring_r[cpr_seq%RING];
      cpr_if.ksb = ring_ksb[cpr_seq%RING];
      cpr_if.sb = ring_sb[cpr_seq%RING];
      cpr_if.jump = ring_jump[cpr_seq%RING];
      cpr_if.dec = ring_dec[cpr_seq%RING];
    end else begin
      cpr_if.r = '0;
      cpr_if.ksb = '0;
      cpr_if.sb = '0;
      cpr_if.dec = '0;
      cpr_if.jump = '0;
    end
    cpr_if.theta = '0;

    seq++;
  endtask

  int running = 0;
  int debug = 0;

  // Controller trace with +debug
  logic [2:0] last_state;

  always @(posedge clk) begin
    if (debug && running) begin
      if (u_dut.u_ctl.state_q != last_state) begin
        $display("trace seq %0d state %0d map_target %0d req %0d", seq, u_dut.u_ctl.state_q,
                 map_if.target, shift_if.req);
      end
    end
    last_state <= u_dut.u_ctl.state_q;
  end

  always @(negedge clk) begin
    if (running) drive_cycle();
  end

  // The confirmation names the start of the superframe in progress, so the
  // first update must come exactly one superframe later
  always @(posedge clk) begin
    if (running && rst_n && stat_link.sf_valid) begin
      if (!sf_valid_q) begin
        confirm_seq = int'(stat_link.sf_seq);
        sf_updates  = 0;
      end else if (sf_updates == 0 && int'(stat_link.sf_seq) != confirm_seq) begin
        sf_updates++;
        if (cfg_link.cfg.pilot_groups == 8'(M)) begin
          check(stat_link.sf_seq == seq_t'(confirm_seq + LB), $sformatf(
                "sf_seq %0d after the confirmation at %0d, expected one superframe later",
                stat_link.sf_seq,
                confirm_seq
                ));
        end
      end
    end
    sf_valid_q = running && rst_n && stat_link.sf_valid;
  end

  // ===========================================================================
  // Scenario helpers
  // ===========================================================================
  task automatic restart(input int swap_value, input int d0, input int d1, input int r0,
                         input int r1, input int phase_value, input real phi_value,
                         input real omega_value, input int duty_value);
    running          = 0;
    swap_cfg         = swap_value;
    delay[0]         = d0;
    delay[1]         = d1;
    rot[0]           = r0;
    rot[1]           = r1;
    phase0           = phase_value;
    phi              = phi_value;
    omega            = omega_value;
    duty             = duty_value;
    corrupt_lo       = -1;
    corrupt_hi       = -1;
    garbage_until    = -1;
    tilt_until       = -1;
    settle_seq       = 0;
    t_change         = 32'h7fffffff;
    fmt_new          = fmt_old;
    cfg_link.cfg.fmt = fmt_e'(fmt_old);
    stream_reset();
    search_if.step = 1'b0;
    cpr_if.step    = 1'b0;
    frm_if.step    = 1'b0;
    shift_if.done   = 1'b0;
    shift_if.reject = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n   = 1'b1;
    running = 1;
  endtask

  task automatic wait_steps(input int count);
    int start;
    start = seq;
    while (seq < start + count) @(negedge clk);
  endtask

  task automatic wait_lock(output int ok);
    int start;
    start = seq;
    ok    = 0;
    while (seq < start + LOCK_LIMIT) begin
      @(negedge clk);
      if (stat_link.frame_lock && valid_blocks > 0) begin
        ok = 1;
        return;
      end
    end
  endtask

  task automatic wait_resume(input int valid_before, output int ok);
    int start;
    start = seq;
    ok    = 0;
    while (seq < start + LOCK_LIMIT) begin
      @(negedge clk);
      if (stat_link.frame_lock && valid_blocks > valid_before) begin
        ok = 1;
        return;
      end
    end
  endtask

  // Expected one-time alignment for the stream as it starts
  task automatic check_alignment_requests(input string name);
    int later;
    int n_start;
    int lane;
    int expect_count;
    later   = (delay[1] > delay[0]) ? 1 : 0;
    n_start = ((L - phase0) % L) + delay[later];
    while (n_start < base0) n_start += L;
    lane         = (n_start - base0) % S;
    expect_count = (lane <= S / 2) ? lane : S - lane;
    check(done_count == expect_count, $sformatf(
          "%s: %0d requests, expected %0d", name, done_count, expect_count));
    if (expect_count > 0) begin
      check((lane <= S / 2) ? (drop_count == expect_count) : (repeat_count == expect_count),
            $sformatf("%s: request direction", name));
    end
  endtask

  // Rotation of each output: its anchor plus the slips the case added
  task automatic check_rotation(input string name);
    for (int p = 0; p < 2; p++) begin
      check(int'(stat_link.frame_rot[p]) == (rot[p^swap_cfg] + slip_total[p]) % 4, $sformatf(
            "%s: rotation of polarization %0d is %0d, expected %0d",
            name,
            p,
            stat_link.frame_rot[p],
            (rot[p^swap_cfg] + slip_total[p]) % 4
            ));
    end
  endtask

  task automatic check_status(input string name);
    int expect_offset;
    expect_offset = delay[1] - delay[0];
    check(stat_link.frame_swap == 1'(swap_cfg), $sformatf("%s: swap", name));
    check(int'(stat_link.frame_offset) == expect_offset, $sformatf(
          "%s: offset %0d expected %0d", name, stat_link.frame_offset, expect_offset));
    check_rotation(name);
    check(stat_link.sf_valid == 1'b1, $sformatf("%s: sf_valid", name));
    check(sf_updates > 0, $sformatf("%s: sf_seq updated after the confirmation", name));
    check(map_if.valid == 1'b1, $sformatf("%s: map valid", name));
    check(map_if.hdr_sel == {1'(!swap_cfg), 1'(swap_cfg)}, $sformatf("%s: map hdr_sel", name));

    // The earlier output starts its superframe abs(offset) symbols early
    for (int o = 0; o < 2; o++) begin
      int lead;
      lead = (o == 0) ? ((expect_offset > 0) ? expect_offset : 0) :
          ((expect_offset < 0) ? -expect_offset : 0);
      check(
          int'(sfs_link.start[o].back) == (lead + S - 1) / S && int'(sfs_link.start[o].lane) ==
                (S - lead % S) % S,
          $sformatf(
          "%s: start of output %0d is block %0d lane %0d, expected lead %0d",
          name,
          o,
          sfs_link.start[o].back,
          sfs_link.start[o].lane,
          lead
          ));
    end
  endtask

  task automatic lock_case(input string name, input int swap_value, input int d0, input int d1,
                           input int r0, input int r1, input int phase_value, input real phi_value,
                           input real omega_value, input int duty_value);
    int ok;
    restart(swap_value, d0, d1, r0, r1, phase_value, phi_value, omega_value, duty_value);
    wait_lock(ok);
    check(ok == 1, $sformatf("%s: lock", name));
    if (!ok) return;
    check_alignment_requests(name);
    wait_steps(3 * LB);
    check(sf_starts >= 3, $sformatf("%s: %0d superframe starts", name, sf_starts));
    check(out_errors == 0, $sformatf("%s: output errors %0d", name, out_errors));
    check_status(name);
  endtask


  // ===========================================================================
  // Cycle-slip scenario helpers
  // ===========================================================================
  function automatic int t_of(input int k, input int position);
    return k * L - phase0 + position;
  endfunction

  // Pilot-interval slot: slot s is the gap after pilot s%5 of superframe k0+s/5
  function automatic int slot_t(input int k0, input int slot, input int offset);
    return t_of(k0 + slot / 5, HDR_LEN + (slot % 5) * P + offset);
  endfunction

  task automatic add_slip(input int pol, input int t, input int quarters, input bit flag);
    slip_evs[pol].push_back('{t: t, quarters: quarters, flag: flag});
    slip_total[pol] = (slip_total[pol] + quarters) % 4;
  endtask

  task automatic add_noise(input int pol, input int t, input int quarters);
    noise_evs[pol].push_back('{t: t, quarters: quarters, flag: 1'b0});
    resid[pol].push_back('{lo: t, hi: t + 1, quarters: quarters});
  endtask

  task automatic cslip_case(input string name, input int swap_value, input int d0, input int d1,
                            input int r0, input int r1, input int phase_value);
    int k0;
    int slot;
    int ok;
    lock_case(name, swap_value, d0, d1, r0, r1, phase_value, 0.3, 0.0, 100);
    k0 = sf_index(base) + 2;

    // One flagged slip per pilot gap at every offset, so at every lane and
    // block edge
    for (slot = 0; slot < 15; slot++) begin
      add_slip(0, slot_t(k0, slot, slot + 1), 1 + slot % 3, 1'b1);
      add_slip(1, slot_t(k0, slot, 15 - slot), 3 - slot % 3, 1'b1);
    end

    // Jumps at the pilot itself
    add_slip(0, slot_t(k0, 15, P), 1, 1'b1);
    add_slip(1, slot_t(k0, 15, P), 3, 1'b1);
    add_slip(0, slot_t(k0, 16, P), 2, 1'b1);
    add_slip(1, slot_t(k0, 16, P), 2, 1'b1);

    for (int p = 0; p < 2; p++) begin
      // A flag without a phase step ahead of the slip
      flag_only[p].push_back(slot_t(k0, 17, 3));
      add_slip(p, slot_t(k0, 17, 9), 2, 1'b1);

      // Two slips in one gap, corrected from the last flag only
      add_slip(p, slot_t(k0, 18, 3), 2, 1'b1);
      add_slip(p, slot_t(k0, 18, 9), 1, 1'b1);
      resid[p].push_back('{lo: slot_t(k0, 18, 3), hi: slot_t(k0, 18, 9), quarters: 2});

      // Pilots off by noise alone
      add_noise(p, slot_t(k0, 19, P), 2);
      add_noise(p, slot_t(k0, 20, P), 1 + 2 * p);

      // A slip without a flag, taken at the second pilot from the first
      add_slip(p, slot_t(k0, 21, 5), 2, 1'b0);
      resid[p].push_back('{lo: slot_t(k0, 21, 5), hi: slot_t(k0, 21, P), quarters: 2});

      // A slip after the last pilot, found at pilot 0 behind the next header
      add_slip(p, t_of(k0 + 5, HDR_LEN + (M - 1) * P + 5 - 4 * p), 1, 1'b1);
      cslip_want[p] = 15 + 2 + 1 + 1 + 1 + 1;

      // A slip without a flag just before a header, taken at pilot 1 from
      // pilot 0, so the header keeps its turn and its re-vote disagrees
      add_slip(p, t_of(k0 + 6, L - 3), 1, 1'b0);
      resid[p].push_back('{lo: t_of(k0 + 6, L - 3), hi: t_of(k0 + 7, HDR_LEN), quarters: 1});
      cslip_want[p]++;
    end

    // Pilots off their point by an angle, after a flag in the same gap. The
    // first lies past the quadrant boundary but outside the cone (noise), the
    // second inside the far edge of the cone after a slip. The third slip
    // leaves its first pilot outside the cone and is taken at the next one.
    tilts.push_back('{t: slot_t(k0, 25, P), degrees: 52.0});
    tilts.push_back('{t: slot_t(k0, 26, P), degrees: -27.0});
    tilts.push_back('{t: slot_t(k0, 27, P), degrees: 35.0});
    for (int p = 0; p < 2; p++) begin
      flag_only[p].push_back(slot_t(k0, 25, 4));
      add_slip(p, slot_t(k0, 26, 6), 1, 1'b1);
      add_slip(p, slot_t(k0, 27, 6 + p), 3, 1'b1);
      cslip_want[p] += 2;
    end

    // One more on X, so that the counts tell the polarizations apart
    add_slip(0, slot_t(k0, 23, 7), 1, 1'b1);
    cslip_want[0]++;

    while (sf_index(base) < k0 + 11) @(negedge clk);
    wait_steps(LAT_CPR + LAT_FRAME + 10);
    check(stat_link.frame_lock == 1'b1, $sformatf("%s: lock kept", name));
    for (int p = 0; p < 2; p++) begin
      check(cslip_seen[p] == cslip_want[p], $sformatf(
            "%s: %0d cycle slips of polarization %0d, expected %0d",
            name,
            cslip_seen[p],
            p,
            cslip_want[p]
            ));
    end
    check_rotation(name);
    check(out_errors == 0, $sformatf("%s: output errors %0d", name, out_errors));
    ok = valid_blocks;
    check(ok > 0, $sformatf("%s: valid blocks", name));
  endtask

  // Pilots tilted out of their cone from the start until two superframes
  // after the lock. The first decided pilot falls outside its cone and must
  // not set the turn, else the first pilots in their cone repeat a quadrant
  // and make a false slip.
  task automatic prime_case(input string name, input int swap_value, input int d0, input int d1,
                            input int r0, input int r1, input int phase_value);
    int ok;
    restart(swap_value, d0, d1, r0, r1, phase_value, 0.3, 0.0, 100);
    tilt_until = 32'h3fffffff;
    wait_lock(ok);
    check(ok == 1, $sformatf("%s: lock", name));
    if (!ok) return;
    while (tilt_until == 32'h3fffffff || sf_index(base) < sf_index(tilt_until) + 3) @(negedge clk);
    wait_steps(LAT_CPR + LAT_FRAME + 10);
    check(stat_link.frame_lock == 1'b1, $sformatf("%s: lock kept", name));
    for (int p = 0; p < 2; p++) begin
      check(cslip_seen[p] == 0, $sformatf(
            "%s: %0d cycle slips of polarization %0d, expected none", name, cslip_seen[p], p));
    end
    check_rotation(name);
    check(out_errors == 0, $sformatf("%s: output errors %0d", name, out_errors));
    check(valid_blocks > 0, $sformatf("%s: valid blocks", name));
  endtask

  // A format change committed for a superframe start behind the alignment.
  // The decisions arrive already switched per output at the output's own
  // start, and the rotator must mirror each block with its own format.
  task automatic format_case(input string name, input int swap_value, input int d0, input int d1,
                             input int from_fmt, input int to_fmt);
    int later_delay;
    int k;
    int lane0_t;
    int n_target;
    fmt_old = from_fmt;
    lock_case(name, swap_value, d0, d1, 1, 2, 29, 0.4, 0.0, 100);
    later_delay = (d0 > d1) ? d0 : d1;

    // Lane 0 of block seq + i carries index lane0_t + S*i on both outputs
    lane0_t = base - later_delay;
    k = sf_index(lane0_t) + 2;
    check((t_of(k, 0) - lane0_t) % S == 0, $sformatf("%s: start at a block boundary", name));
    n_target         = seq + (t_of(k, 0) - lane0_t) / S;
    fmt_new          = to_fmt;
    t_change         = t_of(k, 0);
    cfg_link.cfg.fmt = fmt_e'(to_fmt);
    cfg_link.target  = seq_t'(n_target);
    cfg_link.pend    = 1'b1;
    while (seq < n_target + LAT_CPR + LAT_FRAME + 4) @(negedge clk);
    cfg_link.pend = 1'b0;
    wait_steps(2 * LB);
    check(stat_link.frame_lock == 1'b1, $sformatf("%s: lock kept", name));
    check(fmt_seen[from_fmt] > 0 && fmt_seen[to_fmt] > 0, $sformatf(
          "%s: symbols of both formats, %0d and %0d", name, fmt_seen[from_fmt], fmt_seen[to_fmt]));
    check(out_errors == 0, $sformatf("%s: output errors %0d", name, out_errors));
    fmt_old = 0;
  endtask

  // The headers after the lock name no quarter turn, so no candidate is
  // formed and nothing is released before the first clean header.
  task automatic anchor_case(input string name, input int swap_value, input int d0, input int d1);
    int ok;
    restart(swap_value, d0, d1, 2, 2, 45, 0.3, 0.0, 100);
    garbage_until = 32'h3fffffff;
    wait_lock(ok);
    check(ok == 1, $sformatf("%s: lock", name));
    if (!ok) return;
    check(first_valid_sf == garbage_until, $sformatf(
          "%s: first valid superframe %0d, expected %0d", name, first_valid_sf, garbage_until));
    while (sf_index(base) < garbage_until + 5) @(negedge clk);
    wait_steps(LAT_CPR + LAT_FRAME + 10);
    check(stat_link.frame_lock == 1'b1, $sformatf("%s: lock kept", name));
    check(valid_blocks > 3 * LB, $sformatf("%s: %0d valid blocks", name, valid_blocks));
    check(out_errors == 0, $sformatf("%s: output errors %0d", name, out_errors));
    for (int p = 0; p < 2; p++) begin
      check(int'(stat_link.frame_rot[p]) == 2, $sformatf(
            "%s: rotation of polarization %0d is %0d, expected 2", name, p, stat_link.frame_rot[p]
            ));
    end
    garbage_until = -1;
  endtask

  // The carrier settles half a superframe after the lock. The headers before
  // it are turned by a quarter turn and form candidates without the tag, so
  // the output starts at the first superframe whose headers are all tagged.
  task automatic settle_case(input string name, input int swap_value, input int d0, input int d1,
                             input int r0, input int r1);
    int ok;
    int back;
    int start;
    restart(swap_value, d0, d1, r0, r1, 61, 0.2, 0.0, 90);
    settle_seq = 32'h3fffffff;
    start      = seq;
    while (!stat_link.frame_lock && seq < start + LOCK_LIMIT) @(negedge clk);
    check(stat_link.frame_lock == 1'b1, $sformatf("%s: lock", name));
    wait_steps(2 * LB);
    check(valid_blocks == 0, $sformatf("%s: %0d valid blocks before the tag", name, valid_blocks));
    settle_seq = seq + LB / 2 + 3;
    wait_lock(ok);
    check(ok == 1, $sformatf("%s: release", name));
    if (!ok) return;
    back = (((d0 > d1) ? d0 - d1 : d1 - d0) + S - 1) / S;
    check(first_valid_seq - back >= settle_seq && first_valid_seq <= settle_seq + LB + back,
          $sformatf("%s: first valid block %0d, tag from %0d", name, first_valid_seq, settle_seq));
    wait_steps(3 * LB);
    check(stat_link.frame_lock == 1'b1, $sformatf("%s: lock kept", name));
    check(out_errors == 0, $sformatf("%s: output errors %0d", name, out_errors));
    check_rotation(name);
  endtask

  // ===========================================================================
  // Scenarios
  // ===========================================================================
  initial begin
    int ok;
    int k;

    lcg   = 32'd12345;
    debug = $test$plusargs("debug");
    for (int h = 0; h < 2; h++) begin
      for (int i = 0; i < HDR_LEN; i++) hdr_seq[h][i] = 2'(mix(1000 + h * 64 + i));
      for (int i = 0; i < MAX_PILOTS; i++) pilot_seq[h][i] = 2'(mix(5000 + h * 512 + i));
    end

    pilot_if.foe_bank = 1'b0;
    for (int b = 0; b < 2; b++) begin
      pilot_if.bank[b] = '0;
      for (int i = 0; i < HDR_LEN; i++) begin
        pilot_if.bank[b][2*i+:2]           = hdr_seq[0][i];
        pilot_if.bank[b][2*HDR_LEN+2*i+:2] = hdr_seq[1][i];
      end
      for (int i = 0; i < MAX_PILOTS; i++) begin
        pilot_if.bank[b][4*HDR_LEN+2*i+:2]              = pilot_seq[0][i];
        pilot_if.bank[b][4*HDR_LEN+2*MAX_PILOTS+2*i+:2] = pilot_seq[1][i];
      end
    end

    cfg_link.cfg              = '0;
    cfg_link.cfg.pilot_period = 8'(P);
    cfg_link.cfg.pilot_groups = 8'(M);
    cfg_link.cfg.miss_limit   = 4'(MISS_LIMIT);
    cfg_link.cfg.hdr_thresh   = 7'(THRESH);
    cfg_link.pend             = 1'b0;
    cfg_link.smp_pend         = 1'b0;
    cfg_link.target           = '0;

    ctl_link.frame_run        = 1'b1;
    ctl_link.track            = 1'b1;
    ctl_link.nv               = '0;
    rst_n                     = 1'b0;
    search_if.step            = 1'b0;
    cpr_if.step               = 1'b0;
    frm_if.step               = 1'b0;

    // Plain lock, output 1 late, quarter rotations and a phase ramp
    lock_case("late_y", 0, 0, 3, 1, 2, 37, 0.7, 0.002, 100);

    // Swapped outputs, output 1 early, gaps in the steps
    lock_case("swap_early", 1, 5, 0, 3, 0, 90, -0.4, -0.003, 70);

    // Offset at the limit, carrier phase near 45 degrees
    lock_case("offset16", 0, 16, 0, 2, 1, 11, 0.785, 0.0, 100);
    lock_case("offset16_late", 1, 0, 16, 0, 3, 150, 0.79, 0.001, 90);

    // No offset, header already at lane 0
    lock_case("aligned", 0, 0, 0, 0, 0, 0, 0.1, 0.0, 100);

    // Loss after corrupted headers, then a new lock
    lock_case("loss", 0, 2, 0, 1, 1, 21, 0.3, 0.001, 100);
    k = sf_index(base) + 1;
    corrupt_lo = k;
    corrupt_hi = k + MISS_LIMIT + 1;
    while (sf_index(base) < corrupt_hi + 1) @(negedge clk);
    wait_steps(LAT_CPR + LAT_FRAME + 10);
    check(losses == 1, $sformatf("loss: %0d loss pulses", losses));
    check(aborts >= 1, "loss: abort flagged");
    begin
      int valid_before;
      valid_before = valid_blocks;
      wait_resume(valid_before, ok);
      wait_steps(2 * LB);
      check(ok == 1, "loss: lock again");
    end
    check(out_errors == 0, $sformatf("loss: output errors %0d", out_errors));

    // Slip in tracking: abort at the slipped block, realign, resume
    lock_case("slip", 1, 0, 7, 2, 3, 55, 0.2, 0.0, 100);
    begin
      int dones_before;
      int valid_before;
      dones_before = done_count;
      slip_at      = seq + 10;
      slip_syms    = 3;
      wait_steps(LAT_CPR + LAT_FRAME + 20);
      check(slip_aborts == 1, $sformatf("slip: %0d aborts on the slipped block", slip_aborts));
      valid_before = valid_blocks;
      wait_resume(valid_before, ok);
      wait_steps(3 * LB);
      check(ok == 1, "slip: output resumes");
      k = (S - slip_syms % S) % S;
      check(done_count - dones_before == ((k <= S / 2) ? k : S - k), $sformatf(
            "slip: %0d realigning requests", done_count - dones_before));
      check(out_errors == 0, $sformatf("slip: output errors %0d", out_errors));
      check_status("slip");
    end

    // A committed change of the superframe length drops the lock, the old
    // length committed again brings it back
    lock_case("length", 0, 1, 0, 0, 2, 44, 0.5, 0.0, 100);
    begin
      int aborts_before;
      int length_target;
      aborts_before             = aborts;
      length_target             = seq + 10;
      cfg_link.cfg.pilot_groups = 8'(M + 2);
      cfg_link.target           = seq_t'(length_target);
      cfg_link.pend             = 1'b1;
      wait_steps(20);
      cfg_link.pend = 1'b0;
      wait_steps(LAT_CPR + LAT_FRAME + 10);
      check(stat_link.frame_lock == 1'b0, "length: lock dropped");
      check(aborts == aborts_before + 1, "length: abort flagged");
      check(last_abort_seq == length_target % 65536, $sformatf(
            "length: abort at block %0d, expected the target %0d", last_abort_seq, length_target));
      cfg_link.cfg.pilot_groups = 8'(M);
      cfg_link.target           = seq_t'(seq + 10);
      cfg_link.pend             = 1'b1;
      wait_steps(20);
      cfg_link.pend = 1'b0;
      wait_resume(valid_blocks, ok);
      check(ok == 1, "length: lock again");
      check(out_errors == 0, $sformatf("length: output errors %0d", out_errors));
    end

    // Cycle slips after carrier recovery, corrected at the pilots
    cslip_case("cslip", 1, 0, 5, 1, 3, 37);
    cslip_case("cslip_early_x", 0, 9, 0, 2, 0, 101);

    // A first pilot after the lock outside its cone primes nothing
    prime_case("prime_out_of_cone", 0, 0, 3, 1, 2, 37);

    // The same slips in the square formats, where a negated rail mirrors the
    // level index over the whole grid
    fmt_old = 1;
    cslip_case("cslip_16qam", 1, 0, 5, 1, 3, 37);
    fmt_old = 2;
    cslip_case("cslip_64qam", 0, 9, 0, 2, 0, 101);
    fmt_old = 0;

    // Format changes with the X/Y offset at its limit, one symbol and none
    format_case("fmt_16_to_64_early_x", 0, 16, 0, 1, 2);
    format_case("fmt_64_to_qpsk_late_x", 1, 0, 1, 2, 0);
    format_case("fmt_qpsk_to_16_aligned", 0, 0, 0, 0, 1);

    // Headers without a quarter turn hold the release
    anchor_case("anchor_unsettled", 0, 0, 3);
    anchor_case("anchor_unsettled_swap", 1, 6, 0);

    // Anchors decided before the frequency settled are not released
    settle_case("settle_late_y", 0, 0, 3, 1, 2);
    settle_case("settle_swap_early", 1, 9, 0, 3, 0);

    // A rejected request sends the controller back to search, then it locks
    restart(0, 0, 1, 0, 0, 70, 0.0, 0.0, 100);
    reject_next = 1;
    wait_lock(ok);
    check(ok == 1, "reject: lock after a rejected request");

    running = 0;
    $display("TEST tb_frame: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_frame failed");
    $finish;
  end

endmodule
