// Traced cases of the build T random runs

// Catch-up case of the performance targets. The engine fills every beat, because with beats
// split at random it carries about 4.5 bytes a cycle, less than the 4.7 that 464-byte messages
// at 6 per microsecond need.
task test_traced_answers_pace(bit shuffled);
  tcp.random_splits = 1'b0;
  test_answers_pace(shuffled);
endtask

// The same with 482-byte messages, which need about 4.8 bytes a cycle
task test_traced_answers_large();
  tcp.random_splits = 1'b0;
  test_ordered_answers_large();
endtask

// Dispatch of the traced cases, ahead of the test table of the build
function automatic bit traced_case(string name);
  return name inside {"shuffled_answers_pace", "ordered_answers_pace", "ordered_answers_large",
                      "random_all_answer_at_next",
                      "run_rest_after_resolve", "connection_fails_after_whole_data",
                      "connection_fails_request_offered"};
endfunction

task run_traced();
  case (test_name)
    "shuffled_answers_pace": test_traced_answers_pace(1'b1);
    "ordered_answers_pace": test_traced_answers_pace(1'b0);
    "ordered_answers_large": test_traced_answers_large();
    "random_all_answer_at_next": test_random_all_answer_at_next();
    "run_rest_after_resolve": test_run_rest_after_resolve();
    "connection_fails_after_whole_data": test_connection_fails_after_whole_data();
    "connection_fails_request_offered": test_connection_fails_request_offered();
    default: ;
  endcase
  end_test();
endtask

// The random test of seed 34 with the line faults, output stalls and paths but with the servers'
// answers intact and in order, the engine never stalling and the DRAM always ready. Server 0
// answers 2761+4 whole at N, and the output stops there with no further request.
task test_random_all_answer_at_next();
  reduced_knobs_t knobs = random_knobs();
  int both_lost;
  knobs.dram_stalls = 1'b0;
  knobs.shuffle = 1'b0;
  knobs.answer_faults = 1'b0;
  knobs.engine_stalls = 1'b0;
  reduced_random(knobs, 1'b1, both_lost);
  expect_complete(1_200_000);
  check_random_counters(new_counter_model().tcp_replay);
  check(refmodel.losses == 0, "no LOSS while a server stays reliable");
endtask

// The case of seed 34 above, made by hand. Line A carries a datagram of 6 to 8 messages ahead of
// the 12-message datagram below it, so its first message is held as AHEAD with its line behind it
// and line A's copy of the lower datagram waits in its buffer. Line B carries the lower datagram
// later, first with a bad UDP checksum and then whole. The output is held off, so line B's failed
// frame is stored in hold and its retract stalls the live stream while line B's second frame
// arrives. That frame resolves with messages still in its line buffer, and by then line A shows
// its earlier copy behind a full claim queue. The rest of line B's frame must still reach hold
// in every round, and the datagram's last message must leave hold from line B without the
// speculative flag once the output is let go.
task test_run_rest_after_resolve();
  start();
  write(REG_SKEW_WINDOW, 3_000);
  line_a.duty_percent = 100;
  line_b.duty_percent = 100;
  go_live();
  for (int round = 0; round < 9; round++) begin
    gfh_datagram lower, upper;
    int lower_lengths[$], upper_lengths[$];
    int delay = 200 + 50 * (round / 3);
    int first_record, last_lower = -1;
    u64_t target;
    wait_lines_idle();
    wait_cycles(400);
    first_record = records.size();

    // Fill the output while it is held off
    out.hold_off = 1'b1;
    for (int filler = 0; filler < 2; filler++)
      send_both(publisher.datagram_of('{240, 240, 240, 240}), cycle);
    wait_lines_idle();

    // Line A carries the upper datagram first, line B the lower one twice
    repeat (12) lower_lengths.push_back(40);
    repeat (6 + round % 3) upper_lengths.push_back(40);
    lower = publisher.datagram_of(lower_lengths);
    upper = publisher.datagram_of(upper_lengths);
    send_line(SRC_LINE_A, model_a.frame(upper, cycle));
    send_line(SRC_LINE_A, model_a.frame(lower, cycle));
    wait_cycles(delay);
    send_line(SRC_LINE_B, model_b.frame(lower, cycle, 0, 1));
    send_line(SRC_LINE_B, model_b.frame(lower, cycle));
    send_line(SRC_LINE_B, model_b.frame(upper, cycle));
    wait_lines_idle();
    wait_cycles(1_000);
    out.hold_off = 1'b0;

    // Every message of the round must leave
    target = publisher.current.next_seq;
    wait_next(target, 20_000);
    $display("[%0d] round %0d, %0d then %0d messages, line B %0d cycles later: output at %0d of %0d",
             cycle, round, upper_lengths.size(), lower_lengths.size(), delay, refmodel.next_seq,
             target);
    check(refmodel.next_seq >= target, $sformatf("round %0d reaches sequence %0d", round, target));
    if (refmodel.next_seq < target) break;

    // Line B's frame committed while its messages waited in hold, so its last one leaves
    // from hold without the speculative flag
    for (int i = first_record; i < records.size(); i++)
      if (records[i].user.kind == REC_MESSAGE && records[i].user.seq == lower.seq + 11)
        last_lower = i;
    check(last_lower >= 0, $sformatf("round %0d: %0d delivered", round, lower.seq + 11));
    if (last_lower >= 0) begin
      out_user_t last = records[last_lower].user;
      $display("[%0d] round %0d: %s", cycle, round, records[last_lower].describe());
      check(last.source == SRC_LINE_B && last.flags.stored && !last.flags.speculative,
            $sformatf("round %0d: line B's %0d leaves hold committed", round, last.seq));
    end
  end
  feed(5, 4, 200);
  expect_complete(200_000);
  check(refmodel.losses == 0, "no LOSS");
endtask

// Replay frame whose last byte the engine handed over in a cycle
function gfh_frame data_ended_at(u64_t at);
  foreach (refmodel.frames[i])
  if (refmodel.frames[i].source == SRC_REPLAY && refmodel.frames[i].ended()
        && refmodel.frames[i].last_cycle == at)
    return refmodel.frames[i];
  return null;
endfunction

// The engine fails the connection in the cycle in which it hands over the last byte of a Data
// message in one beat with at least four bytes of the next. A Data message of 13 messages of
// 103 bytes takes 1,388 bytes, so with every beat full every second such message ends in lane 3,
// in one beat with four bytes of the next. The block takes a Data message of more than six
// messages at one beat in three, so the last bytes of the message are still in the block when
// the failure is seen. The test fails the connection after one more Data message on each new
// connection until three failures have fallen on the beat that ended a message. It stops there
// because every failure times out the request at N again, and its backoff doubles each time.
// Each such message arrived whole, so it counts as a replay frame and its messages are used, and
// only the next one is cut short.
task test_connection_fails_after_whole_data();
  gfh_frame whole[$];
  u64_t failed_at[$];
  start(4'b0011);
  use_build_t_counters();
  model_b.down = 1'b1;
  write(REG_ATTEMPTS, 8);
  write(REG_IRQ_ENABLE, 32'h0);
  tcp.random_splits = 1'b0;
  farm.spacing = 0;
  write(REG_PACE_RATE, 60);
  publisher.min_length = 103;
  publisher.max_length = 103;
  prepublish(800);

  // Let the bucket fill, so that each answer carries several messages back to back
  wait_cycles(20_000);
  join_session(1'b1, '0, 1, 4'b0011);
  fork
    feed(80, 1, 1_500);
  join_none
  for (int after = 1; after <= 12 && whole.size() < 3; after++) begin
    int drops = tcp.drops;
    gfh_frame ended;
    tcp.drop_after_data[0] = after;
    while (tcp.drops == drops && cycle < 900_000) wait_cycles(4);
    if (tcp.drops == drops) break;

    // Give the harness time to pass the last Data message to the reference model
    wait_cycles(8);
    ended = data_ended_at(tcp.failure_cycles[$]);
    if (ended == null) begin
      $display("[%0d] connection failed inside Data message %0d", cycle, after + 1);
      continue;
    end
    $display("[%0d] connection failed in the beat that ended Data message %0d, %0d+%0d", cycle,
             after, ended.wire_seq, ended.dgram.messages.size());
    whole.push_back(ended);
    failed_at.push_back(tcp.failure_cycles[$]);
  end
  check(whole.size() == 3, $sformatf(
        "the connection failed three times in the beat that ended a Data message (%0d)",
        whole.size()));
  wait_feeds();
  expect_complete(900_000);
  check(refmodel.losses == 0, "no LOSS");

  // The messages of each whole Data message are not asked for again
  foreach (whole[w]) begin
    int asked_again = 0;
    foreach (farm.log[i])
    if (farm.log[i].valid && farm.log[i].cycle > failed_at[w]
          && farm.log[i].first < whole[w].wire_seq + whole[w].dgram.messages.size()
          && whole[w].wire_seq < farm.log[i].first + farm.log[i].count)
      asked_again++;
    check(asked_again == 0, $sformatf(
          "no request after the failure at %0d asks for %0d+%0d again (%0d do)", failed_at[w],
          whole[w].wire_seq, whole[w].dgram.messages.size(), asked_again));
  end
  wait_cycles(200);
  check_replay_counters();
  check_request_counters();
  check_counters(RECOVERY_COUNTERS'(7) << RC_REQUESTS);
endtask

// The engine stops taking client bytes while the first beat of a Request waits at the port,
// and the connection then fails on a server message of a type not in the table. The Request is
// withdrawn at the close and never reaches the server, so REQUESTS counts exactly the requests
// that the server received whole.
task test_connection_fails_request_offered();
  logic [31:0] value;
  recovery_counts_t expected;
  bit offered = 1'b0;
  int closes;
  start(4'b0011);
  use_build_t_counters();
  model_b.down = 1'b1;
  write(REG_ATTEMPTS, 3);
  write(REG_IRQ_ENABLE, 32'h0);
  prepublish(1_000);
  join_session(1'b1, '0, 1, 4'b0011);
  fork
    feed(100, 4, 300);
  join_none
  while (tcp.data_sent < 4 && cycle < 200_000) wait_cycles(16);

  // Hold the client stream until a Request of 21 bytes is offered with answers still owed
  tcp.tx_ready_percent = 0;
  for (int wait_count = 0; wait_count < 20_000 && !offered; wait_count++) begin
    @(posedge clk);
    offered = tcp_tx_tvalid && !tcp_tx_tready && tcp_tx_tdata[23:0] == 24'h52_15_00;
  end
  check(offered && answers_owed(), "a Request waits at the port while Data is still owed");
  if (!offered) return;
  closes = tcp.closes;
  tcp.unknown_after_data[0] = tcp.data_since_open + 1;
  while (tcp.closes == closes && cycle < 400_000) wait_cycles(4);
  tcp.tx_ready_percent = 100;
  check(close_requests.size() != 0 && close_requests[$] == 1, $sformatf(
        "the close withdrew the Request (%0d requests cut)",
        close_requests.size() == 0 ? 0 : close_requests[$]));
  wait_feeds();
  expect_complete(800_000);
  check(refmodel.losses == 0, "no LOSS");
  wait_cycles(200);

  // REQUESTS and the status count since the join follow the requests that the server received
  counters_t.predict_recovery(dram.write_errors_sent + dram.read_errors_sent, expected);
  read(REG_RECOVERY_COUNTERS + 12'(4 * RC_REQUESTS), value);
  check(u64_t'(value) == expected[RC_REQUESTS], $sformatf(
        "REQUESTS reads %0d, %0d requests reached the server", value, expected[RC_REQUESTS]));
  read(REG_REQUESTS, value);
  check(u64_t'(value) == expected[RC_REQUESTS], $sformatf(
        "status REQUESTS reads %0d, %0d requests reached the server", value,
        expected[RC_REQUESTS]));
  check_request_counters();
  check_counters(RECOVERY_COUNTERS'(7) << RC_REQUESTS);
endtask
