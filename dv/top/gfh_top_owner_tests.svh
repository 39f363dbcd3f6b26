// Request and refusal tests of both builds

`ifndef GFH_REQUESTS_END_WITH_CONNECTION
// Build U has no connection whose end would end its requests
function automatic bit requests_ended(u64_t from, u64_t to);
  return 1'b0;
endfunction
`endif

// Whether any copy of a sequence began to arrive before a cycle
function automatic bit copy_began(session_t id, u64_t seq, u64_t at);
  if (!refmodel.copies.exists(id) || !refmodel.copies[id].exists(seq)) return 1'b0;
  foreach (refmodel.copies[id][seq][k])
  if (refmodel.copies[id][seq][k].frame.first_cycle < at) return 1'b1;
  return 1'b0;
endfunction

// Earliest deadline a request can have. The first good copy of each sequence of its range that
// ends while it is in flight is a fill and pushes the deadline to REQUEST_TIMEOUT cycles after
// it. Later copies, fills of other requests and the time in which the deadline stops are left
// out, since each can only push the deadline further.
function automatic u64_t earliest_deadline(gfh_request_t entry, int unsigned timeout);
  u64_t deadline = entry.cycle + u64_t'(timeout) - u64_t'(AskLag);
  u64_t fills[$];
  for (u64_t seq = entry.first; seq < entry.first + entry.count; seq++) begin
    u64_t first_good = '1;
    if (!refmodel.copies.exists(entry.session) || !refmodel.copies[entry.session].exists(seq))
      continue;
    foreach (refmodel.copies[entry.session][seq][k]) begin
      gfh_frame frame = refmodel.copies[entry.session][seq][k].frame;
      if (frame.good() && frame.ended() && frame.last_cycle < first_good)
        first_good = frame.last_cycle;
    end
    if (first_good != '1 && first_good > entry.cycle) fills.push_back(first_good);
  end
  fills.sort();
  foreach (fills[i])
  if (fills[i] < deadline && fills[i] + u64_t'(timeout) > deadline)
    deadline = fills[i] + u64_t'(timeout);
  return deadline;
endfunction

// A request is surely in flight at a cycle before its earliest deadline while a sequence of its
// range has had no copy at all, since the gap table then still lists that sequence and the
// request cannot have retired
function automatic bit surely_open(int index, u64_t at, int unsigned timeout);
  gfh_request_t entry = farm.log[index];
  if (!entry.valid || entry.cycle >= at || entry.cycle <= cancel_cycle) return 1'b0;
  if (entry.cycle <= reset_release_cycle || requests_ended(entry.cycle, at)) return 1'b0;
  if (at >= earliest_deadline(entry, timeout)) return 1'b0;
  for (u64_t seq = entry.first; seq < entry.first + entry.count; seq++)
  if (!copy_began(entry.session, seq, at)) return 1'b1;
  return 1'b0;
endfunction

// Requests that overlap an earlier request still surely in flight. This covers a sequence whose
// replay copy hold refused, which the per-request check of the harness lets pass because a copy
// of it arrived.
function automatic int overlaps_in_flight(int unsigned timeout);
  int found = 0;
  foreach (farm.log[q]) begin
    gfh_request_t entry = farm.log[q];
    if (!entry.valid) continue;
    for (int p = 0; p < q; p++) begin
      gfh_request_t older = farm.log[p];
      if (!older.valid || older.session != entry.session) continue;
      if (older.first + older.count <= entry.first || entry.first + entry.count <= older.first)
        continue;
      if (!surely_open(p, entry.cycle, timeout)) continue;
      found++;
      if (found <= 5)
        $display(
            "harness: request for %0d+%0d at %0d overlaps %0d+%0d of %0d, in flight until %0d at the earliest",
            entry.first,
            entry.count,
            entry.cycle,
            older.first,
            older.count,
            older.cycle,
            earliest_deadline(
                older, timeout
            )
        );
    end
  end
  return found;
endfunction

// Replay copies of the current session that passed every check and came before the copy that
// was delivered, by sequence and the cycle the first of them ended. With lines that never carry
// the backlog, each such copy was refused or dropped by the block.
function automatic void dropped_replay(ref u64_t dropped[u64_t]);
  session_t id = publisher.current.id;
  if (!refmodel.copies.exists(id)) return;
  foreach (refmodel.copies[id][seq]) begin
    gfh_copy kept = null;
    if (refmodel.delivered.exists(id) && refmodel.delivered[id].exists(seq))
      kept = refmodel.delivered[id][seq];
    foreach (refmodel.copies[id][seq][k]) begin
      gfh_copy copy = refmodel.copies[id][seq][k];
      if (copy.frame.source != SRC_REPLAY || !copy.frame.good() || !copy.frame.ended()) continue;
      if (kept != null && copy.frame.first_cycle >= kept.frame.first_cycle) continue;
      if (!dropped.exists(seq) || copy.frame.last_cycle < dropped[seq])
        dropped[seq] = copy.frame.last_cycle;
    end
  end
endfunction

// Latest request sent before a cycle whose range holds a sequence
function automatic int covering_request(u64_t seq, u64_t sent_before);
  int found = -1;
  foreach (farm.log[i])
  if (farm.log[i].valid && farm.log[i].session == publisher.current.id
        && farm.log[i].cycle < sent_before && farm.log[i].first <= seq
        && seq < farm.log[i].first + farm.log[i].count)
    found = i;
  return found;
endfunction

// A late join of 1,000 to 1,400-byte messages, about 19 hold cells each, with a live feed of the
// same size on both lines. A request reserves one cell for each message, so its answers above N
// take far more than it reserved. Server 0 loses the first datagram of its first answer, so N
// stays at the join while the rest of that answer and the live messages fill hold, and hold
// refuses answers above N while their request is still in flight and its later answers are still
// coming. At most four requests of 32 messages are in flight, which keeps the answers that build
// T owes on its one connection within the stall limit.
// The refused sequences must be asked again only once their request has ended or timed out, no
// two requests in flight may overlap, and every message must come out with no LOSS.
task test_refusal_inside_flight();
  localparam int unsigned Timeout = 12_000;
  u64_t dropped[u64_t];
  logic [31:0] refusals;
  int in_flight_refusals = 0, asked_again = 0, not_asked = 0, overlaps;
  longint soonest = 64'h7fff_ffff_ffff_ffff;
  start(4'b0011, 2_000);
  publisher.min_length = 1_000;
  publisher.max_length = 1_400;
  write(REG_PACE_RATE, 200);
  write(REG_PACE_BURST, 32);
  write(REG_PACE_OUTSTANDING, 4);
  write(REG_REQUEST_TIMEOUT, Timeout);
  farm.servers[0].skip_next = 1;
  prepublish(400);
  join_session(1'b1, '0, 1, 4'b0011);
  $display("[%0d] joined with 400 messages of backlog, live feed of the same sizes", cycle);
  feed(160, 1, 500);
  expect_complete(2_000_000);

  // Refused answers, each with the request that covered it when it came
  dropped_replay(dropped);
  foreach (dropped[seq]) begin
    int owner = covering_request(seq, dropped[seq]);
    bit later_answers = 1'b0;
    if (owner < 0) continue;
    for (u64_t other = seq + 1; other < farm.log[owner].first + farm.log[owner].count; other++)
    if (refmodel.copies[publisher.current.id].exists(other))
      foreach (refmodel.copies[publisher.current.id][other][k])
      if (refmodel.copies[publisher.current.id][other][k].frame.source == SRC_REPLAY
              && refmodel.copies[publisher.current.id][other][k].frame.first_cycle > dropped[seq]
              && refmodel.copies[publisher.current.id][other][k].frame.first_cycle
                 < earliest_deadline(
              farm.log[owner], Timeout
          ))
        later_answers = 1'b1;
    if (later_answers && surely_open(owner, dropped[seq], Timeout)) in_flight_refusals++;

    // The next request for it, measured from the earliest deadline of the one that covered it
    begin
      int again = covering_request(seq, '1);
      if (again > owner) begin
        longint after = longint'(farm.log[again].cycle) - longint'(earliest_deadline(
            farm.log[owner], Timeout
        ));
        asked_again++;
        if (after < soonest) soonest = after;
      end else begin
        not_asked++;
        if (not_asked <= 5)
          $display(
              "[%0d] answer of %0d dropped at %0d within %0d+%0d of %0d, not asked again",
              cycle,
              seq,
              dropped[seq],
              farm.log[owner].first,
              farm.log[owner].count,
              farm.log[owner].cycle
          );
      end
    end
  end
  overlaps = overlaps_in_flight(Timeout);
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_REPLAY_REFUSALS), refusals);
  $display(
      "[%0d] %0d requests, REPLAY_REFUSALS %0d, %0d answers dropped, %0d of them inside a request in flight with later answers to come",
      cycle, farm.log.size(), refusals, dropped.size(), in_flight_refusals);
  $display(
      "[%0d] %0d dropped answers asked again, the soonest %0d cycles after the earliest deadline of the request that covered it, %0d requests overlap one in flight",
      cycle, asked_again, soonest, overlaps);
  check(refusals != 0, $sformatf("hold refused replay fills (REPLAY_REFUSALS %0d)", refusals));
  check(in_flight_refusals != 0, $sformatf(
        "an answer was refused inside a request in flight with later answers to come (%0d)",
        in_flight_refusals
        ));
  check(not_asked == 0, $sformatf("every dropped answer was asked again (%0d not)", not_asked));
  check(overlaps == 0, $sformatf("no request overlaps a request in flight (%0d do)", overlaps));
  check(refmodel.losses == 0, "no LOSS");
endtask

// A late join of 600 to 1,400-byte messages in which both servers answer every request, each
// answer datagram delayed on its own by up to 3,000 cycles and in shuffled order. Hold refuses
// some answers above N, and refused answers never count as attempts, so with ATTEMPTS 3 the
// ranges stay on server 0: every message must come out with no LOSS and no FAILOVER.
task test_reordered_answers_attempts();
  logic [31:0] status, failovers, refusals, timeouts;
  int   out_of_order = 0;
  u64_t previous_seq = 0;
  start(4'b0011, 500);
  publisher.min_length = 600;
  publisher.max_length = 1_400;
  write(REG_PACE_BURST, 200);
  write(REG_PACE_RATE, 50);
  write(REG_REQUEST_TIMEOUT, 20_000);
  write(REG_BACKOFF, 1_000);
  write(REG_ATTEMPTS, 3);
  foreach (farm.servers[i]) begin
    farm.servers[i].jitter  = 1_000;
    farm.servers[i].spread  = 3_000;
    farm.servers[i].shuffle = 1'b1;
  end
  prepublish(300);
  join_session(1'b1, '0, 1, 4'b0011);
  $display("[%0d] joined with 300 messages of backlog, answers spread over 3,000 cycles", cycle);
  feed(200, 1, 600);
  expect_complete(1_000_000);

  // Answers that came in another order than their sequences
  foreach (refmodel.frames[i])
    if (refmodel.frames[i].source == SRC_REPLAY && refmodel.frames[i].dgram != null
        && refmodel.frames[i].dgram.kind == DG_DATA) begin
      if (refmodel.frames[i].wire_seq < previous_seq) out_of_order++;
      previous_seq = refmodel.frames[i].wire_seq;
    end
  read(REG_IRQ_STATUS, status);
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_FAILOVERS), failovers);
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_REPLAY_REFUSALS), refusals);
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_TIMEOUTS), timeouts);
  $display(
      "[%0d] %0d requests, %0d to server 1, %0d answers out of order, REPLAY_REFUSALS %0d, TIMEOUTS %0d, FAILOVERS %0d",
      cycle, farm.log.size(), requests_to(1), out_of_order, refusals, timeouts, failovers);
  check(out_of_order != 0, $sformatf("answers arrived out of order (%0d)", out_of_order));
  check(refmodel.losses == 0, "no LOSS");
  check(!status[IRQ_FAILOVER] && failovers == 0, $sformatf(
        "no FAILOVER (IRQ_STATUS.FAILOVER %0d, FAILOVERS %0d)", status[IRQ_FAILOVER], failovers));
  check(requests_to(1) == 0, $sformatf("no request to server 1 (%0d)", requests_to(1)));
