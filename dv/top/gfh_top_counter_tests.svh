// Counter tests of both builds

// Predict the counters with a fresh model of the build
function void use_counter_model();
  counters = new_counter_model();
  counters.line_group = '{GROUP_A, GROUP_B};
  counters.line_port = '{PORT_A, PORT_B};
endfunction

// Messages of the replay copies that ended before the first line copy of their sequence began
function int replay_ahead_of_lines(gfh_datagram dgram);
  int count = 0;
  foreach (dgram.messages[m]) begin
    u64_t seq = dgram.seq + u64_t'(m);
    gfh_copy line_copy = refmodel.first_line_copy(dgram.session, seq);
    foreach (refmodel.copies[dgram.session][seq][k])
      if (refmodel.copies[dgram.session][seq][k].frame.source == SRC_REPLAY
          && refmodel.copies[dgram.session][seq][k].frame.good() && line_copy != null
          && refmodel.copies[dgram.session][seq][k].frame.last_cycle < line_copy.frame.first_cycle)
        count++;
  end
  return count;
endfunction

// Read the replay counters that a test names and compare them with the model
task check_replay_drop_counters(string name);
  rx_counts_t rx[3], expected_rx;
  recovery_counts_t recovery, expected;
  wait_lines_idle();
  while (!replay_idle()) wait_cycles(8);
  wait_cycles(200);
  read_counters(rx, recovery);
  counters.predict_receiver(SRC_REPLAY, expected_rx);
  counters.predict_recovery(dram.write_errors_sent + dram.read_errors_sent, expected);
  $display("[%0d] %s: replay DUPLICATES %0d, REPLAY_DROPS %0d, REPLAY_REFUSALS %0d; model %0d, %0d, %0d",
           cycle, name, rx[SRC_REPLAY][RX_DUPLICATES], recovery[RC_REPLAY_DROPS],
           recovery[RC_REPLAY_REFUSALS], expected_rx[RX_DUPLICATES], expected[RC_REPLAY_DROPS],
           expected[RC_REPLAY_REFUSALS]);
  check(rx[SRC_REPLAY][RX_DUPLICATES] == expected_rx[RX_DUPLICATES], $sformatf(
        "%s: replay DUPLICATES reads %0d, expected %0d", name, rx[SRC_REPLAY][RX_DUPLICATES],
        expected_rx[RX_DUPLICATES]));
  check(recovery[RC_REPLAY_DROPS] == expected[RC_REPLAY_DROPS], $sformatf(
        "%s: REPLAY_DROPS reads %0d, expected %0d", name, recovery[RC_REPLAY_DROPS],
        expected[RC_REPLAY_DROPS]));
  check(recovery[RC_REPLAY_REFUSALS] == expected[RC_REPLAY_REFUSALS], $sformatf(
        "%s: REPLAY_REFUSALS reads %0d, expected %0d", name, recovery[RC_REPLAY_REFUSALS],
        expected[RC_REPLAY_REFUSALS]));
endtask

