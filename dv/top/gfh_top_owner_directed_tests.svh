// Directed ownership tests of both builds

// Wait for a request whose range starts at a sequence, logged after an index, or give up
task wait_request_from(u64_t first, int after, u64_t limit, output int found);
  u64_t start_cycle = cycle;
  found = -1;
  while (found < 0 && cycle - start_cycle < limit) begin
    wait_cycles(1);
    for (int i = after + 1; i < farm.log.size(); i++)
    if (farm.log[i].valid && farm.log[i].first == first) begin
      found = i;
      break;
    end
  end
  if (found >= 0)
    $display("[%0d] request %0d+%0d to server %0d", cycle, farm.log[found].first,
             farm.log[found].count, farm.log[found].server);
  else $display("[%0d] no request from %0d within %0d cycles", cycle, first, limit);
endtask

// Check that a logged request asks for a given range
function automatic void check_request(int index, u64_t first, int unsigned count, string name);
  check(index >= 0 && farm.log[index].first == first && farm.log[index].count == count,
        $sformatf("%s asks for %0d+%0d (%0d+%0d)", name, first, count,
                  index >= 0 ? farm.log[index].first : 0, index >= 0 ? farm.log[index].count : 0));
endfunction

// A part that times out with the count of its entry's next level, but does not touch it, must
// not join the level across a part that another entry owns. A late join of 12 short messages
// has sequence 1 withheld by every server, so N stays at 1 while its request fails over. Line A
// then loses every other live datagram and line B runs far behind, so the single gaps wait
// GAP_WAIT and fill the gap table before any request is sent. With the table full, an answer
// inside the catch-up gap is dropped as a split, so a request above N whose answer comes times
// out with no attempt. The catch-up gap is asked for as 1+1 and 2+11, and after the timeout of
// 2+11 its retry work is sent in parts of 2, 3 and 2 by PACE_BURST. The answer to 2+2 is dropped
// as splits, so 2 to 3 becomes a next level with the count of the retry work. The servers lose
// their answer to 4+3, which therefore counts an attempt and becomes a next level of its own in a
// free entry. The answer to 7+2 is dropped as splits again, so its timeout counts no attempt and its
// count equals the level 2 to 3. No two entries may hold overlapping ranges (OneOwner), no
// request may overlap one in flight, and every message but the withheld one must come out.
task test_next_level_two_owners();
  localparam int unsigned Timeout = 3_000;
  localparam int unsigned Backoff = 24_000;
  localparam int unsigned Backlog = 12;
  localparam int unsigned Fillers = 36;
  localparam int unsigned Lag = 100_000;
  int at_next, whole, first_part, second_part, third_part, overlaps;
  logic [31:0] merges, splits, timeouts;

  start(4'b0011, 600);
  publisher.min_length = 20;
  publisher.max_length = 40;
  write(REG_PACE_BURST, 0);
  write(REG_PACE_RATE, 64);
  write(REG_PACE_OUTSTANDING, 2);
  write(REG_REQUEST_TIMEOUT, Timeout);
  write(REG_BACKOFF, Backoff);
  write(REG_ATTEMPTS, 2);
  write(REG_GAP_WAIT, 2_000_000);
  write(REG_SKEW_WINDOW, 200);
  write(REG_LINE_DOWN_TIMEOUT, 1_000_000);
  prepublish(Backlog);
  farm.withheld[1] = 1'b1;
  join_session(1'b1, '0, 1, 4'b0011);
  feed_heartbeat();
  wait_lines_idle();
  $display("[%0d] joined behind %0d messages, sequence 1 withheld, no request yet", cycle,
           Backlog);

  // Fill the gap table with single gaps on line A, line B far behind
  model_b.skew = Lag;
  for (int i = 0; i < 2 * Fillers + 1; i++) begin
    gfh_datagram dgram = publisher.datagram(1);
    if (i % 2 == 1) begin
      gfh_frame frames[$];
      model_b.send(dgram, cycle, frames);
      foreach (frames[f]) line_b.schedule(frames[f]);
    end else send_both(dgram, cycle);
    wait_cycles(300);
  end
  wait_cycles(1_000);
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_GAP_MERGES), merges);
  $display("[%0d] %0d single gaps on line A, GAP_MERGES %0d", cycle, Fillers, merges);
  check(merges != 0, $sformatf("the gap table is full (GAP_MERGES %0d)", merges));

  // Ask for N alone, then for the rest of the catch-up gap
  write(REG_PACE_BURST, 1);
  wait_request_from(1, -1, 10_000, at_next);
  write(REG_PACE_BURST, 64);
  wait_request_from(2, at_next, 10_000, whole);
  write(REG_PACE_BURST, 2);
  check_request(at_next, 1, 1, "the first request");
  check_request(whole, 2, Backlog - 1, "the second request");

  // Retry work in parts of 2, 3 and 2, with the answer to the second part lost
  wait_request_from(2, whole, Timeout + 4 * Backoff, first_part);
  foreach (farm.servers[i]) farm.servers[i].drop_per_mille = 1_000;
  write(REG_PACE_BURST, 3);
  check_request(first_part, 2, 2, "the first retry part");
  wait_request_from(4, first_part, 4 * Timeout, second_part);
  foreach (farm.servers[i]) farm.servers[i].drop_per_mille = 0;
  write(REG_PACE_BURST, 2);
  check_request(second_part, 4, 3, "the second retry part, whose answer is lost");
  wait_request_from(7, second_part, 4 * Timeout, third_part);
  check_request(third_part, 7, 2, "the third retry part");

  // Let the third part time out, then let the block ask freely
  wait_cycles(2 * Timeout);
  write(REG_PACE_BURST, 64);
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_GAP_SPLITS_REFUSED), splits);
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_TIMEOUTS), timeouts);
  $display("[%0d] third part timed out, GAP_SPLITS_REFUSED %0d, TIMEOUTS %0d", cycle, splits,
           timeouts);
  check(splits != 0, $sformatf("answers were dropped as splits (GAP_SPLITS_REFUSED %0d)",
                               splits));
  expect_complete(1_000_000);
  foreach (farm.log[i])
  $display("[%0d] request %0d+%0d to server %0d", farm.log[i].cycle, farm.log[i].first,
           farm.log[i].count, farm.log[i].server);
  overlaps = overlaps_in_flight(Timeout);
  check(overlaps == 0, $sformatf("no request overlaps a request in flight (%0d do)", overlaps));
  check(refmodel.losses == 1, $sformatf("one LOSS, of the withheld sequence (%0d)",
                                        refmodel.losses));
endtask
