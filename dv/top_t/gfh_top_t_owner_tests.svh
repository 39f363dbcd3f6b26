// Request, refusal and retract tests of build T

// A failed or closed connection ends every request on it
`define GFH_REQUESTS_END_WITH_CONNECTION
function automatic bit requests_ended(u64_t from, u64_t to);
  return ended_between(from, to);
endfunction

`include "gfh_top_owner_tests.svh"

// Print each output beat of a cut message and of the answer below it, and each RETRACT, as it is
// taken, since a run that an assertion stops never completes the record
u64_t watched_cut = 0;

task show_cut_beats();
  forever begin
    @(posedge clk);
    if (out_tvalid && out_tready && watched_cut != 0
        && ((out_tuser.kind == REC_MESSAGE && out_tuser.seq + 1 >= watched_cut
            && out_tuser.seq <= watched_cut)
            || out_tuser.kind == REC_RETRACT))
      $display(
          "[%0d] output beat: kind %0d seq %0d source %0d flags %b commit %0d last %0d",
          cycle,
          out_tuser.kind,
          out_tuser.seq,
          out_tuser.source,
          out_tuser.flags,
          out_tuser.commit,
          out_tlast
      );
  end
endtask

// Live traffic on both lines with line B 5 to 300 cycles behind, and in each round a message of
// 40 bytes lost on both lines and revealed by a heartbeat, so the merge holds while the gap
// waits for its answer. Line B then carries the next sequence as one 342-byte message in a
// frame that ends 300 bytes into it, and line A carries it intact 120 cycles later. Line B's
// frame is placed at a different offset from the answer in each round, so that in some rounds
// its message is drained from hold while the frame is still open. Such a record is speculative,
// stored and closes with flags.aborted, the RETRACT of its sequence follows it at once, and the
// sequence comes next from line A.
task test_retract_behind_hold_record();
  localparam int unsigned Rounds = 14;
  localparam int unsigned CutAt = 300;
  u64_t faulty_seq[$];
  u64_t answer_cycle[$];
  gfh_frame faulty_b[$];
  int held_records = 0, stored_records = 0, retract_next = 0, from_a = 0;
  session_t id;
  start(4'b0011, 1_200);
  go_live();
  id = publisher.current.id;
  fork
    show_cut_beats();
  join_none
  for (int round = 0; round < int'(Rounds); round++) begin
    gfh_datagram lost, faulty;
    gfh_frame frame_a, frame_b;
    int asked, offset = -80 + 10 * round;
    u64_t answer_at, waited = 0;

    // Live traffic with a new skew of line B
    wait_lines_idle();
    model_b.skew = rng.range(5, 300);
    feed(4, 3, 150);
    wait_lines_idle();

    // A gap on both lines, revealed by a heartbeat, and its request
    asked = farm.log.size();
    lost  = publisher.datagram_of('{40});
    feed_heartbeat();
    while (farm.log.size() == asked && waited < 20_000) begin
      wait_cycles(1);
      waited++;
    end
    check(farm.log.size() > asked && farm.log[$].first == lost.seq, $sformatf(
          "round %0d: the gap at %0d was requested", round, lost.seq));
    answer_at = farm.log[$].cycle + u64_t'(farm.servers[farm.log[$].server].round_trip);

    // Line B's cut frame around the answer, line A's intact copy after it
    faulty = publisher.datagram_of('{342});
    frame_b = model_b.frame(faulty, 0);
    frame_b.cut(frame_b.payload_offset + faulty.message_offset[0] + CutAt);
    frame_b.framing_error = 1'b1;
    frame_b.not_before = u64_t'(longint'(answer_at) + longint'(offset));
    frame_a = model_a.frame(faulty, 0);
    frame_a.not_before = frame_b.not_before + 120;
    line_b.schedule(frame_b);
    line_a.schedule(frame_a);
    $display(
        "[%0d] round %0d: line B skew %0d, %0d lost, answer due at %0d, line B cuts %0d at %0d (offset %0d)",
        cycle, round, model_b.skew, lost.seq, answer_at, faulty.seq, frame_b.not_before, offset);
    faulty_seq.push_back(faulty.seq);
    watched_cut = faulty.seq;
    answer_cycle.push_back(answer_at);
    faulty_b.push_back(frame_b);
    wait_lines_idle();
    $display("[%0d] round %0d: line B's frame of %0d from %0d to %0d, line A's from %0d to %0d",
             cycle, round, faulty.seq, frame_b.first_cycle, frame_b.last_cycle,
             frame_a.first_cycle, frame_a.last_cycle);
    feed(3, 3, 150);
    wait_next(publisher.current.next_seq, 40_000);
  end
  expect_complete(200_000);

  // Line B's record of each cut message, what follows it, and where the sequence came from
  foreach (faulty_seq[r]) begin
    u64_t seq = faulty_seq[r];
    int held = -1, last_a = -1, answer = -1;
    foreach (records[i]) begin
      if (records[i].user.kind != REC_MESSAGE) continue;
      if (records[i].user.seq == seq - 1 && records[i].user.source == SRC_REPLAY) answer = i;
      if (records[i].user.seq != seq) continue;
      if (records[i].user.source == SRC_LINE_B && held < 0) held = i;
      if (records[i].user.source == SRC_LINE_A) last_a = i;
    end
    $display("round %0d: answer at %0d left at %0d, line B's frame from %0d to %0d, %s", r,
             seq - 1, answer >= 0 ? records[answer].valid_cycles[0] : 0, faulty_b[r].first_cycle,
             faulty_b[r].last_cycle,
             held >= 0 ? records[held].describe() : "no record from line B");
    if (held >= 0) begin
      held_records++;
      check(records[held].user.flags.speculative && records[held].user.flags.aborted, $sformatf(
            "line B's record of %0d is speculative and aborted", seq));
      if (records[held].user.flags.stored) stored_records++;
      if (held + 1 < records.size() && records[held+1].user.kind == REC_RETRACT
          && records[held+1].user.seq == seq && records[held+1].word() == seq) begin
        retract_next++;
        $display("round %0d: RETRACT of %0d valid %0d cycles after the record was taken", r, seq,
                 records[held+1].valid_cycles[0] - records[held].taken_cycle);
      end
      check(retract_next == held_records, $sformatf(
            "the RETRACT of %0d follows line B's record at once", seq));
    end
    if (last_a > held) from_a++;
    check(last_a > held && refmodel.delivered[id].exists(seq
          ) && refmodel.delivered[id][seq].frame.source == SRC_LINE_A, $sformatf(
          "%0d delivered from line A after line B's frame", seq));
  end
  $display("[%0d] %0d rounds, %0d records of line B's cut message, %0d of them from hold", cycle,
           Rounds, held_records, stored_records);
  check(stored_records != 0, $sformatf(
        "a cut message left hold as a speculative aborted record (%0d rounds)", stored_records));
endtask

// Bound on a wait of the output at one sequence. The wait may take GAP_WAIT and the 1,024 cycles
// after which the gap at N gets its own request, line B's skew, the end of a request in flight
// on a lost answer (REQUEST_TIMEOUT after its last fill) and two round trips. Each request for
// the sequence in the wait whose answer did not bring it adds REQUEST_TIMEOUT, the backoff of
// that attempt and a round trip. The answers come in order on one connection, so the wait also
// takes the time the connection spends on answers to requests sent no later than the last
// request for the sequence, since the answer at N follows them.
typedef struct {
  int unsigned gap_wait;
  int unsigned timeout;
  int unsigned backoff;
  int unsigned round_trip;
  int unsigned skew;
} wait_terms_t;

function automatic u64_t wait_bound(u64_t seq, u64_t from, u64_t to, wait_terms_t terms,
                                    output int asked, output int answered);
  localparam u64_t Margin = 3_000;
  session_t id = publisher.current.id;
  u64_t bound;
  asked = 0;
  answered = 0;
  foreach (farm.log[r])
  if (farm.log[r].valid && farm.log[r].session == id && farm.log[r].first <= seq
        && seq < farm.log[r].first + farm.log[r].count && farm.log[r].cycle < to
        && farm.log[r].cycle + u64_t'(terms.timeout) >= from)
    asked++;
  if (refmodel.copies.exists(id) && refmodel.copies[id].exists(seq))
    foreach (refmodel.copies[id][seq][k]) begin
      gfh_frame frame = refmodel.copies[id][seq][k].frame;
      if (frame.source == SRC_REPLAY && frame.good() && frame.ended()
          && frame.last_cycle + u64_t'(terms.timeout) >= from && frame.last_cycle <= to)
        answered++;
    end
  bound = u64_t'(terms.gap_wait) + 1_024 + u64_t'(terms.skew) + u64_t'(terms.timeout)
      + 2 * u64_t'(terms.round_trip) + Margin + owed_answers(seq, from, to);
  for (int j = 1; j <= asked - answered; j++)
  bound += u64_t'(terms.timeout) + (u64_t'(terms.backoff) << (j - 1)) + u64_t'(terms.round_trip);
  return bound;
endfunction

// Cycles in a wait that the connection spent on answers to requests sent no later than the last
// request for the sequence before the end of the wait
function automatic u64_t owed_answers(u64_t seq, u64_t from, u64_t to);
  session_t id = publisher.current.id;
  u64_t last_asked = from, busy = 0;
  foreach (farm.log[r])
  if (farm.log[r].valid && farm.log[r].session == id && farm.log[r].first <= seq
        && seq < farm.log[r].first + farm.log[r].count && farm.log[r].cycle < to
        && farm.log[r].cycle > last_asked)
    last_asked = farm.log[r].cycle;
  foreach (refmodel.frames[i]) begin
    gfh_frame frame = refmodel.frames[i];
    bit owed = 1'b0;
    if (frame.source != SRC_REPLAY || frame.dgram == null || !frame.ended()) continue;
    if (frame.first_cycle < from || frame.last_cycle > to) continue;
    foreach (farm.log[r])
    if (farm.log[r].valid && farm.log[r].cycle <= last_asked && farm.log[r].first <= frame.wire_seq
          && frame.wire_seq < farm.log[r].first + farm.log[r].count)
      owed = 1'b1;
    if (owed) busy += frame.last_cycle - frame.first_cycle + 1;
  end
  return busy;
endfunction

// Longest wait of the output at one sequence over the run, and the waits over their bound
function automatic int waits_over_bound(wait_terms_t terms, output u64_t longest,
                                        output u64_t longest_seq);
  int over = 0;
  longest = 0;
  longest_seq = 0;
  for (int i = 1; i < records.size(); i++) begin
    u64_t seq = records[i].user.seq;
    u64_t from = records[i-1].taken_cycle, to = records[i].valid_cycles[0], bound;
    int asked, answered;
    if (!(records[i].user.kind inside {REC_MESSAGE, REC_LOSS}) || to <= from) continue;
    bound = wait_bound(seq, from, to, terms, asked, answered);
    if (to - from > longest) begin
      longest = to - from;
      longest_seq = seq;
    end
    if (to - from > bound) begin
      over++;
      if (over <= 5)
        $display(
            "harness: the output waited %0d cycles at %0d, from %0d to %0d, bound %0d with %0d requests and %0d answers",
            to - from,
            seq,
            from,
            to,
            bound,
            asked,
            answered
        );
    end
  end
  return over;
endfunction

// Stop the run once the output has waited at one sequence longer than its bound
bit watching_waits = 1'b0;

task watch_waits(wait_terms_t terms);
  while (watching_waits) begin
    wait_cycles(1_024);
    if (records.size() != 0 && refmodel.next_seq < publisher.current.next_seq) begin
      int asked, answered;
      u64_t from = records[$].taken_cycle;
      u64_t bound = wait_bound(refmodel.next_seq, from, cycle, terms, asked, answered);
      if (cycle - from > bound)
        check(1'b0, $sformatf(
              "the output waits at %0d from %0d, over its bound %0d with %0d requests and %0d answers",
              refmodel.next_seq,
              from,
              bound,
              asked,
              answered
              ));
    end
  end
endtask

// A late join from 1 with about 1,100 messages of 100 to 700 bytes of backlog, line B 2,498
// cycles behind, about 5 percent of datagrams lost and 8 percent of frames failed on each line,
// and two servers that lose or corrupt some answers. PACE_OUTSTANDING starts at 2 and is lowered
// to 1 a third of the way through the catch-up, so the part at N must be the next one sent.
// Every message must come out with no LOSS, and the output must never wait at one sequence
// longer than its lost answers allow, which a watcher checks while the run goes on.
task test_next_part_first_outstanding_1();
  localparam int unsigned Timeout = 10_994;
  localparam int unsigned Backoff = 943;
  localparam int unsigned RoundTrip = 1_200;
  localparam int unsigned Skew = 2_498;
  localparam int unsigned GapWait = 1_200;
  int lowered_index = -1, after = 0, over, corrupted = 0;
  u64_t longest, longest_seq;
  wait_terms_t terms = '{GapWait, Timeout, Backoff, RoundTrip, Skew};
  max_cycles = 5_000_000;
  start(4'b0011, RoundTrip);
  publisher.min_length = 100;
  publisher.max_length = 700;
  write(REG_REQUEST_TIMEOUT, Timeout);
  write(REG_BACKOFF, Backoff);
  write(REG_ATTEMPTS, 3);
  write(REG_GAP_WAIT, GapWait);
  write(REG_PACE_RATE, 12);
  write(REG_PACE_OUTSTANDING, 2);
  model_b.skew = Skew;
  model_a.per_mille = '{loss: 50, fcs: 40, checksum: 25, overrun: 15, default: 0};
  model_b.per_mille = model_a.per_mille;
  foreach (farm.servers[i]) farm.servers[i].drop_per_mille = 30;
  prepublish(1_100);
  join_session(1'b1, '0, 1, 4'b0011);
  $display("[%0d] joined with 1,100 messages of backlog, PACE_OUTSTANDING 2", cycle);
  watching_waits = 1'b1;
  fork
    watch_waits(terms);
  join_none

  // Live feed, with an answer corrupted now and then and the limit lowered during the catch-up
  for (int i = 0; i < 500; i++) begin
    send_both(publisher.datagram(rng.range(1, 4)), cycle);
    if (rng.chance_per_mille(40)) begin
      farm.servers[rng.range(0, 1)].overrun_next = 1;
      corrupted++;
    end
    if (lowered_index < 0 && refmodel.next_seq >= 370) begin
      write(REG_PACE_OUTSTANDING, 1);
      lowered_index = farm.log.size();
      $display("[%0d] PACE_OUTSTANDING lowered to 1 at sequence %0d, %0d requests sent", cycle,
               refmodel.next_seq, lowered_index);
    end
    wait_cycles(rng.range(300, 700));
  end
  model_a.per_mille = '{default: 0};
  model_b.per_mille = '{default: 0};
  $display("[%0d] live feed done, %0d answers set to be corrupted", cycle, corrupted);
  expect_complete(2_000_000);
  watching_waits = 1'b0;

  // Requests at the lowered limit, and the longest wait at one sequence
  if (lowered_index >= 0)
    for (int i = lowered_index; i < farm.log.size(); i++) if (farm.log[i].valid) after++;
  over = waits_over_bound(terms, longest, longest_seq);
  $display("[%0d] %0d requests, %0d after the limit was lowered, longest wait %0d cycles at %0d",
           cycle, farm.log.size(), after, longest, longest_seq);
  check(lowered_index >= 0 && after != 0, $sformatf(
        "PACE_OUTSTANDING lowered during the catch-up, %0d requests after it", after));
  check(refmodel.losses == 0, "no LOSS");
  check(over == 0, $sformatf("no wait at one sequence over its bound (%0d were)", over));
endtask

// Build T parts of the reduced random cases: the engine's pace and stalls, an overrun in each
// server's first answer, and the connection faults of the dying server and the one after it
task reduced_engine(reduced_knobs_t knobs);
  tcp.rx_valid_percent = rng.range(60, 100);
  tcp.tx_ready_percent = rng.range(50, 100);
  tcp.stall_per_mille = 1;
  tcp.stall_max = 300;
  tcp.heartbeat_per_mille = 1;
  if (!knobs.engine_stalls) begin
    tcp.rx_valid_percent = 100;
    tcp.tx_ready_percent = 100;
    tcp.stall_per_mille = 0;
  end
endtask

task reduced_answers(reduced_knobs_t knobs);
  foreach (farm.servers[i]) farm.servers[i].overrun_next = 1;
endtask

task reduced_dying(int dying);
  tcp.drop_after_data[(dying+2)%3] = rng.range(1, 20);
  tcp.reject_logins[dying] = 1;
endtask