// A replay answer runs past the live head. Line A and line B lose a datagram of two messages,
// carry the next one, and the server answers the request with those three and the three
// messages after them, which no line has sent yet. Those three are at or above the head, so
// they count under REPLAY_DROPS alone. The copy of the delivered one counts there and under
// replay DUPLICATES.
task test_counter_replay_at_head();
  gfh_datagram lost, carried, ahead;
  start();
  use_counter_model();
  foreach (farm.servers[i]) farm.servers[i].overshoot = 4;
  go_live();
  wait_lines_idle();
  wait_cycles(500);

  // Lose one datagram on both lines and carry the next
  lost = publisher.datagram_of('{40, 40});
  carried = publisher.datagram_of('{40});
  ahead = publisher.datagram_of('{40, 40, 40});
  $display("[%0d] lost %0d+2, carried %0d+1, ahead %0d+3", cycle, lost.seq, carried.seq, ahead.seq);
  send_both(carried, cycle);
  wait_next(carried.seq + 1, 100_000);
  while (!replay_idle()) wait_cycles(8);
  wait_cycles(500);

  // The lines bring the messages that replay sent ahead of them
  send_both(ahead, cycle);
  feed(5, 3, 200);
  expect_complete(100_000);
  check(farm.log.size() == 1 && farm.log[0].first == lost.seq && farm.log[0].count == 2,
        $sformatf("one request, for %0d+2 (%0d requests)", lost.seq, farm.log.size()));
  check(replay_ahead_of_lines(ahead) == 3, $sformatf(
        "replay carried the three messages above the head before the lines (%0d)",
        replay_ahead_of_lines(ahead)));
  check_replay_drop_counters("replay past the head");
  check_counters();
endtask

// A replay answer whose messages need more than the 256 beats of the release buffer can never
// be taken. Both lines lose a datagram of 300 one-byte messages, and the server answers the
// request for all of them with one datagram. The answer is dropped whole and each of its
// messages counts under REPLAY_REFUSALS alone. PACE_BURST then drops to 100, so the retries ask
// for parts whose answers fit.
task test_counter_replay_never_fits();
  gfh_datagram lost;
  int ones[$];
  int requests_before;
  u64_t limit;
  start();
  use_counter_model();
  write(REG_PACE_RATE, 512);
  write(REG_PACE_BURST, 512);
  go_live();
  wait_lines_idle();
  wait_cycles(2_000);

  // Lose 300 one-byte messages on both lines and reveal the gap with the next datagram
  repeat (300) ones.push_back(1);
  lost = publisher.datagram_of(ones);
  requests_before = farm.log.size();
  $display("[%0d] %0d+300 of one byte each lost on both lines", cycle, lost.seq);
  send_both(publisher.datagram(3), cycle);
  limit = cycle + 20_000;
  while (farm.log.size() == requests_before && cycle < limit) wait_cycles(1);
  write(REG_PACE_BURST, 100);
  feed(10, 3, 300);
  expect_complete(300_000);
  check(farm.log.size() > requests_before && farm.log[requests_before].first == lost.seq
        && farm.log[requests_before].count == 300, $sformatf(
        "the first request asks for %0d+300", lost.seq));
  check(counters.refused_whole(SRC_REPLAY) == 300, $sformatf(
        "the model finds 300 messages in answers that never fit (%0d)",
        counters.refused_whole(SRC_REPLAY)));
  check(refmodel.losses == 0, "no LOSS");
  check_replay_drop_counters("answer that never fits");
  check_counters();
endtask

// A late join leaves the block catching up and spilling while line B runs 200 cycles behind
// line A. Datagrams lost on both lines leave line A's next message AHEAD and held, with more of
// line A behind it. Then line B runs 900 cycles behind and line A's frame fails, so line A waits
// for line B to fill its range. Every copy of line A that passed has the earlier stamp, so line
// A's copy of every sequence that both lines carried in passed frames is delivered, and the
// line counters follow.
task test_counter_first_copy_after_hold();
  gfh_counter_model build = new_counter_model();
  int carried = 0;
  start();
  refmodel.strict_source = 1'b1;
  refmodel.stop_on_error = 1'b0;
  prepublish(1_500);
  join_session(1'b1, '0, 1, 4'b0011);
  wait_cycles(400);
  model_b.skew = 200;
  for (int round = 0; round < 6; round++) begin
    void'(publisher.datagram(3));
    for (int i = 0; i < 6; i++) begin
      send_both(publisher.datagram(rng.range(2, 10)), cycle);
      carried++;
      wait_cycles(rng.range(60, 300));
    end
  end
  $display("[%0d] %0d datagrams on both lines, line B 200 cycles behind, 6 lost on both", cycle,
           carried);

  // Line A's frame fails its checksum and line B, 900 cycles behind, fills its range
  model_b.skew = 900;
  for (int round = 0; round < 6; round++) begin
    gfh_datagram failing = publisher.datagram(5);
    line_a.schedule(model_a.frame(failing, cycle, 1'b0, 1'b1));
    line_b.schedule(model_b.frame(failing, cycle));
    wait_cycles(100);
    for (int i = 0; i < 4; i++) begin
      send_both(publisher.datagram(rng.range(4, 10)), cycle);
      wait_cycles(rng.range(80, 200));
    end
  end
  model_b.skew = 0;
  feed(5, 3, 200);
  expect_complete(600_000);
  check(refmodel.losses == 0, "no LOSS");
  check_random_counters(build.tcp_replay);
endtask

// Both lines carry every datagram with gaps of their own between beats, so either line's copy of
// a datagram may come first, while the block catches up and the output stalls, so that the
// claims of each line wait in turn. The line whose copy of a datagram's first message came first
// delivers the whole datagram, line A on equal stamps.
task test_first_copy_by_stamp();
  gfh_counter_model build = new_counter_model();
  start();
  refmodel.strict_source = 1'b1;
  line_a.duty_percent = 60;
  line_b.duty_percent = 60;
  out.ready_percent = 50;
  out.stall_per_mille = 2;
  out.stall_max = 400;
  prepublish(800);
  join_session(1'b1, '0, 1, 4'b0011);
  for (int i = 0; i < 300; i++) begin
    send_both(publisher.datagram(rng.range(1, 12)), cycle);
    wait_cycles(rng.range(10, 120));
  end
  $display("[%0d] 300 datagrams on both lines at 60 percent duty", cycle);
  expect_complete(400_000);
  check(refmodel.losses == 0, "no LOSS");
  check_random_counters(build.tcp_replay);
endtask

// DRAM error responses during a slow catch-up, alone and two or three back to back, on writes of
// the spill ring. DRAM_ERRORS counts every response other than OKAY, and DRAM_ERROR is raised
// again after each group once it has been cleared.
task test_counter_dram_errors();
  int groups[$] = '{1, 1, 2, 1, 3, 1, 2};
  int given = 0;
  logic [31:0] status, value;
  recovery_counts_t expected;
  start();
  use_counter_model();
  write(REG_PACE_RATE, 1);
  prepublish(2_000);
  join_session(1'b1, '0, 1, 4'b0011);
  fork
    feed(300, 8, 100);
  join_none
  foreach (groups[g]) begin
    int unsigned writes = dram.writes_accepted;
    while (dram.writes_accepted < writes + 4) wait_cycles(1);
    dram.fail_next_writes(groups[g]);
    given += groups[g];
    while (dram.write_errors_sent < given) wait_cycles(1);
    wait_cycles(20);
    read(REG_IRQ_STATUS, status);
    check(status[IRQ_DRAM_ERROR], $sformatf("DRAM_ERROR raised by a group of %0d", groups[g]));
    write(REG_IRQ_STATUS, 32'(1) << IRQ_DRAM_ERROR);
  end
  $display("[%0d] %0d write error responses given in %0d groups", cycle, given, groups.size());
  wait_feeds();
  write(REG_PACE_RATE, 100);
  expect_complete(2_000_000);
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_DRAM_ERRORS), value);
  counters.predict_recovery(dram.write_errors_sent + dram.read_errors_sent, expected);
  check(dram.write_errors_sent == 11, $sformatf("11 error responses given (%0d)",
                                                dram.write_errors_sent));
  check(u64_t'(value) == expected[RC_DRAM_ERRORS], $sformatf(
        "DRAM_ERRORS reads %0d, expected %0d", value, expected[RC_DRAM_ERRORS]));
endtask

// Both lines carry every datagram back to back, line B from 2 to 1,500 cycles behind. Line B's
// copies of a datagram that line A has delivered arrive while line A's next datagram does, and
// must not hold it back, so every message meets the live latency target with the output ready.
task test_latency_lagging_copies();
  int skews[$] = '{2, 7, 23, 96, 410, 1_500};
  int worst = 0;
  start();
  refmodel.strict_source = 1'b1;
  line_a.duty_percent = 100;
  line_b.duty_percent = 100;
  go_live();
  foreach (skews[k]) begin
    wait_lines_idle();
    wait_cycles(200);
    model_b.skew = skews[k];
    refmodel.measure_latency = 1'b1;
    for (int i = 0; i < 40; i++) begin
      int lengths[$];
      int total = 0;
      int count = rng.range(1, 4);
      for (int m = 0; m < count; m++) begin
        int length = rng.range(8, 512);
        if (total + length + 2 > publisher.payload_limit() - DGRAM_HEADER_BYTES) break;
        total += length + 2;
        lengths.push_back(length);
      end
      send_both(publisher.datagram_of(lengths), cycle);
    end
    wait_lines_idle();
    wait_cycles(100);
    refmodel.measure_latency = 1'b0;
    $display("[%0d] line B %0d cycles behind: latency max %0d over %0d messages", cycle,
             skews[k], refmodel.latency_max, refmodel.latency_count);
    if (refmodel.latency_max > worst) worst = refmodel.latency_max;
  end
  check(refmodel.latency_count > 300, "latency measured at every skew");
  check(refmodel.latency_over == 0, $sformatf("live latency within 10 cycles (max %0d)", worst));
  expect_complete(100_000);
  check(refmodel.losses == 0, "no LOSS");
endtask

// Line A sends a datagram of one-byte messages and right behind it a datagram that line B also
// carries, with line B's beats from one cycle before to three cycles after line A's. The first
// message of that datagram waits a few cycles in line A's decoder behind the short ones, and the
// winner follows the stamps of the line beats, line A on equal stamps, which the model checks
// with exact sources.
task test_late_stamp_short_burst();
  int rounds = 0, level_or_behind = 0;
  start();
  refmodel.strict_source = 1'b1;
  line_a.duty_percent = 100;
  line_b.duty_percent = 100;
  go_live();
  // Up to 36 short messages keep the wait within the 15 cycles that the decoder counts
  for (int shorts = 12; shorts <= 36; shorts += 8)
    for (int delta = -1; delta <= 3; delta++) begin
      gfh_datagram short_run, behind;
      gfh_frame short_a, behind_a, behind_b;
      int lengths[$];
      u64_t predicted;
      int difference;
      wait_lines_idle();
      wait_cycles(200);

      // Line B carries the short messages well ahead, so line A's copies are duplicates
      for (int m = 0; m < shorts; m++) lengths.push_back(1);
      short_run = publisher.datagram_of(lengths);
      behind = publisher.datagram_of('{rng.range(16, 60), 16, 8});
      line_b.schedule(model_b.frame(short_run, cycle));
      wait_lines_idle();
      wait_cycles(400);

      // Line A sends both back to back, and line B the second one beside it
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
      rounds++;
      if (difference >= 0) level_or_behind++;
      $display("[%0d] %0d short messages: line B's first stamp %0d cycles after line A's line beat",
               cycle, shorts, difference);
    end
  feed_heartbeat();
  expect_complete(100_000);
  check(level_or_behind >= rounds / 2, $sformatf(
        "line B level with or behind line A's line beat in %0d of %0d rounds", level_or_behind,
        rounds));
  check(refmodel.losses == 0, "no LOSS");
endtask
