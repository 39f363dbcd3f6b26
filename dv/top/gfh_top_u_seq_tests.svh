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
