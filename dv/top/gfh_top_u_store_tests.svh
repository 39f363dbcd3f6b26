// Store and stamp tests of build U

// Put one datagram on line B alone, through its model
task send_line_b(gfh_datagram dgram, u64_t at);
  gfh_frame frames[$];
  model_b.send(dgram, at, frames);
  foreach (frames[i]) line_b.schedule(frames[i]);
endtask

// Line A loses every fourth datagram of the live feed during a slow catch-up, while line B
// carries all of them 4,000 cycles later. Line A's gaps fill the gap table to its 32 entries,
// so further gaps merge with their neighbours over sequences whose line A copies went to the
// spill ring, and line B's copies of those sequences then arrive. Every sequence must be
// delivered once, with no LOSS, and every counter must match the counter model.
task test_full_table_spilled_copies();
  logic [31:0] merges, splits;
  int lost_on_a = 0;
  start();
  use_counter_model();
  write(REG_PACE_RATE, 1);
  write(REG_SKEW_WINDOW, 100);
  model_b.skew = 4_000;
  line_a.duty_percent = 100;
  line_b.duty_percent = 100;
  prepublish(1_500);
  join_session(1'b1, '0, 1, 4'b0011);
  for (int i = 0; i < 160; i++) begin
    gfh_datagram dgram = publisher.datagram(4);
    if (i % 4 == 3) begin
      send_line_b(dgram, cycle);
      lost_on_a++;
    end else send_both(dgram, cycle);
    wait_cycles(150);
  end
  wait_lines_idle();
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_GAP_MERGES), merges);
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_GAP_SPLITS_REFUSED), splits);
  $display("[%0d] %0d datagrams lost on line A, GAP_MERGES %0d, GAP_SPLITS_REFUSED %0d", cycle,
           lost_on_a, merges, splits);
  check(merges != 0, $sformatf("the gap table filled and merged gaps (GAP_MERGES %0d)", merges));
  check(splits != 0, $sformatf("the full gap table refused splits (GAP_SPLITS_REFUSED %0d)",
                               splits));

  // Finish the catch-up at a higher rate
  write(REG_PACE_RATE, 200);
  expect_complete(1_500_000);
  check(refmodel.losses == 0, "no LOSS");
  check_random_counters(1'b0);
endtask

// The spill ring is full when the session changes, and the output is stalled so that the drain
// of the old session frees no room before the new session's first live messages arrive. Those
// are dropped, and the output must go on from the new session's SESSION record with a LOSS from
// its first dropped sequence, then deliver the rest.
task test_spill_full_session_change();
  session_t second;
  int change, first_loss;
  start();
  write(REG_DATA_RING_SIZE_LO, 32'h0000_4000);
  write(REG_INDEX_RING_SIZE_LO, 32'h0000_1000);
  write(REG_PACE_RATE, 1);
  refmodel.allow_spill_loss = 1'b1;
  prepublish(2_000);
  join_session(1'b1, '0, 1, 4'b0011);
  feed(300, 8, 100);
  $display("[%0d] spill ring full, output stalled, session change", cycle);

  // Stall the output across the change, and send the new session's first datagrams
  out.hold_off = 1'b1;
  second = gfh_publisher::session_name(seed * 100 + 92);
  publisher.start_session(second);
  feed(20, 8, 100);
  out.hold_off = 1'b0;
  write(REG_PACE_RATE, 100);
  feed(100, 8, 100);
  expect_complete(1_500_000);
  check(refmodel.sessions == 2, "two SESSION records");

  // The new session's records begin with a LOSS from its first dropped sequence
  change = find_record(REC_SESSION);
  if (change >= 0) change = find_record(REC_SESSION, change + 1);
  first_loss = change >= 0 ? find_record(REC_LOSS, change + 1) : -1;
  check(first_loss >= 0, "a LOSS in the new session");
  if (first_loss >= 0) begin
    $display("[%0d] new session LOSS %0d to %0d, record %0d after SESSION record %0d", cycle,
             records[first_loss].user.seq, records[first_loss].word(), first_loss, change);
  end
  check(refmodel.spill_lost.size() != 0, $sformatf(
        "the spill ring dropped messages of the new session (%0d)", refmodel.spill_lost.size()));
endtask

// A datagram of many short messages on line A keeps the decoder busy, so the first message of
// the datagram right behind it on line A leaves the decoder many cycles after its line beat.
// Line B carries only that second datagram, with the beat that completes the first 16 bytes of
// its first message a few cycles before or after line A's. Line A's first message waits far more
// than 15 cycles, so its stamp is later than its line beat by the excess and line B wins. The
// model checks the winner with exact sources.
task test_late_first_message_stamp();
  int b_behind = 0, rounds = 0;
  int differences[int];
  start();
  refmodel.strict_source = 1'b1;
  full_duty();
  go_live();
  for (int delta = -3; delta <= 4; delta++)
    for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
      gfh_datagram short_run, behind;
      gfh_frame short_a, behind_a, behind_b, frames[$];
      int lengths[$];
      u64_t predicted;
      int difference;
      wait_lines_idle();
      wait_cycles(200);

      // Line B carries the short messages well ahead, so line A's copies are duplicates
      for (int m = 0; m < 150; m++) lengths.push_back(rng.range(1, 3));
      short_run = publisher.datagram_of(lengths);
      behind = publisher.datagram_of('{20 + repeat_index * 40, 16, 8});
      line_b.schedule(model_b.frame(short_run, cycle));
      wait_lines_idle();
      wait_cycles(400);

      // Line A sends both datagrams back to back
      short_a  = model_a.frame(short_run, cycle);
      behind_a = model_a.frame(behind, cycle);
      behind_b = model_b.frame(behind, cycle);
      line_a.schedule(short_a);
      line_a.schedule(behind_a);
      while (short_a.beat_cycles.size() < 2) @(posedge clk);
      predicted = short_a.beat_cycles[0] + u64_t'(short_a.beats())
          + u64_t'(IDLE_CYCLES_BETWEEN_FRAMES) - 1;
      behind_b.not_before = u64_t'(longint'(predicted) + longint'(delta)
          + longint'(behind_a.stamp_beat(0)) - longint'(behind_b.stamp_beat(0)));
      line_b.schedule(behind_b);
      wait_lines_idle();
      wait_cycles(300);
      difference = int'(longint'(behind_b.message_stamp_cycle(0)) -
                        longint'(behind_a.message_stamp_cycle(0)));
      differences[difference] = differences.exists(difference) ? differences[difference] + 1 : 1;
      rounds++;
      if (difference >= 1 && difference <= 2) b_behind++;
      $display("[%0d] round %0d: line B's first stamp %0d cycles after line A's line beat", cycle,
               rounds, difference);
    end
  feed_heartbeat();
  expect_complete(100_000);
  foreach (differences[d]) $display("stamp difference %0d in %0d rounds", d, differences[d]);
  check(b_behind >= 2, $sformatf(
        "line B one or two cycles behind line A's line beat in %0d rounds", b_behind));
  check(differences.exists(-1) && differences.exists(0), "line B one cycle ahead and level");
  check(refmodel.losses == 0, "no LOSS");
endtask

// During a late join, line B runs 2,498 cycles behind line A and line A loses the datagram of
// one sequence. Line A's next frames wait behind their AHEAD message for the skew window, so
// their messages are spilled without speculation. Line A's frame after them is spilled while
// open and fails, and line B's copy of the lost sequence then comes as a fill below the last
// message written to the spill ring. It must go to hold or be listed again, and every message
// must be delivered.
task test_fill_below_spilled();
  gfh_datagram lost, failing;
  int passed_frames = 13;
  logic [31:0] failed_frames;
  start();
  model_b.skew = 2_498;
  prepublish(1_300);
  join_session(1'b1, '0, 1, 4'b0011);

  // Let line B come up, so that line A's AHEAD message waits for it
  feed(30, 4, 150);

  // Lose one datagram on line A and carry the next frames on both lines
  lost = publisher.datagram_of('{40});
  send_line_b(lost, cycle);
  for (int i = 0; i < passed_frames; i++) begin
    send_both(publisher.datagram_of('{40}), cycle);
    wait_cycles(80);
  end
  wait_cycles(300);

  // Line A's next frame fails its FCS once its message has been released
  failing = publisher.datagram_of('{120});
  line_a.schedule(model_a.frame(failing, cycle, 1'b1));
  send_line_b(failing, cycle);
  $display("[%0d] %0d lost on line A, %0d+%0d passed, %0d fails on line A", cycle, lost.seq,
           lost.seq + 1, passed_frames, failing.seq);
  feed(40, 4, 150);
  expect_complete(600_000);
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_FRAMES_FAILED), failed_frames);
  check(failed_frames != 0, $sformatf(
        "line A's failing frame released a message first (FRAMES_FAILED %0d)", failed_frames));
endtask

// Both copies of a datagram of one message of 200 to 480 bytes fail their UDP checksum, line B 18
// cycles behind line A, in LIVE. Line B's copy refills the sequence after line A's frame fails
// and is still leaving when its own frame fails. The message is recovered from replay, and every
// retract moves next back within the bound of the claim-once checker.
task test_retract_both_checksum();
  start();
  full_duty();
  go_live();
  for (int round = 0; round < 8; round++) begin
    gfh_datagram dgram;
    u64_t at;
    bit reached;
    wait_lines_idle();
    wait_state(STATE_LIVE, 20_000, reached);
    check(reached, $sformatf("block back in LIVE before round %0d", round));
    wait_cycles(200);
    dgram = publisher.datagram_of('{200 + round * 40});
    at = cycle + 20;
    line_a.schedule(model_a.frame(dgram, at, 0, 1));
    line_b.schedule(model_b.frame(dgram, at + 18, 0, 1));
    wait_lines_idle();

    // Let the request fill the sequence, then send live messages to switch back to cut-through
    feed(3, 4, 150);
    wait_cycles(4_000);
    feed(2, 4, 150);
  end
  wait_cycles(3_000);
  feed(5, 4, 150);
  expect_complete(200_000);
  check(refmodel.losses == 0, "no LOSS");
endtask
