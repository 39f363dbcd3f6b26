// Protocol model counterexamples at the top level

// Both lines at full duty, so that a beat index maps to a fixed cycle
task full_duty();
  line_a.duty_percent = 100;
  line_b.duty_percent = 100;
endtask

task expect_no_recovery(string name);
  check(farm.log.size() == 0, $sformatf("no request (%s)", name));
  check(refmodel.losses == 0, $sformatf("no LOSS (%s)", name));
endtask

// Cycle offset that puts the stamp of message 0 of a frame on the tlast of another frame
function int stamp_on_tlast(gfh_frame frame, gfh_frame other);
  return other.beats() - 1 - frame.stamp_beat(0);
endfunction

function gfh_datagram join_datagrams(gfh_datagram first, gfh_datagram second);
  gfh_datagram whole = new();
  whole.session = first.session;
  whole.seq = first.seq;
  whole.kind = DG_DATA;
  foreach (first.messages[i]) whole.messages.push_back(first.messages[i]);
  foreach (second.messages[i]) whole.messages.push_back(second.messages[i]);
  return whole;
endfunction

// M1: line B delivers N, then line A's copy of N arrives with its sequence field hit to N + 5
// and claims AHEAD before its FCS fails. The undo leaves nothing listed and N + 1 is NEW.
task test_m1_corrupt_ahead_undo();
  start();
  full_duty();
  go_live();
  wait_lines_idle();
  for (int round = 0; round < 4; round++) begin
    gfh_datagram first = publisher.datagram_of('{300});
    gfh_datagram second = publisher.datagram(3);
    line_b.schedule(model_b.frame(first, cycle));
    wait_lines_idle();
    line_a.schedule(model_a.frame_with_seq(first, cycle, first.seq + 5));
    line_b.schedule(model_b.frame(second, cycle + u64_t'(10 + 15 * round)));
    line_a.schedule(model_a.frame(second, cycle + 300));
    wait_lines_idle();
    wait_cycles(200);
  end
  feed(10, 4, 150);
  expect_complete(100_000);
  expect_no_recovery("M1");
endtask

// M2: both lines deliver N. Line A's frame of N + 1, its field hit to N + 5, stays open behind
// padding while line B's N + 1 fills the gap it listed. After the failure N + 1 is sent once.
task test_m2_fill_under_failed_ahead();
  start();
  full_duty();
  go_live();
  wait_lines_idle();
  for (int round = 0; round < 4; round++) begin
    gfh_datagram second;
    gfh_frame failing;
    send_both(publisher.datagram(1), cycle);
    wait_lines_idle();
    second  = publisher.datagram_of('{200});
    failing = model_a.frame_with_seq(second, cycle, second.seq + 5);
    failing.pad(1_000);
    line_a.schedule(failing);
    line_b.schedule(model_b.frame(second, cycle + u64_t'(5 + 20 * round)));
    wait_lines_idle();
    wait_cycles(100);
    feed(2, 3, 150);
    wait_lines_idle();
  end
  feed(10, 4, 150);
  expect_complete(100_000);
  expect_no_recovery("M2");
endtask

// M3: with GAP_WAIT at zero, a gap listed by an open frame is not requested. Line B delivers N,
// line A's frame of N and N + 1 with its field hit to N + 5 lists N + 1 to N + 4, and line B's
// N + 1 arrives while it is open.
task test_m3_no_request_while_open();
  start();
  write(REG_GAP_WAIT, 0);
  full_duty();
  go_live();
  wait_lines_idle();
  for (int round = 0; round < 4; round++) begin
    gfh_datagram first = publisher.datagram_of('{40});
    gfh_datagram second = publisher.datagram_of('{40});
    gfh_frame failing;
    line_b.schedule(model_b.frame(first, cycle));
    failing = model_a.frame_with_seq(join_datagrams(first, second), cycle + 14, first.seq + 5);
    failing.pad(800);
    line_a.schedule(failing);
    line_b.schedule(model_b.frame(second, cycle + u64_t'(30 + 10 * round)));
    wait_lines_idle();
    wait_cycles(300);
  end
  feed(10, 4, 150);
  expect_complete(100_000);
  expect_no_recovery("M3");
endtask

// M4: the first datagram after a join has its sequence field hit and fails, and line B lost it.
// The head comes from the next good datagram, and only the lost datagram is requested.
task test_m4_join_on_failed_frame();
  u64_t first_seq;
  gfh_datagram first;
  start();
  first_seq = publisher.current.next_seq;
  join_session(1'b1, '0, first_seq, 4'b0011);
  wait_cycles(32);
  first = publisher.datagram(2);
  line_a.schedule(model_a.frame_with_seq(first, cycle, first.seq + 5));
  wait_lines_idle();
  wait_cycles(200);
  feed(30, 4, 200);
  expect_complete(300_000);
  check(refmodel.losses == 0, "no LOSS (M4)");
  foreach (farm.log[i])
    if (farm.log[i].valid
        && (farm.log[i].first < first_seq || farm.log[i].first + farm.log[i].count > first_seq + 2))
      begin
      check(1'b0, $sformatf(
            "request %0d+%0d lies outside the lost datagram %0d+2",
            farm.log[i].first,
            farm.log[i].count,
            first_seq
            ));
      break;
    end
  check(farm.log.size() != 0, "the lost first datagram was requested (M4)");
endtask

// M5: a late join with 512-byte messages that fill hold. The response datagram carrying N is lost,
// and the request covering N must still time out and be sent again although hold is full.
task test_m5_timeout_with_hold_full();
  int covering = 0;
  start(4'b0011, 3_000);
  publisher.min_length = 512;
  publisher.max_length = 512;
  write(REG_PACE_RATE, 512);
  write(REG_PACE_BURST, 512);
  farm.servers[0].skip_next = 1;
  prepublish(700);
  join_session(1'b1, '0, 1, 4'b0011);
  feed(120, 1, 600);
  expect_complete(1_000_000);
  check(refmodel.losses == 0, "no LOSS (M5)");
  foreach (farm.log[i]) if (farm.log[i].valid && farm.log[i].first == 1) covering++;
  check(covering >= 2, $sformatf("the request covering N was sent again (%0d times)", covering));
endtask

// M6: line B fails N and passes N + 1, line A carries N in a frame whose result is late. N leaves
// speculative and N + 1 waits in store until the run is resolved, first by a COMMIT, then by a
// RETRACT after which N is recovered.
task test_m6_store_waits_for_run();
  int requests_before;
  start();
  full_duty();
  go_live();
  wait_lines_idle();
  for (int round = 0; round < 2; round++) begin
    gfh_datagram first = publisher.datagram_of('{100});
    gfh_datagram second = publisher.datagram_of('{100});
    gfh_frame late = model_a.frame(first, cycle + 60, round);
    late.pad(900);
    requests_before = farm.log.size();
    line_b.schedule(model_b.frame(first, cycle, 1));
    line_b.schedule(model_b.frame(second, cycle));
    line_a.schedule(late);
    wait_lines_idle();
    wait_cycles(300);
    if (round == 0) check(farm.log.size() == requests_before, "no request when A's frame passes");
    line_a.schedule(model_a.frame(second, cycle));
    feed(5, 4, 150);
    wait_lines_idle();
  end
  feed(10, 4, 150);
  expect_complete(200_000);
  check(refmodel.losses == 0, "no LOSS (M6)");
  check(refmodel.commits > 0 && refmodel.retracts > 0, "both resolutions were seen");
endtask

// M7: the gap table is full of single losses and every server is silent. Line A's frame with its
// field hit claims AHEAD, its gap merges into the last entry, and it fails. LOSS covers exactly
// the lost sequences and none that line B delivered.
task test_m7_undo_in_full_table();
  u64_t lost[$];
  start(4'b0011);
  foreach (farm.servers[i]) farm.servers[i].silent = 1'b1;
  write(REG_ATTEMPTS, 1);
  write(REG_REQUEST_TIMEOUT, 20_000);
  write(REG_BACKOFF, 1_000);
  go_live();
  for (int i = 0; i < 330; i++) begin
    gfh_datagram dgram = publisher.datagram(1);
    if (i % 10 == 5 && lost.size() < 32) lost.push_back(dgram.seq);
    else send_both(dgram, cycle);
    wait_cycles(60);
  end
  wait_lines_idle();
  for (int round = 0; round < 3; round++) begin
    gfh_datagram dgram = publisher.datagram_of('{200});
    gfh_frame failing = model_a.frame_with_seq(dgram, cycle + 40, dgram.seq + 5);
    failing.pad(600);
    line_b.schedule(model_b.frame(dgram, cycle));
    line_a.schedule(failing);
    wait_lines_idle();
    feed(4, 2, 100);
    wait_lines_idle();
  end
  feed(20, 2, 100);
  expect_complete(2_000_000);
  check(refmodel.lost_messages == u64_t'(lost.size()), $sformatf(
        "LOSS covers exactly the %0d sequences stored nowhere (%0d)",
        lost.size(),
        refmodel.lost_messages
        ));
endtask

// M8: N + 1 is lost on both lines, line A's N + 2 claims AHEAD and waits, line B delivers N + 3
// in a speculative frame, and replay fills N + 1. A's N + 2 goes before B's N + 3 is classified.
task test_m8_wait_before_other_line();
  start();
  go_live();
  wait_lines_idle();
  for (int round = 0; round < 3; round++) begin
    gfh_datagram first = publisher.datagram(2);
    gfh_datagram lost = publisher.datagram(2);
    gfh_datagram waiting = publisher.datagram(2);
    gfh_datagram beyond = publisher.datagram(2);
    send_both(first, cycle);
    line_a.schedule(model_a.frame(waiting, cycle + 50));
    line_b.schedule(model_b.frame(beyond, cycle + u64_t'(150 + 200 * round)));
    line_a.schedule(model_a.frame(beyond, cycle + 1_500));
    wait_lines_idle();
    wait_cycles(3_000);
  end
  feed(10, 4, 150);
  expect_complete(300_000);
  check(refmodel.losses == 0, "no LOSS (M8)");
endtask

// Lose one datagram on both lines and wait for its request, or give up after a limit
task lose_and_wait_request(output u64_t lost_seq, output u64_t request_cycle);
  int requests_before = farm.log.size();
  gfh_datagram lost = publisher.datagram(1);
  u64_t limit = cycle + 20_000;
  lost_seq = lost.seq;
  send_both(publisher.datagram(1), cycle);
  while (farm.log.size() == requests_before && cycle < limit) wait_cycles(1);
  request_cycle = farm.log.size() > requests_before ? farm.log[$].cycle : cycle;
endtask

// P1: a replay copy of N arrives about when N is declared lost. The output carries either the
// copy or LOSS N, never both. The server answers around the request timeout.
task test_p1_copy_at_loss();
  start(4'b0001);
  farm.servers[0].late = 1'b1;
  write(REG_ATTEMPTS, 1);
  write(REG_REQUEST_TIMEOUT, 4_000);
  write(REG_BACKOFF, 500);
  go_live(4'b0001);
  wait_lines_idle();
  for (int delta = -48; delta <= 8; delta += 4) begin
    u64_t lost_seq, request_cycle;
    farm.servers[0].round_trip = 4_000 + delta;
    lose_and_wait_request(lost_seq, request_cycle);
    wait_cycles(6_000);
    feed(2, 2, 150);
    wait_lines_idle();
  end
  feed(5, 3, 150);
  expect_complete(200_000);
  check(farm.log.size() != 0, "the losses were requested (P1)");
endtask

// P2: line B skips N and its failing frame claims N + 1 AHEAD. Line A's N reaches
// classification about when B's frame fails, and must end up NEW with nothing listed.
task test_p2_copy_at_undo();
  start();
  full_duty();
  go_live();
  wait_lines_idle();
  for (int offset = -6; offset <= 12; offset++) begin
    gfh_datagram first = publisher.datagram_of('{40});
    gfh_datagram second = publisher.datagram_of('{40, 200});
    gfh_frame failing = model_b.frame(second, cycle + 10, 1);
    gfh_frame copy = model_a.frame(first, cycle + 10);
    copy.not_before = failing.not_before + u64_t'(stamp_on_tlast(copy, failing) + offset);
    line_b.schedule(failing);
    line_a.schedule(copy);
    line_a.schedule(model_a.frame(second, copy.not_before + 40));
    wait_lines_idle();
    wait_cycles(100);
    feed(2, 3, 150);
    wait_lines_idle();
  end
  feed(10, 4, 150);
  expect_complete(100_000);
  expect_no_recovery("P2");
endtask

// P3: line B's frame claims N, and its last message N + 1 reaches classification about when the
// frame passes. Padding moves tlast behind the last message one beat at a time. Every run
// must be resolved.
task test_p3_message_at_commit();
  start();
  full_duty();
  model_a.skew = 400;
  go_live();
  wait_lines_idle();
  for (int padding = 0; padding <= 12; padding++) begin
    gfh_datagram dgram = publisher.datagram_of('{100, 8});
    gfh_frame frame = model_b.frame(dgram, cycle);
    frame.pad(padding * LINE_KEEP_WIDTH);
    line_b.schedule(frame);
    line_a.schedule(model_a.frame(dgram, cycle));
    wait_lines_idle();
    wait_cycles(50);
  end
  feed(10, 4, 150);
  expect_complete(100_000);
  expect_no_recovery("P3");
endtask

// P4: line B skips N, every server is silent, and line A's late copy of N in a failing frame
// arrives about when N is declared lost. LOSS N or the copy, never both, and no hang.
task test_p4_fill_at_loss();
  start(4'b0001);
  farm.servers[0].silent = 1'b1;
  write(REG_ATTEMPTS, 1);
  write(REG_REQUEST_TIMEOUT, 4_000);
  write(REG_BACKOFF, 500);
  write(REG_LINE_DOWN_TIMEOUT, 3_000);
  full_duty();
  go_live(4'b0001);
  wait_lines_idle();

  // Line A goes down, so B's gaps are requestable at once
  model_a.down = 1'b1;
  wait_cycles(4_000);
  for (int delta = -12; delta <= 12; delta += 2) begin
    int requests_before = farm.log.size();
    gfh_datagram lost = publisher.datagram_of('{40});
    u64_t limit = cycle + 20_000;
    gfh_frame late;
    send_both(publisher.datagram(1), cycle);
    while (farm.log.size() == requests_before && cycle < limit) wait_cycles(1);
    late = model_a.frame(lost, cycle, 1);
    late.not_before = farm.log[$].cycle + 4_000 - u64_t'(late.stamp_beat(0)) + u64_t'(delta);
    line_a.schedule(late);
    wait_cycles(6_000);
  end
  feed(5, 3, 150);
  expect_complete(200_000);
  check(refmodel.losses > 0, "the losses were declared (P4)");
endtask

// P5: line A's failing frame and line B's short passing frame present N in nearly the same cycle.
// B's copy claims N after the failure without a request.
task test_p5_same_cycle_pending();
  start();
  full_duty();
  go_live();
  wait_lines_idle();
  for (int offset = -4; offset <= 6; offset++) begin
    gfh_datagram first = publisher.datagram_of('{40});
    gfh_datagram rest = publisher.datagram_of('{300, 300});
    gfh_frame failing = model_a.frame(join_datagrams(first, rest), cycle + 10, 1);
    gfh_frame short_frame = model_b.frame(first, cycle + 10);
    short_frame.not_before = failing.not_before +
        u64_t'(failing.stamp_beat(0) - short_frame.stamp_beat(0) + offset);
    line_a.schedule(failing);
    line_b.schedule(short_frame);
    line_b.schedule(model_b.frame(rest, short_frame.not_before + 20));
    wait_lines_idle();
    wait_cycles(100);
    feed(2, 3, 150);
    wait_lines_idle();
  end
  feed(10, 4, 150);
  expect_complete(100_000);
  expect_no_recovery("P5");
endtask

// P6: one line presents consecutive sequences in consecutive cycles, with 8-byte messages,
// first with line B leading and then line A. Both are NEW and nothing is listed.
task test_p6_back_to_back_new();
  int lengths[$];
  start();
  full_duty();
  go_live();
  wait_lines_idle();
  for (int m = 0; m < 60; m++) lengths.push_back(8 + m % 9);
  for (int leader = 0; leader < 2; leader++) begin
    model_a.skew = leader == 0 ? 300 : 0;
    model_b.skew = leader == 0 ? 0 : 300;
    for (int i = 0; i < 10; i++) begin
      send_both(publisher.datagram_of(lengths), cycle);
      wait_cycles(150);
    end
    wait_lines_idle();
  end
  model_a.skew = 0;
  model_b.skew = 0;
  feed(10, 4, 150);
  expect_complete(100_000);
  expect_no_recovery("P6");
endtask

// P7: both lines present N in the same cycle with committed frames. One copy is sent.
task test_p7_same_cycle_copies();
  start();
  full_duty();
  go_live();
  wait_lines_idle();
  for (int i = 0; i < 40; i++) begin
    int lengths[$];
    for (int m = 0; m <= i % 6; m++) lengths.push_back(8 + (i * 13 + m * 29) % 200);
    send_both(publisher.datagram_of(lengths), cycle);
    wait_lines_idle();
  end
  expect_complete(100_000);
  expect_no_recovery("P7");
endtask

// Build U parts of the reduced random cases: no engine, and answer frames with FCS and checksum
// faults
task reduced_engine(reduced_knobs_t knobs);
endtask

task reduced_answers(reduced_knobs_t knobs);
  foreach (farm.servers[i]) begin
    farm.servers[i].fcs_per_mille = 20;
    farm.servers[i].checksum_next = 2;
  end
endtask

task reduced_dying(int dying);
endtask
