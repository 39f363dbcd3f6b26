// Store and stamp tests of build U

// Put one datagram on line B alone, through its model
task send_line_b(gfh_datagram dgram, u64_t at);
  gfh_frame frames[$];
  model_b.send(dgram, at, frames);
  foreach (frames[i]) line_b.schedule(frames[i]);
endtask

// Line A loses every fourth datagram of the live feed during a slow catch-up, while line B
// carries all of them 4,000 cycles later. Line A's gaps fill the gap table to its 32 entries,
// so further gaps merge with their neighbours over sequences whose line A copies went to the
// spill ring, and line B's copies of those sequences then arrive. Every sequence must be
// delivered once, with no LOSS, and every counter must match the counter model.
task test_full_table_spilled_copies();
  logic [31:0] merges, splits;
  int lost_on_a = 0;
  start();
  use_counter_model();
  write(REG_PACE_RATE, 1);
  write(REG_SKEW_WINDOW, 100);
  model_b.skew = 4_000;
  line_a.duty_percent = 100;
  line_b.duty_percent = 100;
  prepublish(1_500);
  join_session(1'b1, '0, 1, 4'b0011);
  for (int i = 0; i < 160; i++) begin
    gfh_datagram dgram = publisher.datagram(4);
    if (i % 4 == 3) begin
      send_line_b(dgram, cycle);
      lost_on_a++;
    end else send_both(dgram, cycle);
    wait_cycles(150);
  end
  wait_lines_idle();
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_GAP_MERGES), merges);
  counter_read(REG_RECOVERY_COUNTERS + 12'(4 * RC_GAP_SPLITS_REFUSED), splits);
  $display("[%0d] %0d datagrams lost on line A, GAP_MERGES %0d, GAP_SPLITS_REFUSED %0d", cycle,
           lost_on_a, merges, splits);
  check(merges != 0, $sformatf("the gap table filled and merged gaps (GAP_MERGES %0d)", merges));

  // Finish the catch-up at a higher rate
  write(REG_PACE_RATE, 200);
  expect_complete(1_500_000);
  check(refmodel.losses == 0, "no LOSS");
  check_random_counters(1'b0);
endtask
