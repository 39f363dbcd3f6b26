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

// Hold fills with answers above N while the answer at N is lost. Messages of 512 bytes take 8
// hold cells each, and short requests of 64 messages leave touching parts of the backlog in
// flight, so a replay fill is refused inside the range of a request in flight. That range must
// not be asked for again before its request's REQUEST_TIMEOUT, which the harness checks at every
// request, and every message must come out with no LOSS.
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
