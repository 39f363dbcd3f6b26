// Session, end and leave tests of the build U testbench

// Find the first record of a kind, or -1
function automatic int find_record(record_e kind, int from = 0);
  for (int i = from; i < records.size(); i++) if (records[i].user.kind == kind) return i;
  return -1;
endfunction

// End of session repeated while the first end waits in line A's buffer. Line A misses a datagram
// and holds the next one, of many messages, in the skew window, so its claims fill and the end
// behind them waits. On line A the repeat is decoded while the first end waits, which must keep
// its own time. On line B nothing waits ahead of the repeat, so it takes effect first and the
// record carries line B and the time of the repeat.
task test_end_repeat(bit other_line);
  gfh_datagram lost, ahead, ending;
  gfh_frame first_end, repeat_end;
  int lengths [$];
  bit reached;
  int index;
  start();
  write(REG_LINE_DOWN_TIMEOUT, 1_000_000);
  write(REG_SKEW_WINDOW, 3_000);
  write(REG_GAP_WAIT, 3_000);
  go_live();
  feed(6, 4, 200);
  wait_lines_idle();
  wait_cycles(500);

  // Line A skips a datagram and holds the next, with the end behind it
  lost = publisher.datagram(4);
  for (int m = 0; m < 16; m++) lengths.push_back(12);
  ahead  = publisher.datagram_of(lengths);
  ending = publisher.end_of_session();
  send_line(SRC_LINE_A, model_a.frame(ahead, cycle));
  first_end = model_a.frame(ending, cycle);
  send_line(SRC_LINE_A, first_end);
  wait_cycles(300);
  repeat_end = other_line ? model_b.frame(ending, cycle) : model_a.frame(ending, cycle);
  send_line(other_line ? SRC_LINE_B : SRC_LINE_A, repeat_end);
  wait_lines_idle();
  $display(
      "[%0d] line A skips %0d and holds %0d, first end at time %0d, repeat on line %s at time %0d",
      cycle, lost.seq, ahead.seq, first_end.ingress_time, other_line ? "B" : "A",
      repeat_end.ingress_time);

  // Line B fills the gap once the skew window is over
  wait_cycles(4_000);
  send_line(SRC_LINE_B, model_b.frame(lost, cycle));
  send_line(SRC_LINE_B, model_b.frame(ahead, cycle));
  wait_state(STATE_IDLE, 200_000, reached);
  check(reached, "block returned to IDLE");
  wait_cycles(500);
  refmodel.finish(publisher.current.next_seq, 1'b1);
  check(refmodel.ends == 1, "END_OF_SESSION sent");

  index = find_record(REC_END_OF_SESSION);
  check(index >= 0, "END_OF_SESSION found");
  if (other_line)
    check(
        records[index].user.source == SRC_LINE_B
          && records[index].user.ingress_time == repeat_end.ingress_time,
        $sformatf(
        "END_OF_SESSION has the line and time of the repeat on line B (line %0d time %0d)",
        records[index].user.source,
        records[index].user.ingress_time
        ));
  else
    check(
        records[index].user.source == SRC_LINE_A
          && records[index].user.ingress_time == first_end.ingress_time,
        $sformatf(
        "END_OF_SESSION has the time of the first end, not of its repeat (line %0d time %0d)",
        records[index].user.source,
        records[index].user.ingress_time
        ));
endtask

// Register accesses in the first cycles of each state of a leave and of the join after it
task test_leave_register_states();
  logic [31:0] status, irq_status;
  int unsigned leave_ticket, status_ticket, join_ticket, filter_ticket, irq_ticket;
  int unsigned polls, wrong;
  bit idle_seen;
  u64_t leave_cycle, idle_cycle;
  int output_records;
  start();
  prepublish(3_000);
  join_session(1'b1, '0, 1, 4'b0011);

  // Right after the join: WAIT_LIVE, and a second JOIN is refused
  read(REG_STATUS, status);
  check(status[1:0] == STATE_WAIT_LIVE && !status[8], $sformatf(
        "STATE reads WAIT_LIVE after the join (%h)", status));
  write(REG_IRQ_ENABLE, 32'h0);
  write(REG_IRQ_STATUS, IRQ_ALL);
  write(REG_CMD, 32'h1);
  read(REG_IRQ_STATUS, irq_status);
  check(irq_status[IRQ_CMD_ERROR], "JOIN refused in WAIT_LIVE");

  // Build a spill backlog and slow the DRAM, so the leave has a ring to read back
  feed(60, 8, 100);
  read(REG_STATUS, status);
  check(status[1:0] == STATE_CATCHUP, $sformatf("STATE reads CATCHUP before the leave (%h)", status
        ));
  dram.set_backpressure(60, 60, 2, 150);
  write(REG_IRQ_STATUS, IRQ_ALL);
  write(REG_IRQ_ENABLE, 32'h1 << IRQ_IDLE);

  // LEAVE with a status read, a JOIN and a filter write queued right behind it
  leave_ticket = csr.push(1'b1, REG_CMD, 32'h2, 4'hf);
  status_ticket = csr.push(1'b0, REG_STATUS, '0, '0);
  join_ticket = csr.push(1'b1, REG_CMD, 32'h1, 4'hf);
  filter_ticket = csr.push(1'b1, REG_LINE_A_GROUP, GROUP_A, 4'hf);
  irq_ticket = csr.push(1'b0, REG_IRQ_STATUS, '0, '0);
  while (csr.completed_count <= leave_ticket) wait_cycles(1);
  leave_cycle  = cycle;
  cancel_cycle = cycle;
  refmodel.leave();
  while (csr.completed_count <= irq_ticket) wait_cycles(1);
  $display("[%0d] LEAVE answered at %0d, status read issued at %0d", cycle,
           csr.done[leave_ticket].completed, csr.done[status_ticket].issued);
  status = csr.done[status_ticket].data;
  check(status[8] && status[1:0] == STATE_CATCHUP, $sformatf(
        "first read after LEAVE: LEAVING set and STATE still CATCHUP (%h)", status));
  check(csr.done[join_ticket].response == 2'b00 && csr.done[irq_ticket].data[IRQ_CMD_ERROR],
        "JOIN while LEAVING refused with CMD_ERROR");
  check(csr.done[filter_ticket].response == 2'b10, $sformatf(
        "filter write while LEAVING answered SLVERR (%0d)", csr.done[filter_ticket].response));
  check(!csr.done[irq_ticket].data[IRQ_IDLE], "IDLE not raised at the LEAVE");

  // Poll STATUS back to back until it reads IDLE
  idle_seen = 1'b0;
  polls = 0;
  wrong = 0;
  while (!idle_seen && cycle - leave_cycle < 400_000) begin
    read(REG_STATUS, status);
    polls++;
    if (status[8]) begin
      if (status[1:0] != STATE_CATCHUP || irq) begin
        if (wrong == 0) $display("[%0d] while LEAVING: STATUS %h, irq %0d", cycle, status, irq);
        wrong++;
      end
    end else begin
      idle_seen  = 1'b1;
      idle_cycle = cycle;
    end
  end
  check(wrong == 0, $sformatf(
        "while LEAVING, STATE reads CATCHUP and IDLE is not raised (%0d of %0d reads wrong)",
        wrong,
        polls
        ));
  check(idle_seen, "LEAVING clears");
  $display("[%0d] LEAVING cleared after %0d cycles and %0d reads", cycle, idle_cycle - leave_cycle,
           polls);
  check(polls > 2, "LEAVING lasted while the ring was read back");
  check(status[1:0] == STATE_IDLE, $sformatf("STATE reads IDLE once LEAVING clears (%h)", status));
  check(dram.read_q.size() == 0 && dram.writes_outstanding == 0 && !out_tvalid,
        "DRAM answered and output empty when STATE reads IDLE");
  wait_cycles(2);
  check(irq, "IDLE raised with STATE");
  refmodel.left();
  output_records = records.size();

  // First accesses in IDLE: a filter write and a JOIN are taken
  dram.set_backpressure(100, 100, 0, 0);
  write(REG_LINE_A_GROUP, GROUP_A);
  write(REG_IRQ_ENABLE, 32'h0);
  write(REG_IRQ_STATUS, IRQ_ALL);
  join_session(1'b1, '0, 1, 4'b0011);
  read(REG_STATUS, status);
  read(REG_IRQ_STATUS, irq_status);
  check(status[1:0] == STATE_WAIT_LIVE && !irq_status[IRQ_CMD_ERROR], $sformatf(
        "JOIN taken right after IDLE (%h)", status));
  check(records.size() == output_records, "no record between IDLE and the new join");
  feed(60, 4, 300);
  expect_complete(1_000_000);
endtask

// A further session appears while the old one drains. Its datagrams are dropped and counted until
// the drain ends, and it is adopted from its first datagram after that.
task test_session_change_mid_drain();
  rx_counts_t rx_before[3], rx_after[3];
  recovery_counts_t recovery;
  logic [31:0] status;
  session_t second, third;
  u64_t third_start, drain_start, drain_end, first_after, bytes_in_drain, delta;
  int index, third_index, adopted_from;
  int dropped_low[2], dropped_high[2];
  bit reached;
  start();
  write(REG_PACE_RATE, 10);
  prepublish(3_000);
  join_session(1'b1, '0, 1, 4'b0011);
  feed(400, 8, 100);

  // Second session, with the output slowed to make the drain of the first long
  second = gfh_publisher::session_name(seed * 100 + 91);
  third  = gfh_publisher::session_name(seed * 100 + 92);
  publisher.start_session(second);
  prepublish(40);
  out.ready_percent = 20;
  fork
    feed(100_000, 4, 200);
  join_none
  reached = 1'b0;
  while (!reached && cycle < 3_000_000) begin
    read(REG_STATUS, status);
    reached = status[9];
  end
  check(reached, "DRAINING set by the second session");
  drain_start = cycle;
  wait_cycles(1_000);
  stop_feeds();
  wait_lines_idle();
  read_counters(rx_before, recovery);

  // Third session at a rate that overfills a line buffer within the drain
  publisher.start_session(third);
  prepublish(30);
  third_start = cycle;
  $display("[%0d] third session starts, drain running since %0d", cycle, drain_start);
  fork
    feed(100_000, 8, 90);
  join_none
  reached = 1'b1;
  while (reached && cycle < 6_000_000) begin
    read(REG_STATUS, status);
    reached = status[9];
  end
  drain_end = cycle;
  check(!reached, "DRAINING clears");
  bytes_in_drain = 0;
  foreach (refmodel.frames[i])
    if (refmodel.frames[i].dgram != null && refmodel.frames[i].dgram.session == third
        && refmodel.frames[i].source == SRC_LINE_A && refmodel.frames[i].last_cycle < drain_end)
      bytes_in_drain += u64_t'(refmodel.frames[i].bytes.size());
  $display(
      "[%0d] drain ended %0d cycles after the third session started, with %0d bytes of it on line A",
      cycle, drain_end - third_start, bytes_in_drain);
  check(bytes_in_drain > 2 * 16_384,
        "the third session sent more than a line buffer holds during the drain");

  // The model takes the first datagram of a session as its start, so widen its window to the drain
  // and check the adoption here
  refmodel.join_margin = drain_end - third_start + 1_000;
  out.ready_percent = 100;
  wait_cycles(4_000);
  stop_feeds();
  feed(40, 4, 200);
  expect_complete(3_000_000);
  check(refmodel.sessions == 3, $sformatf("three SESSION records (%0d)", refmodel.sessions));

  // The third session is adopted from its first good datagram after the drain
  first_after = '1;
  foreach (refmodel.frames[i])
    if (refmodel.frames[i].good() && refmodel.frames[i].dgram != null
        && refmodel.frames[i].dgram.session == third && refmodel.frames[i].source != SRC_REPLAY
        && refmodel.frames[i].last_cycle > drain_end && refmodel.frames[i].last_cycle < first_after)
      first_after = refmodel.frames[i].last_cycle;
  third_index = -1;
  index = find_record(REC_SESSION);
  while (index >= 0) begin
    if (records[index].session() == third) third_index = index;
    index = find_record(REC_SESSION, index + 1);
  end
  check(third_index >= 0, "SESSION record of the third session");
  adopted_from = -1;
  foreach (refmodel.frames[i])
    if (refmodel.frames[i].dgram != null && refmodel.frames[i].dgram.session == third
        && refmodel.frames[i].source == records[third_index].user.source
        && refmodel.frames[i].ingress_time == records[third_index].user.ingress_time)
      adopted_from = i;
  check(adopted_from >= 0, "SESSION record of the third session names one of its datagrams");
  $display(
      "[%0d] third session adopted from a frame that ended at %0d, first after the drain at %0d",
      cycle, refmodel.frames[adopted_from].last_cycle, first_after);
  check(
      refmodel.frames[adopted_from].last_cycle + 200 > drain_end
        && refmodel.frames[adopted_from].last_cycle <= first_after + 200,
      "third session adopted from its first datagram after the drain");

  // Every good datagram of the third session that ended during the drain counts as OTHER_SESSION
  read_counters(rx_after, recovery);
  for (int line = 0; line < 2; line++) begin
    dropped_low[line]  = 0;
    dropped_high[line] = 0;
    foreach (refmodel.frames[i])
    if (refmodel.frames[i].good() && refmodel.frames[i].dgram != null
          && refmodel.frames[i].dgram.session == third
          && refmodel.frames[i].source == source_e'(line)) begin
      if (refmodel.frames[i].last_cycle + 200 < drain_end) dropped_low[line]++;
      if (refmodel.frames[i].last_cycle < drain_end + 200) dropped_high[line]++;
    end
    delta = rx_after[line][RX_OTHER_SESSION] - rx_before[line][RX_OTHER_SESSION];
    check(delta >= u64_t'(dropped_low[line]) && delta <= u64_t'(dropped_high[line]), $sformatf(
          "line %0d counts %0d datagrams of the third session as OTHER_SESSION, expected %0d to %0d",
          line,
          delta,
          dropped_low[line],
          dropped_high[line]
          ));
  end
endtask

// Equal arrival stamps on two lines with different framing. Each pair sends one datagram on both
// lines, timed so that the beats completing the first 16 bytes of its first message meet in one
// cycle. The model checks with exact sources that line A wins every such pair.
task test_equal_stamp_framings();
  int tags[4] = '{-1, 100, -1, 100};
  int options[4] = '{0, 0, 1, 3};
  int pairs = 0, equal = 0, b_won = 0;
  bit equal_seq[u64_t];
  start();
  refmodel.strict_source = 1'b1;
  line_a.duty_percent = 100;
  line_b.duty_percent = 100;
  go_live();
  for (int framing_a = 0; framing_a < 4; framing_a++)
    for (int framing_b = 0; framing_b < 4; framing_b++) begin
      if (framing_a == framing_b) continue;
      model_a.path.vlan = tags[framing_a];
      model_a.path.option_words = options[framing_a];
      model_b.path.vlan = tags[framing_b];
      model_b.path.option_words = options[framing_b];
      for (int length = 1; length <= 24; length++) begin
        gfh_datagram dgram;
        gfh_frame frame_a, frame_b;
        int beat_a, beat_b;
        u64_t at;
        wait_lines_idle();
        wait_cycles(40);
        dgram = publisher.datagram_of('{length, 20});
        at = cycle + 8;
        frame_a = model_a.frame(dgram, at);
        frame_b = model_b.frame(dgram, at);
        beat_a = (frame_a.payload_offset + dgram.message_offset[0] + (length < 16 ? length : 16) - 1)
            / 8;
        beat_b = (frame_b.payload_offset + dgram.message_offset[0] + (length < 16 ? length : 16) - 1)
            / 8;
        if (beat_a > beat_b) frame_b.not_before += u64_t'(beat_a - beat_b);
        else frame_a.not_before += u64_t'(beat_b - beat_a);
        line_a.schedule(frame_a);
        line_b.schedule(frame_b);
        wait_lines_idle();
        pairs++;
        if (frame_a.message_stamp_cycle(0) == frame_b.message_stamp_cycle(0)) begin
          equal++;
          equal_seq[dgram.seq] = 1'b1;
        end
      end
    end
  wait_cycles(200);
  $display("[%0d] %0d pairs sent, %0d with equal stamps", cycle, pairs, equal);
  check(equal * 10 >= pairs * 9, $sformatf("most pairs have equal stamps (%0d of %0d)", equal, pairs
        ));
  feed_heartbeat();
  expect_complete(100_000);
  foreach (records[i])
    if (records[i].user.kind == REC_MESSAGE && equal_seq.exists(
            records[i].user.seq
        ) && records[i].user.source != SRC_LINE_A) begin
      if (b_won < 5) $display("[%0d] line B won the equal pair at %0d", cycle, records[i].user.seq);
      b_won++;
    end
  check(b_won == 0, $sformatf("line A won every pair with equal stamps (line B won %0d)", b_won));
endtask

// Line receiver counter difference between two readings
function automatic u64_t rx_delta(const ref rx_counts_t counts_before[3],
                                  const ref rx_counts_t counts_after[3], input source_e source,
                                  input rx_counter_e counter);
  return counts_after[source][counter] - counts_before[source][counter];
endfunction

// Line A carries a datagram of two messages whose second length prefix is zero, with a UDP
// checksum that verifies, and line B carries it intact 500 cycles later. Line A's frame fails
// its framing and its first message is retracted, and both messages come from line B.
task test_zero_length_prefix();
  gfh_datagram dgram, shown;
  gfh_message empty;
  gfh_frame frame_a;
  rx_counts_t counts_before[3], counts_after[3];
  recovery_counts_t recovery_before, recovery_after;
  int retract, empty_records = 0, from_b = 0;
  start();
  go_live();
  wait_lines_idle();
  wait_cycles(500);
  read_counters(counts_before, recovery_before);

  // Line A shows the second message with no bytes
  model_b.skew = 500;
  dgram = publisher.datagram_of('{40, 40});
  shown = new();
  shown.session = dgram.session;
  shown.seq = dgram.seq;
  shown.kind = DG_DATA;
  shown.messages.push_back(dgram.messages[0]);
  empty = new();
  empty.seq = dgram.messages[1].seq;
  shown.messages.push_back(empty);
  frame_a = model_a.frame(shown, cycle);
  check(frame_a.framing_error, "line A's frame is marked as a framing error");
  send_line(SRC_LINE_A, frame_a);
  send_line(SRC_LINE_B, model_b.frame(dgram, cycle));
  $display("[%0d] line A sends %0d and %0d with the second length zero, line B 500 cycles later",
           cycle, dgram.seq, dgram.seq + 1);
  wait_lines_idle();
  feed(5, 4, 200);
  expect_complete(100_000);

  // Records and counters
  read_counters(counts_after, recovery_after);
  retract = find_record(REC_RETRACT);
  check(retract >= 0 && records[retract].user.seq == dgram.seq, $sformatf(
        "RETRACT of %0d", dgram.seq));
  foreach (records[i])
    if (records[i].user.kind == REC_MESSAGE) begin
      if (records[i].bytes().size() == 0) empty_records++;
      if (records[i].user.seq >= dgram.seq && records[i].user.seq <= dgram.seq + 1
          && records[i].user.source == SRC_LINE_B)
        from_b++;
    end
  check(empty_records == 0, $sformatf("no record without bytes (%0d)", empty_records));
  check(from_b == 2, $sformatf("both messages delivered from line B (%0d)", from_b));
  check(rx_delta(counts_before, counts_after, SRC_LINE_A, RX_FAIL_FRAMING) == 1, $sformatf(
        "line A FAIL_FRAMING up by 1 (%0d)",
        rx_delta(counts_before, counts_after, SRC_LINE_A, RX_FAIL_FRAMING)));
  check(recovery_after[RC_RETRACTS] - recovery_before[RC_RETRACTS] == 1, "RETRACTS up by 1");
endtask

// Line A's frame of a datagram ends 146 bytes into its first message of 216 bytes, while its
// IPv4 and UDP lengths count the whole datagram and its UDP checksum is zero. Line B carries the
// datagram 400 cycles later. Line A's record of the message has left by then, so it ends with the
// 146 bytes there and carries flags.aborted, its frame fails under FAIL_FRAMING, and both
// messages come from line B after the RETRACT.
task test_frame_cut_short();
  gfh_datagram dgram;
  gfh_frame frame_a;
  rx_counts_t counts_before[3], counts_after[3];
  recovery_counts_t recovery_before, recovery_after;
  int cut_record = -1, retract;
  start();
  go_live();
  wait_lines_idle();
  wait_cycles(500);
  read_counters(counts_before, recovery_before);

  model_b.skew = 400;
  dgram = publisher.datagram_of('{216, 40});
  frame_a = model_a.frame(dgram, cycle);
  frame_a.cut(frame_a.payload_offset + dgram.message_offset[0] + 146);
  frame_a.framing_error = 1'b1;
  check(frame_a.carried_bytes(0) == 146 && frame_a.carried_bytes(1) == 0,
        "line A's frame carries 146 bytes of the first message and none of the second");
  send_line(SRC_LINE_A, frame_a);
  send_line(SRC_LINE_B, model_b.frame(dgram, cycle));
  $display("[%0d] line A cuts %0d after 146 of 216 bytes, line B 400 cycles later", cycle,
           dgram.seq);
  wait_lines_idle();
  feed(5, 4, 200);
  expect_complete(100_000);

  // The cut record, its RETRACT and the counters
  read_counters(counts_after, recovery_after);
  foreach (records[i])
    if (records[i].user.kind == REC_MESSAGE && records[i].user.seq == dgram.seq
        && records[i].user.source == SRC_LINE_A && cut_record < 0)
      cut_record = i;
  check(cut_record >= 0, "line A's record of the cut message left");
  if (cut_record >= 0) begin
    $display("[%0d] %s in %0d beats, last tkeep %h", cycle, records[cut_record].describe(),
             records[cut_record].beats(), records[cut_record].keep[$]);
    check(records[cut_record].user.flags.aborted && records[cut_record].user.flags.speculative,
          "the cut record carries flags.aborted and flags.speculative");
    check(records[cut_record].bytes().size() == 146 && records[cut_record].beats() == 10
            && records[cut_record].keep[$] == 16'h0003,
          "the cut record ends with the 146 bytes there, in 10 beats");
  end
  retract = find_record(REC_RETRACT);
  check(retract > cut_record && records[retract].user.seq == dgram.seq, $sformatf(
        "RETRACT of %0d after the cut record", dgram.seq));
  check(rx_delta(counts_before, counts_after, SRC_LINE_A, RX_FAIL_FRAMING) == 1, $sformatf(
        "line A FAIL_FRAMING up by 1 (%0d)",
        rx_delta(counts_before, counts_after, SRC_LINE_A, RX_FAIL_FRAMING)));
  check(rx_delta(counts_before, counts_after, SRC_LINE_A, RX_DROP_LENGTH) == 0,
        "line A DROP_LENGTH unchanged");
  check(recovery_after[RC_FRAMES_FAILED] - recovery_before[RC_FRAMES_FAILED] == 1,
        "FRAMES_FAILED up by 1");
endtask