endtask

// A late join behind 40 messages of 730 bytes, one to a datagram, with both servers answering
// every request whole in shuffled order after a round trip of 8,000 cycles. Only one request may
// be in flight, and the live feed loses every other datagram on both lines, so single-sequence
// gaps above the head fill the gap table before the first answer comes. The answers inside the
// catch-up gap are then dropped as splits, apart from the one at N and the one at its top. Their
// server has answered, so with ATTEMPTS 2 the range at N stays on server 0: every message must come
// out with no LOSS, no FAILOVER and no request to server 1.
task test_split_answers_full_table();
  localparam int unsigned Timeout = 20_000;
  localparam int unsigned Backlog = 40;
  u64_t dropped[u64_t];
  logic [31:0] status, failovers, splits, merges, timeouts;
  int inside_flight = 0, both_lost = 0;
  start(4'b0011, 8_000);
  publisher.min_length = 730;
  publisher.max_length = 730;
  write(REG_PACE_RATE, 64);
  write(REG_PACE_BURST, 64);
  write(REG_PACE_OUTSTANDING, 1);
  write(REG_REQUEST_TIMEOUT, Timeout);
  write(REG_BACKOFF, 1_000);
  write(REG_ATTEMPTS, 2);
  foreach (farm.servers[i]) farm.servers[i].shuffle = 1'b1;

  // Let the bucket fill, so the backlog goes as one request
  wait_cycles(6_000);
  prepublish(Backlog);
  join_session(1'b1, '0, 1, 4'b0011);
  $display("[%0d] joined with %0d messages of backlog, answers in shuffled order", cycle,
           Backlog);

  // Live feed with every other datagram lost on both lines
  for (int i = 0; i < 80; i++) begin
    gfh_datagram dgram = publisher.datagram(1);
    if (i % 2 == 1) both_lost++;
    else send_both(dgram, cycle);
    wait_cycles(100);
  end
  wait_next(u64_t'(Backlog + 1), 1_000_000);
  $display("[%0d] catch-up gap delivered, %0d live datagrams lost on both lines", cycle,
           both_lost);
  write(REG_PACE_OUTSTANDING, 8);
  expect_complete(1_000_000);

  // Answers dropped while the request that covered them was surely in flight
  dropped_replay(dropped);
  foreach (dropped[seq]) begin
    int owner = covering_request(seq, dropped[seq]);
    if (owner >= 0 && surely_open(owner, dropped[seq], Timeout)) inside_flight++;
  end
  read(REG_IRQ_STATUS, status);
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_GAP_SPLITS_REFUSED), splits);
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_GAP_MERGES), merges);
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_TIMEOUTS), timeouts);
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_FAILOVERS), failovers);
  $display(
      "[%0d] %0d requests, %0d to server 1, %0d answers dropped, %0d inside a request in flight, GAP_SPLITS_REFUSED %0d, GAP_MERGES %0d, TIMEOUTS %0d, FAILOVERS %0d",
      cycle, farm.log.size(), requests_to(1), dropped.size(), inside_flight, splits, merges,
      timeouts, failovers);
  check(merges != 0, $sformatf("the gap table was full (GAP_MERGES %0d)", merges));
  check(splits != 0, $sformatf("answers were dropped as splits of a full table (%0d)", splits));
  check(inside_flight != 0, $sformatf("answers were dropped inside a request in flight (%0d)",
                                      inside_flight));
  check(refmodel.losses == 0, "no LOSS");
  check(!status[IRQ_FAILOVER] && failovers == 0, $sformatf(
        "no FAILOVER (IRQ_STATUS.FAILOVER %0d, FAILOVERS %0d)", status[IRQ_FAILOVER], failovers));
  check(requests_to(1) == 0, $sformatf("no request to server 1 (%0d)", requests_to(1)));
endtask
