// Leave and line skew tests of both builds

localparam logic [11:0] RegLineSkew = 12'h098;

// Publish live datagrams of a few messages at random intervals until told to stop
task feed_random(int datagrams, int most_messages, int least_interval, int most_interval);
  feeders++;
  for (int i = 0; i < datagrams && !stop_feed; i++) begin
    send_both(publisher.datagram(rng.range(1, most_messages)), cycle);
    wait_cycles(rng.range(least_interval, most_interval));
  end
  feeders--;
endtask

// Replay answer of the current session, not yet all delivered, whose last beat has just been taken
function automatic gfh_frame answer_ending(ref gfh_frame pending[$], ref int scanned, u64_t least);
  gfh_frame found = null;
  gfh_frame kept[$];
  for (; scanned < refmodel.frames.size(); scanned++)
  if (refmodel.frames[scanned].source == SRC_REPLAY) pending.push_back(refmodel.frames[scanned]);
  foreach (pending[i]) begin
    gfh_frame frame = pending[i];
    if (!frame.ended() && !frame.cut_by_reset) begin
      kept.push_back(frame);
      continue;
    end
    if (found == null && frame.ended() && frame.last_cycle + 2 >= cycle && frame.good()
        && frame.dgram != null && frame.dgram.kind == DG_DATA
        && frame.dgram.session == publisher.current.id && refmodel.next_seq >= least
        && frame.wire_seq + u64_t'(frame.dgram.messages.size()) > refmodel.next_seq)
      found = frame;
  end
  pending = kept;
  return found;
endfunction

// A late join of 32 to 200-byte messages with live traffic on both lines and the output ready on
// 70 percent of cycles. Each round writes LEAVE 0 to 39 cycles after a replay answer at or above
// the output ends, so the copies of that answer reach classification about when the gap table is
// discarded. Each round must end in IDLE with no record after it, and a last join must deliver
// every message.
task test_leave_during_answers();
  localparam int Rounds = 14;
  gfh_frame pending[$];
  int scanned = 0;
  int caught = 0;
  bit reached;
  start();
  publisher.min_length = 32;
  publisher.max_length = 200;
  out.ready_percent = 70;
  prepublish(rng.range(3_000, 5_000));
  scanned = refmodel.frames.size();
  for (int round = 0; round < Rounds; round++) begin
    gfh_frame answer = null;
    u64_t join_cycle, leave_cycle, least;
    int unsigned sessions_before, ticket, idle_records;
    sessions_before = refmodel.sessions;
    least = u64_t'(rng.range(60, 300));
    join_session(1'b1, '0, 1, 4'b0011);
    join_cycle = cycle;
    fork
      feed_random(2_000, 4, 150, 400);
    join_none

    // Wait for an answer at or above N that ends now
    while (answer == null && cycle - join_cycle < 300_000) begin
      @(posedge clk);
      if (refmodel.sessions > sessions_before) answer = answer_ending(pending, scanned, least);
    end
    check(answer != null, $sformatf("round %0d: a replay answer at or above the output ended", round));

    // Leave a few cycles after it ends, a different delay in each round, so that some leave
    // meets a copy between its release and its classification
    wait_cycles(u64_t'(round * 3));
    ticket = csr.push(1'b1, REG_CMD, 32'h2, 4'hf);
    while (csr.completed_count <= ticket) wait_cycles(1);
    leave_cycle  = cycle;
    cancel_cycle = cycle;
    refmodel.leave();
    caught++;
    $display("[%0d] round %0d: LEAVE answered, answer %0d+%0d ended at %0d, output at %0d", cycle,
             round, answer.wire_seq, answer.dgram.messages.size(), answer.last_cycle,
             refmodel.next_seq);
    stop_feeds();
    wait_state(STATE_IDLE, 400_000, reached);
    check(reached, $sformatf("round %0d: LEAVE returns to IDLE", round));
    refmodel.left();
    wait_lines_idle();
    idle_records = records.size();
    wait_cycles(3_000);
    check(records.size() == idle_records, $sformatf("round %0d: no record after IDLE", round));
    check(dram.read_q.size() == 0 && dram.writes_outstanding == 0, $sformatf(
          "round %0d: DRAM idle after the leave", round));
    pending.delete();
    scanned = refmodel.frames.size();
  end

  // Join again and catch up at a faster pace
  write(REG_PACE_RATE, 60);
  out.ready_percent = 100;
  join_session(1'b1, '0, 1, 4'b0011);
  feed_random(200, 4, 150, 400);
  expect_complete(1_500_000);
  check(caught == Rounds, $sformatf("every round left as an answer ended (%0d of %0d)", caught,
                                    Rounds));
endtask

// Skew of a datagram's first message between its two line copies, line A less line B
function automatic longint first_message_skew(gfh_frame frame_a, gfh_frame frame_b);
  int beat = frame_a.stamp_beat(0);
  if (beat >= frame_a.beat_cycles.size() || beat >= frame_b.beat_cycles.size()) return 'h7fff_ffff;
  return longint'(frame_a.beat_cycles[beat]) - longint'(frame_b.beat_cycles[beat]);
endfunction

// Both lines carry every datagram of 1 to 4 messages of 8 to 200 bytes, one every 150 to 300
// cycles, with identical framing, full-rate beats and no loss. Line A runs behind line B by a
// skew that changes between phases, 1 cycle for the first 12,000 cycles and then random values
// of either sign up to 60 cycles for about 4,000 cycles each. At the end of each phase LINE_SKEW must give the
// skew of that phase, which is the same for every datagram in it, with LATE_B set where line B
// was later or the copies came together.
task test_line_skew_phases_random();
  localparam int Phases = 12;
  int   skews            [$];
  int   wrong = 0;
  logic [31:0] value;
  start();
  line_a.duty_percent = 100;
  line_b.duty_percent = 100;
  publisher.min_length = 8;
  publisher.max_length = 200;
  go_live();
  wait_lines_idle();
  skews.push_back(1);
  for (int phase = 1; phase < Phases; phase++) begin
    int size = rng.range(0, 4) == 0 ? rng.range(0, 3) : rng.range(2, 60);
    skews.push_back(rng.chance_per_mille(500) ? -size : size);
  end

  foreach (skews[phase]) begin
    gfh_frame frames_a[$], frames_b[$];
    longint measured = 'h7fff_ffff;
    bit uneven = 1'b0;
    u64_t phase_start = cycle;
    int expected_cycles;
    bit expected_late_b;
    model_a.skew = skews[phase] > 0 ? skews[phase] : 0;
    model_b.skew = skews[phase] < 0 ? -skews[phase] : 0;
    while (cycle - phase_start < (phase == 0 ? 12_000 : 4_000)) begin
      gfh_datagram dgram = publisher.datagram(rng.range(1, 4));
      gfh_frame sent[$];
      model_a.send(dgram, cycle, sent);
      foreach (sent[i]) begin
        line_a.schedule(sent[i]);
        frames_a.push_back(sent[i]);
      end
      sent.delete();
      model_b.send(dgram, cycle, sent);
      foreach (sent[i]) begin
        line_b.schedule(sent[i]);
        frames_b.push_back(sent[i]);
      end
      wait_cycles(rng.range(150, 300));
    end
    wait_lines_idle();
    wait_cycles(100);

    // Skew of the phase from the beats of both copies
    foreach (frames_a[i]) begin
      longint skew = first_message_skew(frames_a[i], frames_b[i]);
      if (i == 0) measured = skew;
      else if (skew != measured) uneven = 1'b1;
    end
    check(!uneven && measured == longint'(skews[phase]), $sformatf(
          "phase %0d: every datagram with line A %0d cycles behind (first %0d)", phase,
          skews[phase], measured));
    expected_cycles = measured < 0 ? int'(-measured) : int'(measured);
    expected_late_b = measured <= 0;

    read(RegLineSkew, value);
    $display("[%0d] phase %0d: %0d datagrams with line A %0d cycles behind, LINE_SKEW %h", cycle,
             phase, frames_a.size(), measured, value);
    if (!(value[31] && int'(value[15:0]) == expected_cycles && value[16] == expected_late_b)) begin
      wrong++;
      $display("[%0d] phase %0d: LINE_SKEW reads %0d cycles, LATE_B %0d, VALID %0d, expected %0d cycles, LATE_B %0d",
               cycle, phase, value[15:0], value[16], value[31], expected_cycles, expected_late_b);
    end
  end
  model_a.skew = 0;
  model_b.skew = 0;
  check(wrong == 0, $sformatf("LINE_SKEW gives the skew of every phase (%0d of %0d wrong)", wrong,
                              skews.size()));
  expect_complete(100_000);
  check(refmodel.losses == 0, "no LOSS");
  check(farm.log.size() == 0, "no request");
endtask

// Latest request of the current session sent up to a cycle whose range holds a sequence
function automatic u64_t last_request_for(u64_t seq, u64_t up_to);
  for (int i = farm.log.size() - 1; i >= 0; i--)
  if (farm.log[i].valid && farm.log[i].session == publisher.current.id
        && farm.log[i].cycle <= up_to && farm.log[i].first <= seq
        && seq < farm.log[i].first + farm.log[i].count)
    return farm.log[i].cycle;
  return 0;
endfunction

// While the output waits at a sequence, a request covering it must go out at least every bound
// cycles. The wait counts from the record before it or from the last request for it.
bit   watch_next_requests;
u64_t longest_wait;
u64_t longest_wait_seq;

task watch_requests_at_next(u64_t bound);
  u64_t waiting_seq = 0, waiting_since = 0;
  while (watch_next_requests) begin
    u64_t from, now_seq = refmodel.next_seq;
    wait_cycles(256);
    if (refmodel.phase != PHASE_ACTIVE || publisher.current == null
        || now_seq >= publisher.current.next_seq)
      continue;
    if (now_seq != waiting_seq) begin
      waiting_seq   = now_seq;
      waiting_since = records.size() != 0 ? records[$].valid_cycles[0] : cycle;
    end
    from = last_request_for(waiting_seq, cycle);
    if (from < waiting_since) from = waiting_since;
    if (cycle - from > longest_wait) begin
      longest_wait = cycle - from;
      longest_wait_seq = waiting_seq;
    end
    if (cycle - from > bound) begin
      $display("[%0d] output waits at %0d since %0d, last request for it at %0d", cycle,
               waiting_seq, waiting_since, last_request_for(waiting_seq, cycle));
      check(1'b0, $sformatf("a request for the sequence at the output within %0d cycles (%0d waits %0d)",
                            bound, waiting_seq, cycle - from));
    end
  end
endtask

// A late join behind 600 to 1,400-byte messages with the next level of an entry over N. The live
// feed carries 64-byte messages, so the requests sent before the first answer are sized by one
// cell and their answers overfill hold. Two servers
// answer every request 500 to 1,500 cycles after it with each answer datagram delayed by up to
// 3,000 cycles more, so requests time out with parts unfilled while all eight entries hold retry
// work above N. Whatever the entries hold, the output must never wait at a sequence for longer
// than two requests in flight, the longest backoff, GAP_WAIT + 1,024 and a tick without a
// request for it, and every message must come out with no LOSS.
task test_next_level_own_retry();
  localparam int unsigned RoundTrip = 500;
  localparam int unsigned Jitter = 1_000;
  localparam int unsigned Spread = 3_000;
  localparam int unsigned Timeout = 20_000;
  localparam int unsigned Backoff = 1_000;
  localparam int unsigned Attempts = 3;
  localparam int unsigned GapWait = 1_200;
  localparam u64_t Bound = 2 * (Timeout + RoundTrip + Jitter + Spread)
      + Backoff * (1 << (Attempts - 1)) + GapWait + 1_024 + 600;
  logic [31:0] timeouts;
  start(4'b0011, RoundTrip);
  publisher.min_length = 600;
  publisher.max_length = 1_400;
  write(REG_PACE_BURST, 200);
  write(REG_PACE_RATE, 50);
  write(REG_REQUEST_TIMEOUT, Timeout);
  write(REG_BACKOFF, Backoff);
  write(REG_ATTEMPTS, Attempts);
  write(REG_PACE_OUTSTANDING, 8);
  write(REG_GAP_WAIT, GapWait);
  foreach (farm.servers[i]) begin
    farm.servers[i].jitter = Jitter;
    farm.servers[i].spread = Spread;
  end
  prepublish(rng.range(260, 340));
  publisher.min_length = 64;
  publisher.max_length = 64;
  join_session(1'b1, '0, 1, 4'b0011);
  $display("[%0d] joined, request bound at N %0d cycles", cycle, Bound);
  watch_next_requests = 1'b1;
  longest_wait = 0;
  longest_wait_seq = 0;
  fork
    watch_requests_at_next(Bound);
  join_none
  feed_random(220, 1, 600, 1_200);
  expect_complete(1_000_000);
  watch_next_requests = 1'b0;
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_TIMEOUTS), timeouts);
  $display("[%0d] %0d requests, TIMEOUTS %0d, longest wait at the output without a request %0d cycles, at %0d",
           cycle, farm.log.size(), timeouts, longest_wait, longest_wait_seq);
  check(timeouts != 0, $sformatf("requests timed out (TIMEOUTS %0d)", timeouts));
  check(refmodel.losses == 0, "no LOSS");
endtask

// The case of next_level_own_retry, 64-byte live messages included, with each server's answer
// shuffled and spread, so the answers above N split the catch-up gap until the gap table is full and later answers inside an entry
// are dropped as splits. Such drops are the block's own and use up no server: with server 0
// answering every request, no range may fail over, and every message must come out with no LOSS.
task test_full_table_shuffled_answers();
  logic [31:0] status, failovers, splits, merges, timeouts;
  start(4'b0011, 500);
  publisher.min_length = 500;
  publisher.max_length = 1_300;
  write(REG_PACE_BURST, 200);
  write(REG_PACE_RATE, 50);
  write(REG_REQUEST_TIMEOUT, 20_000);
  write(REG_BACKOFF, 1_000);
  write(REG_ATTEMPTS, 3);
  write(REG_PACE_OUTSTANDING, 8);
  write(REG_GAP_WAIT, 1_200);
  foreach (farm.servers[i]) begin
    farm.servers[i].jitter  = 1_000;
    farm.servers[i].spread  = 3_000;
    farm.servers[i].shuffle = 1'b1;
  end
  prepublish(rng.range(280, 360));
  publisher.min_length = 64;
  publisher.max_length = 64;
  join_session(1'b1, '0, 1, 4'b0011);
  feed_random(220, 1, 600, 1_200);
  expect_complete(1_000_000);
  read(REG_IRQ_STATUS, status);
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_FAILOVERS), failovers);
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_GAP_SPLITS_REFUSED), splits);
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_GAP_MERGES), merges);
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_TIMEOUTS), timeouts);
  $display(
      "[%0d] %0d requests, %0d to server 1, GAP_SPLITS_REFUSED %0d, GAP_MERGES %0d, TIMEOUTS %0d, FAILOVERS %0d",
      cycle, farm.log.size(), requests_to(1), splits, merges, timeouts, failovers);
  check(splits != 0, $sformatf("the full gap table refused splits (GAP_SPLITS_REFUSED %0d)", splits));
  check(refmodel.losses == 0, "no LOSS");
  check(!status[IRQ_FAILOVER] && failovers == 0, $sformatf(
        "no FAILOVER (IRQ_STATUS.FAILOVER %0d, FAILOVERS %0d)", status[IRQ_FAILOVER], failovers));
  check(requests_to(1) == 0, $sformatf("no request to server 1 (%0d)", requests_to(1)));
