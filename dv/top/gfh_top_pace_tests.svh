// Catch-up pace tests of both builds

bit pace_watch = 1'b0;

// Publish live datagrams of a random size at random intervals until told to stop
task feed_sized(int least_messages, int most_messages, int least_interval, int most_interval);
  feeders++;
  while (!stop_feed) begin
    send_both(publisher.datagram(rng.range(least_messages, most_messages)), cycle);
    wait_cycles(rng.range(least_interval, most_interval));
  end
  feeders--;
endtask

// Show the output and the requests every 100,000 cycles while the catch-up runs
task watch_pace();
  u64_t report_at = cycle + 100_000;
  while (pace_watch) begin
    wait_cycles(64);
    if (cycle < report_at) continue;
    report_at += 100_000;
    if (farm.log.size() == 0)
      $display("[%0d] output at %0d of %0d, no request yet", cycle, refmodel.next_seq,
               publisher.current.next_seq);
    else
      $display("[%0d] output at %0d of %0d, %0d requests, the last %0d+%0d at %0d", cycle,
               refmodel.next_seq, publisher.current.next_seq, farm.log.size(), farm.log[$].first,
               farm.log[$].count, farm.log[$].cycle);
  end
endtask

// Print the first requests of the catch-up
function automatic void show_requests(int count);
  for (int i = 0; i < count && i < farm.log.size(); i++)
    $display("request %0d: %0d+%0d to server %0d at %0d", i, farm.log[i].first, farm.log[i].count,
             farm.log[i].server, farm.log[i].cycle);
endfunction

