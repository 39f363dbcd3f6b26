// Spill tests of both builds

// A late join with spilled live messages and one DRAM error response, on a write or a read of the
// spill ring. The affected messages are requested again and everything is delivered, and the block
// must then switch to cut-through at the next live message at N.
task test_dram_error_switchover(bit read_error);
  bit reached;
  int unsigned beats;
  start();
  prepublish(1_100);
  join_session(1'b1, '0, 1, 4'b0011);
  fork
    feed(120, 4, 150);
  join_none

  // Fail one burst once the ring has taken some data
  if (read_error) begin
    while (dram.read_beats < 40) wait_cycles(1);
    dram.fail_next_reads(1);
    while (dram.read_errors_sent == 0) wait_cycles(1);
  end else begin
    while (dram.write_beats < 40) wait_cycles(1);
    dram.fail_next_writes(1);
    while (dram.write_errors_sent == 0) wait_cycles(1);
  end
  beats = read_error ? dram.read_beats : dram.write_beats;
  $display("[%0d] %s error response given after %0d beats", cycle, read_error ? "read" : "write",
           beats);
  wait_feeds();
  expect_complete(1_000_000);

  // Keep live messages coming and wait for the switch
  fork
    feed(60, 2, 2_000);
  join_none
  wait_state(STATE_LIVE, 110_000, reached);
  check(reached, $sformatf("block reached LIVE after the DRAM %s error",
                           read_error ? "read" : "write"));
  wait_feeds();
  expect_complete(200_000);
  check(refmodel.losses == 0, "no LOSS");
endtask
