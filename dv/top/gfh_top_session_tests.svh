// Session tests of both builds

// Wait until the block has adopted a session and its drain has ended
task wait_adopted(int sessions, u64_t limit);
  logic [31:0] status;
  u64_t start_cycle = cycle;
  status = '1;
  while ((refmodel.sessions < sessions || status[9]) && cycle - start_cycle < limit) begin
    wait_cycles(200);
    read(REG_STATUS, status);
  end
  check(refmodel.sessions == sessions && !status[9], $sformatf(
        "session %0d adopted and the drain before it ended (%0d SESSION records, STATUS %h)",
        sessions, refmodel.sessions, status));
endtask

// Late datagrams of the first and second sessions after the third is adopted. Every session
// adopted since the join is remembered, so each late datagram is dropped and counted under
// OTHER_SESSION, and none starts a session change.
task test_session_late_first();
  gfh_datagram late_first[$], late_second[$];
  session_t first, second, third;
  rx_counts_t rx_before[3], rx_after[3];
  recovery_counts_t recovery_before, recovery_after;
  logic [31:0] status, irq_status;
  int unsigned polls, changed;
  int epoch_before;
  start();
  use_counter_model();
  go_live();
  first = publisher.current.id;
  feed(20, 4, 200);

  // Second and third sessions, each adopted once both lines show it
  second = gfh_publisher::session_name(seed * 100 + 71);
  third  = gfh_publisher::session_name(seed * 100 + 72);
  publisher.start_session(second);
  feed(20, 4, 200);
  wait_adopted(2, 200_000);
  publisher.start_session(third);
  feed(20, 4, 200);
  wait_adopted(3, 200_000);
  wait_lines_idle();
  wait_cycles(500);
  epoch_before = refmodel.epoch;
  $display("[%0d] sessions %h, %h and %h adopted, epoch %0d", cycle, first, second, third,
           epoch_before);

  // Late copies of messages the first two sessions published
  publisher.replay(first, 30, 8, late_first);
  publisher.replay(second, 40, 8, late_second);
  check(late_first.size() != 0 && late_second.size() != 0, "late datagrams built");
  read_counters(rx_before, recovery_before);
  write(REG_IRQ_ENABLE, 32'h0);
  write(REG_IRQ_STATUS, IRQ_ALL);

  // The second session on line A, then the first on line B alone, as a lagging line would carry
  // it, then the first on both lines
  send_line(SRC_LINE_A, model_a.frame(late_second[0], cycle));
  wait_lines_idle();
  wait_cycles(300);
  send_line(SRC_LINE_B, model_b.frame(late_first[0], cycle));
  wait_lines_idle();
  wait_cycles(300);
  send_both(late_first[0], cycle);
  $display("[%0d] late datagram of %h at %0d sent on line A, then of %h at %0d on line B %s",
           cycle, second, late_second[0].seq, first, late_first[0].seq, "and on both lines");

  // The block stays in the third session while the third session keeps publishing
  fork
    feed(30, 4, 200);
  join_none
  polls = 0;
  changed = 0;
  while (polls < 400) begin
    read(REG_STATUS, status);
    polls++;
    if (status[9] || status[7:6] != 2'(epoch_before)) begin
      if (changed == 0) $display("[%0d] STATUS %h after the late datagrams", cycle, status);
      changed++;
    end
  end
  check(changed == 0, $sformatf(
        "DRAINING stays clear and EPOCH stays %0d after the late datagrams (%0d of %0d reads)",
        epoch_before, changed, polls));
  read(REG_IRQ_STATUS, irq_status);
  check(!irq_status[IRQ_SESSION], $sformatf("SESSION not raised by a late datagram (%h)",
                                            irq_status));
  wait_feeds();
  wait_lines_idle();
  wait_cycles(500);
  read_counters(rx_after, recovery_after);
  check(rx_after[SRC_LINE_A][RX_OTHER_SESSION] - rx_before[SRC_LINE_A][RX_OTHER_SESSION] == 2,
        $sformatf("line A OTHER_SESSION counts its two late datagrams (%0d)",
                  rx_after[SRC_LINE_A][RX_OTHER_SESSION] - rx_before[SRC_LINE_A][RX_OTHER_SESSION]
        ));
  check(rx_after[SRC_LINE_B][RX_OTHER_SESSION] - rx_before[SRC_LINE_B][RX_OTHER_SESSION] == 2,
        $sformatf("line B OTHER_SESSION counts its two late datagrams (%0d)",
                  rx_after[SRC_LINE_B][RX_OTHER_SESSION] - rx_before[SRC_LINE_B][RX_OTHER_SESSION]
        ));
  check(recovery_after[RC_SESSION_CHANGES] == recovery_before[RC_SESSION_CHANGES], $sformatf(
        "SESSION_CHANGES stays %0d (%0d)", recovery_before[RC_SESSION_CHANGES],
        recovery_after[RC_SESSION_CHANGES]));

  // The third session runs on to its last message, and no further SESSION record comes
  expect_complete(400_000);
  check(refmodel.sessions == 3, $sformatf("three SESSION records (%0d)", refmodel.sessions));
  check(refmodel.epoch == epoch_before, $sformatf("epoch stays %0d", epoch_before));
  check_counters();
endtask

// Issue LEAVE with a STATUS and an IRQ_STATUS read queued behind it, then poll STATUS back to
// back until LEAVING clears. STATE must keep the value it had at the LEAVE while LEAVING is set.
task leave_from(int unsigned state, string name, output u64_t leaving_cycles);
  logic [31:0] status, irq_status;
  int unsigned leave_ticket, status_ticket, irq_ticket, polls, wrong;
  u64_t leave_cycle, quiet_cycle;
  int unsigned reads_before;
  int idle_records;
  read(REG_STATUS, status);
  check(status[1:0] == 2'(state) && !status[8], $sformatf("STATE reads %s before the LEAVE (%h)",
                                                          name, status));
  write(REG_IRQ_ENABLE, 32'h0);
  write(REG_IRQ_STATUS, IRQ_ALL);
  reads_before = dram.reads_accepted;
  leave_ticket = csr.push(1'b1, REG_CMD, 32'h2, 4'hf);
  status_ticket = csr.push(1'b0, REG_STATUS, '0, '0);
  irq_ticket = csr.push(1'b0, REG_IRQ_STATUS, '0, '0);
  while (csr.completed_count <= leave_ticket) wait_cycles(1);
  leave_cycle  = cycle;
  cancel_cycle = cycle;
  refmodel.leave();
  while (csr.completed_count <= irq_ticket) wait_cycles(1);
  status = csr.done[status_ticket].data;
  irq_status = csr.done[irq_ticket].data;
  $display("[%0d] LEAVE in %s answered at %0d, STATUS %h read at %0d, IRQ_STATUS %h", cycle, name,
           csr.done[leave_ticket].completed, status, csr.done[status_ticket].accepted, irq_status);
  check(status[8] && status[1:0] == 2'(state), $sformatf(
        "first read after a LEAVE in %s: LEAVING set and STATE still %s (%h)", name, name, status));
  check(!irq_status[IRQ_IDLE] && !irq_status[IRQ_CMD_ERROR], $sformatf(
        "LEAVE in %s taken, and IDLE not raised at it (%h)", name, irq_status));

  // Poll until LEAVING clears
  polls = 0;
  wrong = 0;
  quiet_cycle = cycle;
  status[8] = 1'b1;
  while (status[8] && cycle - leave_cycle < 400_000) begin
    if (dram.read_q.size() != 0 || dram.writes_outstanding != 0 || out_tvalid) quiet_cycle = cycle;
    read(REG_STATUS, status);
    read(REG_IRQ_STATUS, irq_status);
    polls++;
    if (status[8] && (status[1:0] != 2'(state) || irq_status[IRQ_IDLE])) begin
      if (wrong == 0)
        $display("[%0d] while LEAVING: STATUS %h, IRQ_STATUS %h", cycle, status, irq_status);
      wrong++;
    end
  end
  leaving_cycles = cycle - leave_cycle;
  $display("[%0d] LEAVING held %0d cycles, %0d of them after the output and DRAM were idle, %s %0d",
           cycle, leaving_cycles, cycle - quiet_cycle, "DRAM reads during the leave",
           dram.reads_accepted - reads_before);
  check(wrong == 0, $sformatf(
        "while LEAVING after a LEAVE in %s, STATE reads %s and IDLE is not raised (%0d of %0d wrong)",
        name, name, wrong, polls));
  // Hold is empty at these leaves, so only the walk of its window remains once the output and
  // the DRAM are idle. The poll granularity only adds to the measured figure.
  check(cycle - quiet_cycle <= 1_040, $sformatf(
        "LEAVING clears within 1,040 cycles of the output and DRAM going idle, LEAVE in %s (%0d)",
        name, cycle - quiet_cycle));
  check(!status[8] && status[1:0] == STATE_IDLE, $sformatf(
        "LEAVING clears with STATE IDLE after a LEAVE in %s (%h after %0d cycles)", name, status,
        leaving_cycles));
  check(dram.read_q.size() == 0 && dram.writes_outstanding == 0 && !out_tvalid, $sformatf(
        "DRAM answered and output empty once STATE reads IDLE after a LEAVE in %s", name));
  read(REG_IRQ_STATUS, irq_status);
  check(irq_status[IRQ_IDLE], $sformatf("IDLE raised after a LEAVE in %s (%h)", name, irq_status));
  refmodel.left();
  idle_records = records.size();
  wait_cycles(3_000);
  check(records.size() == idle_records, $sformatf("no record after IDLE, LEAVE in %s", name));
endtask

// LEAVE in WAIT_LIVE, before any datagram of the session, or in LIVE with both lines carrying
// frames and the output slowed, with register accesses in the first cycles of each state on the
// way, and a join that works after it
task test_leave_in(int unsigned state);
  u64_t waited;
  start();
  write(REG_LINE_DOWN_TIMEOUT, 1_000_000);
  if (state == STATE_WAIT_LIVE) begin
    join_session(1'b1, '0, publisher.current.next_seq, 4'b0011);
    wait_cycles(200);
    leave_from(STATE_WAIT_LIVE, "WAIT_LIVE", waited);
  end else begin
    go_live();
    out.ready_percent = 50;
    fork
      feed(400, 6, 90);
    join_none
    wait_cycles(3_000 + rng.below(200));
    leave_from(STATE_LIVE, "LIVE", waited);
    stop_feeds();
    wait_lines_idle();
    out.ready_percent = 100;
  end

  // The block joins and runs again
  write(REG_IRQ_ENABLE, 32'hfff);
  go_live();
  feed(40, 4, 200);
  expect_complete(200_000);
endtask

// The block leaves reset at the second rising edge after rst_ni rises, and its registered
// readies rise at the third. In the cycle after the third edge the line receivers are ready and
// a read that has waited through the reset is taken, and in the cycle before it neither.
task test_reset_ready_first_cycle();
  int unsigned ticket;
  logic [3:0] in_reset, after_reset;
  int ready_at, taken_at;
  apply_reset();
  wait_cycles(100);
  for (int round = 0; round < 4; round++) begin
    // Queue the read once rst_ni is low, so that it waits through the reset
    fork
      apply_reset(3 + round);
    join_none
    wait (rst_n == 1'b0);
    ticket = csr.push(1'b0, REG_ID, '0, '0);
    wait (rst_n == 1'b1);
    @(posedge clk);

    // Sample mid-cycle, in the last cycle of reset, in the cycle after it and from the third edge
    @(negedge clk);
    in_reset = {line_a_tready, line_b_tready, csr_arvalid, csr_arready};
    @(posedge clk);
    @(negedge clk);
    after_reset = {line_a_tready, line_b_tready, csr_arvalid, csr_arready};
    @(posedge clk);
    ready_at = -1;
    taken_at = -1;
    for (int after = 0; after < 8; after++) begin
      @(negedge clk);
      if (ready_at < 0 && line_a_tready && line_b_tready) ready_at = after;
      if (taken_at < 0 && csr_arvalid && csr_arready) taken_at = after;
    end
    while (csr.completed_count <= ticket) wait_cycles(1);
    $display("[%0d] reset %0d: receivers ready in cycle %0d and the read taken in cycle %0d %s",
             cycle, round, ready_at, taken_at, "after the third edge");
    check(in_reset == 4'b0010, $sformatf(
          "reset %0d: readies low in the last cycle of reset with the read presented (%b)", round,
          in_reset));
    check(after_reset == 4'b0010, $sformatf(
          "reset %0d: readies still low in the first cycle after reset with the read presented (%b)",
          round, after_reset));
    check(ready_at == 0, $sformatf(
          "reset %0d: both line receivers ready in the cycle after the third edge (cycle %0d)",
          round, ready_at));
    check(taken_at == 0, $sformatf(
          "reset %0d: the waiting read taken in the cycle after the third edge (cycle %0d)", round,
          taken_at));
    check(csr.done[ticket].response == 2'b00 && csr.done[ticket].data[31:8] == 24'h474648,
          $sformatf("reset %0d: the read returns ID (%h)", round, csr.done[ticket].data));
    wait_cycles(20 + rng.below(50));
  end
endtask
