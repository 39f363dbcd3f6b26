// Sequence window tests

// A catch-up deeper than the sequence window: a datagram that only line B carries arrives
// beyond the window, so it is dropped and its sequences are requested, and a sequence with bit
// 40 flipped under a bad FCS on line A lists a gap far beyond the window that its failed frame
// takes back
task test_seq_window();
  gfh_datagram dgram;
  u64_t single_loss;
  start();
  write(REG_PACE_RATE, 60);
  prepublish(10_000);
  join_session(1'b1, '0, 1, 4'b0011);
  model_b.skew = 400;
  feed(10, 4, 300);

  // Lost on line A only
  dgram = publisher.datagram(4);
  single_loss = dgram.seq;
  $display("seq_window: datagram at %0d on line B only", single_loss);
  line_b.schedule(model_b.frame(dgram, cycle));
  wait_cycles(300);
  feed(10, 4, 300);

  // Corrupted high sequence bit on line A, clean on line B
  dgram = publisher.datagram(4);
  $display("seq_window: datagram at %0d with bit 40 flipped on line A", dgram.seq);
  line_a.schedule(model_a.frame(dgram, cycle, 0, 0, 0, 1));
  line_b.schedule(model_b.frame(dgram, cycle));
  wait_cycles(300);
  feed(40, 4, 300);
  expect_complete(1_500_000);

  check(refmodel.losses == 0, "no LOSS");
  check_requested(single_loss, "the copy beyond the window was dropped and its sequence requested");
  foreach (farm.log[i]) begin
    if (farm.log[i].valid) begin
      check(farm.log[i].first + farm.log[i].count <= publisher.current.next_seq, $sformatf(
            "request %0d+%0d lies inside the published feed", farm.log[i].first,
            farm.log[i].count));
    end
  end
endtask

// Every server is dead and every other datagram is lost on both lines for 12,000 cycles, so the
// gap table fills and merges and more than eight ranges are declared lost above next at once, out
// of order. The output must step through every one of them in order. Each lost datagram carries
// one message, so that no run stored nowhere is split between two requests that the bucket cut
// short, which gives two LOSS records for one run.
task test_many_lost_ranges();
  logic [31:0] merges;
  u64_t begin_cycle;
  u64_t lost = 0;
  start(4'b0011);
  foreach (farm.servers[i]) farm.servers[i].silent = 1'b1;
  write(REG_GAP_WAIT, 20_000);
  write(REG_REQUEST_TIMEOUT, 2_000);
  write(REG_BACKOFF, 300);
  write(REG_ATTEMPTS, 1);
  publisher.min_length = 16;
  publisher.max_length = 32;
  go_live();
  begin_cycle = cycle;
  for (int i = 0; cycle - begin_cycle < 12_000; i++) begin
    gfh_datagram dgram = publisher.datagram(i % 2 == 1 ? 1 : rng.range(3, 6));
    if (i % 2 == 1) lost += u64_t'(dgram.messages.size());
    else send_both(dgram, cycle);
    wait_cycles(rng.range(60, 80));
  end
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_GAP_MERGES), merges);
  $display("[%0d] %0d messages lost on both lines, GAP_MERGES %0d", cycle, lost, merges);
  check(merges != 0, $sformatf("the gap table filled and merged gaps (GAP_MERGES %0d)", merges));
  expect_complete(600_000);
  check(refmodel.lost_messages == lost, $sformatf(
        "LOSS covers exactly the %0d sequences lost on both lines (%0d)", lost,
        refmodel.lost_messages));
endtask
