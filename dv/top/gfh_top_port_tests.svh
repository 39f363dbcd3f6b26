// Port-level tests of both builds

// End of session on line A behind a held AHEAD message, with its repeat on line B taking effect
// first. Line A skips a datagram and holds the next in the skew window, so its end waits with
// it. Line B's first repeat has nothing ahead of it and fixes E, and the later ends on both lines
// change nothing.
task test_end_repeat_first_time();
  gfh_datagram lost, ahead, ending;
  gfh_frame first_end, first_repeat, later_repeat, last_repeat;
  int lengths[$];
  bit reached;
  int index;
  start();
  write(REG_LINE_DOWN_TIMEOUT, 1_000_000);
  write(REG_SKEW_WINDOW, 3_000);
  write(REG_GAP_WAIT, 3_000);
  go_live();
  feed(6, 4, 200);
  wait_lines_idle();
  wait_cycles(500);

  // Line A skips a datagram and holds the next, with its end behind it
  lost = publisher.datagram(4);
  for (int m = 0; m < 16; m++) lengths.push_back(12);
  ahead  = publisher.datagram_of(lengths);
  ending = publisher.end_of_session();
  send_line(SRC_LINE_A, model_a.frame(ahead, cycle));
  first_end = model_a.frame(ending, cycle);
  send_line(SRC_LINE_A, first_end);
  wait_lines_idle();

  // Line B repeats the end twice while line A's waits
  wait_cycles(300);
  first_repeat = model_b.frame(ending, cycle);
  send_line(SRC_LINE_B, first_repeat);
  wait_lines_idle();
  wait_cycles(800);
  later_repeat = model_b.frame(ending, cycle);
  send_line(SRC_LINE_B, later_repeat);
  wait_lines_idle();
  $display("[%0d] line A skips %0d, holds %0d and ends at time %0d, line B repeats at %0d and %0d",
           cycle, lost.seq, ahead.seq, first_end.ingress_time, first_repeat.ingress_time,
           later_repeat.ingress_time);
  check(first_end.last_cycle < first_repeat.last_cycle,
        "line A's end arrived before line B's first repeat");

  // The skew window releases line A, a further repeat follows on line A, then line B fills
  wait_cycles(2_300);
  last_repeat = model_a.frame(ending, cycle);
  send_line(SRC_LINE_A, last_repeat);
  wait_lines_idle();
  wait_cycles(500);
  send_line(SRC_LINE_B, model_b.frame(lost, cycle));
  send_line(SRC_LINE_B, model_b.frame(ahead, cycle));
  wait_state(STATE_IDLE, 200_000, reached);
  check(reached, "block returned to IDLE");
  wait_cycles(500);
  refmodel.finish(publisher.current.next_seq, 1'b1);
  check(refmodel.ends == 1, $sformatf("one END_OF_SESSION sent (%0d)", refmodel.ends));

  // E, line and time of line B's first repeat, and nothing after it
  index = find_record(REC_END_OF_SESSION);
  check(index >= 0, "END_OF_SESSION found");
  check(records[index].user.seq == ending.seq, $sformatf(
        "END_OF_SESSION carries E %0d (%0d)", ending.seq, records[index].user.seq));
  check(
      records[index].user.source == SRC_LINE_B
        && records[index].user.ingress_time == first_repeat.ingress_time,
      $sformatf(
      "END_OF_SESSION has line B and time %0d of the first end to take effect (line %0d time %0d)",
      first_repeat.ingress_time,
      records[index].user.source,
      records[index].user.ingress_time
      ));
  check(index == records.size() - 1, "no record after END_OF_SESSION");
endtask

// Both lines carry every datagram, line B from 2 to 1,500 cycles behind, with the output ready.
// Each message must reach the output within 10 cycles of the line beat holding its last byte.
task test_latency_two_lines();
  int lags[$] = '{2, 5, 10, 18, 40, 80, 150, 250, 350, 500, 700, 900, 1_200, 1_500};
  u64_t last_b = 0;
  int worst = 0;
  start();
  refmodel.strict_source = 1'b1;
  line_a.duty_percent = 65;
  line_b.duty_percent = 65;
  go_live();
  wait_lines_idle();
  wait_cycles(200);
  refmodel.measure_latency = 1'b1;
  foreach (lags[phase]) begin
    int over_before = refmodel.latency_over;
    int count_before = refmodel.latency_count;
    refmodel.latency_max = 0;
    for (int i = 0; i < 20; i++) begin
      int lengths[$];
      int room = publisher.payload_limit() - DGRAM_HEADER_BYTES;
      gfh_datagram dgram;
      gfh_frame frame_a;
      u64_t at_b;

      // Long and short messages, runs of 17 and of 8 bytes
      case ((i + phase) % 4)
        0: while (lengths.size() < 8) begin
          int length = rng.range(8, 512);
          if (length + 2 > room) break;
          room -= length + 2;
          lengths.push_back(length);
        end
        1: repeat (rng.range(10, 60)) lengths.push_back(17);
        2: repeat (rng.range(20, 120)) lengths.push_back(8);
        default: begin
          lengths.push_back(rng.range(200, 512));
          repeat (rng.range(5, 30)) lengths.push_back(17);
          repeat (rng.range(5, 30)) lengths.push_back(8);
        end
      endcase
      dgram   = publisher.datagram_of(lengths);
      frame_a = model_a.frame(dgram, cycle);
      line_a.schedule(frame_a);

      // Line B keeps its order when the lag grows
      at_b = cycle + u64_t'(lags[phase]);
      if (at_b <= last_b) at_b = last_b + 1;
      last_b = at_b;
      line_b.schedule(model_b.frame(dgram, at_b));
      while (!frame_a.sent) @(posedge clk);
      wait_cycles(rng.range(1, 24));
    end
    while (!line_a.idle()) wait_cycles(8);
    wait_cycles(100);
    $display("[%0d] line B %0d cycles behind: %0d messages, max %0d cycles, %0d over 10", cycle,
             lags[phase], refmodel.latency_count - count_before, refmodel.latency_max,
             refmodel.latency_over - over_before);
    if (refmodel.latency_max > worst) worst = refmodel.latency_max;
  end
  wait_lines_idle();
  wait_cycles(200);
  refmodel.measure_latency = 1'b0;
  $display("live latency with both lines: max %0d cycles, mean %0d over %0d messages (bound 10)",
           worst, refmodel.latency_count == 0 ? 0 : refmodel.latency_sum / refmodel.latency_count,
           refmodel.latency_count);
  foreach (refmodel.over_by_length[length])
    $display("%0d messages of %0d bytes over 10 cycles", refmodel.over_by_length[length], length);
  expect_complete(200_000);
  check(refmodel.latency_count > 2_000, "latency measured over every lag");
  check(refmodel.latency_over == 0, $sformatf(
        "live latency within 10 cycles with both lines (max %0d, %0d over)", worst,
        refmodel.latency_over));
endtask

// Line that delivered a sequence of the current session
function string winner_of(u64_t seq);
  session_t id = publisher.current.id;
  if (!refmodel.delivered.exists(id) || !refmodel.delivered[id].exists(seq)) return "none";
  return refmodel.delivered[id][seq].frame.source == SRC_LINE_A ? "A" : "B";
endfunction

// Line A sends 12 to 60 one-byte messages and right behind them a datagram D, which line B
// carries with each beat 1 to 3 cycles after line A's. In half of the rounds line B has carried
// the short messages well ahead. The model gives the winner of every message of D from the line
// beat stamps and the decoder wait beyond 15 cycles, and leaves a round unchecked where a wait
// within two cycles of its own would change the winner.
task test_late_stamp_winner();
  int counts[$] = '{12, 16, 20, 24, 28, 36, 48, 60};
  int rounds = 0;
  int a_rounds = 0, b_rounds = 0, open_rounds = 0;
  u64_t round_seq[$];
  string round_due[$], round_text[$];
  start();
  refmodel.strict_source = 1'b1;
  refmodel.stamp_slack = 2;
  line_a.duty_percent = 100;
  line_b.duty_percent = 100;
  go_live();
  for (int pass = 0; pass < 2; pass++)
    foreach (counts[c])
      for (int spread = 1; spread <= 3; spread++) begin
        gfh_datagram short_run, later;
        gfh_frame short_a, later_a, later_b;
        gfh_copy copy_a, copy_b;
        int lengths[$];
        u64_t start_cycle, stamp_a, stamp_b, low_a, high_a, low_b, high_b;
        int wait_a;
        wait_lines_idle();
        wait_cycles(200);
        for (int m = 0; m < counts[c]; m++) lengths.push_back(1);
        short_run = publisher.datagram_of(lengths);
        later = publisher.datagram_of('{rng.range(16, 40), rng.range(8, 40), 8});
        if (pass == 0) begin
          line_b.schedule(model_b.frame(short_run, cycle));
          wait_lines_idle();
          wait_cycles(400);
        end

        // Both lines idle at full duty, so each frame's beats follow its start cycle
        start_cycle = cycle + 2;
        short_a = model_a.frame(short_run, start_cycle);
        later_a = model_a.frame(later, start_cycle + u64_t'(short_a.beats()) + 4);
        later_b = model_b.frame(later, later_a.not_before + u64_t'(spread));
        line_a.schedule(short_a);
        line_a.schedule(later_a);
        line_b.schedule(later_b);
        wait_lines_idle();
        wait_cycles(300);

        // The winner as the model sees it
        copy_a = new();
        copy_a.frame = later_a;
        copy_b = new();
        copy_b.frame = later_b;
        stamp_a = refmodel.frame_key(copy_a);
        stamp_b = refmodel.frame_key(copy_b);
        wait_a = refmodel.decoder_wait(later_a);
        rounds++;
        $display("[%0d] round %0d: %0d one-byte messages%s, line B %0d cycles behind by beat, %s",
                 cycle, rounds, counts[c], pass == 0 ? " also on line B" : "",
                 int'(later_b.message_stamp_cycle(0)) - int'(later_a.message_stamp_cycle(0)),
                 $sformatf("decoder wait %0d on line A, %0d on line B, stamps %0d and %0d", wait_a,
                           refmodel.decoder_wait(later_b), stamp_a, stamp_b));
        check(later_b.message_stamp_cycle(0) == later_a.message_stamp_cycle(0) + u64_t'(spread),
              $sformatf("line B's beat of D's first message %0d cycles after line A's", spread));
        refmodel.key_range(copy_a, low_a, high_a);
        refmodel.key_range(copy_b, low_b, high_b);
        if (high_a <= low_b) a_rounds++;
        else if (high_b < low_a) b_rounds++;
        else open_rounds++;
        round_seq.push_back(later.seq);
        round_due.push_back(high_a <= low_b ? "line A" : high_b < low_a ? "line B" : "neither line");
        round_text.push_back($sformatf("%0d messages, pass %0d, spread %0d, wait %0d", counts[c],
                                       pass, spread, wait_a));
      end
  feed_heartbeat();
  expect_complete(100_000);
  foreach (round_seq[r])
    $display("round %0d (%s): %s due, line %s won", r + 1, round_text[r], round_due[r],
             winner_of(round_seq[r]));
  $display("%0d rounds: line A due in %0d, line B due in %0d, %0d left open", rounds, a_rounds,
           b_rounds, open_rounds);
  $display("%0d messages checked for their winner, %0d left open", refmodel.decided_sources,
           refmodel.undecided_sources);
  check(a_rounds >= 6, $sformatf("line A due to win in %0d rounds", a_rounds));
  check(refmodel.decided_sources > 0, "winners checked by the model");
  check(refmodel.losses == 0, "no LOSS");
endtask

// Both copies of one datagram fail their UDP checksum, line B 18 cycles behind line A, in steady
// live traffic. Line A's run is retracted, and the sequences come back from a request.
task test_retract_both_lines_late();
  gfh_frame failed_a[$];
  gfh_datagram failed[$];
  start();
  line_a.duty_percent = 100;
  line_b.duty_percent = 100;
  model_b.skew = 18;
  go_live();
  wait_lines_idle();
  for (int i = 0; i < 120; i++) begin
    if (i % 20 == 10) begin
      gfh_datagram dgram = publisher.datagram_of('{8, rng.range(40, 64), 64, 64, 64});
      gfh_frame frame_a = model_a.frame(dgram, cycle, 0, 1);
      line_a.schedule(frame_a);
      line_b.schedule(model_b.frame(dgram, cycle, 0, 1));
      failed_a.push_back(frame_a);
      failed.push_back(dgram);
    end else send_both(publisher.datagram(rng.range(2, 10)), cycle);
    wait_cycles(rng.range(100, 200));
  end
  wait_lines_idle();
  expect_complete(300_000);
  check(refmodel.losses == 0, "no LOSS");

  // Line A's run retracted, and every sequence of each failed datagram replayed
  foreach (failed_a[k]) begin
    int retracts = 0, replayed = 0;
    foreach (records[i])
      if (records[i].user.kind == REC_RETRACT && records[i].user.source == SRC_LINE_A
          && records[i].user.ingress_time == failed_a[k].ingress_time)
        retracts++;
    foreach (failed[k].messages[m]) begin
      u64_t seq = failed[k].seq + u64_t'(m);
      if (refmodel.delivered[publisher.current.id].exists(seq)
          && refmodel.delivered[publisher.current.id][seq].frame.source == SRC_REPLAY)
        replayed++;
    end
    $display("[%0d] datagram at %0d fails on both lines: %0d RETRACT of line A, %0d of %0d %s",
             cycle, failed[k].seq, retracts, replayed, failed[k].messages.size(),
             "replayed");
    check(retracts == 1, $sformatf("one RETRACT of line A's run at %0d", failed[k].seq));
    check(replayed == failed[k].messages.size(), $sformatf(
          "every sequence from %0d refilled by replay", failed[k].seq));
  end
endtask

// Six full datagrams of 484 one-byte messages in a row on line A at the line rate overflow its
// decoder after the first two. Line B carries them too, later and spaced, so its copies refill
// whatever line A's failed frames leave out.
task test_decoder_overflow_run();
  gfh_datagram run[6];
  gfh_frame frames_a[6];
  int from_a[6], from_b[6];
  int lengths[$];
  logic [31:0] framing_before, framing_after;
  u64_t start_cycle;
  session_t id;
  start();
  write(REG_SKEW_WINDOW, 20_000);
  write(REG_GAP_WAIT, 20_000);
  line_a.duty_percent = 65;
  line_b.duty_percent = 65;
  go_live();
  wait_lines_idle();
  wait_cycles(200);
  read(REG_RX_BASE + 12'(4 * int'(RX_FAIL_FRAMING)), framing_before);
  for (int m = 0; m < 484; m++) lengths.push_back(1);
  start_cycle = cycle;
  foreach (run[i]) begin
    run[i] = publisher.datagram_of(lengths);
    frames_a[i] = model_a.frame(run[i], start_cycle);
    frames_a[i].may_overflow = i >= 2;
    line_a.schedule(frames_a[i]);
    line_b.schedule(model_b.frame(run[i], start_cycle + 300 + 700 * u64_t'(i)));
  end
  wait_lines_idle();
  feed(10, 4, 200);
  expect_complete(400_000);
  check(refmodel.losses == 0, "no LOSS");
  read(REG_RX_BASE + 12'(4 * int'(RX_FAIL_FRAMING)), framing_after);

  // The first two are taken whole from line A, and line A fails a later one
  id = publisher.current.id;
  foreach (run[k]) begin
    from_a[k] = 0;
    from_b[k] = 0;
    foreach (run[k].messages[m])
      if (refmodel.delivered[id].exists(run[k].seq + u64_t'(m))) begin
        if (refmodel.delivered[id][run[k].seq+u64_t'(m)].frame.source == SRC_LINE_A) from_a[k]++;
        else from_b[k]++;
      end
  end
  $display("[%0d] messages of each datagram from line A %p, from line B %p, %s %0d", cycle,
           from_a, from_b, "line A FAIL_FRAMING", framing_after - framing_before);
  check(from_a[0] == 484 && from_a[1] == 484, "line A's first two datagrams delivered whole");
  check(framing_after != framing_before, "a later datagram of the run overflows line A's decoder");
endtask

// Requests surely in flight at a cycle: sent before it and since the join, not timed out, and
// with a sequence of their range that no good copy had filled by then
function int surely_in_flight(u64_t at, int skip = -1);
  int count = 0;
  foreach (farm.log[i]) begin
    gfh_request_t entry = farm.log[i];
    bit open = 1'b0;
    if (i == skip || !entry.valid || entry.cycle >= at || entry.cycle <= cancel_cycle) continue;
    if (entry.cycle + u64_t'(timeout_cycles) <= at + 32) continue;
    for (u64_t seq = entry.first; seq < entry.first + entry.count && !open; seq++) begin
      bit filled = 1'b0;
      if (refmodel.copies.exists(entry.session) && refmodel.copies[entry.session].exists(seq))
        foreach (refmodel.copies[entry.session][seq][k])
          if (refmodel.copies[entry.session][seq][k].frame.good()
              && refmodel.copies[entry.session][seq][k].frame.ended()
              && refmodel.copies[entry.session][seq][k].frame.last_cycle < at)
            filled = 1'b1;
      if (!filled) open = 1'b1;
    end
    if (open) count++;
  end
  return count;
endfunction

// Four requests in flight from a late join with slow servers, then PACE_OUTSTANDING lowered to
// one. Every sequence must be delivered, and no request may leave while another is in flight.
task test_outstanding_lowered();
  int lowered_index, in_flight, after = 0, wrong = 0;
  u64_t waited = 0;
  start(4'b0011, 4_000);
  publisher.min_length = 32;
  publisher.max_length = 32;
  write(REG_PACE_RATE, 64);
  write(REG_PACE_BURST, 64);
  write(REG_PACE_OUTSTANDING, 4);
  prepublish(1_200);
  join_session(1'b1, '0, 1, 4'b0011);
  fork
    feed(150, 2, 600);
  join_none

  // Wait for four requests in flight, then lower the limit
  while (surely_in_flight(cycle) < 4 && waited < 40_000) begin
    wait_cycles(16);
    waited += 16;
  end
  in_flight = surely_in_flight(cycle);
  check(in_flight == 4, $sformatf("four requests in flight (%0d) after %0d requests", in_flight,
                                  farm.log.size()));
  write(REG_PACE_OUTSTANDING, 1);
  lowered_index = farm.log.size();
  $display("[%0d] PACE_OUTSTANDING lowered to 1 with %0d requests sent", cycle, lowered_index);
  wait_feeds();
  expect_complete(1_500_000);
  check(refmodel.losses == 0, "no LOSS");

  // No request sent after the write while another was in flight
  for (int i = lowered_index; i < farm.log.size(); i++) begin
    int others;
    if (!farm.log[i].valid) continue;
    after++;
    others = surely_in_flight(farm.log[i].cycle, i);
    if (others != 0) begin
      if (wrong < 5)
        $display("[%0d] request for %0d+%0d sent with %0d others in flight", farm.log[i].cycle,
                 farm.log[i].first, farm.log[i].count, others);
      wrong++;
    end
  end
  check(after >= 3, $sformatf("%0d requests sent after the limit was lowered", after));
  check(wrong == 0, $sformatf("no request sent at the lowered limit (%0d were)", wrong));
endtask
