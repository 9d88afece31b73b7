// =============================================================================
// dl_tb_sink.svh : FEC sink with backpressure, framing and BER checks
// =============================================================================

typedef enum int {
  READY_ALWAYS,
  READY_RANDOM,
  READY_BURSTY,
  READY_HOLD
} ready_e;

class dl_fec_sink;
  localparam int SLOT_BITS = dl_pkg::SLOT_W;
  localparam int LLR_BITS = dl_pkg::LLR_W;

  // Beat flags in m_axis_tuser
  localparam int USER_FIRST = 0;
  localparam int USER_DISCONT = 1;
  localparam int USER_ABORT = 2;
  localparam int USER_RESERVED = 3;

  // Pairs from the superframe start that a failed alignment is diagnosed on
  localparam int DIAGNOSE_PAIRS = 64;

  dl_tx                                            tx;
  dl_frontend                                      frontend;
  dl_rng                                           rng;

  // ---------------------------------------------------------------------------
  // Backpressure
  // ---------------------------------------------------------------------------
  ready_e                                          pattern;
  int                                              ready_pct;
  longint                                          hold_from;
  longint                                          hold_until;
  bit                                              ready;

  // ---------------------------------------------------------------------------
  // Handshake history
  // ---------------------------------------------------------------------------
  bit                                              was_stalled;
  logic       [dl_pkg::SYMBOLS*dl_pkg::SLOT_W-1:0] last_data;
  logic       [               dl_pkg::SYMBOLS-1:0] last_keep;
  logic                                            last_last;
  logic       [               dl_pkg::TUSER_W-1:0] last_user;

  // ---------------------------------------------------------------------------
  // Frame assembly and results
  // ---------------------------------------------------------------------------
  logic       [                     SLOT_BITS-1:0] frame_slots         [$];
  longint                                          frame_cycles        [$];
  bit                                              frame_discont;
  bit                                              in_frame;
  bit                                              expect_discont;
  longint                                          aligned_frame;
  longint                                          delivered_frame;
  bit                                              aligned;
  longint                                          beats;
  longint                                          close_cycle;
  longint                                          close_beats;
  int                                              abort_pairs;
  longint                                          frames_ok;
  longint                                          frames_aborted;
  longint                                          frames_bad_len;
  longint                                          discont_seen;
  longint                                          bit_count;
  longint                                          bit_errors;
  longint                                          first_beat_cycle;
  longint                                          latency_min;
  longint                                          latency_max;
  longint                                          latency_of[int];
  longint                                          latency_low[int];
  longint                                          latency_high[int];
  longint                                          latency_drift;
  int                                              errors;
  string                                           first_error;
  int                                              verbose;
  int                                              frame_fd;

  // Wrong pairs of one transmitted superframe, and superframes per format
  longint                                          track_frame;
  bit                                              tracked_seen;
  int                                              tracked_wrong;
  int                                              tracked_first;
  int                                              tracked_last;
  longint                                          frames_of_bits[int];

  // Bits and bit errors of every superframe delivered
  int                                              frame_wrong[$];
  int                                              frame_count[$];
  longint                                          frame_close[$];

  // Closing cycle of every superframe that matched no transmitted one
  longint                                          unrelated_close[$];

  // Expected loss: superframes from transmitted superframe loss_from on,
  // until the test ends the window
  bit                                              loss_open;
  bit                                              loss_ending;
  longint                                          loss_from;
  longint                                          frames_lost;
  longint                                          lost_pairs;

  function new(dl_tx source, dl_frontend front, int unsigned seed);
    tx              = source;
    frontend        = front;
    rng             = new(seed);
    pattern         = READY_ALWAYS;
    ready_pct       = 70;
    hold_from       = -1;
    hold_until      = -1;
    ready           = 1;
    verbose         = 0;
    frame_fd        = 0;
    track_frame     = -1;
    tracked_seen    = 0;
    tracked_wrong   = 0;
    tracked_first   = -1;
    tracked_last    = -1;
    delivered_frame = -1;
    loss_open       = 0;
    loss_ending     = 0;
    loss_from       = -1;
    frames_lost     = 0;
    lost_pairs      = 0;
    reset_state();
    beats            = 0;
    close_cycle      = -1;
    close_beats      = 0;
    abort_pairs      = -1;
    frames_ok        = 0;
    frames_aborted   = 0;
    frames_bad_len   = 0;
    discont_seen     = 0;
    bit_count        = 0;
    bit_errors       = 0;
    first_beat_cycle = -1;
    latency_min      = 1 << 30;
    latency_max      = -1;
    latency_drift    = 0;
    errors           = 0;
    first_error      = "";
  endfunction

  // Per-superframe record of the transmitted data and the errors counted
  function void open_frame_log(string path);
    if (frame_fd != 0) $fclose(frame_fd);
    frame_fd = $fopen(path, "w");
  endfunction

  function void log_frame(string kind, int pairs, int bits, int wrong, int count, longint base);
    if (frame_fd == 0) return;
    $fwrite(frame_fd, "%s %0d %0d %0d %0d %0d %0d %0d", kind, aligned_frame, pairs, bits, wrong,
            count, bit_count, bit_errors);
    if (kind == "F") for (int i = 0; i < pairs; i++) $fwrite(frame_fd, " %0h", tx.data_log[base+i]);
    $fwrite(frame_fd, "\n");
  endfunction

  // End of a counted window, with the bits and errors it covers
  function void log_window(string label, longint bits, longint wrong);
    if (frame_fd != 0) $fwrite(frame_fd, "M %s %0d %0d\n", label, bits, wrong);
  endfunction

  // After a reset the first superframe follows lost data
  function void reset_state();
    was_stalled    = 0;
    in_frame       = 0;
    frame_discont  = 0;
    expect_discont = 1;
    aligned        = 0;
    frame_slots.delete();
    frame_cycles.delete();
  endfunction

  function void fail(string text);
    errors++;
    if (first_error == "") first_error = text;
    if (errors <= 10) $display("SINK ERROR: %s", text);
  endfunction

  // ---------------------------------------------------------------------------
  // tready for the next cycle
  // ---------------------------------------------------------------------------
  function bit next_ready(longint cycle);
    bit value;
    case (pattern)
      READY_RANDOM: value = rng.range(0, 99) < ready_pct;
      READY_BURSTY: value = (cycle / 37) % 3 != 0;
      default:      value = 1;
    endcase
    if (cycle >= hold_from && cycle < hold_until) value = 0;
    ready = value;
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // One clock edge of the output port
  // ---------------------------------------------------------------------------
  function void sample (
      longint cycle, logic valid, logic ready_now, logic [dl_pkg::SYMBOLS*dl_pkg::SLOT_W-1:0] data,
      logic [dl_pkg::SYMBOLS-1:0] keep, logic last, logic [dl_pkg::TUSER_W-1:0] user);
    if (was_stalled) begin
      if (valid !== 1'b1) fail($sformatf("cycle %0d: tvalid withdrawn before tready", cycle));
      else if (data !== last_data || keep !== last_keep || last !== last_last || user !== last_user)
        fail($sformatf("cycle %0d: beat changed while stalled", cycle));
    end
    if (valid === 1'bx) fail($sformatf("cycle %0d: tvalid unknown", cycle));
    was_stalled = valid === 1'b1 && ready_now !== 1'b1;
    last_data   = data;
    last_keep   = keep;
    last_last   = last;
    last_user   = user;
    if (valid === 1'b1 && ready_now === 1'b1) accept(cycle, data, keep, last, user);
  endfunction

  // ---------------------------------------------------------------------------
  // Accepted beat
  // ---------------------------------------------------------------------------
  function void accept(longint cycle, logic [dl_pkg::SYMBOLS*dl_pkg::SLOT_W-1:0] data,
                       logic [dl_pkg::SYMBOLS-1:0] keep, logic last,
                       logic [dl_pkg::TUSER_W-1:0] user);
    bit seen_zero;
    beats++;
    if (first_beat_cycle < 0) first_beat_cycle = cycle;

    // Flags and keep
    if (user[USER_FIRST] != !in_frame)
      fail($sformatf(
           "cycle %0d: first-beat flag %0d %s a superframe",
           cycle,
           user[USER_FIRST],
           in_frame ? "inside" : "at the start of"
           ));
    if (user[USER_RESERVED]) fail($sformatf("cycle %0d: reserved tuser bit set", cycle));
    if (user[USER_DISCONT]) begin
      discont_seen++;
      if (in_frame && !last) fail($sformatf("cycle %0d: discontinuity inside a superframe", cycle));
    end
    if (!in_frame && expect_discont && !user[USER_DISCONT])
      fail($sformatf("cycle %0d: superframe after an abort lacks discontinuity", cycle));
    if (!in_frame) frame_discont = user[USER_DISCONT];
    if (!in_frame && loss_ending && user[USER_DISCONT]) begin
      loss_open   = 0;
      loss_ending = 0;
    end
    if (user[USER_ABORT] && !last) fail($sformatf("cycle %0d: abort flag without tlast", cycle));
    if (!last && keep !== '1) fail($sformatf("cycle %0d: tkeep %h before tlast", cycle, keep));
    seen_zero = 0;
    for (int s = 0; s < dl_pkg::SYMBOLS; s++) begin
      if (!keep[s]) begin
        seen_zero = 1;
        if (data[s*SLOT_BITS+:SLOT_BITS] !== '0)
          fail($sformatf("cycle %0d: empty slot %0d not zero", cycle, s));
      end else if (seen_zero) begin
        fail($sformatf("cycle %0d: tkeep %h not contiguous", cycle, keep));
      end
    end

    // Slots
    in_frame = 1;
    for (int s = 0; s < dl_pkg::SYMBOLS; s++) begin
      if (keep[s]) begin
        frame_slots.push_back(data[s*SLOT_BITS+:SLOT_BITS]);
        frame_cycles.push_back(cycle);
      end
    end

    if (last) begin
      if (user[USER_ABORT]) begin
        frames_aborted++;
        abort_pairs = frame_slots.size();
        log_frame("A", frame_slots.size(), 0, 0, 0, 0);
        check_slots(cycle, aligned ? next_bits() : tx.bits_per_symbol);
        expect_discont = 1;
        aligned        = 0;
      end else begin
        expect_discont = 0;
        close_cycle    = cycle;
        close_beats    = beats;
        close_frame(cycle);
      end
      in_frame = 0;
      frame_slots.delete();
      frame_cycles.delete();
    end
  endfunction

  // Format of the superframe after the last aligned one
  function int next_bits();
    if (aligned_frame + 1 < tx.frame_bits.size()) return tx.frame_bits[aligned_frame+1];
    return tx.bits_per_symbol;
  endfunction

  function void check_slots(longint cycle, int bits);
    foreach (frame_slots[i]) check_slot(frame_cycles[i], i, frame_slots[i], bits);
  endfunction

  // LLRs in -15..15 and never 0, unused slot bits zero
  function void check_slot(longint cycle, int index, logic [SLOT_BITS-1:0] slot, int bits);
    logic signed [LLR_BITS-1:0] llr;
    int used;
    used = 2 * bits * LLR_BITS;
    for (int j = 0; j < 2 * bits; j++) begin
      llr = slot[j*LLR_BITS+:LLR_BITS];
      if (llr == 0 || llr == -16) begin
        fail($sformatf("cycle %0d: slot %0d LLR %0d out of range", cycle, index, llr));
        return;
      end
    end
    if (used < SLOT_BITS && (slot >> used) != 0)
      fail($sformatf("cycle %0d: slot %0d unused bits not zero", cycle, index));
  endfunction

  // ---------------------------------------------------------------------------
  // Hard decisions of one slot
  // ---------------------------------------------------------------------------
  // LLR j sits at bits [5j +: 5], X first, I before Q. A negative LLR is bit 1.
  function int hard_pair(logic [SLOT_BITS-1:0] slot, int bits_per_symbol);
    int bits;
    logic signed [LLR_BITS-1:0] llr;
    bits = 0;
    for (int j = 0; j < 2 * bits_per_symbol; j++) begin
      llr = slot[j*LLR_BITS+:LLR_BITS];
      if (llr < 0) bits |= 1 << j;
    end
    return bits;
  endfunction

  function int frame_pair(int index, int bits_per_symbol);
    return hard_pair(frame_slots[index], bits_per_symbol);
  endfunction

  // ---------------------------------------------------------------------------
  // Complete superframe
  // ---------------------------------------------------------------------------
  function void close_frame(longint cycle);
    longint base;
    int     wrong;
    int     count;
    int     bits;
    int     pair_wrong;
    if (frame_discont || !aligned) align(cycle);
    else aligned_frame++;
    if (loss_open && (!aligned || aligned_frame >= loss_from)) begin
      take_lost(cycle);
      return;
    end
    if (!aligned) begin
      unrelated_close.push_back(cycle);
      log_frame("U", frame_slots.size(), 0, 0, 0, 0);
      fail(
          $sformatf(
          "cycle %0d: superframe of %0d pairs matches no transmitted one", cycle, frame_slots.size()
          ));
      return;
    end
    if (aligned_frame >= tx.frame_first.size() ||
        frame_slots.size() != tx.frame_size[aligned_frame]) begin
      frames_bad_len++;
      log_frame("U", frame_slots.size(), 0, 0, 0, 0);
      fail($sformatf(
           "cycle %0d: superframe of %0d symbol pairs, expected %0d",
           cycle,
           frame_slots.size(),
           aligned_frame < tx.frame_size.size() ? tx.frame_size[aligned_frame] : -1
           ));
      aligned = 0;
      return;
    end

    base = tx.frame_first[aligned_frame] - tx.log_base;
    bits = tx.frame_bits[aligned_frame];
    check_slots(cycle, bits);
    if (base < 0 || base + frame_slots.size() > tx.data_log.size()) begin
      log_frame("U", frame_slots.size(), 0, 0, 0, 0);
      fail($sformatf("cycle %0d: superframe %0d not in the transmit log", cycle, aligned_frame));
      aligned = 0;
      return;
    end
    wrong = 0;
    count = 0;
    if (aligned_frame == track_frame) tracked_seen = 1;
    for (int i = 0; i < frame_slots.size(); i++) begin
      pair_wrong = $countones(frame_pair(i, bits) ^ tx.data_log[base+i]);
      wrong += pair_wrong;
      count += 2 * bits;
      if (aligned_frame == track_frame && pair_wrong != 0) begin
        if (tracked_wrong == 0) tracked_first = i;
        tracked_last = i;
        tracked_wrong++;
      end
      measure_latency(i, frame_cycles[i], tx.data_index[base+i]);
    end
    bit_errors += wrong;
    bit_count += count;
    frame_wrong.push_back(wrong);
    frame_count.push_back(count);
    frame_close.push_back(cycle);
    log_frame("F", frame_slots.size(), bits, wrong, count, base);
    frames_ok++;
    delivered_frame = aligned_frame;
    if (frames_of_bits.exists(bits)) frames_of_bits[bits]++;
    else frames_of_bits[bits] = 1;
    if (verbose)
      $display(
          "SINK: superframe %0d at cycle %0d, %0d of %0d bits wrong",
          aligned_frame,
          cycle,
          wrong,
          count
      );

    // A superframe that follows without a discontinuity must still be the
    // next one sent, so one no closer to it than unrelated data is a fault
    if (!related(wrong, count))
      fail($sformatf(
           "cycle %0d: superframe %0d has %0d of %0d bits wrong, as many as unrelated data",
           cycle,
           aligned_frame,
           wrong,
           count
           ));
    if (aligned_frame > 4) tx.trim_log(tx.frame_first[aligned_frame-4]);
  endfunction

  // ---------------------------------------------------------------------------
  // Expected loss
  // ---------------------------------------------------------------------------
  // A commit that breaks the link lands at a superframe start, and the
  // superframes from there to the restart carry wrong data by design. They
  // keep the beat checks but are neither aligned nor failed, and the bit
  // counts leave them out. A superframe that follows a discontinuity inside
  // the window and aligns before loss_from is checked as usual.
  function void expect_loss(longint first_frame);
    loss_open   = 1;
    loss_ending = 0;
    loss_from   = first_frame;
  endfunction

  function void end_loss();
    loss_open = 0;
  endfunction

  // Closes the window at the next superframe that starts with the
  // discontinuity flag. Superframes decided before a restart still drain
  // through the output FIFO after the test has seen the restart.
  function void end_loss_at_discont();
    loss_ending = 1;
  endfunction

  function void take_lost(longint cycle);
    check_slots(cycle,
                aligned && aligned_frame < tx.frame_bits.size() ?
                tx.frame_bits[aligned_frame] : tx.bits_per_symbol);
    frames_lost++;
    lost_pairs += frame_slots.size();
    if (verbose)
      $display(
          "SINK: superframe of %0d pairs at cycle %0d inside the expected loss from %0d",
          frame_slots.size(),
          cycle,
          loss_from
      );
  endfunction

  // ---------------------------------------------------------------------------
  // Alignment
  // ---------------------------------------------------------------------------
  // Unrelated data gives each bit wrong with probability one half, so by
  // Hoeffding at most n/2 - 4*sqrt(n) of n bits are wrong with probability
  // exp(-32). Superframes under 114 bits use n/8, which keeps it under
  // 1e-7 down to 60 bits (P = 16, M = 1, QPSK).
  static function bit related(int wrong, int count);
    real limit;
    limit = real'(count) / 2.0 - 4.0 * $sqrt(real'(count));
    if (limit < real'(count) / 8.0) limit = real'(count) / 8.0;
    return count > 0 && real'(wrong) <= limit;
  endfunction

  // Input cycle of the first ADC sample at or after the centre of a symbol,
  // or -1 when that sample has not been sent
  function longint input_cycle(longint symbol);
    return frontend.sample_cycle(frontend.fiber.first_sample_at(2.0 * real'(symbol)));
  endfunction

  // The centre sample of the last pair entered before that pair left
  function bit sampled_before(longint base);
    longint in_cycle;
    int     last;
    last     = frame_slots.size() - 1;
    in_cycle = input_cycle(tx.data_index[base+last]);
    return in_cycle >= 0 && in_cycle < frame_cycles[last];
  endfunction

  // Candidates are the superframes sent after the last one delivered, since
  // the output never goes back, whose pairs had all been sampled when they
  // left the port. Holds and input gaps stretch the latency without a bound,
  // so no upper limit applies. The whole superframe is compared.
  function void align(longint cycle);
    longint best;
    real    best_rate;
    int     best_wrong;
    int     best_count;
    int     wrong;
    int     count;
    real    rate;
    int     bits;
    longint base;
    best       = -1;
    best_rate  = 2.0;
    best_wrong = 0;
    best_count = 0;
    for (longint f = delivered_frame + 1; f < tx.frame_first.size(); f++) begin
      base = tx.frame_first[f] - tx.log_base;
      if (base < 0) continue;
      if (tx.frame_size[f] != frame_slots.size()) continue;
      if (base + frame_slots.size() > tx.data_log.size()) break;
      if (!sampled_before(base)) break;
      bits  = tx.frame_bits[f];
      count = 2 * bits * frame_slots.size();
      wrong = 0;
      for (int i = 0; i < frame_slots.size(); i++)
      wrong += $countones(frame_pair(i, bits) ^ tx.data_log[base+i]);
      rate = real'(wrong) / real'(count);
      if (rate < best_rate) begin
        best_rate  = rate;
        best_wrong = wrong;
        best_count = count;
        best       = f;
      end
    end
    aligned = best >= 0 && related(best_wrong, best_count);
    if (aligned) aligned_frame = best;
    else if (errors < 3 && !loss_open && tx.bits_per_symbol == 2)
      diagnose(frame_slots.size() < DIAGNOSE_PAIRS ? frame_slots.size() : DIAGNOSE_PAIRS);
    if (verbose)
      $display(
          "SINK: cycle %0d, align to superframe %0d after %0d, %0d of %0d bits wrong",
          cycle,
          best,
          delivered_frame,
          best_wrong,
          best_count
      );
  endfunction

  // Report how a failed superframe relates to the transmitted ones: best
  // match over superframes and symbol offsets with the polarizations swapped
  // and each bit inverted, to tell a mapping fault from a lost alignment.
  function void diagnose(int span);
    int     variant_best[8];
    int     shift_best  [8];
    longint frame_best  [8];
    int     wrong;
    int     pair;
    longint base;
    foreach (variant_best[v]) variant_best[v] = 1 << 30;
    for (int f = tx.frame_first.size() - 1; f >= 0 && f >= tx.frame_first.size() - 6; f--) begin
      base = tx.frame_first[f] - tx.log_base;
      if (base < 0) break;
      for (int shift = -8; shift <= 8; shift++) begin
        if (base + shift < 0 || base + shift + span > tx.data_log.size()) continue;
        for (int v = 0; v < 8; v++) begin
          wrong = 0;
          for (int i = 0; i < span; i++) begin
            pair = frame_pair(i, 2);
            if (v[0]) pair = ((pair & 3) << 2) | ((pair >> 2) & 3);
            if (v[1]) pair = pair ^ 4'b0101;
            if (v[2]) pair = pair ^ 4'b1010;
            wrong += $countones(pair ^ tx.data_log[base+shift+i]);
          end
          if (wrong < variant_best[v]) begin
            variant_best[v] = wrong;
            shift_best[v]   = shift;
            frame_best[v]   = f;
          end
        end
      end
    end
    for (int v = 0; v < 8; v++)
    $display(
        "SINK DIAG: swap %0d invert-I %0d invert-Q %0d: %0d of %0d wrong at superframe %0d shift %0d",
        v & 1,
        (v >> 1) & 1,
        (v >> 2) & 1,
        variant_best[v],
        span * 4,
        frame_best[v],
        shift_best[v]
    );
  endfunction

  // ---------------------------------------------------------------------------
  // Input sample to LLR latency
  // ---------------------------------------------------------------------------
  // The marked sample is the first ADC sample at or after the symbol centre.
  function void measure_latency(int position, longint out_cycle, longint symbol);
    longint in_cycle;
    longint latency;
    in_cycle = input_cycle(symbol);
    if (in_cycle < 0) return;
    latency = out_cycle - in_cycle;
    if (latency < latency_min) latency_min = latency;
    if (latency > latency_max) latency_max = latency;
    if (!latency_of.exists(position)) begin
      latency_of[position]   = latency;
      latency_low[position]  = latency;
      latency_high[position] = latency;
    end else begin
      if (latency_of[position] != latency) latency_drift++;
      if (latency < latency_low[position]) latency_low[position] = latency;
      if (latency > latency_high[position]) latency_high[position] = latency;
    end
  endfunction

  function longint format_frames(int bits);
    return frames_of_bits.exists(bits) ? frames_of_bits[bits] : 0;
  endfunction

  function real ber();
    return bit_count == 0 ? 1.0 : real'(bit_errors) / real'(bit_count);
  endfunction
endclass
