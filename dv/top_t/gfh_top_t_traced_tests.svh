// Traced cases of the build T random runs

// Catch-up case of the performance targets. The engine fills every beat, because with beats
// split at random it carries about 4.5 bytes a cycle, less than the 4.7 that 464-byte messages
// at 6 per microsecond need.
task test_traced_answers_pace(bit shuffled);
  tcp.random_splits = 1'b0;
  test_answers_pace(shuffled);
endtask

// Dispatch of the traced cases, ahead of the test table of the build
function automatic bit traced_case(string name);
  return name inside {"shuffled_answers_pace", "ordered_answers_pace", "random_all_answer_at_next",
                      "run_rest_after_resolve"};
endfunction

task run_traced();
  case (test_name)
    "shuffled_answers_pace": test_traced_answers_pace(1'b1);
    "ordered_answers_pace": test_traced_answers_pace(1'b0);
    "random_all_answer_at_next": test_random_all_answer_at_next();
    "run_rest_after_resolve": test_run_rest_after_resolve();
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
