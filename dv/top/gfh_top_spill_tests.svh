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

// Small rings during a slow catch-up, so that the spill ring drops a run of live messages, the
// merge keeps some of them in hold while the ring holds fewer than SPILL_LOW_WATER, and then sends
// later ones to the ring again, which still drops them. Every dropped sequence stored nowhere must
// be covered by a LOSS, and the drain must go on to the end.
task test_spill_loss_hold_in_run();
  int previous_loss, found = -1;
  logic [31:0] status;
  start(4'b0011, 1_000);
  foreach (farm.servers[i]) farm.servers[i].jitter = 1_500;
  publisher.min_length = 64;
  publisher.max_length = 256;
  write(REG_DATA_RING_SIZE_LO, 32'h0000_1000);
  write(REG_INDEX_RING_SIZE_LO, 32'h0000_1000);
  write(REG_SPILL_LOW_WATER, 15);
  write(REG_PACE_RATE, 120);

  // Give the model the ring sizes, which the register steps of build T do not pass on
  refmodel.spill_data_bytes = 64'h1000;
  refmodel.spill_index_entries = 64'h1000 >> 5;
  refmodel.allow_spill_loss = 1'b1;
  prepublish(1_070);
  join_session(1'b1, '0, 1, 4'b0011);
  feed(480, 1, 100);
  expect_complete(1_000_000);
  read(REG_IRQ_STATUS, status);
  check(status[IRQ_SPILL_LOSS], "SPILL_LOSS raised");

  // Find a LOSS of spill drops that follows several messages delivered after an earlier LOSS
  previous_loss = -1;
  foreach (records[i]) begin
    if (records[i].user.kind != REC_LOSS) continue;
    if (found < 0 && previous_loss >= 0 && i - previous_loss > 2
        && refmodel.spill_lost.exists(records[i].user.seq)) begin
      found = i;
      $display("[%0d] LOSS %0d to %0d, %0d messages, then LOSS %0d to %0d", cycle,
               records[previous_loss].user.seq, records[previous_loss].word(),
               i - previous_loss - 1, records[i].user.seq, records[i].word());
    end
    previous_loss = i;
  end
  check(found >= 0, "a LOSS of spill drops after messages delivered inside the run");
endtask
