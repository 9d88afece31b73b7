// =============================================================================
// tb_sink.sv : FEC sink alignment against built superframes
// =============================================================================

module tb_sink;
  import dl_tb_pkg::*;

  localparam int SLOTS = dl_pkg::SYMBOLS;
  localparam int SLOT_BITS = dl_pkg::SLOT_W;
  localparam int LLR_BITS = dl_pkg::LLR_W;
  localparam int LATENCY = 150;
  localparam int LLR_LEVEL = 7;

  typedef enum int {
    FRAME_SENT,
    FRAME_RANDOM,
    FRAME_NOISY
  } frame_e;

  dl_tx       tx;
  dl_fiber    fiber;
  dl_frontend front;
  dl_fec_sink sink;
  dl_rng      rng;
  longint     cycle;
  int         passed;
  int         failed;

  function automatic void check(bit condition, string name);
    if (condition) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endfunction

  // ===========================================================================
  // Stream
  // ===========================================================================
  // One input block per cycle keeps the sample log of the front end moving
  function automatic void step();
    void'(front.next_block(cycle));
    cycle++;
  endfunction

  // Cycle at which the last pair of superframe f has been sampled
  function automatic longint sampled_cycle(longint f);
    longint last;
    last = tx.frame_first[f] + tx.frame_size[f] - 1 - tx.log_base;
    if (last < 0 || last >= tx.data_index.size()) return -1;
    return sink.input_cycle(tx.data_index[last]);
  endfunction

  function automatic bit due(longint f);
    if (tx.frame_first.size() <= f + 1 || sampled_cycle(f) < 0) return 0;
    return cycle >= sampled_cycle(f) + LATENCY;
  endfunction

  function automatic logic [SLOT_BITS-1:0] slot_of(int bits, int per_symbol);
    logic [SLOT_BITS-1:0] slot;
    slot = '0;
    for (int j = 0; j < 2 * per_symbol; j++)
    slot[j*LLR_BITS+:LLR_BITS] = LLR_BITS'(bits[j] ? -LLR_LEVEL : LLR_LEVEL);
    return slot;
  endfunction

  // Superframe f as beats once it has been sampled, built from the sent
  // bits, from random bits, or from the sent bits with one pair in ten wrong
  task automatic send_frame(longint f, frame_e kind, bit discont);
    logic   [SLOTS*SLOT_BITS-1:0] data;
    logic   [          SLOTS-1:0] keep;
    logic   [dl_pkg::TUSER_W-1:0] user;
    int                           size;
    int                           per_symbol;
    int                           bits;
    longint                       base;
    while (!due(f)) step();
    size       = tx.frame_size[f];
    per_symbol = tx.frame_bits[f];
    base       = tx.frame_first[f] - tx.log_base;
    for (int first = 0; first < size; first += SLOTS) begin
      data = '0;
      keep = '0;
      user = '0;
      user[0] = first == 0;
      user[1] = discont && first == 0;
      for (int s = 0; s < SLOTS && first + s < size; s++) begin
        case (kind)
          FRAME_RANDOM: bits = int'(rng.next32() & ((1 << (2 * per_symbol)) - 1));
          FRAME_NOISY: bits = tx.data_log[base+first+s] ^ (((first + s) % 10 == 0) ? 1 : 0);
          default: bits = tx.data_log[base+first+s];
        endcase
        data[s*SLOT_BITS+:SLOT_BITS] = slot_of(bits, per_symbol);
        keep[s] = 1'b1;
      end
      sink.sample(cycle, 1'b1, 1'b1, data, keep, first + SLOTS >= size, user);
      step();
    end
  endtask

  // ===========================================================================
  // Cases
  // ===========================================================================
  initial begin
    int     errors;
    longint frames;
    longint bit_errors;
    longint bit_count;
    longint lost;
    passed = 0;
    failed = 0;
    cycle  = 0;
    tx     = new(17);
    fiber  = new(tx, 18);
    front  = new(fiber, 19);
    sink   = new(tx, front, 20);
    rng    = new(21);
    repeat (64) step();

    // In order from the first superframe after the reset
    send_frame(2, FRAME_SENT, 1);
    for (longint f = 3; f < 10; f++) send_frame(f, FRAME_SENT, 0);
    check(sink.errors == 0 && sink.frames_ok == 8 && sink.bit_errors == 0, $sformatf(
          "eight sent superframes aligned without error (%0d errors, %0d superframes)",
          sink.errors,
          sink.frames_ok
          ));
    check(sink.delivered_frame == 9, "last delivered superframe 9");

    // Random LLRs in the place of the next superframe
    errors = sink.errors;
    send_frame(10, FRAME_RANDOM, 0);
    check(sink.errors == errors + 1, "random superframe without a discontinuity fails");

    // Random LLRs after a discontinuity align to nothing
    errors = sink.errors;
    frames = sink.frames_ok;
    send_frame(12, FRAME_RANDOM, 1);
    check(sink.errors == errors + 1 && sink.frames_ok == frames,
          "random superframe after a discontinuity matches none");

    // A superframe sent before the last one delivered is not taken
    errors = sink.errors;
    send_frame(13, FRAME_SENT, 1);
    check(sink.errors == errors && sink.delivered_frame == 13, "superframe 13 aligned");
    send_frame(14, FRAME_SENT, 0);
    errors = sink.errors;
    frames = sink.frames_ok;
    send_frame(12, FRAME_SENT, 1);
    check(sink.errors == errors + 1 && sink.frames_ok == frames,
          "superframe 12 after superframe 14 is not aligned");

    // One pair in ten wrong still aligns, and its errors count
    errors     = sink.errors;
    bit_errors = sink.bit_errors;
    send_frame(16, FRAME_NOISY, 1);
    check(
        sink.errors == errors && sink.delivered_frame == 16 &&
              sink.bit_errors - bit_errors == (tx.frame_size[16] + 9) / 10,
        $sformatf("superframe 16 with %0d wrong bits aligned", sink.bit_errors - bit_errors));

    // Expected loss from superframe 20: the superframe before it stays strict
    sink.expect_loss(20);
    errors = sink.errors;
    send_frame(18, FRAME_SENT, 1);
    send_frame(19, FRAME_RANDOM, 0);
    check(sink.errors == errors + 1, "random superframe 19 ahead of the expected loss fails");

    // Inside the window, after it by succession and after a discontinuity
    errors    = sink.errors;
    frames    = sink.frames_ok;
    bit_count = sink.bit_count;
    lost      = sink.frames_lost;
    send_frame(20, FRAME_RANDOM, 0);
    send_frame(21, FRAME_RANDOM, 0);
    check(
        sink.errors == errors && sink.frames_ok == frames && sink.bit_count == bit_count &&
              sink.frames_lost == lost + 2,
        "random superframes 20 and 21 inside the expected loss counted apart, not failed");

    // Closed again: the next superframe by succession is strict
    sink.end_loss();
    send_frame(22, FRAME_RANDOM, 0);
    check(sink.errors == errors + 1, "random superframe 22 after the expected loss fails");

    // A superframe that aligns ahead of the window is checked, one that
    // aligns to nothing inside it is not failed
    sink.expect_loss(26);
    errors = sink.errors;
    frames = sink.frames_ok;
    lost   = sink.frames_lost;
    send_frame(25, FRAME_SENT, 1);
    check(sink.errors == errors && sink.frames_ok == frames + 1 && sink.delivered_frame == 25,
          "superframe 25 aligned ahead of the expected loss from 26");
    send_frame(27, FRAME_RANDOM, 1);
    check(sink.errors == errors && sink.frames_lost == lost + 1,
          "random superframe after a discontinuity inside the expected loss not failed");
    sink.end_loss();
    send_frame(29, FRAME_RANDOM, 1);
    check(sink.errors == errors + 1, "random superframe after the expected loss matches none");
    errors = sink.errors;
    send_frame(30, FRAME_SENT, 1);
    check(sink.errors == errors && sink.delivered_frame == 30, "superframe 30 aligned");

    // Closed at the next discontinuity: a superframe still draining is lost
    sink.expect_loss(32);
    errors = sink.errors;
    lost   = sink.frames_lost;
    send_frame(31, FRAME_SENT, 0);
    sink.end_loss_at_discont();
    send_frame(32, FRAME_RANDOM, 0);
    check(sink.errors == errors && sink.frames_lost == lost + 1,
          "random superframe 32 without discontinuity after the restart not failed");
    send_frame(34, FRAME_RANDOM, 1);
    check(sink.errors == errors + 1, "random superframe after the discontinuity matches none");
    errors = sink.errors;
    send_frame(36, FRAME_SENT, 1);
    check(sink.errors == errors && sink.delivered_frame == 36, "superframe 36 aligned");

    $display("TEST tb_sink: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_sink failed");
    $finish;
  end
endmodule