endtask

// The catch-up case of the performance targets with 464-byte messages: a backlog of 10,000, live
// at 2 messages per us, pace at 6 per us and a 20 us round trip, with each answer sent whole, in
// shuffled order or in order. With every request answered the block must reach cut-through
// within 1.1 x backlog / (pace - live) + one round trip, whatever the order within each answer.
task test_answers_pace(bit shuffled);
  localparam int unsigned RoundTrip = 12_000;
  localparam int unsigned Tick = 600;
  localparam int unsigned Rate = 6;
  localparam int unsigned LiveInterval = 300;
  localparam int unsigned Backlog = 10_000;
  u64_t bound, join_accepted, figure;
  gfh_record cut;
  logic [31:0] refusals, timeouts;
  bit reached;
  bound = u64_t'(1.1 * real'(Backlog) / (real'(Rate) / real'(Tick) - 1.0 / real'(LiveInterval)))
      + u64_t'(RoundTrip);
  start(4'b0011, RoundTrip);
  publisher.min_length = 464;
  publisher.max_length = 464;
  write(REG_TICK_CYCLES, Tick);
  write(REG_PACE_RATE, Rate);
  write(REG_PACE_BURST, 512);
  write(REG_PACE_OUTSTANDING, 8);
  write(REG_REQUEST_TIMEOUT, 10 * RoundTrip);
  foreach (farm.servers[i]) farm.servers[i].shuffle = shuffled;
  prepublish(Backlog);
  join_session(1'b1, '0, 1, 4'b0011);
  join_accepted = last_command_accepted();
  $display("[%0d] joined with %0d messages of backlog, answers %s, catch-up bound %0d cycles",
           cycle, Backlog, shuffled ? "shuffled" : "in order", bound);
  fork
    feed(100_000, 1, LiveInterval);
  join_none
  wait_state(STATE_LIVE, bound + 20_000, reached);
  stop_feeds();
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_REPLAY_REFUSALS), refusals);
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_TIMEOUTS), timeouts);
  cut = first_cut_through(join_accepted);
  figure = cut != null ? cut.valid_cycles[0] - join_accepted : cycle - join_accepted;
  $display("[%0d] %s after %0d cycles, output at %0d, %0d requests, REPLAY_REFUSALS %0d, TIMEOUTS %0d",
           cycle, cut != null ? "cut through" : "still catching up", figure, refmodel.next_seq,
           farm.log.size(), refusals, timeouts);
  check(reached && cut != null && figure <= bound, $sformatf(
        "cut-through within %0d cycles of the JOIN (%0d, %s)", bound, figure,
        cut != null ? "reached" : "not reached"));
  expect_complete(400_000);
  check(refmodel.losses == 0, "no LOSS");
endtask
