// Live latency tests of both builds

// Tag half of a line's frames and give 30 percent of them IPv4 options
function automatic void draw_line_framing(gfh_line_model model);
  model.path.vlan = rng.chance(50) ? rng.range(1, 4094) : -1;
  model.path.option_words = rng.chance(30) ? rng.range(1, 10) : 0;
endfunction

// Both lines carry every datagram of 4 to 30 messages of 8 to 40 bytes at 65 percent duty, with
// line B 1 to 5 cycles behind line A and the output ready. Each line draws the framing of each
// frame on its own, so either line's copy of a datagram can be stamped first. A message is counted
// from the line beat holding the last byte of its delivered copy, or from where its predecessor's
// count starts when that is later, since Live latency of the Performance targets leaves out only
// the wait for the predecessor's delivered copy. Every message must be valid within 10 cycles.
task test_latency_close_lines();
  int datagrams = 400;
  u64_t last_b = 0, watchdog, first_seq, count_from = 0, previous_in = 0;
  int lag_of[u64_t];
  gfh_frame previous_frame = null;
  int measured = 0, over = 0, worst = 0, over_strict = 0, from_other = 0;
  int won_a = 0, won_b = 0, other_first = 0, other_lead = 0, over_first = 0, worst_first = 0;
  int over_by_lag[int];
  u64_t sum = 0;
  session_t id;
  int unsigned state;
  if ($value$plusargs("datagrams=%d", datagrams))
    $display("[%0d] %0d datagrams asked for", cycle, datagrams);
  start();
  refmodel.strict_source = 1'b1;
  line_a.duty_percent = 65;
  line_b.duty_percent = 65;
  watchdog = cycle + 60_000 + 400 * u64_t'(datagrams);
  if (max_cycles == 0 || max_cycles > watchdog) max_cycles = watchdog;
  go_live();
  wait_lines_idle();
  wait_cycles(200);
  first_seq = publisher.current.next_seq;
  refmodel.measure_latency = 1'b1;
  $display("[%0d] sending %0d datagrams from sequence %0d, watchdog at cycle %0d", cycle,
           datagrams, first_seq, max_cycles);

  for (int i = 0; i < datagrams; i++) begin
    int lengths[$];
    int lag = rng.range(1, 5);
    gfh_datagram dgram;
    gfh_frame frame_a;
    u64_t at_b;

    // Draw the messages, then each line's framing
    repeat (rng.range(4, 30)) lengths.push_back(rng.range(8, 40));
    dgram = publisher.datagram_of(lengths);
    lag_of[dgram.seq] = lag;
    draw_line_framing(model_a);
    draw_line_framing(model_b);
    frame_a = model_a.frame(dgram, cycle);
    line_a.schedule(frame_a);

    // Keep line B in its own order behind line A
    at_b = cycle + u64_t'(lag);
    if (at_b <= last_b) at_b = last_b + 1;
    last_b = at_b;
    line_b.schedule(model_b.frame(dgram, at_b));
    while (!frame_a.sent) @(posedge clk);
    wait_cycles(rng.range(1, 24));
    if ((i + 1) % 50 == 0)
      $display("[%0d] %0d datagrams sent, output at sequence %0d", cycle, i + 1,
               refmodel.next_seq);
  end
  wait_lines_idle();
  wait_cycles(300);
  refmodel.measure_latency = 1'b0;
  read_state(state);
  check(state == STATE_LIVE, $sformatf("block still LIVE after the traffic (STATE %0d)", state));

  // Count every delivered message from its own last byte or its predecessor's count start
  id = publisher.current.id;
  foreach (records[r]) begin
    gfh_record record = records[r];
    gfh_copy copy;
    u64_t seq, in_cycle, begin_cycle, valid, first_in, other_first_cycle, other_last_cycle;
    int latency, length, lag;
    bit other_line;
    if (record.user.kind != REC_MESSAGE) continue;
    seq = record.user.seq;
    if (!refmodel.delivered.exists(id) || !refmodel.delivered[id].exists(seq)) continue;
    copy = refmodel.delivered[id][seq];
    if (copy.frame.source == SRC_REPLAY) continue;
    in_cycle = copy.last_cycle();
    begin_cycle = in_cycle > count_from ? in_cycle : count_from;
    other_line = previous_frame != null && previous_frame.source != copy.frame.source;
    if (seq >= first_seq) begin
      valid = record.valid_cycles[record.beats()-1];
      latency = int'(valid - begin_cycle);
      length = record.bytes().size();
      lag = lag_of.exists(copy.frame.dgram.seq) ? lag_of[copy.frame.dgram.seq] : 0;
      measured++;
      sum += u64_t'(latency);
      if (latency > worst) worst = latency;
      if (copy.index == 0) begin
        if (copy.frame.source == SRC_LINE_A) won_a++;
        else won_b++;
      end
      if (other_line) from_other++;

      // Note where the other line's copy completed first
      first_in = in_cycle;
      other_first_cycle = 0;
      other_last_cycle = 0;
      foreach (refmodel.copies[id][seq][c]) begin
        gfh_copy other = refmodel.copies[id][seq][c];
        if (other.frame.source == copy.frame.source || other.frame.source == SRC_REPLAY
            || !other.frame.ended())
          continue;
        other_first_cycle = other.frame.first_cycle;
        other_last_cycle = other.frame.last_cycle;
        if (other.last_cycle() < in_cycle) begin
          first_in = other.last_cycle();
          other_first++;
          if (int'(in_cycle - first_in) > other_lead) other_lead = int'(in_cycle - first_in);
        end
      end

      // Against the first copy to complete, for comparison
      if (first_in < count_from) first_in = count_from;
      if (int'(valid - first_in) > worst_first) worst_first = int'(valid - first_in);
      if (valid - first_in > 10) over_first++;

      // Against the predecessor's own last byte alone, for comparison
      if (valid - (in_cycle > previous_in ? in_cycle : previous_in) > 10) over_strict++;
      if (latency > 10) begin
        over++;
        over_by_lag[lag] = over_by_lag.exists(lag) ? over_by_lag[lag] + 1 : 1;
        if (over <= 30)
          $display(
              "latency %0d cycles: seq %0d of %0d bytes from line %s (lag %0d, beats %0d to %0d, other line %0d to %0d), last byte %0d, count from %0d, predecessor from line %s (last byte %0d, frame ends %0d), valid %0d",
              latency, seq, length, copy.frame.source == SRC_LINE_A ? "A" : "B", lag,
              copy.frame.first_cycle, copy.frame.last_cycle, other_first_cycle,
              other_last_cycle, in_cycle, begin_cycle,
              previous_frame == null ? "-" : previous_frame.source == SRC_LINE_A ? "A" : "B",
              previous_in, previous_frame == null ? 0 : previous_frame.last_cycle, valid);
      end
    end
    count_from = begin_cycle;
    previous_in = in_cycle;
    previous_frame = copy.frame;
  end
  $display("live latency with both lines close: max %0d cycles, mean %0d over %0d messages, %0d over 10 (bound 10)",
           worst, measured == 0 ? 0 : int'(sum / u64_t'(measured)), measured, over);
  foreach (over_by_lag[lag])
    $display("%0d messages over 10 cycles with line B %0d cycles behind", over_by_lag[lag], lag);
  $display("datagrams won by line A %0d, by line B %0d, %0d messages behind a predecessor of the other line",
           won_a, won_b, from_other);
  $display("%0d messages whose other copy completed first, by up to %0d cycles, %0d over 10 counted from that copy (max %0d)",
           other_first, other_lead, over_first, worst_first);
  $display("%0d over 10 counted from the predecessor's own last byte alone, %0d over 10 with the frame resolution allowance of the model (max %0d)",
           over_strict, refmodel.latency_over, refmodel.latency_max);

  expect_complete(100_000);
  check(refmodel.losses == 0, "no LOSS");
  check(measured >= 2_000, $sformatf("latency measured over %0d messages", measured));
  check(won_a >= 10 && won_b >= 10, $sformatf(
        "both lines won datagrams (line A %0d, line B %0d)", won_a, won_b));
  check(over == 0, $sformatf(
        "live latency within 10 cycles with both lines close (max %0d, %0d over)", worst, over));
endtask
