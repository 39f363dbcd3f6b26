// Replay tests of both builds

// Count the answer datagrams that the servers left out
function int answers_lost();
  return farm.first_lost.size();
endfunction

// A catch-up of 64-byte messages in which every server loses the first datagram of each answer,
// once for each sequence, while 8 requests of up to 512 messages may be in flight. The lines
// carry the live feed with random gaps and skew. Every message must come out with no LOSS.
task test_random_first_answer_lost();
  int both_lost = 0;
  start();
  publisher.min_length = 64;
  publisher.max_length = 64;
  write(REG_PACE_RATE, rng.range(256, 512));
  write(REG_PACE_BURST, 512);
  write(REG_PACE_OUTSTANDING, 8);
  foreach (farm.servers[i]) begin
    farm.servers[i].lose_first = 1'b1;
    farm.servers[i].jitter = rng.range(0, 200);
  end
  model_a.per_mille.loss = 10;
  model_b.per_mille.loss = 10;
  model_b.skew = rng.range(0, 400);
  line_a.duty_percent = rng.range(60, 100);
  line_b.duty_percent = rng.range(60, 100);
  out.ready_percent = rng.range(70, 100);
  prepublish(rng.range(2_000, 4_000));
  join_session(1'b1, '0, 1, 4'b0011);

  // Live feed, with a datagram now and then lost on both lines
  for (int i = 0; i < 300; i++) begin
    gfh_datagram dgram = publisher.datagram(rng.range(1, 12));
    if (rng.chance_per_mille(10)) both_lost++;
    else send_both(dgram, cycle);
    wait_cycles(rng.range(40, 300));
  end
  model_a.per_mille = '{default: 0};
  model_b.per_mille = '{default: 0};
  $display("[%0d] live feed done, %0d datagrams lost on both lines, %0d first answers lost", cycle,
           both_lost, answers_lost());
  expect_complete(1_200_000);
  check(answers_lost() > 0, $sformatf("first answers were lost (%0d)", answers_lost()));
  check(refmodel.losses == 0, "no LOSS");
endtask

// Hold fills with answers above N while the answer at N is lost. The backlog holds messages of
// 512 bytes (8 hold cells each) and the live feed 64-byte ones, so until the first answer the
// block sizes its requests of 64 messages by one cell and leaves six touching parts of the
// backlog in flight. A replay fill is then refused inside the range of a request in flight. That
// range must not be asked for again before its request's REQUEST_TIMEOUT, which the harness
// checks at every request, and every message must come out with no LOSS.
task test_refusal_in_flight();
  logic [31:0] refusals;
  start(4'b0011, 3_000);
  publisher.min_length = 512;
  publisher.max_length = 512;
  write(REG_PACE_RATE, 200);
  write(REG_PACE_BURST, 64);
  write(REG_PACE_OUTSTANDING, 8);
  farm.servers[0].skip_next = 1;
  prepublish(1_024);
  publisher.min_length = 64;
  publisher.max_length = 64;
  join_session(1'b1, '0, 1, 4'b0011);
  feed(150, 1, 600);
  expect_complete(2_000_000);
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_REPLAY_REFUSALS), refusals);
  $display("[%0d] %0d requests, REPLAY_REFUSALS %0d", cycle, farm.log.size(), refusals);
  check(refusals != 0, $sformatf("hold refused replay fills (REPLAY_REFUSALS %0d)", refusals));
  check(refmodel.losses == 0, "no LOSS");
endtask

// A late join of 1,400-byte messages in which neither server ever sends sequence 5, so hold
// fills with the answers above it and refuses the rest. The requests above N time out while
// hold has no cell, which counts as no attempt, so every other sequence is delivered and the
// one LOSS is of 5.
task test_refused_time_no_attempt();
  logic [31:0] refusals;
  int loss;
  start(4'b0011, 300);
  publisher.min_length = 1_400;
  publisher.max_length = 1_400;
  write(REG_PACE_BURST, 40);
  write(REG_PACE_RATE, 60);
  write(REG_REQUEST_TIMEOUT, 6_000);
  write(REG_BACKOFF, 500);
  write(REG_ATTEMPTS, 1);
  write(REG_GAP_WAIT, 0);
  foreach (farm.servers[i]) farm.servers[i].jitter = 300;
  farm.withheld[5] = 1'b1;
  prepublish(300);
  join_session(1'b1, '0, 1, 4'b0011);
  feed(40, 1, 600);
  expect_complete(1_500_000);
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_REPLAY_REFUSALS), refusals);
  $display("[%0d] %0d requests, REPLAY_REFUSALS %0d, %0d LOSS records", cycle, farm.log.size(),
           refusals, refmodel.losses);
  check(refusals != 0, $sformatf("hold refused replay fills (REPLAY_REFUSALS %0d)", refusals));
  loss = find_record(REC_LOSS);
  check(refmodel.losses == 1 && refmodel.lost_messages == 1 && loss >= 0 &&
        records[loss].user.seq == 5, "one LOSS, of sequence 5");
endtask

// LEAVE 8,000 cycles into a catch-up, with the backlog and line gaps listed. The gap table is
// discarded with hold and the spill ring, so RECOVERY.GAPS reads 0 in IDLE.
task test_leave_clears_gaps();
  logic [31:0] recovery;
  bit reached;
  start();
  write(REG_PACE_RATE, 4);
  prepublish(2_000);
  join_session(1'b1, '0, 1, 4'b0011);
  for (int i = 0; i < 20; i++) begin
    gfh_datagram dgram = publisher.datagram(4);
    if (i % 5 != 2) send_both(dgram, cycle);
    wait_cycles(400);
  end
  read(REG_RECOVERY, recovery);
  $display("[%0d] RECOVERY.GAPS %0d, LEAVE", cycle, recovery[5:0]);
  check(recovery[5:0] != 0, $sformatf("gaps listed before the leave (%0d)", recovery[5:0]));
  write(REG_CMD, 32'h2);
  cancel_cycle = cycle;
  refmodel.leave();
  wait_state(STATE_IDLE, 200_000, reached);
  check(reached, "LEAVE returns to IDLE");
  refmodel.left();
  wait_cycles(100);
  read(REG_RECOVERY, recovery);
  check(recovery[5:0] == 0, $sformatf("RECOVERY.GAPS is 0 in IDLE (%0d)", recovery[5:0]));
  wait_cycles(5_000);
  read(REG_RECOVERY, recovery);
  check(recovery[5:0] == 0, $sformatf("RECOVERY.GAPS stays 0 in IDLE (%0d)", recovery[5:0]));
endtask

// Hold runs out of cells on answers above N while a gap at N is listed again after a refusal.
// Messages of 600 to 1,400 bytes, a slow bucket and answers spread over 3,000 cycles in any
// order bring every request entry to work that hold cells hold back. The gap at N needs no
// cells, so it must still be requested, and every message must come out with no LOSS.
task test_blocked_parts_gap_at_next();
  start(4'b0011, 500);
  publisher.min_length = 600;
  publisher.max_length = 1_400;
  write(REG_PACE_BURST, 200);
  write(REG_PACE_RATE, 50);
  write(REG_REQUEST_TIMEOUT, 20_000);
  write(REG_BACKOFF, 1_000);
  foreach (farm.servers[i]) begin
    farm.servers[i].jitter = 1_000;
    farm.servers[i].spread = 3_000;
    farm.servers[i].shuffle = 1'b1;
    farm.servers[i].duplicate_per_mille = 50;
  end
  prepublish(300);
  join_session(1'b1, '0, 1, 4'b0011);
  feed(200, 1, 600);
  expect_complete(1_000_000);
  $display("[%0d] %0d requests", cycle, farm.log.size());
  check(refmodel.losses == 0, "no LOSS");
endtask

// Requests against the wait of a range listed again after a refused fill. A sequence asked for
// after a replay copy of it arrived, while no accepted copy of it had arrived, was dropped and
// listed again some cycles after that copy. It is then due as a new gap once it has waited
// GAP_WAIT, or through the retry of its request, whose deadline the fill pushed to
// REQUEST_TIMEOUT cycles after it. A request for it sooner is counted, unless it is the retry of
// an earlier request whose deadline, as its fills pushed it, had passed before that copy came.
function automatic int relist_asked_early(int unsigned gap_wait, int unsigned timeout,
                                          output int relisted, output int beside,
                                          output u64_t shortest);
  int early = 0;
  bit counted[u64_t];
  session_t id = publisher.current.id;
  int unsigned bound = gap_wait < timeout ? gap_wait : timeout;
  relisted = 0;
  beside = 0;
  shortest = '1;
  foreach (farm.log[q]) begin
    gfh_request_t asked = farm.log[q];
    if (!asked.valid || asked.session != id || asked.cycle <= cancel_cycle) continue;
    for (u64_t seq = asked.first; seq < asked.first + asked.count; seq++) begin
      u64_t dropped_at = 0;
      bit accepted = 1'b0, retry = 1'b0;
      if (!refmodel.copies.exists(id) || !refmodel.copies[id].exists(seq)) continue;
      if (refmodel.delivered.exists(id) && refmodel.delivered[id].exists(seq)
          && refmodel.delivered[id][seq].frame.ended()
          && refmodel.delivered[id][seq].frame.last_cycle < asked.cycle)
        accepted = 1'b1;
      foreach (refmodel.copies[id][seq][k]) begin
        gfh_frame frame = refmodel.copies[id][seq][k].frame;
        if (frame.source != SRC_REPLAY || !frame.good() || !frame.ended()) continue;
        if (frame.last_cycle < asked.cycle && frame.last_cycle > dropped_at)
          dropped_at = frame.last_cycle;
      end
      if (accepted || dropped_at == 0) continue;
      if (!counted.exists(seq)) begin
        counted[seq] = 1'b1;
        relisted++;
        if (in_flight_at(seq - 1, dropped_at, timeout) || in_flight_at(seq + 1, dropped_at, timeout))
          beside++;
      end
      if (asked.cycle - dropped_at < shortest) shortest = asked.cycle - dropped_at;
      if (asked.cycle >= dropped_at + u64_t'(bound)) continue;
      foreach (farm.log[p])
      if (p < q && farm.log[p].valid && farm.log[p].session == id
            && farm.log[p].cycle < dropped_at && farm.log[p].first <= seq
            && seq < farm.log[p].first + farm.log[p].count) begin
        u64_t deadline = deadline_of(farm.log[p], timeout);
        if (deadline <= dropped_at && deadline <= asked.cycle + u64_t'(AskLag)) retry = 1'b1;
      end
      if (retry) continue;
      early++;
      if (early <= 5)
        $display("harness: request for %0d+%0d at %0d asks for %0d, dropped at %0d, %0d cycles later",
                 asked.first, asked.count, asked.cycle, seq, dropped_at, asked.cycle - dropped_at);
    end
  end
  return early;
endfunction

// Deadline of a request as the fills inside its range push it, each to REQUEST_TIMEOUT cycles
// after the fill while the request is still in flight
function automatic u64_t deadline_of(gfh_request_t entry, int unsigned timeout);
  session_t id = publisher.current.id;
  u64_t deadline = entry.cycle + u64_t'(timeout);
  u64_t fills[$];
  for (u64_t seq = entry.first; seq < entry.first + entry.count; seq++)
  if (refmodel.copies.exists(id) && refmodel.copies[id].exists(seq))
    foreach (refmodel.copies[id][seq][k]) begin
      gfh_frame frame = refmodel.copies[id][seq][k].frame;
      if (frame.source == SRC_REPLAY && frame.ended() && frame.last_cycle > entry.cycle)
        fills.push_back(frame.last_cycle);
    end
  fills.sort();
  foreach (fills[i]) if (fills[i] < deadline && fills[i] + u64_t'(timeout) > deadline)
    deadline = fills[i] + u64_t'(timeout);
  return deadline;
endfunction

// Whether a request in flight at a cycle covered a sequence that no copy had reached by then. A
// fill inside its range pushes its deadline to REQUEST_TIMEOUT cycles after the fill.
function automatic bit in_flight_at(u64_t seq, u64_t at, int unsigned timeout);
  session_t id = publisher.current.id;
  foreach (farm.log[p]) begin
    gfh_request_t entry = farm.log[p];
    u64_t deadline;
    bit arrived = 1'b0;
    if (!entry.valid || entry.session != id || entry.cycle >= at || seq < entry.first
        || seq >= entry.first + entry.count)
      continue;
    deadline = entry.cycle + u64_t'(timeout);
    for (u64_t filled = entry.first; filled < entry.first + entry.count; filled++)
    if (refmodel.copies.exists(id) && refmodel.copies[id].exists(filled))
      foreach (refmodel.copies[id][filled][k]) begin
        gfh_frame frame = refmodel.copies[id][filled][k].frame;
        if (frame.source == SRC_REPLAY && frame.ended() && frame.last_cycle < at
            && frame.last_cycle + u64_t'(timeout) > deadline)
          deadline = frame.last_cycle + u64_t'(timeout);
        if (filled == seq && frame.first_cycle < at) arrived = 1'b1;
      end
    if (!arrived && at < deadline) return 1'b1;
  end
  return 1'b0;
endfunction

// A late join of 512-byte messages with a live feed of 64-byte ones, in which server 0 loses its
// first answer. The requests sent before the first answer are sized by one cell, so hold fills
// with answers above N and refuses fills inside ranges next to requests in flight. With a full
// table the lines also lose every third live datagram, which lists more gaps beyond the request
// window than the 32 entries hold. No request may ask again for a sequence while an earlier request
// covering it is within its REQUEST_TIMEOUT (the harness checks each request), a range listed
// again after a refused fill waits GAP_WAIT, and no data the servers sent may be lost.
task test_relist_beside_flight(bit full_table);
  localparam int unsigned GapWait = 2_000;
  localparam int unsigned Timeout = 15_000;
  logic [31:0] refusals, merges, splits;
  int early, relisted, beside, both_lost = 0;
  u64_t shortest;
  start(4'b0011, 3_000);
  publisher.min_length = 512;
  publisher.max_length = 512;
  write(REG_PACE_RATE, 200);
  write(REG_PACE_BURST, 64);
  write(REG_PACE_OUTSTANDING, 8);
  write(REG_GAP_WAIT, GapWait);
  write(REG_REQUEST_TIMEOUT, Timeout);
  farm.servers[0].skip_next = 1;
  foreach (farm.servers[i]) farm.servers[i].jitter = 200;
  prepublish(1_024);
  publisher.min_length = 64;
  publisher.max_length = 64;
  join_session(1'b1, '0, 1, 4'b0011);

  // Live feed, each third datagram lost on both lines for a full table
  for (int i = 0; i < 150; i++) begin
    gfh_datagram dgram = publisher.datagram(1);
    if (full_table && i % 3 == 1) both_lost++;
    else send_both(dgram, cycle);
    wait_cycles(600);
  end
  expect_complete(2_000_000);

  // The table state that the run reached
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_REPLAY_REFUSALS), refusals);
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_GAP_MERGES), merges);
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_GAP_SPLITS_REFUSED), splits);
  early = relist_asked_early(GapWait, Timeout, relisted, beside, shortest);
  $display("[%0d] %0d requests, %0d datagrams lost on both lines, REPLAY_REFUSALS %0d, GAP_MERGES %0d, GAP_SPLITS_REFUSED %0d",
           cycle, farm.log.size(), both_lost, refusals, merges, splits);
  $display("[%0d] %0d sequences asked again after a dropped replay copy, %0d beside a request in flight, %0d asked before GAP_WAIT, the soonest %0d cycles after its copy",
           cycle, relisted, beside, early, shortest);
  check(refusals != 0, $sformatf("hold refused replay fills (REPLAY_REFUSALS %0d)", refusals));
  check(beside != 0, $sformatf("a refused fill was listed again beside a request in flight (%0d)",
                               beside));
  if (full_table) check(merges != 0, $sformatf("the gap table was full (GAP_MERGES %0d)", merges));
  else
    check(merges == 0 && splits == 0, $sformatf(
          "the gap table had room (GAP_MERGES %0d, GAP_SPLITS_REFUSED %0d)", merges, splits));
  check(early == 0, $sformatf("ranges listed again waited GAP_WAIT before their request (%0d not)",
                              early));
  check(refmodel.losses == 0, "no LOSS");
endtask

// A late join behind 1,400-byte messages with server 0 answering no request and server 1 alive.
// The live feed of 64-byte messages fills hold while server 0 is asked, and the requests are
// sized by the one cell of those messages, so the answers of server 1 after the failover carry
// more cells than hold has left and are partly refused. Time in which hold has no cell and no
// request covers N counts no attempt, but the request that covers N times out on its own
// deadline, so the range at N fails over to server 1 after ATTEMPTS timeouts and their backoff,
// and every message is delivered with no LOSS.
task test_dead_server_hold_full();
  localparam int unsigned Timeout = 12_000;
  localparam int unsigned Backoff = 1_000;
  localparam int unsigned Attempts = 2;
  localparam int unsigned RoundTrip = 300;
  logic [31:0] refusals, status;
  u64_t spill_cycle = 0, first_asked = 0, moved = 0, bound;
  int asked_dead = 0, dead_when_full = 0;
  start(4'b0011, RoundTrip);
  publisher.min_length = 1_400;
  publisher.max_length = 1_400;
  write(REG_PACE_BURST, 40);
  write(REG_PACE_RATE, 60);
  write(REG_REQUEST_TIMEOUT, Timeout);
  write(REG_BACKOFF, Backoff);
  write(REG_ATTEMPTS, Attempts);
  write(REG_GAP_WAIT, 0);
  farm.servers[0].drop_per_mille = 1_000;
  farm.servers[1].jitter = 300;
  prepublish(120);
  publisher.min_length = 64;
  publisher.max_length = 64;
  join_session(1'b1, '0, 1, 4'b0011);
  fork
    begin
      while (dram.writes_accepted == 0) @(posedge clk);
      spill_cycle = cycle;
    end
  join_none

  // Back-to-back live datagrams fill hold, then a slower feed
  feed(80, 20, 200);
  feed(60, 1, 600);
  expect_complete(1_500_000);

  // The range at N, from sequence 1, on server 0 and then on server 1
  foreach (farm.log[i]) begin
    gfh_request_t entry = farm.log[i];
    if (!entry.valid) continue;
    if (entry.server == 0 && spill_cycle != 0 && entry.cycle > spill_cycle) dead_when_full++;
    if (entry.first > 1 || entry.first + entry.count <= 1) continue;
    if (entry.server == 0 && moved == 0) begin
      asked_dead++;
      if (first_asked == 0) first_asked = entry.cycle;
    end
    if (entry.server == 1 && moved == 0) moved = entry.cycle;
  end
  bound = first_asked + u64_t'(Attempts * Timeout + Backoff * ((1 << (Attempts - 1)) - 1))
      + u64_t'(4 * RoundTrip + 1_024 + 2_000);
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_REPLAY_REFUSALS), refusals);
  $display("[%0d] first spill write at %0d, %0d requests to server 0 after it, REPLAY_REFUSALS %0d",
           cycle, spill_cycle, dead_when_full, refusals);
  $display("[%0d] sequence 1 asked of server 0 %0d times from %0d, of server 1 first at %0d (bound %0d)",
           cycle, asked_dead, first_asked, moved, bound);
  check(spill_cycle != 0 && refusals != 0, "hold filled: live messages spilled and replay refused");
  check(dead_when_full != 0, "server 0 was asked while hold was full");
  check(asked_dead >= 1 && asked_dead <= int'(Attempts), $sformatf(
        "sequence 1 asked of server 0 at most ATTEMPTS times (%0d)", asked_dead));
  check(moved != 0 && moved <= bound, $sformatf(
        "the range at N failed over on its counted time (at %0d, bound %0d)", moved, bound));
  read(REG_IRQ_STATUS, status);
  check(status[IRQ_FAILOVER], "FAILOVER raised");
  check(refmodel.losses == 0, "no LOSS");
endtask

// A request above N to which no server answers, whose deadline runs while hold has no cell and
// no request covers N. In LIVE with 64-byte messages and server 0 alone, N, X = N + 3 and the 60
// messages of 1,400 bytes from N + 6 are lost on both lines, and no server sends N or X. The
// request for the 60 messages is sized by the 64-byte messages seen, so hold fills with their
// answer and refuses the rest while N waits. The request at N times out and waits out its
// BACKOFF, and meanwhile the deadline of X runs on the held refusal, so that timeout counts no
// attempt and X is asked more than ATTEMPTS times. The only LOSS records are of N and X.
task test_spared_timeout_hold_full();
  localparam int unsigned Timeout = 30_000;
  localparam int unsigned Backoff = 16_000;
  localparam int unsigned Attempts = 2;
  localparam int unsigned RoundTrip = 6_000;
  logic [31:0] refusals;
  u64_t at_next = 0, above = 0;
  int asked_above = 0, asked_next = 0;
  start(4'b0001, RoundTrip);
  write(REG_REQUEST_TIMEOUT, Timeout);
  write(REG_BACKOFF, Backoff);
  write(REG_ATTEMPTS, Attempts);
  publisher.min_length = 64;
  publisher.max_length = 64;
  go_live(4'b0001);

  // Lose N and X for good and the long messages on both lines, among short live messages
  for (int i = 0; i < 90; i++) begin
    gfh_datagram dgram;
    publisher.min_length = (i >= 6 && i < 66) ? 1_400 : 64;
    publisher.max_length = publisher.min_length;
    dgram = publisher.datagram(1);
    if (i == 0) at_next = dgram.seq;
    if (i == 3) above = dgram.seq;
    if (i == 0 || i == 3) farm.withheld[dgram.seq] = 1'b1;
    if (i != 0 && i != 3 && (i < 6 || i >= 66)) send_both(dgram, cycle);
    wait_cycles(100);
  end
  $display("[%0d] lost %0d and %0d for good and %0d to %0d on both lines", cycle, at_next, above,
           above + 3, above + 62);
  expect_complete(1_000_000);

  // Requests of N and X, all to server 0
  foreach (farm.log[i]) begin
    gfh_request_t entry = farm.log[i];
    if (!entry.valid || entry.server != 0) continue;
    if (entry.first <= above && entry.first + entry.count > at_next) begin
      $display("[%0d] %0d+%0d asked", entry.cycle, entry.first, entry.count);
    end
    if (entry.first <= above && entry.first + entry.count > above) asked_above++;
    if (entry.first <= at_next && entry.first + entry.count > at_next) asked_next++;
  end
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_REPLAY_REFUSALS), refusals);
  $display("[%0d] %0d asked %0d times and %0d %0d times, REPLAY_REFUSALS %0d, %0d LOSS records",
           cycle, above, asked_above, at_next, asked_next, refusals, refmodel.losses);
  check(refusals != 0, $sformatf("hold refused answers (REPLAY_REFUSALS %0d)", refusals));
  check(asked_next == int'(Attempts), $sformatf("%0d asked ATTEMPTS times (%0d)", at_next,
                                                asked_next));
  check(asked_above > int'(Attempts), $sformatf(
        "%0d asked more than ATTEMPTS times, since a timeout counted no attempt (%0d)", above,
        asked_above));
  check(refmodel.losses == 2 && refmodel.lost_messages == 2, $sformatf(
        "LOSS records of %0d and %0d only (%0d records, %0d messages)", at_next, above,
        refmodel.losses, refmodel.lost_messages));
endtask

// The gap table lists refused answers again inside ranges that are in flight or being retried.
// Backlog messages of 512 bytes, asked for by a figure of one cell while the live feed carries
// 64-byte ones, fill hold while server 0 loses the first datagram of its first answer. One
// attempt is allowed on each server and GAP_WAIT is 0, so each refused range is offered again at
// once while an entry still retries the range around it. The harness fails a request
// that asks again within an earlier one's REQUEST_TIMEOUT, and every message must come out with
// no LOSS.
task test_relist_in_retry();
  logic [31:0] refusals;
  logic [31:0] timeouts;
  start(4'b0011, 3_000);
  publisher.min_length = 512;
  publisher.max_length = 512;
  write(REG_PACE_RATE, 200);
  write(REG_PACE_BURST, 64);
  write(REG_PACE_OUTSTANDING, 8);
  write(REG_ATTEMPTS, 1);
  write(REG_GAP_WAIT, 0);
  farm.servers[0].skip_next = 1;
  prepublish(1_024);
  publisher.min_length = 64;
  publisher.max_length = 64;
  join_session(1'b1, '0, 1, 4'b0011);
  feed(150, 1, 600);
  expect_complete(2_000_000);
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_REPLAY_REFUSALS), refusals);
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_TIMEOUTS), timeouts);
  $display("[%0d] %0d requests, REPLAY_REFUSALS %0d, TIMEOUTS %0d", cycle, farm.log.size(),
           refusals, timeouts);
  check(refusals != 0, $sformatf("hold refused replay fills (REPLAY_REFUSALS %0d)", refusals));
  check(timeouts != 0, $sformatf("requests timed out (TIMEOUTS %0d)", timeouts));
  check(refmodel.losses == 0, "no LOSS");
