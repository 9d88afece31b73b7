// =============================================================================
// tb_top_tests_lock.svh : superframe lock controller tests
// =============================================================================

// ===========================================================================
// frame_relock: header repeats one lane later, then the structure matches
// ===========================================================================
// The transmitter first sends superframes of 257 symbols (one group of 193)
// while the receiver expects 256, so in VERIFY the repeat of a candidate is
// found at the next lane of the expected block and becomes the new candidate.
// Then the transmitter returns to the programmed structure with the same
// header, and lock must follow within the budget of the Superframe Handling
// specification (Lock Controller): two superframes to find and verify, S/2
// requests of about SHIFT_LEAD blocks and one superframe to confirm, about
// 600 blocks in the reduced build.
task automatic test_frame_relock();
  bit            locked;
  bit            done;
  longint        state;
  longint        start;
  logic   [31:0] word;
  int            misaligned;
  int            bound;
  if (!$value$plusargs("misaligned=%d", misaligned)) misaligned = 1500;
  if (!$value$plusargs("bound=%d", bound)) bound = 4000;
  configure_link();
  tx.set_frame(193, 1);
  start_link(1);

  // Misaligned superframes from the start of ACQ_FRAME
  done  = 0;
  start = cycle;
  while (!done && cycle - start < 80000) begin
    rd_field("STATUS", "STATUS_ACQ_STATE", state);
    done = state == longint'(regs.get("DL_ACQ_FRAME"));
    if (!done) wait_cycles(64);
  end
  check(done, "acquisition reaches ACQ_FRAME");
  if (!done) return;
  wait_cycles(misaligned);
  rd("STATUS", word);
  check(get(word, "STATUS_FRAME_LOCK") == 0, "no lock on superframes one symbol longer");

  // Same header and pilots from the next superframe start on
  tx.change_frame(period, groups, 1);
  tx.next_header = tx.header;
  tx.next_pilots = tx.pilots;
  start = cycle;
  wait_frame_lock(bound, locked);
  check(locked, $sformatf(
        "lock within %0d cycles of the structure change (%0d)", bound, cycle - start));
  if (!locked) return;
  wait_frames(4, 60000);
  check(sink.frames_ok >= 4, $sformatf("%0d superframes received", sink.frames_ok));
  check_no_slip("frame_relock");
endtask

`DL_TOP_TEST(frame_relock)
