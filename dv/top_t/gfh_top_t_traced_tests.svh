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
  return name inside {"shuffled_answers_pace", "ordered_answers_pace"};
endfunction

task run_traced();
  case (test_name)
    "shuffled_answers_pace": test_traced_answers_pace(1'b1);
    "ordered_answers_pace": test_traced_answers_pace(1'b0);
    default: ;
  endcase
  end_test();
endtask