endtask

// A late join once the bucket is full. PACE_RATE 64 fills the bucket to PACE_BURST in 8 ticks,
// and the backlog of 1,500 messages puts 1,024 of them in the request window, so the first
// request asks for exactly PACE_BURST messages from N. Every message must come out with no LOSS
// and every counter as the model predicts.
task test_request_full_burst();
  localparam int unsigned BURST = 512;
  localparam int unsigned BACKLOG = 1_500;
  logic [31:0] recovery;
  int first_request = -1;
  start();
  use_counter_model();
  write(REG_PACE_RATE, 64);
  write(REG_PACE_BURST, BURST);

  // Let the bucket fill
  wait_cycles(6_000);
  read(REG_RECOVERY, recovery);
  check(recovery[31:16] == BURST, $sformatf(
        "TOKENS reads %0d before the join, PACE_BURST %0d", recovery[31:16], BURST));

  // Join at sequence 1 behind the backlog
  prepublish(BACKLOG);
  join_session(1'b1, '0, 1, 4'b0011);
  feed(100, 4, 300);
  expect_complete(800_000);

  // Check the first request against the bucket and the window
  foreach (farm.log[i]) if (farm.log[i].valid && first_request < 0) first_request = i;
  check(first_request >= 0, "the backlog was requested");
  if (first_request >= 0)
    check(farm.log[first_request].first == 1 && farm.log[first_request].count == BURST, $sformatf(
          "first request for %0d+%0d, expected 1+%0d",
          farm.log[first_request].first,
          farm.log[first_request].count,
          BURST
          ));
  $display("[%0d] %0d requests for the backlog of %0d", cycle, farm.log.size(), BACKLOG);
  check(refmodel.losses == 0, "no LOSS");
  check_counters();
endtask

// A late join of 100 to 1,450-byte messages with a full bucket, in which every server sends each
// answer whole but in shuffled order. Hold takes about 44 messages of 1,450 bytes, so a request
// for more than that, even one from N, cannot be stored unless its answer comes in order. The
// block must keep each request to what hold can take and reach cut-through within the catch-up
// bound of 1.1 x backlog / (pace - live) plus one round trip, with no LOSS.
task test_catchup_shuffled_answers();
  localparam int unsigned RoundTrip = 1_200;
  localparam int unsigned Backlog = 2_500;
  localparam int unsigned PaceRate = 3;
  localparam int unsigned LiveInterval = 600;
  localparam int unsigned CyclesPerTick = 600;
  logic [31:0] recovery, refusals, timeouts;
  u64_t join_accepted, figure, bound;
  gfh_record cut;
  bit reached;
  start(4'b0011, RoundTrip);
  publisher.min_length = 100;
  publisher.max_length = 1_450;
  foreach (farm.servers[i]) farm.servers[i].shuffle = 1'b1;

  // Fill the bucket quickly, then set the pace of the test
  write(REG_TICK_CYCLES, CyclesPerTick);
  write(REG_PACE_RATE, 64);
  write(REG_PACE_BURST, 512);
  write(REG_PACE_OUTSTANDING, 8);
  wait_cycles(6_000);
  write(REG_PACE_RATE, PaceRate);
  read(REG_RECOVERY, recovery);
  check(recovery[31:16] == 512, $sformatf("TOKENS reads %0d before the join", recovery[31:16]));

  // Live at one message per LiveInterval cycles behind the backlog
  bound = u64_t'(Backlog) * CyclesPerTick * 11 * LiveInterval /
      (10 * (u64_t'(PaceRate) * LiveInterval - CyclesPerTick)) + RoundTrip;
  prepublish(Backlog);
  join_session(1'b1, '0, 1, 4'b0011);
  join_accepted = last_command_accepted();
  $display("[%0d] joined with %0d messages of backlog, pace %0d per %0d cycles, bound %0d cycles",
           cycle, Backlog, PaceRate, CyclesPerTick, bound);
  fork
    feed(4_000, 1, LiveInterval);
  join_none
  wait_state(STATE_LIVE, bound + 60_000, reached);
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_REPLAY_REFUSALS), refusals);
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_TIMEOUTS), timeouts);
  $display("[%0d] %0d requests, output at %0d of %0d, REPLAY_REFUSALS %0d, TIMEOUTS %0d", cycle,
           farm.log.size(), refmodel.next_seq, publisher.current.next_seq, refusals, timeouts);
  check(reached, "block reached LIVE");
  stop_feeds();
  wait_cycles(1_000);
  cut = first_cut_through(join_accepted);
  check(cut != null, "a message was cut through after the join");
  figure = cut.valid_cycles[0] - join_accepted;
  $display("catch-up at the ports: %0d cycles, bound %0d", figure, bound);
  check(figure <= bound, $sformatf("catch-up within %0d cycles (%0d)", bound, figure));
  expect_complete(400_000);
  check(refmodel.losses == 0, "no LOSS");
endtask
