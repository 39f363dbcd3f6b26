// Request order tests of both builds

// Wait until the servers have logged a number of requests, or give up
task wait_requests_logged(int count, u64_t limit);
  u64_t start_cycle = cycle;
  while (farm.log.size() < count && cycle - start_cycle < limit) wait_cycles(1);
endtask

// Retry work that holds N goes before older retry work above N. A late join of 105 messages of
// 700 bytes is asked for with PACE_OUTSTANDING 2, in parts that hold cells keep below 35 once the
// first answer shows the message size. The answers to the first and third requests are lost, and
// from then on every answer loses its first datagram until N is asked for again. The fresh part
// that takes the slot freed by the timeout of the first request, while the retry of N waits out
// its BACKOFF, loses its first datagram too. The third request times out before the retry of N,
// so its range is older retry work above N when the retry of N times out with N still listed.
// With PACE_OUTSTANDING 1 and hold a few cells short of a message, each part of the older work
// above N finds a cell, is refused by hold and retires, which frees the slot again. The part at
// N needs no cells, so it must take the slot once the retry of N has waited out its backoff.
// That backoff is 1,886 cycles (twice BACKOFF, after the second timeout of the range), and a
// part above N takes about 1,400 cycles from its request to its refusal, so at most two go
// before the part at N. Every message must come out with no LOSS.
task test_next_part_first();
  u64_t stuck_from;
  int   above = 0;
  int   asked_again = 0;
  int   retry = -1;
  start(4'b0011, 1_200);
  publisher.min_length = 700;
  publisher.max_length = 700;
  write(REG_PACE_RATE, 35);
  write(REG_PACE_BURST, 35);
  write(REG_PACE_OUTSTANDING, 2);
  write(REG_REQUEST_TIMEOUT, 10_994);
  write(REG_BACKOFF, 943);
  write(REG_ATTEMPTS, 3);
  prepublish(105);
  farm.servers[0].drop_per_mille = 1_000;
  join_session(1'b1, '0, 1, 4'b0011);
  fork
    feed(60, 1, 600);
  join_none

  // Lose the answers to the first and third requests
  wait_requests_logged(1, 40_000);
  farm.servers[0].drop_per_mille = 0;
  wait_requests_logged(2, 40_000);
  farm.servers[0].drop_per_mille = 1_000;
  wait_requests_logged(3, 40_000);
  farm.servers[0].drop_per_mille = 0;

  // Lose the first datagram of each answer up to the retry of N
  farm.servers[0].lose_first = 1'b1;
  stuck_from = cycle;
  while (retry < 0 && cycle - stuck_from < 60_000) begin
    wait_cycles(1);
    for (int i = 1; i < farm.log.size(); i++) begin
      if (farm.log[i].valid && farm.log[i].first == 1) retry = i;
    end
  end
  farm.servers[0].lose_first = 1'b0;
  write(REG_PACE_OUTSTANDING, 1);
  foreach (farm.log[i])
    $display("[%0d] request %0d+%0d", farm.log[i].cycle, farm.log[i].first, farm.log[i].count);
  check(retry >= 3, $sformatf("N asked for again after the third request (request %0d)", retry));
  $display("[%0d] PACE_OUTSTANDING lowered to 1", cycle);

  // Count the requests above N ahead of the next one at N
  stuck_from = cycle;
  while (refmodel.next_seq <= 1 && cycle - stuck_from < 200_000) wait_cycles(64);
  for (int i = retry + 1; i < farm.log.size() && asked_again == 0; i++) begin
    if (!farm.log[i].valid) continue;
    if (farm.log[i].first <= 1) asked_again++;
    else above++;
  end
  $display("[%0d] output at %0d, %0d requests above N before N was asked again", cycle,
           refmodel.next_seq, above);
  check(asked_again != 0, "the part at N asked for again");
  check(above <= 2, $sformatf("at most two parts above N sent before the part at N (%0d)", above));
  wait_feeds();
  expect_complete(400_000);
  $display("[%0d] %0d requests", cycle, farm.log.size());
  check(refmodel.losses == 0, "no LOSS");
endtask

// A next level that holds N goes before the rest of its entry's retry work. A late join of 20
// messages is asked for as 1+20 with PACE_OUTSTANDING 1, and PACE_BURST is then lowered to 5.
// Server 0 loses the answers to 1+20 and to its retry 1+5, so the timeout of 1+5 leaves a next
// level 1 to 5 over N in its backoff of twice BACKOFF, while the same entry holds the retry work
// 6 to 20 above N. The next request must then be the retry of N once that backoff has passed,
// with no part of 6 to 20 sent before it. Every message must come out with no LOSS.
task test_retry_next_level_first();
  localparam int unsigned Timeout = 6_000;
  localparam int unsigned Backoff = 1_000;
  u64_t timed_out, bound;
  int   retry = -1;
  start(4'b0011, 500);
  publisher.min_length = 200;
  publisher.max_length = 200;
  write(REG_PACE_RATE, 20);
  write(REG_PACE_BURST, 20);
  write(REG_PACE_OUTSTANDING, 1);
  write(REG_REQUEST_TIMEOUT, Timeout);
  write(REG_BACKOFF, Backoff);
  write(REG_ATTEMPTS, 4);
  prepublish(20);
  farm.servers[0].drop_per_mille = 1_000;
  join_session(1'b1, '0, 1, 4'b0011);
  fork
    feed(40, 1, 800);
  join_none

  // Lose the answers to 1+20 and to the first retry, cut to 5 by the lowered burst
  wait_requests_logged(1, 40_000);
  write(REG_PACE_BURST, 5);
  $display("[%0d] PACE_BURST lowered to 5", cycle);
  wait_requests_logged(2, 40_000);
  farm.servers[0].drop_per_mille = 0;
  foreach (farm.log[i])
    $display("[%0d] request %0d+%0d", farm.log[i].cycle, farm.log[i].first, farm.log[i].count);
  check(farm.log.size() == 2 && farm.log[0].first == 1 && farm.log[0].count == 20,
        "the first request asks for 1+20");
  check(farm.log.size() == 2 && farm.log[1].first == 1 && farm.log[1].count == 5,
        "the retry of N asks for 1+5");

  // The next request after the retry times out
  timed_out = farm.log[1].cycle + u64_t'(Timeout);
  bound = timed_out + u64_t'(2 * Backoff) + 400;
  wait_requests_logged(3, 60_000);
  if (farm.log.size() >= 3) begin
    retry = 2;
    $display("[%0d] request %0d+%0d at %0d, %0d cycles after the retry of N timed out", cycle,
             farm.log[2].first, farm.log[2].count, farm.log[2].cycle,
             longint'(farm.log[2].cycle) - longint'(timed_out));
  end
  check(retry >= 0 && farm.log[retry].first == 1, $sformatf(
        "the request after the timeout of 1+5 asks for N again (%0d+%0d)",
        retry >= 0 ? farm.log[retry].first : 0, retry >= 0 ? farm.log[retry].count : 0));
  check(retry >= 0 && farm.log[retry].cycle <= bound, $sformatf(
        "the retry of N goes within its backoff and 400 cycles of the timeout (at %0d, bound %0d)",
        retry >= 0 ? farm.log[retry].cycle : 0, bound));
  wait_feeds();
  expect_complete(400_000);
  $display("[%0d] %0d requests", cycle, farm.log.size());
  check(refmodel.losses == 0, "no LOSS");
endtask

// Each part of a next level keeps its own count of attempts. A late join of 10 messages is
// asked for as 1+10 with PACE_OUTSTANDING 1 and ATTEMPTS 4, and server 0 never answers.
// PACE_BURST is lowered to 5 after the first request and to 2 after the second, so the timeout
// of the retry 1+5 leaves a next level 1 to 5 over N beside the retry work 6 to 10, and the level
// is sent from its entry in parts of 2. The part 1+2 then times out while the rest of the level,
// 3 to 5, has timed out only twice. PACE_BURST is raised to 20 again after the third request.
// Every sequence must be asked of server 0 four times before it is asked of server 1, and every
// message must come out with no LOSS. The test runs in build U only, since build T sends every
// request to the server of its one connection, which the first failover moves.
task test_next_level_part_attempts();
  localparam int unsigned Attempts = 4;
  int before_failover[int];
  int moved[int];
  int short_count = 0;
  start(4'b0011, 500);
  publisher.min_length = 200;
  publisher.max_length = 200;
  write(REG_PACE_RATE, 20);
  write(REG_PACE_BURST, 20);
  write(REG_PACE_OUTSTANDING, 1);
  write(REG_REQUEST_TIMEOUT, 6_000);
  write(REG_BACKOFF, 1_000);
  write(REG_ATTEMPTS, Attempts);
  prepublish(10);
  farm.servers[0].drop_per_mille = 1_000;
  join_session(1'b1, '0, 1, 4'b0011);
  fork
    feed(40, 1, 800);
  join_none

  // Cut the retries into parts
  wait_requests_logged(1, 40_000);
  write(REG_PACE_BURST, 5);
  $display("[%0d] PACE_BURST lowered to 5", cycle);
  wait_requests_logged(2, 40_000);
  write(REG_PACE_BURST, 2);
  $display("[%0d] PACE_BURST lowered to 2", cycle);
  wait_requests_logged(3, 40_000);
  write(REG_PACE_BURST, 20);
  $display("[%0d] PACE_BURST raised to 20", cycle);
  wait_feeds();
  expect_complete(400_000);
  foreach (farm.log[i]) begin
    $display("[%0d] request %0d+%0d to server %0d", farm.log[i].cycle, farm.log[i].first,
             farm.log[i].count, farm.log[i].server);
  end
  check(farm.log.size() >= 3 && farm.log[2].first == 1 && farm.log[2].count == 2, $sformatf(
        "the third request is the part 1+2 of the next level (%0d+%0d)",
        farm.log.size() >= 3 ? farm.log[2].first : 0, farm.log.size() >= 3 ? farm.log[2].count : 0));

  // Count the requests of each sequence to server 0 before its first to server 1
  for (int seq = 1; seq <= 10; seq++) begin
    before_failover[seq] = 0;
    moved[seq] = 0;
    foreach (farm.log[i]) begin
      if (!farm.log[i].valid || moved[seq] != 0) continue;
      if (u64_t'(seq) < farm.log[i].first || u64_t'(seq) >= farm.log[i].first + farm.log[i].count)
        continue;
      if (farm.log[i].server == 0) before_failover[seq]++;
      else moved[seq] = 1;
    end
    if (moved[seq] == 0 || before_failover[seq] < int'(Attempts)) begin
      short_count++;
      $display("[%0d] sequence %0d asked of server 0 %0d times%s", cycle, seq,
               before_failover[seq], moved[seq] != 0 ? " before server 1" : ", never of server 1");
    end
  end
  check(short_count == 0, $sformatf(
        "every sequence asked of server 0 %0d times before server 1 (%0d sequences short)",
        Attempts, short_count));
  check(refmodel.losses == 0, "no LOSS");
endtask
