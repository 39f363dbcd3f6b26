// Merge tests: fills that meet a step over a declared loss

// Line B carries the feed with line A down, and every server is silent, so a datagram of four
// messages that line B skips is declared lost one request timeout after its request. Line A's
// copy of it arrives about then, a cycle later in each round, so that the step of next meets
// each of its messages at every place in the claim queue. The gap is listed by a datagram that
// waits in hold, by a heartbeat that leaves every store empty so the whole range can be passed
// at once, or by a datagram followed by more traffic on line B. Each message must be delivered
// once or covered by a LOSS, never both, and the reference model and the merge's own checks
// judge every run. The sweep must carry the message at each place from delivered to lost.
task test_lagging_fill_at_loss();
  string listings[3] = '{"datagram", "heartbeat", "traffic"};
  int delivered[3][4];
  int lost[3][4];
  start(4'b0001);
  farm.servers[0].silent = 1'b1;
  write(REG_ATTEMPTS, 1);
  write(REG_REQUEST_TIMEOUT, 1_500);
  write(REG_BACKOFF, 500);
  write(REG_LINE_DOWN_TIMEOUT, 3_000);
  full_duty();
  go_live(4'b0001);
  wait_lines_idle();

  // Take line A down, so that line B's gaps are requested at once
  model_a.down = 1'b1;
  wait_cycles(4_000);
  foreach (listings[listing]) begin
    for (int delta = -4; delta <= 36; delta++) begin
      int requests_before = farm.log.size();
      gfh_datagram missed = publisher.datagram_of('{12, 20, 28, 40});
      gfh_frame late;
      u64_t limit = cycle + 20_000;
      u64_t due;
      string outcome = "";

      // List the gap and wait for its only request
      if (listings[listing] == "heartbeat") send_both(publisher.heartbeat(), cycle);
      else send_both(publisher.datagram(1), cycle);
      while (farm.log.size() == requests_before && cycle < limit) wait_cycles(1);
      check(farm.log.size() > requests_before, $sformatf(
            "request for %0d (%s, delta %0d)", missed.seq, listings[listing], delta));
      due = farm.log[$].cycle + 1_500;
      late = model_a.frame(missed, cycle);
      late.not_before = due - u64_t'(late.stamp_beat(0)) + u64_t'(delta);
      line_a.schedule(late);

      // Keep line B busy around the declaration
      if (listings[listing] == "traffic") begin
        wait_cycles(due - cycle - 120);
        for (int i = 0; i < 8; i++) begin
          send_both(publisher.datagram_of('{8, 24, 8}), cycle);
          wait_cycles(30);
        end
      end
      wait_cycles(2_500);

      // Deliver a message, so that a LOSS of the next round starts a run of its own
      if (listings[listing] == "heartbeat") begin
        send_both(publisher.datagram(1), cycle);
        wait_cycles(400);
      end
      foreach (missed.messages[place]) begin
        bit was_lost = refmodel.lost_seq.exists(missed.seq + u64_t'(place));
        outcome = {outcome, was_lost ? "L" : "D"};
        if (was_lost) lost[listing][place]++;
        else delivered[listing][place]++;
      end
      $display("listed by a %s, delta %0d: %s", listings[listing], delta, outcome);
    end
  end
  feed(5, 3, 150);
  expect_complete(400_000);
  foreach (listings[listing])
    for (int place = 0; place < 4; place++)
      check(delivered[listing][place] > 0 && lost[listing][place] > 0, $sformatf(
            "the message at place %0d was delivered in some rounds and lost in others (%s)",
            place,
            listings[listing]
            ));
endtask

// The spill ring fills during a slow catch-up and drops every live message up to the end of
// the session, so the output steps through the last run one sequence at a time and reaches E
// on the step. The run's LOSS must leave before END_OF_SESSION, and the two must meet at E.
task test_end_after_spill_loss();
  bit   reached;
  u64_t end_seq;
  u64_t covered;
  int   loss_index;
  int   end_index;
  start();
  write(REG_DATA_RING_SIZE_LO, 32'h0000_4000);
  write(REG_INDEX_RING_SIZE_LO, 32'h0000_1000);
  write(REG_PACE_RATE, 1);
  refmodel.allow_spill_loss = 1'b1;
  prepublish(2_000);
  join_session(1'b1, '0, 1, 4'b0011);

  // Fill the ring and end the session while it is still full
  feed(300, 8, 100);
  end_seq = publisher.current.next_seq;
  $display("[%0d] end of session at %0d with the spill ring full", cycle, end_seq);
  send_both(publisher.end_of_session(), cycle);
  write(REG_PACE_RATE, 100);
  wait_state(STATE_IDLE, 2_000_000, reached);
  check(reached, "block returned to IDLE");
  wait_cycles(500);
  refmodel.finish(end_seq, 1'b1);
  check(refmodel.ends == 1, "END_OF_SESSION sent");

  // Find the last LOSS and END_OF_SESSION
  loss_index = -1;
  end_index  = -1;
  foreach (records[i]) begin
    if (records[i].user.kind == REC_LOSS) loss_index = i;
    if (records[i].user.kind == REC_END_OF_SESSION && end_index < 0) end_index = i;
  end
  check(end_index >= 0 && records[end_index].user.seq == end_seq, $sformatf(
        "END_OF_SESSION carries E = %0d", end_seq));
  check(loss_index >= 0 && loss_index < end_index, "a LOSS comes before END_OF_SESSION");
  if (loss_index >= 0) begin
    covered = records[loss_index].word();
    $display("last LOSS %0d to %0d, record %0d, END_OF_SESSION record %0d",
             records[loss_index].user.seq, covered, loss_index, end_index);
    check(covered == end_seq - 1, $sformatf(
          "the last LOSS ends one below E (at %0d)", covered));
  end
  check(refmodel.spill_lost.exists(end_seq - 1), "the last sequence was dropped by the spill ring");
endtask

// Fill the spill ring during a slow catch-up so that it drops every live message up to the
// head, then let the output reach the head. Returns the first sequence of that last run.
task spill_loss_to_head(int backlog, output u64_t run_first);
  u64_t target;
  write(REG_DATA_RING_SIZE_LO, 32'h0000_4000);
  write(REG_INDEX_RING_SIZE_LO, 32'h0000_1000);
  write(REG_PACE_RATE, 1);
  refmodel.allow_spill_loss = 1'b1;
  prepublish(backlog);
  join_session(1'b1, '0, 1, 4'b0011);
  feed(300, 8, 100);
  write(REG_PACE_RATE, 100);
  target = publisher.current.next_seq;
  wait_next(target, 2_000_000);
  check(refmodel.next_seq == target, $sformatf("output reached the head %0d", target));
  check(refmodel.spill_lost.exists(target - 1), "the spill ring dropped the last message");
  run_first = target - 1;
  while (refmodel.spill_lost.exists(run_first - 1)) run_first--;
  $display("[%0d] spill run from %0d reached the head %0d", cycle, run_first, target);
  wait_cycles(2_000);
endtask

// A spill run that ended at the head must not cover the next gap. The datagram after the head
// is lost on both lines and must be recovered from the servers, not stepped over as LOSS.
task test_spill_loss_at_head();
  u64_t run_first;
  gfh_datagram missed;
  start();
  spill_loss_to_head(2_000, run_first);
  missed = publisher.datagram(4);
  $display("[%0d] datagram of %0d to %0d lost on both lines", cycle, missed.seq, missed.seq + 3);
  feed(20, 4, 200);
  expect_complete(500_000);
  check(!refmodel.lost_seq.exists(missed.seq), $sformatf(
        "%0d after the head is recovered, not reported lost", missed.seq));
endtask

// A spill run left from the old session must not cover the new one. The new session catches
// up, reaches the first sequence of the old run live, and loses it on both lines while later
// messages wait. It must be recovered from the servers, not stepped over as LOSS.
task test_spill_loss_session_change();
  u64_t run_first;
  gfh_datagram missed;
  int change;
  bit delivered;
  start();
  spill_loss_to_head(300, run_first);
  publisher.start_session(gfh_publisher::session_name(seed * 100 + 91));
  prepublish(40);
  feed((int'(run_first) - 41) / 8, 8, 300);
  feed((int'(run_first) - 41) % 8, 1, 150);
  check(publisher.current.next_seq == run_first, $sformatf(
        "the new session reaches %0d", run_first));
  for (int i = 0; i < 20_000 && !(refmodel.sessions == 2 && refmodel.next_seq >= run_first); i++)
    wait_cycles(16);
  check(refmodel.sessions == 2 && refmodel.next_seq == run_first, $sformatf(
        "the output of the new session reached %0d", run_first));
  missed = publisher.datagram(4);
  $display("[%0d] new session datagram of %0d to %0d lost on both lines", cycle, missed.seq,
           missed.seq + 3);
  feed(20, 4, 200);
  expect_complete(1_000_000);
  check(refmodel.sessions == 2, "two SESSION records");

  // Look for the message in the new session's records
  change = find_record(REC_SESSION);
  if (change >= 0) change = find_record(REC_SESSION, change + 1);
  if (change >= 0)
    for (int i = change; i < records.size(); i++)
      if (records[i].user.kind == REC_MESSAGE && records[i].user.seq == missed.seq) delivered = 1'b1;
  check(delivered, $sformatf("%0d of the new session is recovered, not reported lost", missed.seq));
endtask
