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
  return name inside {"shuffled_answers_pace", "ordered_answers_pace", "random_all_answer_at_next"};
endfunction

task run_traced();
  case (test_name)
    "shuffled_answers_pace": test_traced_answers_pace(1'b1);
    "ordered_answers_pace": test_traced_answers_pace(1'b0);
    "random_all_answer_at_next": test_random_all_answer_at_next();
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
