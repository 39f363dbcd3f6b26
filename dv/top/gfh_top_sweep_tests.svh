// Directed cases from the random sweep

// Requests whose first sequence lies in a range, oldest first
function automatic void run_requests(u64_t first, u64_t last, ref int found[$]);
  found.delete();
  foreach (farm.log[i])
    if (farm.log[i].valid && farm.log[i].first >= first && farm.log[i].first <= last)
      found.push_back(i);
endfunction

// Messages of 1,400 bytes, so that a request reaches no more than 46 sequences above N. At N,
// 40 messages lost on both lines that no server has hold the output, and once their request has
// timed out, a run of 1,020 is lost on both lines one live message above them. Thirty-two single
// losses beyond the request window then fill the gap table. Line B brings the lost messages at N
// two at a time, and each step lets the block ask for the next part of the run. The run is not
// answered up to the end of the first part above the reach of its first request. The later parts
// are answered inside the run's gap, dropped as splits and asked again after their timeouts, so
// the entries hold many small parts of one gap as requests and next levels, and no two may
// overlap (OneOwner). Every message must come out with no LOSS once the gaps are answered.
task test_run_parts_at_reach();
  localparam int unsigned Timeout = 6_000;
  localparam int unsigned Steps = 12;
  gfh_datagram blockers[$];
  int asked[$];
  int next_blocker = 0;
  bit answering = 1'b0;
  u64_t run_first, run_last, reach_end, deadline;
  logic [31:0] splits, merges, losses;

  start(4'b0001, 1_200);
  publisher.min_length = 1_400;
  publisher.max_length = 1_400;
  write(REG_TICK_CYCLES, 100);
  write(REG_PACE_RATE, 64);
  write(REG_PACE_BURST, 64);
  write(REG_PACE_OUTSTANDING, 8);
  write(REG_REQUEST_TIMEOUT, Timeout);
  write(REG_BACKOFF, 20_000);
  write(REG_ATTEMPTS, 15);
  go_live(4'b0001);
  wait_lines_idle();
  wait_cycles(500);

  // Lose the messages at N, and once their request has timed out, the run above one live
  // message, none of them answered
  for (int i = 0; i < 40; i++) begin
    blockers.push_back(publisher.datagram(1));
    farm.withheld[blockers[i].seq] = 1'b1;
  end
  send_both(publisher.datagram(1), cycle);
  wait_cycles(Timeout + 1_000);
  run_first = publisher.current.next_seq;
  for (int i = 0; i < 1_020; i++) void'(publisher.datagram(1));
  run_last = publisher.current.next_seq - 1;
  for (u64_t seq = run_first; seq <= run_last; seq++) farm.withheld[seq] = 1'b1;
  send_both(publisher.datagram(1), cycle);
  $display("[%0d] %0d to %0d lost at N, run %0d to %0d lost", cycle, blockers[0].seq,
           blockers[$].seq, run_first, run_last);

  // Lose single messages beyond the request window
  for (int i = 0; i < 32; i++) begin
    wait_cycles(200);
    void'(publisher.datagram(1));
    send_both(publisher.datagram(1), cycle);
  end
  $display("[%0d] 32 single losses beyond the request window", cycle);
  run_requests(run_first, run_last, asked);
  reach_end = asked.size() != 0 ? farm.log[asked[0]].first + farm.log[asked[0]].count - 1 :
      run_first;

  // Bring two messages at N on line B at a time, and wait for each new part of the run and its
  // end. The run is answered from the end of the first part above the reach.
  deadline = cycle + 400_000;
  for (int step = 0; step < int'(Steps) && cycle < deadline; step++) begin
    int asked_before;
    run_requests(run_first, run_last, asked);
    asked_before = asked.size();
    for (int i = 0; i < 2 && next_blocker < blockers.size(); i++) begin
      send_line(SRC_LINE_B, model_b.frame(blockers[next_blocker], cycle));
      next_blocker++;
      wait_cycles(50);
    end
    while (asked.size() == asked_before && cycle < deadline) begin
      wait_cycles(50);
      run_requests(run_first, run_last, asked);
    end
    if (asked.size() == asked_before) break;
    $display("[%0d] step %0d: output at %0d, %0d requests in the run, the last %0d+%0d", cycle,
             step, refmodel.next_seq, asked.size(), farm.log[asked[$]].first,
             farm.log[asked[$]].count);
    foreach (asked[i])
      if (!answering && farm.log[asked[i]].first > reach_end) begin
        answering = 1'b1;
        for (u64_t seq = farm.log[asked[i]].first + farm.log[asked[i]].count; seq <= run_last;
             seq++)
          farm.withheld.delete(seq);
      end
    wait_cycles(Timeout + 2_000);
  end
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_GAP_SPLITS_REFUSED), splits);
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_GAP_MERGES), merges);
  $display("[%0d] %0d requests in the run, GAP_SPLITS_REFUSED %0d, GAP_MERGES %0d", cycle,
           asked.size(), splits, merges);
  check(asked.size() >= int'(Steps), $sformatf("the run was asked for %0d times or more (%0d)",
                                              Steps, asked.size()));
  check(merges != 0, $sformatf("the gap table was full (GAP_MERGES %0d)", merges));
  check(splits != 0, $sformatf("answers inside the run were dropped as splits (%0d)", splits));

  // Answer everything and let the output finish
  farm.withheld.delete();
  while (next_blocker < blockers.size()) begin
    send_line(SRC_LINE_B, model_b.frame(blockers[next_blocker], cycle));
    next_blocker++;
    wait_cycles(50);
  end
  expect_complete(1_000_000);
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_LOSSES), losses);
  check(refmodel.losses == 0 && losses == 0, $sformatf("no LOSS (LOSSES %0d)", losses));
endtask

// Dispatch of the sweep cases, ahead of the test table of the build
function automatic bit sweep_case(string name);
  return name inside {"run_parts_at_reach"};
endfunction

task run_sweep();
  case (test_name)
    "run_parts_at_reach": test_run_parts_at_reach();
    default: ;
  endcase
  end_test();
endtask
