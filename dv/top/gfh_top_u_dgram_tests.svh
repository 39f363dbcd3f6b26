// Datagrams of many short messages

// Lengths of a datagram of one-byte messages
function gfh_datagram one_byte_datagram(int messages);
  int lengths[$];
  for (int m = 0; m < messages; m++) lengths.push_back(1);
  return publisher.datagram_of(lengths);
endfunction

// A good frame of 300 one-byte messages on both lines in LIVE commits and is delivered whole
task test_short_300_live();
  start();
  full_duty();
  go_live();
  wait_lines_idle();
  $display("sending 300 one-byte messages from sequence %0d on both lines",
           publisher.current.next_seq);
  send_both(one_byte_datagram(300), cycle);
  wait_lines_idle();
  feed(10, 4, 150);
  expect_complete(100_000);
  expect_no_recovery("300 one-byte messages");
endtask

// Good frames of 20 one-byte messages on both lines are delivered. They are spaced by 40
// cycles, so that on average the lines carry less than one message a cycle.
task test_short_20_live();
  start();
  full_duty();
  go_live();
  wait_lines_idle();
  for (int i = 0; i < 40; i++) begin
    send_both(one_byte_datagram(20), cycle);
    wait_cycles(40);
  end
  $display("sent 40 frames of 20 one-byte messages on both lines");
  wait_lines_idle();
  feed(10, 4, 150);
  expect_complete(100_000);
  expect_no_recovery("20 one-byte messages");
endtask

// 300 one-byte messages lost on both lines are asked for with PACE_BURST 512, then 100. Every
// answer is a good frame, so none fails its framing, and the gap is filled without a LOSS.
task test_short_300_replay();
  u64_t first;
  logic [31:0] framing, refusals;
  int requests;
  start();
  write(REG_PACE_RATE, 100);
  write(REG_PACE_BURST, 512);
  go_live();
  wait_lines_idle();
  first = one_byte_datagram(300).seq;
  $display("lost 300 one-byte messages from sequence %0d on both lines", first);
  feed(3, 4, 200);
  for (int waited = 0; farm.log.size() == 0 && waited < 100_000; waited += 16) wait_cycles(16);
  write(REG_PACE_BURST, 100);
  check(farm.log.size() != 0, "the gap is requested");
  if (farm.log.size() != 0)
    check(farm.log[0].first == first && farm.log[0].count == 300, $sformatf(
          "first request asks for %0d from %0d", farm.log[0].count, farm.log[0].first));
  feed(10, 4, 200);
  expect_complete(1_000_000);
  check(refmodel.losses == 0, "no LOSS");
  read_rx_counter(SRC_REPLAY, RX_FAIL_FRAMING, framing);
  read_recovery_counter(RC_REPLAY_REFUSALS, refusals);
  requests = farm.log.size();
  $display("replay FAIL_FRAMING %0d, REPLAY_REFUSALS %0d, %0d requests", framing, refusals,
           requests);
  check(framing == 0, "no replay frame fails its framing");
  for (int i = 1; i < requests; i++)
    check(farm.log[i].count <= 100, $sformatf("request %0d asks for at most 100", i));
endtask
