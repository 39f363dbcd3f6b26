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

// Decoder steps of one line by the Short messages section: one step a cycle in order, the
// datagram header, each 16-byte beat of a message and the datagram result, each no earlier than
// the line beat that completes it. Each message gets the cycle its last step is sent, and each
// datagram the cycle of its header and of its result. The decoder is behind from the first step
// of any message sent two or more cycles after its line beat until a cycle in which it sends
// nothing, and a datagram with such a message is a late run. Given any_step, any step sent a
// cycle or more late starts it.
function automatic void decode_line(source_e line, int from_frame, bit any_step,
                                    ref u64_t sent_last[int][int], ref u64_t behind_from[$],
                                    ref u64_t behind_to[$], ref u64_t header_sent[int],
                                    ref u64_t result_sent[int], ref bit late_run[int]);
  u64_t next = 0;
  bit busy[u64_t];
  u64_t starts[$];
  for (int f = from_frame; f < refmodel.frames.size(); f++) begin
    gfh_frame frame = refmodel.frames[f];
    u64_t ready, issue;
    if (frame.source != line || !frame.releases_messages() || !frame.ended()) continue;
    ready = frame.byte_cycle(frame.payload_offset + DGRAM_HEADER_BYTES - 1);
    if (ready == '1) continue;
    issue = ready > next ? ready : next;
    busy[issue] = 1'b1;
    next = issue + 1;
    header_sent[frame.id] = issue;
    foreach (frame.dgram.messages[m]) begin
      int length = frame.dgram.messages[m].data.size();
      int start = frame.payload_offset + frame.dgram.message_offset[m];
      int steps = length == 0 ? 1 : (length - 1) / 16 + 1;
      for (int k = 0; k < steps; k++) begin
        int covered = 16 * (k + 1) < length ? 16 * (k + 1) : length;
        ready = frame.byte_cycle(start + covered - 1);
        if (ready == '1) ready = frame.last_cycle;
        issue = ready > next ? ready : next;
        busy[issue] = 1'b1;
        next = issue + 1;
        if (any_step ? issue >= ready + 1 : k == 0 && issue >= ready + 2)
          starts.push_back(issue);
        if (k == 0 && issue >= ready + 2) late_run[frame.id] = 1'b1;
      end
      sent_last[frame.id][m] = issue;
    end
    issue = frame.last_cycle > next ? frame.last_cycle : next;
    busy[issue] = 1'b1;
    next = issue + 1;
    result_sent[frame.id] = issue;
  end
  foreach (starts[i]) begin
    u64_t last = starts[i];
    while (busy.exists(last + 1)) last++;
    behind_from.push_back(starts[i]);
    behind_to.push_back(last + 1);
  end
endfunction

// Latest cycle at which a copy of the other line that a copy must wait for leaves that line's
// buffer: one of an earlier datagram order (line A first on equal orders) and a lower sequence.
// Such a copy leaves once its decoder has sent it, or, where the copy's own line delivered its
// sequence, one a cycle after that delivering frame resolves (6 cycles after its datagram result
// leaves the decoder). The Arbitration section lets that longer stay hold the copy only while the
// other line has taken a later datagram. The ports do not show when the line buffer takes a
// datagram, so the header step of the next datagram by the decoder schedule stands for it.
function automatic u64_t other_copies_sent(const ref gfh_frame others[$],
                                           const ref u64_t sent[int][int],
                                           const ref u64_t header_sent[int],
                                           const ref u64_t own_result[int], input gfh_copy copy,
                                           input session_t id);
  u64_t latest = 0;
  u64_t order = copy.frame.message_stamp_cycle(0);
  foreach (others[g]) begin
    gfh_frame frame = others[g];
    u64_t other_order = frame.message_stamp_cycle(0);
    u64_t leave = 0, wait_end;
    longint below;
    int last;
    if (other_order > order || (other_order == order && copy.frame.source == SRC_LINE_A)) continue;
    if (other_order + 4_000 < order) continue;
    below = longint'(copy.seq) - longint'(frame.wire_seq);
    if (below <= 0 || !sent.exists(frame.id)) continue;
    last = below > frame.dgram.messages.size() ? frame.dgram.messages.size() - 1 : int'(below) - 1;
    if (!sent[frame.id].exists(last)) continue;
    wait_end = sent[frame.id][last];

    // Stay of copies whose sequences the copy's own line delivered
    for (int m = 0; m <= last; m++) begin
      u64_t seq = frame.wire_seq + u64_t'(m);
      u64_t ready = sent[frame.id].exists(m) ? sent[frame.id][m] : 0;
      if (refmodel.delivered.exists(id) && refmodel.delivered[id].exists(seq)) begin
        gfh_frame winner = refmodel.delivered[id][seq].frame;
        if (winner.source == copy.frame.source && own_result.exists(winner.id)
            && own_result[winner.id] + 6 > ready)
          ready = own_result[winner.id] + 6;
      end
      leave = ready > leave ? ready : leave + 1;
    end
    if (leave > wait_end && g + 1 < others.size() && header_sent.exists(others[g+1].id)
        && header_sent[others[g+1].id] <= leave)
      wait_end = leave;
    if (wait_end > latest) latest = wait_end;
  end
  return latest;
endfunction

function automatic bit behind_within(const ref u64_t behind_from[$], const ref u64_t behind_to[$],
                                     input u64_t low, input u64_t high);
  foreach (behind_from[i]) if (behind_from[i] <= high && behind_to[i] >= low) return 1'b1;
  return 1'b0;
endfunction

// Line A carries runs of 1 to 5-byte messages, some datagrams closed by longer messages and some
// of long messages alone, and line B the same datagrams 1 to 40 cycles behind, with the output
// ready, so that each decoder falls behind on the runs. Every message delivered from a line is
// counted as the Live latency target counts it, from the line beat of its last byte or the
// arrival of its predecessor's delivered copy. A message of 8 to 512 bytes must be valid within
// 10 cycles (Live latency of the Performance targets), later only by these waits:
// - W, to the cycle its own decoder sends its last step by the schedule of the Short messages
//   section, since only a message that no waiting message holds leaves within the budget,
// - O, to the cycle the last copy of an earlier datagram order and a lower sequence leaves the
//   other line's buffer, behind which the Arbitration section makes it wait, plus its further
//   beats,
// - F, 16 cycles while the other line's decoder is behind around its datagram's first stamp, since
//   the Arbitration section lets it wait while its stamp is not below that decoder's floor, which
//   is never earlier than 15 cycles before the current cycle (on line B also on equal stamps).
// The bound is 10 + max(W, O) + F, plus 5 cycles while a late run's frame resolves, and never
// earlier than the predecessor of the same frame plus the message's own beats, since decoder
// and arbiter pass one message a cycle. Messages under 8 bytes have no figure of their own, so
// their margins against the same bound are reported but not checked.
task test_latency_short_runs();
  int lags[$] = '{1, 2, 3, 5, 8, 13, 21, 40};
  u64_t last_b = 0, measure_from;
  u64_t sent_a[int][int], sent_b[int][int], valid_of[int][int];
  u64_t header_a[int], header_b[int], result_a[int], result_b[int];
  bit late_run_a[int], late_run_b[int];
  u64_t behind_a_from[$], behind_a_to[$], behind_b_from[$], behind_b_to[$];
  u64_t late_a_from[$], late_a_to[$], late_b_from[$], late_b_to[$];
  gfh_frame frames_a[$], frames_b[$];
  u64_t previous_in = 0;
  gfh_frame previous_frame = null;
  int first_frame, first_record;
  int measured = 0, plain = 0, floor_waits = 0, worst_plain = 0;
  int over = 0, over_late = 0, over_short = 0, worst_excess = -1_000, worst_short = -1_000;
  session_t id;
  start();
  refmodel.strict_source = 1'b1;
  line_a.duty_percent = 100;
  line_b.duty_percent = 100;
  go_live();
  wait_lines_idle();
  wait_cycles(300);
  first_frame = refmodel.frames.size();
  first_record = records.size();
  measure_from = cycle;
  refmodel.measure_latency = 1'b1;
  foreach (lags[phase]) begin
    for (int i = 0; i < 16; i++) begin
      int lengths[$];
      int steps = 2, deficit;
      gfh_datagram dgram;
      gfh_frame frame_a;
      u64_t at_b;

      // A run of short messages, then longer ones, or long ones alone
      if (i % 2 == 1) begin
        repeat (rng.range(2, 4)) lengths.push_back(rng.range(8, 200));
      end else begin
        repeat (rng.range(8, 90)) lengths.push_back(rng.range(1, 5));
        if (rng.chance(50)) repeat (rng.range(1, 3)) lengths.push_back(rng.range(8, 120));
      end
      foreach (lengths[m]) steps += (lengths[m] - 1) / 16 + 1;
      dgram   = publisher.datagram_of(lengths);
      frame_a = model_a.frame(dgram, cycle);
      line_a.schedule(frame_a);
      at_b = cycle + u64_t'(lags[phase]);
      if (at_b <= last_b) at_b = last_b + 1;
      last_b = at_b;
      line_b.schedule(model_b.frame(dgram, at_b));
      while (!frame_a.sent) @(posedge clk);

      // Leave the decoder up to 30 cycles behind as the next datagram starts, or let it catch up
      deficit = steps - frame_a.beats();
      if (i % 4 == 0) deficit -= rng.range(0, 30);
      else deficit += 20;
      wait_cycles(deficit > 1 ? deficit : rng.range(1, 6));
    end
  end
  wait_lines_idle();
  wait_cycles(300);
  refmodel.measure_latency = 1'b0;

  // Decoder schedules of both lines, by the definition of behind and by any late step
  decode_line(SRC_LINE_A, first_frame, 1'b0, sent_a, behind_a_from, behind_a_to, header_a,
              result_a, late_run_a);
  decode_line(SRC_LINE_B, first_frame, 1'b0, sent_b, behind_b_from, behind_b_to, header_b,
              result_b, late_run_b);
  decode_line(SRC_LINE_A, first_frame, 1'b1, sent_a, late_a_from, late_a_to, header_a, result_a,
              late_run_a);
  decode_line(SRC_LINE_B, first_frame, 1'b1, sent_b, late_b_from, late_b_to, header_b, result_b,
              late_run_b);
  for (int f = first_frame; f < refmodel.frames.size(); f++) begin
    gfh_frame frame = refmodel.frames[f];
    if (!frame.releases_messages() || !frame.ended()) continue;
    if (frame.source == SRC_LINE_A) frames_a.push_back(frame);
    else if (frame.source == SRC_LINE_B) frames_b.push_back(frame);
    if ($test$plusargs("latency_log"))
      $display("latency log: %s beats %0d to %0d", frame.describe(), frame.first_cycle,
               frame.last_cycle);
  end

  // Every message delivered from a line against its bound
  id = publisher.current.id;
  for (int r = first_record; r < records.size(); r++) begin
    gfh_record record = records[r];
    gfh_copy copy;
    u64_t in_cycle, begin_cycle, valid, sent, other_sent, limit, first_stamp;
    u64_t carry, resolve, previous_valid;
    int latency, wait_decoder, bound, length;
    bit floor_wait, late_wait, pause;
    if (record.user.kind != REC_MESSAGE || !refmodel.delivered.exists(id)
        || !refmodel.delivered[id].exists(record.user.seq))
      continue;
    copy = refmodel.delivered[id][record.user.seq];
    valid = record.valid_cycles[record.beats()-1];
    length = record.bytes().size();
    valid_of[copy.frame.id][copy.index] = valid;

    // Start of the count
    in_cycle = copy.last_cycle();
    begin_cycle = in_cycle > previous_in ? in_cycle : previous_in;
    if (previous_frame != null && previous_frame.source != copy.frame.source
        && previous_frame.last_cycle + 6 > begin_cycle)
      begin_cycle = previous_frame.last_cycle + 6;
    previous_in = in_cycle;
    previous_frame = copy.frame;
    if (copy.frame.source == SRC_REPLAY || copy.frame.first_cycle < measure_from) continue;

    // Own decoder, the other line's copies and its floor
    first_stamp = copy.frame.message_stamp_cycle(0);
    if (copy.frame.source == SRC_LINE_A) begin
      if (!sent_a.exists(copy.frame.id) || !sent_a[copy.frame.id].exists(copy.index)) continue;
      sent = sent_a[copy.frame.id][copy.index];
    end else begin
      if (!sent_b.exists(copy.frame.id) || !sent_b[copy.frame.id].exists(copy.index)) continue;
      sent = sent_b[copy.frame.id][copy.index];
    end
    wait_decoder = sent > begin_cycle ? int'(sent - begin_cycle) : 0;
    limit = begin_cycle + u64_t'(10 + wait_decoder);
    if (copy.frame.source == SRC_LINE_A) begin
      other_sent = other_copies_sent(frames_b, sent_b, header_b, result_a, copy, id);
      floor_wait = behind_within(behind_b_from, behind_b_to, first_stamp - 16, limit);
      late_wait = behind_within(late_b_from, late_b_to, first_stamp - 16, limit);
    end else begin
      other_sent = other_copies_sent(frames_a, sent_a, header_a, result_b, copy, id);
      floor_wait = behind_within(behind_a_from, behind_a_to, first_stamp - 16, limit);
      late_wait = behind_within(late_a_from, late_a_to, first_stamp - 16, limit);
    end
    if (other_sent != 0 && other_sent + u64_t'(10 + (length - 1) / 16) > limit)
      limit = other_sent + u64_t'(10 + (length - 1) / 16);
    if (floor_wait) limit += 16;

    // Waits carried from the predecessor of the same frame, one message a cycle
    carry = 0;
    previous_valid = 0;
    if (copy.index > 0 && valid_of[copy.frame.id].exists(copy.index - 1)) begin
      previous_valid = valid_of[copy.frame.id][copy.index-1];
      carry = previous_valid + u64_t'((length - 1) / 16 + 1);
    end

    // Pause of a late run's line while its frame resolves. A message whose wait reaches past
    // the cycle a message sent with the datagram result would be valid is taken to wait in the
    // arbiter then, and the pause is carried over from a predecessor that met it.
    pause = 1'b0;
    if (copy.frame.source == SRC_LINE_A) begin
      resolve = late_run_a.exists(copy.frame.id) && result_a.exists(copy.frame.id) ?
          result_a[copy.frame.id] + 10 : 0;
    end else begin
      resolve = late_run_b.exists(copy.frame.id) && result_b.exists(copy.frame.id) ?
          result_b[copy.frame.id] + 10 : 0;
    end
    if (resolve != 0 && limit > resolve) begin
      limit += 5;
      pause = 1'b1;
    end
    if (resolve != 0 && carry > resolve && previous_valid <= resolve) begin
      carry += 5;
      pause = 1'b1;
    end
    if (carry > limit) limit = carry;
    latency = int'(valid - begin_cycle);
    bound = int'(limit - begin_cycle);
    if ($test$plusargs("latency_log"))
      $display(
          "latency log: seq %0d line %s length %0d stamp %0d last byte %0d count from %0d sent %0d other %0d floor %0d carry %0d pause %0d valid %0d latency %0d bound %0d",
          record.user.seq, copy.frame.source == SRC_LINE_A ? "A" : "B", length, copy.stamp(),
          in_cycle, begin_cycle, sent, other_sent, floor_wait, carry, pause, valid, latency,
          bound);
    measured++;

    // Messages under 8 bytes are reported only
    if (length < 8) begin
      if (latency > bound) over_short++;
      if (latency - bound > worst_short) worst_short = latency - bound;
      continue;
    end
    if (floor_wait) floor_waits++;
    if (latency - bound > worst_excess) worst_excess = latency - bound;
    if (bound == 10) begin
      plain++;
      if (latency > worst_plain) worst_plain = latency;
    end
    if (latency > bound) begin
      over++;
      if (latency > bound + (late_wait && !floor_wait ? 16 : 0)) begin
        over_late++;
        if (over_late <= 4)
          $display("[%0d] over even with any late step of the other decoder: %s", cycle,
                   record.describe());
      end
      if (over <= 40)
        $display("[%0d] latency %0d cycles over the bound %0d for %s from %s, %s %0d, %s %0d, %s %0d, %s %0d, floor %0d, carry %0d, pause %0d, valid at %0d",
                 cycle, latency, bound, record.describe(), copy.frame.describe(), "last byte at",
                 in_cycle, "count from", begin_cycle, "its decoder sends it at", sent,
                 "the other line's earlier copies at", other_sent, floor_wait, carry, pause,
                 valid);
    end
  end
  $display("[%0d] %0d messages measured, %0d of 8 bytes or more at the plain 10 cycles (max %0d), %0d with a floor wait",
           cycle, measured, plain, worst_plain, floor_waits);
  $display("[%0d] 8 bytes or more: %0d over the bound, worst by %0d, %0d still over if any late step of the other decoder allowed the floor wait",
           cycle, over, worst_excess, over_late);
  $display("[%0d] under 8 bytes, not checked: %0d over the same bound, worst by %0d", cycle,
           over_short, worst_short);
  $display("[%0d] decoder behind: line A %0d times, line B %0d times", cycle, behind_a_from.size(),
           behind_b_from.size());
  // Check that the plain bound is still used. Line B's decoder is behind around most long
  // messages of line A, so only long-only datagrams that start while neither decoder is behind
  // are judged at it, about nine datagrams and 17 to 20 messages a run.
  check(measured > 2_000 && plain >= 12, $sformatf(
        "latency measured over every lag (%0d messages, %0d at 10 cycles)", measured, plain));
  check(behind_a_from.size() != 0 && floor_waits != 0, $sformatf(
        "the decoders fell behind and long messages met the other line's floor (%0d)", floor_waits
        ));
  check(over == 0, $sformatf(
        "every message of 8 bytes or more within its latency bound (%0d over, worst by %0d)", over,
        worst_excess));
  expect_complete(200_000);
  check(refmodel.losses == 0, "no LOSS");
endtask
