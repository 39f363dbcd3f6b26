// Session, end and leave tests of the build U testbench

// Find the first record of a kind, or -1
function automatic int find_record(record_e kind, int from = 0);
  for (int i = from; i < records.size(); i++) if (records[i].user.kind == kind) return i;
  return -1;
endfunction

// End of session repeated while the first end waits in line A's buffer. Line A misses a datagram
// and holds the next one, of many messages, in the skew window, so its claims fill and the end
// behind them waits. On line A the repeat is decoded while the first end waits, which must keep
// its own time. On line B the repeat may take effect first, and either way the record carries
// the line and time of one end datagram.
task test_end_repeat(bit other_line);
  gfh_datagram lost, ahead, ending;
  gfh_frame first_end, repeat_end;
  int lengths[$];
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
  ahead = publisher.datagram_of(lengths);
  ending = publisher.end_of_session();
  send_line(SRC_LINE_A, model_a.frame(ahead, cycle));
  first_end = model_a.frame(ending, cycle);
  send_line(SRC_LINE_A, first_end);
  wait_cycles(300);
  repeat_end = other_line ? model_b.frame(ending, cycle) : model_a.frame(ending, cycle);
  send_line(other_line ? SRC_LINE_B : SRC_LINE_A, repeat_end);
  wait_lines_idle();
  $display("[%0d] line A skips %0d and holds %0d, first end at time %0d, repeat on line %s at time %0d",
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
    check((records[index].user.source == SRC_LINE_A
           && records[index].user.ingress_time == first_end.ingress_time)
          || (records[index].user.source == SRC_LINE_B
           && records[index].user.ingress_time == repeat_end.ingress_time), $sformatf(
          "END_OF_SESSION has the line and time of one end datagram (line %0d time %0d)",
          records[index].user.source,
          records[index].user.ingress_time
          ));
  else
    check(records[index].user.source == SRC_LINE_A
          && records[index].user.ingress_time == first_end.ingress_time, $sformatf(
          "END_OF_SESSION has the time of the first end, not of its repeat (line %0d time %0d)",
          records[index].user.source,
          records[index].user.ingress_time
          ));
endtask
