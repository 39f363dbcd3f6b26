// Cover point tests of build U

// Read one counter of a receiver block
task read_rx_counter(source_e source, rx_counter_e counter, output logic [31:0] value);
  read(REG_RX_BASE + 12'(64 * int'(source) + 4 * int'(counter)), value);
endtask

// Read one recovery counter
task read_recovery_counter(recovery_counter_e counter, output logic [31:0] value);
  read(REG_RECOVERY_COUNTERS + 12'(4 * int'(counter)), value);
endtask

// Valid requests whose range holds a sequence, in the order they were sent
function void requests_for(u64_t seq, ref gfh_request_t found[$]);
  found.delete();
  foreach (farm.log[i])
  if (farm.log[i].valid && farm.log[i].first <= seq && seq < farm.log[i].first + farm.log[i].count)
    found.push_back(farm.log[i]);
endfunction

// Lose one datagram of three 100-byte messages on both lines and keep the feed going past it
task lose_three(output u64_t first);
  gfh_datagram lost = publisher.datagram_of('{100, 100, 100});
  first = lost.seq;
  feed(3, 3, 200);
endtask

// A datagram lost on both lines is answered by server 0 with a frame that fails its FCS and its
// UDP checksum. The frame is dropped whole and counted once, under FAIL_FCS, and the range is
// asked for again after the deadline and filled without a LOSS.
task test_cover_replay_fcs_checksum();
  gfh_request_t asked[$];
  gfh_frame failed_frame = null;
  logic [31:0] fcs_failures, checksum_failures, timeouts;
  u64_t first_gap;
  int faulty = 0;
  start(4'b0011);
  counters = new(refmodel);
  counters.line_group = '{GROUP_A, GROUP_B};
  counters.line_port = '{PORT_A, PORT_B};
  go_live();

  // Fault the first answer of server 0 both ways
  farm.servers[0].fcs_next = 1;
  farm.servers[0].checksum_next = 1;
  lose_three(first_gap);
  wait_next(first_gap + 3, 100_000);
  check(refmodel.next_seq > first_gap + 2, $sformatf("gap at %0d filled", first_gap));

  // Find the faulted answer among the frames the replay receiver took
  foreach (refmodel.frames[i])
  if (refmodel.frames[i].source == SRC_REPLAY && refmodel.frames[i].fcs_error
        && refmodel.frames[i].checksum_error) begin
    faulty++;
    failed_frame = refmodel.frames[i];
  end
  check(faulty == 1, $sformatf("one replay frame with both faults reached the block (%0d)", faulty));
  if (failed_frame != null)
    check(failed_frame.wire_seq == first_gap && failed_frame.dgram.messages.size() == 3, $sformatf(
          "the faulted frame carries %0d+3 (%0d+%0d)", first_gap, failed_frame.wire_seq,
          failed_frame.dgram.messages.size()));

  // Asked again for exactly the lost range, on the same server, after the deadline
  requests_for(first_gap, asked);
  check(asked.size() == 2, $sformatf("the range was asked for twice (%0d)", asked.size()));
  if (asked.size() == 2) begin
    check(asked[1].first == first_gap && asked[1].count == 3 && asked[1].server == 0, $sformatf(
          "the retry asks server 0 for %0d+3 (server %0d, %0d+%0d)",
          first_gap, asked[1].server, asked[1].first, asked[1].count));
    check(asked[1].cycle >= asked[0].cycle + u64_t'(timeout_cycles), $sformatf(
          "the retry waits for the deadline (%0d cycles, REQUEST_TIMEOUT %0d)",
          asked[1].cycle - asked[0].cycle, timeout_cycles));
  end
  check(refmodel.losses == 0, "no LOSS");

  // Counted under the first failing cause only
  feed(5, 3, 200);
  expect_complete(100_000);
  read_rx_counter(SRC_REPLAY, RX_FAIL_FCS, fcs_failures);
  read_rx_counter(SRC_REPLAY, RX_FAIL_CHECKSUM, checksum_failures);
  read_recovery_counter(RC_TIMEOUTS, timeouts);
  check(fcs_failures == 1 && checksum_failures == 0, $sformatf(
        "replay FAIL_FCS reads 1 and FAIL_CHECKSUM 0 (%0d, %0d)", fcs_failures, checksum_failures));
  check(timeouts == 1, $sformatf("TIMEOUTS reads 1 (%0d)", timeouts));
  check_counters();
endtask

// Requests for a range on which servers 0, 1 and 2 stay silent fail over in index order, one
// attempt each, and server 3 fills it
task test_cover_server_3();
  gfh_request_t asked[$];
  logic [31:0] status;
  u64_t first_gap;
  string order = "";
  bit in_order = 1'b1;
  start(4'b1111);
  counters = new(refmodel);
  counters.line_group = '{GROUP_A, GROUP_B};
  counters.line_port = '{PORT_A, PORT_B};
  write(REG_ATTEMPTS, 1);
  write(REG_IRQ_ENABLE, 32'h0);
  for (int n = 0; n < 3; n++) farm.servers[n].silent = 1'b1;
  go_live(4'b1111);
  read(REG_STATUS, status);
  check(status[13:12] == 0, $sformatf("STATUS.SERVER reads 0 after the join (%0d)", status[13:12]));

  // One attempt on each silent server, then server 3
  lose_three(first_gap);
  wait_next(first_gap + 3, 200_000);
  check(refmodel.next_seq > first_gap + 2, $sformatf("gap at %0d filled by server 3", first_gap));
  requests_for(first_gap, asked);
  foreach (asked[i]) begin
    order = {order, $sformatf(" %0d:%0d+%0d", asked[i].server, asked[i].first, asked[i].count)};
    if (asked[i].server != i || asked[i].first != first_gap || asked[i].count != 3)
      in_order = 1'b0;
  end
  $display("[%0d] requests for %0d:%s", cycle, first_gap, order);
  check(asked.size() == 4 && in_order, "servers 0 to 3 were each asked once for the whole range");
  check(requests_to(3) == 1, $sformatf("one request to server 3 (%0d)", requests_to(3)));
  read(REG_STATUS, status);
  check(status[13:12] == 3, $sformatf("STATUS.SERVER reads 3 (%0d)", status[13:12]));
  expect_irq_status(IRQ_FAILOVER, 1'b1, "FAILOVER");
  check(refmodel.losses == 0, "no LOSS");

  // New gaps go to server 3 from now on
  lose_on_both(2, first_gap);
  wait_next(first_gap + 2, 100_000);
  requests_for(first_gap, asked);
  check(asked.size() == 1 && asked[0].server == 3, $sformatf(
        "the next gap at %0d is asked of server 3 alone (%0d requests)", first_gap, asked.size()));
  feed(5, 3, 200);
  expect_complete(100_000);
  check(refmodel.losses == 0, "no LOSS");
  check_counters();
endtask

// Random faults once the block is live. The join is at the live head on clean lines, and the
// faults start only after STATE reads LIVE, so the output mixes cut-through with recovery.
task test_random_live();
  int datagrams = 600;
  int faults_from, cut_through = 0, live_reads = 0, both_lost = 0, replayed = 0;
  int unsigned state;
  bit reached;
  start(4'b0011);
  publisher.min_length = 1;
  publisher.max_length = rng.chance(50) ? 64 : 600;
  model_a.path.vlan = rng.chance(50) ? rng.range(0, 4095) : -1;
  model_b.path.vlan = rng.chance(50) ? rng.range(0, 4095) : -1;
  model_a.path.option_words = rng.chance(50) ? rng.range(0, 10) : 0;
  model_b.path.option_words = rng.chance(50) ? rng.range(0, 10) : 0;
  publisher.option_words = model_a.path.option_words > model_b.path.option_words ?
      model_a.path.option_words : model_b.path.option_words;
  go_live();

  // Turn the faults on, lighter than in the catch-up tests so that the block can return to LIVE
  faults_from = records.size();
  model_a.per_mille = '{
      loss: 10,
      duplicate: 10,
      reorder: 10,
      fcs: 5,
      checksum: 5,
      overrun: 3,
      corrupt_seq: 2,
      header_checksum: 3,
      foreign: 3
  };
  model_b.per_mille = model_a.per_mille;
  model_b.skew = rng.range(0, 300);
  out.ready_percent = rng.range(70, 100);
  out.stall_per_mille = 1;
  out.stall_max = 2_000;
  dram.set_backpressure(rng.range(60, 100), rng.range(70, 100), 1, 200);
  line_a.duty_percent = rng.range(50, 90);
  line_b.duty_percent = rng.range(50, 90);
  foreach (farm.servers[i]) begin
    farm.servers[i].drop_per_mille = 50;
    farm.servers[i].duplicate_per_mille = 50;
    farm.servers[i].shuffle = 1'b1;
    farm.servers[i].jitter = 400;
    farm.servers[i].fcs_per_mille = 20;
    farm.servers[i].checksum_next = 2;
  end
  for (int i = 0; i < datagrams; i++) begin
    gfh_datagram dgram = publisher.datagram(rng.range(1, 12));
    if (rng.chance_per_mille(15)) both_lost++;
    else send_both(dgram, cycle);
    wait_cycles(rng.range(20, 400));
    if (i % 20 == 19) begin
      read_state(state);
      if (state == STATE_LIVE) live_reads++;
    end
  end
  model_a.per_mille = '{default: 0};
  model_b.per_mille = '{default: 0};
  $display("[%0d] traffic done, %0d datagrams lost on both lines, STATE read LIVE %0d times of %0d",
           cycle, both_lost, live_reads, datagrams / 20);
  expect_complete(1_200_000);

  // Cut-through went on under the faults, and the losses on both lines came from replay
  for (int i = faults_from; i < records.size(); i++)
    if (records[i].user.kind == REC_MESSAGE) begin
      if (records[i].user.flags.speculative) cut_through++;
      if (records[i].user.flags.replayed) replayed++;
    end
  check(cut_through > 0, $sformatf("%0d speculative messages left under the faults", cut_through));
  check(live_reads > 0, "STATE read LIVE while the faults went on");
  check(both_lost == 0 || replayed > 0, $sformatf(
        "%0d replayed messages for %0d datagrams lost on both lines", replayed, both_lost));
  check(refmodel.losses == 0, "no LOSS while both servers answer");
  check_random_counters(1'b0);

  // Back to LIVE once the lines are clean and recovery is over
  out.ready_percent = 100;
  out.stall_per_mille = 0;
  feed(10, 4, 200);
  wait_state(STATE_LIVE, 100_000, reached);
  check(reached, "block back in LIVE after the faults");
  expect_complete(100_000);
endtask

// The join names servers 0 and 1, and server 3 is enabled as well. Server 3 answers a gap lost
// on both lines before the block asks for it. The replay receiver drops the answer under
// DROP_ADDRESS, since server 3 is outside the join set, and server 0 fills the gap.
task test_replay_outside_join_set();
  gfh_datagram lost;
  gfh_frame answer;
  logic [31:0] address_drops;
  int from_answer = 0;
  start(4'b1011);
  use_counter_model();
  go_live(4'b0011);
  wait_lines_idle();
  wait_cycles(500);

  // Lose a datagram on both lines, carry the next, and let server 3 answer at once
  lost = publisher.datagram_of('{100, 100, 100});
  send_both(publisher.datagram(3), cycle);
  wait_lines_idle();
  wait_cycles(200);
  answer = farm.response(farm.servers[3], lost, cycle);
  answer.dropped = 1'b1;
  answer.note = "from server 3, outside the join set";
  rply_rx.schedule(answer);
  $display("[%0d] lost %0d+3 on both lines, server 3 answers it", cycle, lost.seq);
  while (!rply_rx.idle()) wait_cycles(8);
  feed(3, 3, 200);
  expect_complete(100_000);

  // Dropped by its source, and the gap filled by the join set
  read_rx_counter(SRC_REPLAY, RX_DROP_ADDRESS, address_drops);
  check(address_drops == 1, $sformatf("replay DROP_ADDRESS reads 1 (%0d)", address_drops));
  foreach (records[i])
    if (records[i].user.kind == REC_MESSAGE && records[i].user.source == SRC_REPLAY
        && records[i].user.ingress_time == answer.ingress_time)
      from_answer++;
  check(from_answer == 0, $sformatf("nothing delivered from server 3's answer (%0d)", from_answer));
  check(requests_to(3) == 0, "no request to server 3");
  check(refmodel.losses == 0, "no LOSS");
  check_counters();
endtask

// A gap is asked of servers with a round trip of 6,000 cycles, and the session changes on both
// lines before the answer of three messages comes. The answer is dropped for its session, once
// under replay OTHER_SESSION and each message under REPLAY_DROPS.
task test_old_session_replay_drops();
  u64_t first_gap, answer_cycle, other, drops;
  rx_counts_t counts_before[3], counts_after[3];
  recovery_counts_t recovery_before, recovery_after;
  start(4'b0011, 6_000);
  use_counter_model();
  go_live();
  wait_lines_idle();
  wait_cycles(500);
  read_counters(counts_before, recovery_before);

  // Lose three messages on both lines and wait for their request
  lose_three(first_gap);
  for (int waited = 0; farm.log.size() == 0 && waited < 20_000; waited += 16) wait_cycles(16);
  check(farm.log.size() == 1 && farm.log[0].first == first_gap && farm.log[0].count == 3,
        $sformatf("one request, for %0d+3 (%0d requests)", first_gap, farm.log.size()));
  answer_cycle = farm.log.size() != 0 ? farm.log[0].cycle + 6_000 : cycle;

  // Change the session before the answer arrives
  publisher.start_session(gfh_publisher::session_name(seed * 100 + 70));
  feed(10, 4, 200);
  check(cycle < answer_cycle && refmodel.sessions == 2, $sformatf(
        "the new session was adopted before the answer (cycle %0d, answer at %0d)", cycle,
        answer_cycle));
  while (cycle < answer_cycle + 500) wait_cycles(16);
  feed(5, 4, 200);
  expect_complete(200_000);

  // Counted once as a datagram and once for each of its messages
  read_counters(counts_after, recovery_after);
  other = counts_after[SRC_REPLAY][RX_OTHER_SESSION] - counts_before[SRC_REPLAY][RX_OTHER_SESSION];
  drops = recovery_after[RC_REPLAY_DROPS] - recovery_before[RC_REPLAY_DROPS];
  $display("[%0d] replay OTHER_SESSION up by %0d, REPLAY_DROPS up by %0d", cycle, other, drops);
  check(other == 1, "replay OTHER_SESSION up by 1");
  check(drops == 3, "REPLAY_DROPS up by 3");
  check_replay_drop_counters("old-session answer");
endtask

// Server 0's first answer to a gap ends inside its datagram, and its second has a zero length
// prefix. The first is dropped under replay DROP_LENGTH and the second fails under
// FAIL_FRAMING, so neither releases a message, and the third fills the gap.
task test_replay_cut_short();
  u64_t first_gap;
  logic [31:0] length_drops, framing_failures;
  gfh_request_t asked[$];
  start(4'b0011);
  use_counter_model();
  go_live();
  farm.servers[0].cut_next = 1;
  lose_three(first_gap);
  for (int waited = 0; farm.log.size() == 0 && waited < 20_000; waited += 16) wait_cycles(16);
  farm.servers[0].empty_next = 1;
  wait_next(first_gap + 3, 200_000);
  check(refmodel.next_seq > first_gap + 2, $sformatf("gap at %0d filled", first_gap));
  requests_for(first_gap, asked);
  check(asked.size() == 3, $sformatf("the range was asked for three times (%0d)", asked.size()));
  feed(5, 3, 200);
  expect_complete(100_000);
  read_rx_counter(SRC_REPLAY, RX_DROP_LENGTH, length_drops);
  read_rx_counter(SRC_REPLAY, RX_FAIL_FRAMING, framing_failures);
  check(length_drops == 1 && framing_failures == 1, $sformatf(
        "replay DROP_LENGTH and FAIL_FRAMING read 1 each (%0d, %0d)", length_drops,
        framing_failures));
  check(refmodel.losses == 0, "no LOSS");
  check_counters();
endtask