// The catch-up case of the performance targets with 482-byte messages, so three fill an answer
// datagram of 1,472 bytes and the answers take about 23 Gb/s of the replay link. The servers
// answer each request whole and in order, and line B runs 40 cycles behind. Cut-through must
// come within 1.1 x backlog / (pace - live) + one round trip of the JOIN.
task test_ordered_answers_large();
  localparam int unsigned RoundTrip = 12_000;
  localparam int unsigned Tick = 600;
  localparam int unsigned Rate = 6;
  localparam int unsigned LiveInterval = 300;
  localparam int unsigned Backlog = 10_000;
  localparam int unsigned Length = 482;
  u64_t bound, join_accepted, figure;
  gfh_record cut;
  logic [31:0] refusals, timeouts;
  bit reached;

  // 1.1 x 10,000 / (6/600 - 1/300) + 12,000 = 1,662,000 cycles
  bound = u64_t'(1.1 * real'(Backlog) / (real'(Rate) / real'(Tick) - 1.0 / real'(LiveInterval)))
      + u64_t'(RoundTrip);
  start(4'b0011, RoundTrip);
  model_b.skew = 40;
  publisher.min_length = Length;
  publisher.max_length = Length;
  write(REG_TICK_CYCLES, Tick);
  write(REG_PACE_RATE, Rate);
  write(REG_PACE_BURST, 512);
  write(REG_PACE_OUTSTANDING, 8);
  write(REG_REQUEST_TIMEOUT, 10 * RoundTrip);
  prepublish(Backlog);
  join_session(1'b1, '0, 1, 4'b0011);
  join_accepted = last_command_accepted();
  max_cycles = join_accepted + bound + 500_000;
  $display("[%0d] joined with %0d messages of %0d bytes in backlog, catch-up bound %0d cycles",
           cycle, Backlog, Length, bound);

  // Live feed until the switch
  pace_watch = 1'b1;
  fork
    feed(100_000, 1, LiveInterval);
    watch_pace();
  join_none
  wait_state(STATE_LIVE, bound + 20_000, reached);
  pace_watch = 1'b0;
  stop_feeds();
  show_requests(24);

  // Catch-up figure from the ports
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
  check_catchup(join_accepted);
  expect_complete(400_000);
  check(refmodel.losses == 0, "no LOSS");
endtask

// Fail three DRAM write responses from 10,000 cycles after the JOIN, three reads from 22,000
// and then 1 percent of the bursts accepted over 12,000 cycles. Returns the cycle of the last
// error response.
task dram_error_phases(u64_t join_accepted, output u64_t last_error);
  int unsigned writes, reads, given = 0;
  last_error = 0;
  fork
    begin
      while (cycle < join_accepted + 10_000) wait_cycles(1);
      dram.fail_next_writes(3);
      $display("[%0d] the next three DRAM write responses fail", cycle);
      while (cycle < join_accepted + 22_000) wait_cycles(1);
      dram.fail_next_reads(3);
      $display("[%0d] the next three DRAM read responses fail", cycle);

      // One percent of the bursts after them
      writes = dram.writes_accepted;
      reads  = dram.reads_accepted;
      while (cycle < join_accepted + 34_000) begin
        wait_cycles(1);
        for (; writes < dram.writes_accepted; writes++)
        if (rng.chance_per_mille(10)) dram.fail_next_writes(dram.fail_writes + 1);
        for (; reads < dram.reads_accepted; reads++)
        if (rng.chance_per_mille(10)) dram.fail_next_reads(dram.fail_reads + 1);
      end
      $display("[%0d] DRAM errors stop, %0d write and %0d read errors given", cycle,
               dram.write_errors_sent, dram.read_errors_sent);
    end
  join_none

  // Cycle of each error response until the armed ones are used up
  while (cycle < join_accepted + 34_000 || dram.fail_writes != 0 || dram.fail_reads != 0
         || dram.write_errors_sent + dram.read_errors_sent != given) begin
    if (dram.write_errors_sent + dram.read_errors_sent != given) begin
      given = dram.write_errors_sent + dram.read_errors_sent;
      last_error = cycle;
    end
    wait_cycles(1);
    if (cycle > join_accepted + 200_000) break;
  end
endtask

// A late join behind 500 messages of 32 to 200 bytes, while live datagrams of 2 to 6 messages
// every 150 to 300 cycles fill hold and then the spill ring. The servers answer every request
// in order 20,000 cycles after it, and the DRAM fails responses as dram_error_phases gives. An
// answer in order leaves straight from N, so a hold full of live messages must not keep the
// requests to one message a round trip. The block must return to LIVE and deliver every message
// within the catch-up formula for its numbers, with a round trip more for every PACE_OUTSTANDING
// DRAM errors, since each error lists a gap that is requested at once, and in build T one more
// for the login at the join.
task test_catchup_hold_full();
  localparam int unsigned RoundTrip = 20_000;
  localparam int unsigned Tick = 600;
  localparam int unsigned Rate = 60;
  localparam int unsigned Backlog = 500;
  localparam int unsigned Outstanding = 8;
  u64_t bound, join_accepted, figure, last_error, deadline;
  int unsigned given, rounds;
  gfh_record cut;
  logic [31:0] refusals, timeouts, errors;
  bit reached;

  // 1.1 x 500 / (60/600 - 4/225) + 20,000 = 26,689 cycles before the DRAM errors
  bound = u64_t'(1.1 * real'(Backlog) / (real'(Rate) / real'(Tick) - 4.0 / 225.0))
      + u64_t'(RoundTrip);
  start(4'b0011, RoundTrip);
  publisher.min_length = 32;
  publisher.max_length = 200;
  write(REG_TICK_CYCLES, Tick);
  write(REG_PACE_RATE, Rate);
  write(REG_PACE_BURST, 512);
  write(REG_PACE_OUTSTANDING, Outstanding);
  prepublish(Backlog);
  join_session(1'b1, '0, 1, 4'b0011);
  join_accepted = last_command_accepted();
  max_cycles = join_accepted + bound + 1_000_000;
  $display("[%0d] joined with %0d messages in backlog, catch-up bound %0d cycles before the DRAM errors",
           cycle, Backlog, bound);

  // Live feed, DRAM errors and the switch
  pace_watch = 1'b1;
  fork
    feed_sized(2, 6, 150, 300);
    watch_pace();
  join_none
  dram_error_phases(join_accepted, last_error);
  given = dram.write_errors_sent + dram.read_errors_sent;
  rounds = (given + Outstanding - 1) / Outstanding + session_round_trips();
  bound += u64_t'(rounds) * u64_t'(RoundTrip);
  $display("[%0d] %0d DRAM error responses, the last at %0d, LIVE due by %0d cycles after the JOIN",
           cycle, given, last_error, bound);
  deadline = join_accepted + bound + 100_000;
  wait_state(STATE_LIVE, deadline > cycle ? deadline - cycle : 64, reached);
  pace_watch = 1'b0;
  stop_feeds();
  show_requests(24);

  // Switch after the errors
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_REPLAY_REFUSALS), refusals);
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_TIMEOUTS), timeouts);
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_DRAM_ERRORS), errors);
  cut = first_cut_through(join_accepted);
  figure = cut != null ? cut.valid_cycles[0] - join_accepted : cycle - join_accepted;
  $display("[%0d] %s after %0d cycles, output at %0d, %0d requests, REPLAY_REFUSALS %0d, TIMEOUTS %0d, DRAM_ERRORS %0d",
           cycle, cut != null ? "cut through" : "still catching up", figure, refmodel.next_seq,
           farm.log.size(), refusals, timeouts, errors);
  check(dram.write_errors_sent >= 3 && dram.read_errors_sent >= 3, $sformatf(
        "DRAM write and read errors given (%0d and %0d)", dram.write_errors_sent,
        dram.read_errors_sent));
  check(reached && cut != null && figure <= bound, $sformatf(
        "LIVE within %0d cycles of the JOIN (%0d, %s)", bound, figure,
        cut != null ? "reached" : "not reached"));
  expect_complete(400_000);
  check(refmodel.losses == 0, "no LOSS");
endtask
