// Traced cases of the random tests

// Answered LOSS check of the reference model on hand-made requests, answers and records. Each
// server of the join set is asked three times for a range, so the record check takes the LOSS,
// and server 0 answers the second request. An intact answer makes the LOSS one that a reliable
// server answered, and an answer with a bad UDP checksum does not.
task test_refmodel_answered_loss();
  gfh_datagram dgram;
  gfh_frame frame;
  gfh_record record;
  u64_t at = 1_000;
  int logged = farm.log.size();
  publisher.start_session(gfh_publisher::session_name(1));
  refmodel.quiet = 1'b1;
  refmodel.stop_on_error = 1'b0;
  refmodel.join_command(1'b1, '0, 1, 4'b0011, 0);

  // Session
  dgram = publisher.datagram_of('{20});
  record = make_record(REC_SESSION, 1, 1, SRC_LINE_A, 64'd500, '0, 1'b0, 200);
  for (int b = 0; b < 10; b++) record.data[0][8*b+:8] = dgram.session[79-8*b-:8];
  record.keep[0] = 16'h03ff;
  frame = model_a.frame(dgram, 0);
  frame.sent = 1'b1;
  frame.ingress_time = 64'd500;
  for (int b = 0; b < frame.beats(); b++) frame.beat_cycles.push_back(100 + b);
  frame.last_cycle = frame.beat_cycles[$];
  refmodel.frame_received(frame);
  refmodel.record(record);
  check(refmodel.errors == 0 && refmodel.next_seq == 1, "refmodel accepts the SESSION record");

  for (int intact = 1; intact >= 0; intact--) begin
    int answered_before = refmodel.answered_losses;
    int errors_before = refmodel.errors;
    string state = "corrupted";
    u64_t first;
    if (intact) state = "intact";
    dgram = publisher.datagram_of('{12, 30, 7});
    first = dgram.seq;
    refmodel.next_seq = first;

    // Three requests to each server
    for (int server = 0; server < 2; server++)
      for (int attempt = 0; attempt < 3; attempt++) begin
        gfh_request_t entry;
        entry.cycle = at + u64_t'(20_000 * attempt + 100 * server);
        entry.server = server;
        entry.session = dgram.session;
        entry.first = first;
        entry.count = 3;
        entry.valid = 1'b1;
        entry.error = "";
        farm.log.push_back(entry);
      end

    // Answer of server 0 to its second request
    farm.servers[0].checksum_next = intact ? 0 : 1;
    frame = farm.response(farm.servers[0], dgram, at + 32_000);
    frame.sent = 1'b1;
    frame.ingress_time = 64'(at + 32_000);
    for (int b = 0; b < frame.beats(); b++) frame.beat_cycles.push_back(at + 32_000 + u64_t'(b));
    frame.first_cycle = frame.beat_cycles[0];
    frame.last_cycle = frame.beat_cycles[$];
    check(frame.good() == intact, $sformatf("answer frame is %s", state));
    refmodel.frame_received(frame);

    // LOSS of the range after the third timeouts. Each range is a run of its own.
    at += 120_000;
    refmodel.previous_loss = 1'b0;
    record = make_record(REC_LOSS, first, 1, SRC_LINE_A, 0, first + 2, 1'b0, at);
    refmodel.record(record);
    check(refmodel.errors == errors_before,
          $sformatf("record check takes the LOSS of %0d to %0d after three requests to each server",
                    first, first + 2));
    if (intact)
      check(refmodel.answered_losses == answered_before + 1,
            "LOSS after an intact answer counts as answered");
    else
      check(refmodel.answered_losses == answered_before,
            "LOSS after a corrupted answer does not count as answered");
    at += 10_000;
  end

  // Server 1 never asked
  begin
    int answered_before = refmodel.answered_losses;
    int errors_before = refmodel.errors;
    u64_t first;
    dgram = publisher.datagram_of('{40});
    first = dgram.seq;
    refmodel.next_seq = first;
    for (int attempt = 0; attempt < 3; attempt++) begin
      gfh_request_t entry;
      entry.cycle = at + u64_t'(20_000 * attempt);
      entry.server = 0;
      entry.session = dgram.session;
      entry.first = first;
      entry.count = 1;
      entry.valid = 1'b1;
      entry.error = "";
      farm.log.push_back(entry);
    end
    at += 100_000;
    refmodel.previous_loss = 1'b0;
    record = make_record(REC_LOSS, first, 1, SRC_LINE_A, 0, first, 1'b0, at);
    refmodel.record(record);
    check(refmodel.errors == errors_before + 1, "record check refuses the LOSS");
    check(refmodel.answered_losses == answered_before + 1,
          "LOSS with server 1 never asked counts as answered");
  end

  // Drop the hand-made requests, which the request capture does not hold
  while (farm.log.size() > logged) void'(farm.log.pop_back());
  refmodel.errors = 0;
  refmodel.error_text.delete();
  refmodel.stop_on_error = 1'b1;
endtask

// Requests that ask again for part of an earlier request's range, and those of them that moved
// to another server
function automatic void count_resent(output int resent, output int moved);
  resent = 0;
  moved = 0;
  foreach (farm.log[i]) begin
    int previous = -1;
    if (!farm.log[i].valid || i < refmodel.log_start) continue;
    for (int j = i - 1; j >= refmodel.log_start && previous < 0; j--)
    if (farm.log[j].valid && farm.log[j].session == farm.log[i].session
          && farm.log[j].first < farm.log[i].first + u64_t'(farm.log[i].count)
          && farm.log[i].first < farm.log[j].first + u64_t'(farm.log[j].count))
      previous = j;
    if (previous < 0) continue;
    resent++;
    if (farm.log[previous].server != farm.log[i].server) moved++;
  end
endfunction

function automatic int requests_covering(u64_t seq);
  int count = 0;
  foreach (farm.log[i])
  if (farm.log[i].valid && farm.log[i].first <= seq
        && seq < farm.log[i].first + u64_t'(farm.log[i].count))
    count++;
  return count;
endfunction

// RETRIES and TIMEOUTS against the request log. RETRIES counts a request sent after a timeout
// or a failover, which asks again for part of an earlier request's range, so it lies between the
// requests that moved to another server and those that ask again.
task check_retries(int timeouts_at_least);
  logic [31:0] retries, timeouts, requests;
  int resent, moved;
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_RETRIES), retries);
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_TIMEOUTS), timeouts);
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_REQUESTS), requests);
  count_resent(resent, moved);
  $display("[%0d] %0d requests, %0d ask again, %0d moved, TIMEOUTS %0d, RETRIES %0d", cycle,
           farm.log.size(), resent, moved, timeouts, retries);
  check(requests == farm.log.size(), $sformatf("REQUESTS reads %0d", requests));
  check(timeouts >= timeouts_at_least, $sformatf(
        "TIMEOUTS reads %0d, at least %0d", timeouts, timeouts_at_least));
  check(retries >= moved && retries <= resent, $sformatf(
        "RETRIES reads %0d, within %0d to %0d", retries, moved, resent));
endtask

// Late join of 64-byte messages, asked for six at a time at the reset pace, with sequence 1
// withheld by both servers until it has been asked for twice. The request at N then times out
// twice while fresh parts of the backlog keep going out, and hold never refuses an answer.
task test_retries_timeouts_at_next();
  int withheld_for = 2, backlog = 300;
  u64_t waited;
  void'($value$plusargs("withheld_for=%d", withheld_for));
  void'($value$plusargs("backlog=%d", backlog));
  start(4'b0011, 1_200);
  publisher.min_length = 64;
  publisher.max_length = 64;
  prepublish(backlog);
  farm.withheld[1] = 1'b1;
  join_session(1'b1, '0, 1, 4'b0011);
  fork
    feed(60, 4, 1_500);
  join_none
  wait_cycles(16);

  // Release sequence 1 for the next request
  waited = cycle;
  while (requests_covering(1) < withheld_for && cycle - waited < 300_000) wait_cycles(16);
  farm.withheld.delete(1);
  $display("[%0d] sequence 1 asked for %0d times, now answered", cycle, requests_covering(1));
  wait_feeds();
  expect_complete(600_000);
  check(refmodel.losses == 0, "no LOSS");
  check_retries(withheld_for);
endtask

// Late join of 512-byte messages, which take 8 hold cells each, with the first answer of server
// 0 lost, as in refusal_inside_flight. Hold refuses answers above N while the request at N times
// out, and the fresh parts of the backlog that follow must not count as retries.
task test_retries_fresh_parts();
  start(4'b0011, 3_000);
  publisher.min_length = 512;
  publisher.max_length = 512;
  write(REG_PACE_RATE, 200);
  write(REG_PACE_BURST, 64);
  write(REG_PACE_OUTSTANDING, 8);
  farm.servers[0].skip_next = 1;
  prepublish(1_024);
  join_session(1'b1, '0, 1, 4'b0011);
  feed(150, 1, 600);
  expect_complete(2_000_000);
  check(refmodel.losses == 0, "no LOSS");
  check_retries(1);
endtask

// Late join of 512-byte messages, all asked for in one request, whose first answer datagram is
// lost. Hold fills with the answers above N and refuses the rest, and nothing else covers N.
// The request covers N, so its deadline runs from its last fill whatever hold refuses, and the
// part at N must go again within REQUEST_TIMEOUT, one BACKOFF and a tick of that fill.
task test_next_deadline_hold_full();
  int asked[$];
  u64_t last_fill = 0, bound;
  logic [31:0] refusals;
  start(4'b0011, 3_000);
  publisher.min_length = 512;
  publisher.max_length = 512;
  write(REG_PACE_RATE, 512);
  write(REG_PACE_BURST, 512);
  farm.servers[0].skip_next = 1;
  prepublish(400);
  join_session(1'b1, '0, 1, 4'b0011);
  fork
    feed(100, 1, 600);
  join_none
  wait_cycles(16);

  // First and second request for sequence 1
  while (requests_covering(1) < 2 && cycle < 400_000) wait_cycles(16);
  foreach (farm.log[i])
  if (farm.log[i].valid && farm.log[i].first <= 1 && 1 < farm.log[i].first + farm.log[i].count)
    asked.push_back(i);
  check(asked.size() >= 2, $sformatf("sequence 1 asked for again (%0d requests)", asked.size()));
  if (asked.size() >= 2) begin
    gfh_request_t first = farm.log[asked[0]], again = farm.log[asked[1]];
    foreach (refmodel.frames[f]) begin
      gfh_frame frame = refmodel.frames[f];
      if (frame.source != SRC_REPLAY || !frame.good() || !frame.ended() || frame.dgram == null
          || frame.dgram.messages.size() == 0 || frame.first_cycle < first.cycle
          || frame.last_cycle > again.cycle)
        continue;
      if (frame.wire_seq < first.first + u64_t'(first.count)
          && first.first < frame.wire_seq + u64_t'(frame.dgram.messages.size())
          && frame.last_cycle > last_fill)
        last_fill = frame.last_cycle;
    end
    bound = (last_fill > first.cycle ? last_fill : first.cycle) + u64_t'(timeout_cycles)
        + 1_500 + 600 + 1_000;
    counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_REPLAY_REFUSALS), refusals);
    $display("[%0d] %0d+%0d at %0d, last fill at %0d, REPLAY_REFUSALS %0d, then %0d+%0d at %0d",
             cycle, first.first, first.count, first.cycle, last_fill, refusals, again.first,
             again.count, again.cycle);
    check(refusals != 0, $sformatf("hold refused answers (REPLAY_REFUSALS %0d)", refusals));
    check(again.cycle <= bound, $sformatf(
          "sequence 1 asked for again at %0d, by %0d", again.cycle, bound));
  end
  wait_feeds();
  expect_complete(2_000_000);
  check(refmodel.losses == 0, "no LOSS");
endtask

// The random test with every fault but the output stalls. On seed 30 server 0 never answers and
// server 1 answers, and once the first requests have timed out the backlog is asked for one
// message at a time at N. Each sequence goes to server 1 after its last attempt on server 0, but
// from sequence 20 every request goes to server 0, about 6,000 cycles after the one before, and
// the output stops there.
task test_random_all_output_ready();
  reduced_knobs_t knobs = random_knobs();
  int both_lost;
  knobs.output_stalls = 1'b0;
  reduced_random(knobs, 1'b1, both_lost);
  expect_complete(1_200_000);
  check_random_counters(new_counter_model().tcp_replay);
  check(refmodel.answered_losses == 0, "no LOSS of a range that a reliable server answered");
endtask

// The case of build T seed 34 of random_all_answer_at_next, made by hand. Line A carries a datagram of 6 to 8 messages ahead of
// the 12-message datagram below it, so its first message is held as AHEAD with its line behind it
// and line A's copy of the lower datagram waits in its buffer. Line B carries the lower datagram
// later, first with a bad UDP checksum and then whole. The output is held off, so line B's failed
// frame is stored in hold and its retract stalls the live stream while line B's second frame
// arrives. That frame resolves with messages still in its line buffer, and by then line A shows
// its earlier copy behind a full claim queue. The rest of line B's frame must still reach hold
// in every round, and the datagram's last message must leave hold from line B without the
// speculative flag once the output is let go.
task test_run_rest_after_resolve();
  start();
  write(REG_SKEW_WINDOW, 3_000);
  line_a.duty_percent = 100;
  line_b.duty_percent = 100;
  go_live();
  for (int round = 0; round < 9; round++) begin
    gfh_datagram lower, upper;
    int lower_lengths[$], upper_lengths[$];
    int delay = 200 + 50 * (round / 3);
    int first_record, last_lower = -1;
    u64_t target;
    wait_lines_idle();
    wait_cycles(400);
    first_record = records.size();

    // Fill the output while it is held off
    out.hold_off = 1'b1;
    for (int filler = 0; filler < 2; filler++)
      send_both(publisher.datagram_of('{240, 240, 240, 240}), cycle);
    wait_lines_idle();

    // Line A carries the upper datagram first, line B the lower one twice
    repeat (12) lower_lengths.push_back(40);
    repeat (6 + round % 3) upper_lengths.push_back(40);
    lower = publisher.datagram_of(lower_lengths);
    upper = publisher.datagram_of(upper_lengths);
    send_line(SRC_LINE_A, model_a.frame(upper, cycle));
    send_line(SRC_LINE_A, model_a.frame(lower, cycle));
    wait_cycles(delay);
    send_line(SRC_LINE_B, model_b.frame(lower, cycle, 0, 1));
    send_line(SRC_LINE_B, model_b.frame(lower, cycle));
    send_line(SRC_LINE_B, model_b.frame(upper, cycle));
    wait_lines_idle();
    wait_cycles(1_000);
    out.hold_off = 1'b0;

    // Every message of the round must leave
    target = publisher.current.next_seq;
    wait_next(target, 20_000);
    $display("[%0d] round %0d, %0d then %0d messages, line B %0d cycles later: output at %0d of %0d",
             cycle, round, upper_lengths.size(), lower_lengths.size(), delay, refmodel.next_seq,
             target);
    check(refmodel.next_seq >= target, $sformatf("round %0d reaches sequence %0d", round, target));
    if (refmodel.next_seq < target) break;

    // Line B's frame committed while its messages waited in hold, so its last one leaves
    // from hold without the speculative flag
    for (int i = first_record; i < records.size(); i++)
      if (records[i].user.kind == REC_MESSAGE && records[i].user.seq == lower.seq + 11)
        last_lower = i;
    check(last_lower >= 0, $sformatf("round %0d: %0d delivered", round, lower.seq + 11));
    if (last_lower >= 0) begin
      out_user_t last = records[last_lower].user;
      $display("[%0d] round %0d: %s", cycle, round, records[last_lower].describe());
      check(last.source == SRC_LINE_B && last.flags.stored && !last.flags.speculative,
            $sformatf("round %0d: line B's %0d leaves hold committed", round, last.seq));
    end
  end
  feed(5, 4, 200);
  expect_complete(200_000);
  check(refmodel.losses == 0, "no LOSS");
endtask

// A late join of 40 messages with server 0 silent, server 1 answering, ATTEMPTS 3 and every
// request entry holding a range of the backlog, as in random_all on seed 35. PACE_BURST is 4 for
// the first eight requests, 2 for their retries and 1 after, so the second timeout of 1+2 leaves
// a next level 1 to 2 over N beside the retry work 3 to 4, and the level is sent as 1+1. The third
// timeout of 1+1 fails over, but with no free entry the part joins the level, whose rest 2 has
// timed out only twice on server 0. The part at N keeps its own count, so sequence 1 is asked of
// server 0 exactly ATTEMPTS times and then of server 1, and every message comes out with no LOSS.
task test_silent_server_part_at_next();
  localparam int unsigned Attempts = 3;
  int asked_dead = 0, asked_live = 0;
  start(4'b0011, 400);
  publisher.min_length = 64;
  publisher.max_length = 64;
  write(REG_TICK_CYCLES, 16);
  write(REG_PACE_RATE, 4);
  write(REG_PACE_BURST, 4);
  write(REG_PACE_OUTSTANDING, 8);
  write(REG_REQUEST_TIMEOUT, 4_000);
  write(REG_BACKOFF, 500);
  write(REG_ATTEMPTS, Attempts);
  prepublish(40);
  farm.servers[0].silent = 1'b1;
  join_session(1'b1, '0, 1, 4'b0011);
  fork
    feed(60, 1, 2_000);
  join_none

  // Cut the first retries to 2 and the later ones to 1
  wait_requests_logged(8, 40_000);
  write(REG_PACE_BURST, 2);
  $display("[%0d] %0d requests, PACE_BURST lowered to 2", cycle, farm.log.size());
  wait_requests_logged(16, 40_000);
  write(REG_PACE_BURST, 1);
  $display("[%0d] %0d requests, PACE_BURST lowered to 1", cycle, farm.log.size());
  wait_feeds();
  expect_complete(1_000_000);

  // Requests for sequence 1, on server 0 until the first on server 1
  foreach (farm.log[i]) begin
    if (!farm.log[i].valid || farm.log[i].first > 1 || farm.log[i].first + farm.log[i].count <= 1)
      continue;
    $display("[%0d] request %0d+%0d to server %0d", farm.log[i].cycle, farm.log[i].first,
             farm.log[i].count, farm.log[i].server);
    if (farm.log[i].server == 1) asked_live++;
    else if (asked_live == 0) asked_dead++;
  end
  $display("[%0d] %0d requests, sequence 1 asked of server 0 %0d times, then of server 1 %0d times",
           cycle, farm.log.size(), asked_dead, asked_live);
  check(farm.log.size() >= 16 && farm.log[0].count == 4 && farm.log[8].count == 2,
        "the first requests ask for 4 messages and their retries for 2");
  check(asked_dead == int'(Attempts) && asked_live != 0, $sformatf(
        "sequence 1 asked of server 0 %0d times and then of server 1 (%0d and %0d)", Attempts,
        asked_dead, asked_live));
  check(refmodel.losses == 0, "no LOSS");
endtask
