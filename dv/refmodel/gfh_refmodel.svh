// Output prediction and record checks

// One received copy of a message
class gfh_copy;
  gfh_frame frame;
  int       index;
  u64_t     seq;

  function u64_t stamp();
    return frame.message_stamp_cycle(index);
  endfunction

  function u64_t last_cycle();
    return frame.message_last_cycle(index);
  endfunction
endclass

typedef enum {
  PHASE_IDLE,
  PHASE_WAIT_SESSION,
  PHASE_ACTIVE,
  PHASE_ENDED
} phase_e;

class gfh_refmodel;

  gfh_publisher publisher;
  gfh_replay_farm farm;

  // Stimulus seen since the last reset
  gfh_frame frames[$];
  gfh_copy copies[session_t][u64_t][$];

  // Join in force
  phase_e phase;
  bit any_session;
  session_t join_session;
  u64_t join_first;
  logic [SERVERS-1:0] join_servers;
  u64_t join_cycle;
  bit leaving;

  // Expected output state
  int epoch;
  session_t session;
  session_t adopted[$];
  u64_t next_seq;
  u64_t end_seq;

  // Open speculative run
  gfh_frame run_frame;
  u64_t run_first;
  u64_t run_last;
  bit resolved[int unsigned];

  // Session change in progress
  bit changing;
  session_t change_session;
  u64_t change_cycle;

  // Options set by a test
  bit quiet;
  bit stop_on_error;
  bit strict_source;
  bit allow_buffer_loss;
  bit allow_spill_loss;
  u64_t loss_margin;
  u64_t join_margin;
  int unsigned attempts;

  // Log every record with the copy it came from (+record_log), and every frame and request
  // as it starts (+stimulus_log)
  bit log_records;
  bit log_stimulus;
  int logged_requests;

  // Spill ring sizes as written, for the room bound of a full-ring drop
  u64_t spill_data_bytes;
  u64_t spill_index_entries;

  // Live messages reported lost for a full spill ring
  u64_t live_since;
  bit live_by_frame;
  bit spill_lost[u64_t];
  u64_t spill_lost_before;
  u64_t first_spill_loss;
  bit after_spill_loss;
  u64_t spill_resume_seq;
  bit previous_loss;
  u64_t stored_out_cycle[$];
  u64_t stored_out_bytes[$];

  // Ring use left by the sessions before a session change
  u64_t carried_bytes;
  u64_t carried_messages;
  u64_t carried_blocks;

  // Output history for the status bounds: the cycle each record was taken and N after it
  u64_t history_cycle[$];
  u64_t history_next[$];
  gfh_copy delivered[session_t][u64_t];
  bit lost_seq[u64_t];
  u64_t adopted_cycle[session_t];
  int session_changes;
  source_e session_source;
  time_t session_time;
  bit in_cut_run;
  u64_t cut_stamp;
  u64_t cut_valid;

  // Results
  int errors;
  string error_text[$];
  int messages;
  int speculative_messages;
  int stored_messages;
  int replayed_messages;
  int commits;
  int retracts;
  int losses;
  int answered_losses;
  u64_t lost_messages;
  int sessions;
  int ends;
  u64_t last_record_cycle;

  // Totals and request log length at the last reset, where the block's counters restart
  int losses_base;
  int retracts_base;
  u64_t lost_messages_base;
  int log_start;

  // Live latency figures, taken while measure_latency is set
  bit measure_latency;
  int latency_max;
  int latency_count;
  u64_t latency_sum;
  int latency_over;
  int over_by_length[int];
  u64_t previous_in_cycle;
  gfh_frame previous_frame;
  localparam int unsigned RESOLVE_CYCLES = 6;

  // Decoder model of each line for the arrival stamps, and the winners it could and could not
  // decide within stamp_slack cycles of its wait
  localparam int unsigned WAIT_COUNTED = 15;
  int unsigned stamp_slack;
  int first_wait[int unsigned];
  int decoded_index[2];
  u64_t decoder_next[2];
  int decided_sources;
  int undecided_sources;

  // Line frames whose first copy lost to a later one, which only a full line buffer allows
  bit replaced[gfh_frame];

  function new(gfh_publisher publisher, gfh_replay_farm farm);
    this.publisher = publisher;
    this.farm = farm;
    stop_on_error = 1'b1;
    strict_source = 1'b0;
    allow_buffer_loss = 1'b0;
    allow_spill_loss = 1'b0;
    loss_margin = 64;
    join_margin = 8;
    attempts = 3;
    stamp_slack = 0;
    decided_sources = 0;
    undecided_sources = 0;
    log_records = $test$plusargs("record_log");
    log_stimulus = $test$plusargs("stimulus_log");
    logged_requests = 0;
    errors = 0;
    reset();
  endfunction

  // A mismatch ends the run unless a test asks to collect findings instead
  function void fail(string text);
    errors++;
    if (error_text.size() < 50) error_text.push_back(text);
    if (!quiet && errors <= 50) $display("refmodel: ERROR %s", text);
    if (stop_on_error) $fatal(1, "refmodel: stopped at the first mismatch: %s", text);
  endfunction

  // Reset discards everything in flight and returns the epoch to 0
  function void reset();
    frames.delete();
    copies.delete();
    replaced.delete();
    phase   = PHASE_IDLE;
    leaving = 1'b0;
    epoch   = 0;
    session = '0;
    adopted.delete();
    next_seq  = 0;
    end_seq   = 0;
    run_frame = null;
    resolved.delete();
    changing = 1'b0;
    join_servers = '0;
    previous_in_cycle = 0;
    previous_frame = null;
    first_wait.delete();
    decoded_index = '{0, 0};
    decoder_next = '{0, 0};
    spill_data_bytes = 0;
    spill_index_entries = 0;
    live_since = 0;
    live_by_frame = 1'b0;
    spill_lost.delete();
    spill_lost_before = 0;
    first_spill_loss = 0;
    after_spill_loss = 1'b0;
    previous_loss = 1'b0;
    stored_out_cycle.delete();
    stored_out_bytes.delete();
    clear_carried();
    history_cycle.delete();
    history_next.delete();
    in_cut_run = 1'b0;
    delivered.delete();
    lost_seq.delete();
    adopted_cycle.delete();
    session_changes = 0;
    losses_base = losses;
    retracts_base = retracts;
    lost_messages_base = lost_messages;
    log_start = farm == null ? 0 : farm.log.size();
  endfunction

  function void join_command(bit any, session_t id, u64_t first, logic [SERVERS-1:0] servers,
                             u64_t cycle);
    if (phase != PHASE_IDLE && phase != PHASE_ENDED) begin
      fail("join while joined: the test must not do that");
      return;
    end
    any_session = any;
    join_session = id;
    join_first = first == 0 ? 1 : first;
    join_servers = servers;
    join_cycle = cycle;
    phase = PHASE_WAIT_SESSION;
    leaving = 1'b0;
    adopted.delete();
    changing = 1'b0;
    clear_carried();
  endfunction

  function void clear_carried();
    carried_bytes = 0;
    carried_messages = 0;
    carried_blocks = 0;
  endfunction

  // Carry the live messages of the session that changes into the ring use of the next one,
  // since the drain frees their room only as it delivers them. Its drop runs end with it, and
  // their count is kept for SPILL_DROPS.
  function void carry_spilled();
    gfh_frame last_frame = null;
    u64_t count = 0;
    if (copies.exists(session))
      foreach (copies[session][seq]) begin
        gfh_copy first;
        if (spill_lost.exists(seq)) continue;
        first = first_line_copy(session, seq);
        if (first == null || !arrived_live(first)) continue;
        carried_bytes += u64_t'(first.frame.dgram.messages[first.index].data.size()) + 4;
        if (count % 64 == 0 || first.frame != last_frame) carried_blocks++;
        last_frame = first.frame;
        count++;
      end
    carried_messages += count;
    spill_lost_before += u64_t'(spill_lost.size());
    spill_lost.delete();
  endfunction

  function void leave();
    leaving = 1'b1;
  endfunction

  function void left();
    if (run_frame != null) fail("left with a speculative run unresolved");
    phase   = PHASE_IDLE;
    leaving = 1'b0;
  endfunction

  // Index a received frame's messages by session and wire sequence
  function void frame_received(gfh_frame frame);
    if (log_stimulus) log_frame(frame);
    if (frame.cut_by_reset) return;
    frames.push_back(frame);
    if (!frame.releases_messages() || frame.dgram.kind != DG_DATA) return;
    foreach (frame.dgram.messages[i]) begin
      gfh_copy copy = new();
      copy.frame = frame;
      copy.index = i;
      copy.seq   = frame.wire_seq + u64_t'(i);
      copies[frame.dgram.session][copy.seq].push_back(copy);
    end
  endfunction

  // A good datagram of a session not adopted since the join starts a change
  function void find_change(u64_t now);
    if (changing || phase != PHASE_ACTIVE || !any_session) return;
    foreach (frames[i])
    if (frames[i].good() && frames[i].ended() && frames[i].last_cycle < now
          && frames[i].dgram != null && frames[i].source != SRC_REPLAY
          && frames[i].dgram.kind != DG_END && frames[i].dgram.session != session
          && !was_adopted(
            frames[i].dgram.session
        ) && (!changing || frames[i].last_cycle < change_cycle)) begin
      changing = 1'b1;
      change_session = frames[i].dgram.session;
      change_cycle = frames[i].last_cycle;
    end
  endfunction

  function bit was_adopted(session_t id);
    foreach (adopted[i]) if (adopted[i] == id) return 1'b1;
    return 1'b0;
  endfunction

  function gfh_copy find_copy(session_t id, u64_t seq, source_e source, time_t ingress_time);
    if (!copies.exists(id) || !copies[id].exists(seq)) return null;
    foreach (copies[id][seq][i])
    if (copies[id][seq][i].frame.source == source
          && copies[id][seq][i].frame.ingress_time == ingress_time)
      return copies[id][seq][i];
    return null;
  endfunction

  // Whether a line copy came as a live message of the current session. After a join that is a
  // copy whose last byte came after the join. The datagram that starts a session change waits
  // with the frames behind it until the adoption and is then spilled, so after a change every
  // copy in that datagram or a later frame counts, although its first messages came earlier.
  function bit arrived_live(gfh_copy copy);
    if (live_by_frame) return copy.frame.last_cycle >= live_since;
    return copy.last_cycle() > live_since;
  endfunction

  // First good line copy by arrival stamp, line A first on equal stamps
  function gfh_copy first_line_copy(session_t id, u64_t seq);
    gfh_copy best = null;
    if (!copies.exists(id) || !copies[id].exists(seq)) return null;
    foreach (copies[id][seq][i]) begin
      gfh_copy copy = copies[id][seq][i];
      if (copy.frame.source == SRC_REPLAY || !copy.frame.good()) continue;
      if (best == null || copy.stamp() < best.stamp()
          || (copy.stamp() == best.stamp() && copy.frame.source < best.frame.source))
        best = copy;
    end
    return best;
  endfunction

  // Whether a good copy of seq reached the block clearly before a cycle
  function bit stored_before(session_t id, u64_t seq, u64_t cycle);
    if (!copies.exists(id) || !copies[id].exists(seq)) return 1'b0;
    foreach (copies[id][seq][i])
    if (copies[id][seq][i].frame.good() && copies[id][seq][i].frame.ended()
          && copies[id][seq][i].frame.last_cycle + loss_margin < cycle)
      return 1'b1;
    return 1'b0;
  endfunction

  // Whether a good line copy of seq that no store could refuse had ended clearly before a cycle.
  // The ports do not show which copies hold refused, nor which a full gap table dropped as
  // splits, so only a copy that came as NEW or AHEAD counts. Such a copy needs no listed gap and
  // is stored in hold or in the spill ring. A replay copy or a line fill can find hold without a
  // cell, and its sequence then stays stored nowhere.
  localparam int unsigned CLASSIFY_MARGIN = 64;

  function bit surely_stored(session_t id, u64_t seq, u64_t cycle);
    if (!copies.exists(id) || !copies[id].exists(seq)) return 1'b0;
    foreach (copies[id][seq][i]) begin
      gfh_copy copy = copies[id][seq][i];
      if (copy.frame.source == SRC_REPLAY || !copy.frame.good() || !copy.frame.ended()
          || copy.frame.last_cycle + loss_margin >= cycle || !arrived_live(copy))
        continue;
      if (arrived_new(copy)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // No line frame had shown a higher sequence by the copy's stamp, give or take the margin
  function bit arrived_new(gfh_copy copy);
    u64_t stamp = copy.stamp();
    session_t id = copy.frame.dgram.session;
    foreach (frames[i]) begin
      gfh_frame frame = frames[i];
      if (frame.source == SRC_REPLAY || !frame.releases_messages() || frame.dgram.session != id)
        continue;
      if (frame.dgram.kind == DG_DATA) begin
        foreach (frame.dgram.messages[m])
        if (frame.wire_seq + u64_t'(m) > copy.seq
              && frame.message_stamp_cycle(m) <= stamp + CLASSIFY_MARGIN)
          return 1'b0;
      end else if (frame.dgram.seq > copy.seq && frame.ended()
                   && frame.last_cycle <= stamp + CLASSIFY_MARGIN)
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function u64_t highest_good_before(session_t id, u64_t cycle);
    u64_t highest = 0;
    foreach (frames[i])
    if (frames[i].good() && frames[i].ended() && frames[i].last_cycle < cycle
          && frames[i].source != SRC_REPLAY && frames[i].dgram != null
          && frames[i].dgram.kind == DG_DATA && frames[i].dgram.session == id
          && frames[i].dgram.seq + u64_t'(frames[i].dgram.messages.size()) - 1 > highest)
      highest = frames[i].dgram.seq + u64_t'(frames[i].dgram.messages.size()) - 1;
    return highest;
  endfunction

  function string first_good_after(session_t id, u64_t after);
    foreach (frames[i])
    if (frames[i].good() && frames[i].ended() && frames[i].dgram != null
          && frames[i].dgram.kind != DG_END && frames[i].dgram.session == id
          && frames[i].source != SRC_REPLAY && frames[i].last_cycle + join_margin > after)
      return $sformatf(
          "%s with time %0d ended at %0d",
          frames[i].describe(),
          frames[i].ingress_time,
          frames[i].last_cycle
      );
    return "none";
  endfunction

  function string first_frame_of(session_t id);
    foreach (frames[i])
    if (frames[i].dgram != null && frames[i].dgram.session == id)
      return $sformatf(
          "%s from %0d to %0d", frames[i].describe(), frames[i].first_cycle, frames[i].last_cycle
      );
    return "none";
  endfunction

  // Frame that a SESSION record may come from
  function bit session_source_ok(gfh_record record, session_t id, u64_t after);
    u64_t earliest = '1;
    foreach (frames[i])
    if (frames[i].good() && frames[i].ended() && frames[i].dgram != null
          && frames[i].dgram.kind != DG_END
          && frames[i].dgram.session == id && frames[i].last_cycle + join_margin > after
          && frames[i].last_cycle < earliest && frames[i].source != SRC_REPLAY)
      earliest = frames[i].last_cycle;
    foreach (frames[i])
    if (frames[i].good() && frames[i].dgram != null && frames[i].dgram.kind != DG_END
          && frames[i].dgram.session == id && frames[i].source == record.user.source
          && frames[i].ingress_time == record.user.ingress_time
          && frames[i].last_cycle + join_margin > after
          && frames[i].last_cycle <= earliest + join_margin)
      return 1'b1;
    return 1'b0;
  endfunction

  function void check_single_beat(gfh_record record, logic [MSG_KEEP_WIDTH-1:0] keep);
    if (record.beats() != 1 || record.keep[0] != keep)
      fail($sformatf(
           "%s: %0d beats, tkeep %h, expected one beat with tkeep %h",
           record.describe(),
           record.beats(),
           record.keep[0],
           keep
           ));
    if (record.user.flags != '0) fail($sformatf("%s: flags set", record.describe()));
  endfunction

  function u64_t valid_cycle(gfh_record record);
    return record.valid_cycles[record.beats()-1];
  endfunction

  // Print a frame as it starts, with the requests sent since the last one printed
  function void log_frame(gfh_frame frame);
    log_requests();
    $display("[%0d] stimulus log: %s time %0d", frame.first_cycle, frame.describe(),
             frame.ingress_time);
  endfunction

  function void log_requests();
    if (farm == null) return;
    for (; logged_requests < farm.log.size(); logged_requests++)
    $display("[%0d] stimulus log: request %0d+%0d to server %0d", farm.log[logged_requests].cycle,
             farm.log[logged_requests].first, farm.log[logged_requests].count,
             farm.log[logged_requests].server);
  endfunction

  // Check one output record against the prediction
  function void record(gfh_record record);
    out_user_t user = record.user;
    last_record_cycle = record.taken_cycle;
    if (log_stimulus) log_requests();
    if (log_records)
      $display("[%0d] record log: %s from %s", valid_cycle(record), record.describe(),
               user.kind == REC_MESSAGE ? describe_copy(user) : "-");

    // Stop checking a stream that has gone far off, so a broken design cannot stall the run
    if (errors > 200) return;
    find_change(valid_cycle(record));
    if (phase == PHASE_IDLE || phase == PHASE_ENDED) begin
      fail($sformatf("%s: record while no session is joined", record.describe()));
      return;
    end
    if (user.kind != REC_SESSION && phase == PHASE_WAIT_SESSION) begin
      fail($sformatf("%s: record before the SESSION record", record.describe()));
      return;
    end
    if (user.kind != REC_SESSION && user.epoch != 2'(epoch))
      fail($sformatf("%s: epoch %0d, expected %0d", record.describe(), user.epoch, epoch));
    if (run_frame != null && !(user.kind inside {REC_MESSAGE, REC_COMMIT, REC_RETRACT}))
      fail($sformatf("%s: inside the speculative run of %s", record.describe(), run_frame.describe()
           ));

    // Check what follows a LOSS. One record covers a whole run stored nowhere, and a run that a
    // full spill ring dropped ends where live messages were stored again, or at the head of a
    // session that then changes.
    if (user.kind == REC_LOSS && previous_loss)
      fail($sformatf("%s: a second LOSS record for one run", record.describe()));
    if (after_spill_loss && !(user.kind == REC_SESSION || (user.kind inside {REC_MESSAGE,
        REC_END_OF_SESSION} && user.seq == spill_resume_seq)))
      fail($sformatf(
           "%s: the spill loss run ended at %0d, so a message stored again at %0d was due",
           record.describe(),
           spill_resume_seq - 1,
           spill_resume_seq
           ));
    previous_loss = user.kind == REC_LOSS;
    after_spill_loss = 1'b0;
    case (user.kind)
      REC_MESSAGE: check_message(record);
      REC_COMMIT, REC_RETRACT: check_resolution(record);
      REC_LOSS: check_loss(record);
      REC_SESSION: check_session(record);
      REC_END_OF_SESSION: check_end(record);
      default: fail($sformatf("%s: unknown record kind", record.describe()));
    endcase
    history_cycle.push_back(record.taken_cycle);
    history_next.push_back(next_seq);
  endfunction

  function void check_message(gfh_record record);
    out_user_t user = record.user;
    gfh_message truth;
    gfh_copy copy;
    bytes_t data = record.bytes();
    int length;
    u64_t out_cycle = valid_cycle(record);

    messages++;
    if (user.seq != next_seq) begin
      fail($sformatf("%s: expected sequence %0d", record.describe(), next_seq));
      next_seq = user.seq;
    end
    truth = publisher.lookup(session, user.seq);
    if (truth == null) begin
      fail($sformatf("%s: the publisher never sent this sequence", record.describe()));
      next_seq++;
      return;
    end

    // Bytes and tkeep. A record holds at least one byte, and an aborted one is checked against
    // its copy below.
    length = truth.data.size();
    if (data.size() == 0) fail($sformatf("%s: a record without bytes", record.describe()));
    if (user.flags.aborted) begin
      if (!user.flags.speculative)
        fail($sformatf("%s: aborted but not speculative", record.describe()));
      if (data.size() > length)
        fail($sformatf("%s: aborted message longer than sent", record.describe()));
    end else if (data.size() != length || record.beats() != (length + 15) / 16)
      fail($sformatf(
           "%s: %0d bytes in %0d beats, expected %0d bytes, and %s (copy %s)",
           record.describe(),
           data.size(),
           record.beats(),
           length,
           bytes_owner(
               user.seq, data
           ),
           describe_copy(
               user
           )
           ));
    foreach (data[i])
    if (i < length && data[i] !== truth.data[i]) begin
      fail($sformatf("%s: byte %0d is %h, expected %h", record.describe(), i, data[i], truth.data[i]
           ));
      break;
    end

    // The copy it came from
    copy = find_copy(session, user.seq, user.source, user.ingress_time);
    if (copy == null) begin
      fail($sformatf(
           "%s: no copy from source %0d with time %0d",
           record.describe(),
           user.source,
           user.ingress_time
           ));
      next_seq++;
      return;
    end
    if (user.flags.replayed != (user.source == SRC_REPLAY))
      fail($sformatf("%s: replayed flag does not match the source", record.describe()));

    // An aborted record ends with the bytes that its frame carried of the message
    if (user.flags.aborted) begin
      int carried = copy.frame.carried_bytes(copy.index);
      if (data.size() != carried || record.beats() != (carried + 15) / 16)
        fail($sformatf("%s: aborted with %0d bytes in %0d beats, and its frame carried %0d",
                       record.describe(), data.size(), record.beats(), carried));
    end

    if (out_cycle <= copy.last_cycle())
      fail($sformatf("%s: left before its last byte arrived", record.describe()));
    if (user.flags.stored) stored_messages++;
    if (user.flags.stored && user.source != SRC_REPLAY) begin
      stored_out_cycle.push_back(out_cycle);
      stored_out_bytes.push_back(u64_t'(length) + 4);
    end
    if (user.flags.replayed) replayed_messages++;

    delivered[session][user.seq] = copy;

    // Track the run of cut-through messages since the last stored or replayed one
    if (user.flags.stored || user.source == SRC_REPLAY) in_cut_run = 1'b0;
    else if (!in_cut_run) begin
      in_cut_run = 1'b1;
      cut_stamp  = copy.stamp();
      cut_valid  = record.valid_cycles[0];
    end

    if (!user.flags.speculative) begin
      if (user.commit)
        fail($sformatf("%s: commit on a message that is not speculative", record.describe()));
      if (run_frame != null)
        fail($sformatf(
             "%s: inside the speculative run of %s", record.describe(), run_frame.describe()));
      if (!copy.frame.good())
        fail($sformatf(
             "%s: sent without speculation from failed %s", record.describe(), copy.frame.describe()
             ));
      if (out_cycle <= copy.frame.last_cycle)
        fail($sformatf("%s: sent without speculation before its frame ended", record.describe()));
      check_source(record, copy);
      measure(record, copy);
      next_seq++;
      return;
    end

    // Speculative runs
    speculative_messages++;
    if (user.source == SRC_REPLAY)
      fail($sformatf("%s: speculative replay message", record.describe()));
    if (resolved.exists(copy.frame.id))
      fail($sformatf("%s: speculative after its frame was resolved", record.describe()));
    if (run_frame == null) begin
      run_frame = copy.frame;
      run_first = user.seq;
    end else if (run_frame != copy.frame)
      fail($sformatf("%s: run of %s still open", record.describe(), run_frame.describe()));
    run_last = user.seq;
    if (copy.frame.good()) begin
      check_source(record, copy);
      measure(record, copy);
    end
    next_seq++;
    if (user.commit) resolve(record, 1'b1);
  endfunction

  function void resolve(gfh_record record, bit commit);
    if (run_frame == null) begin
      fail($sformatf("%s: no speculative run to resolve", record.describe()));
      return;
    end
    if (valid_cycle(record) <= run_frame.last_cycle)
      fail($sformatf("%s: resolved before the frame ended", record.describe()));
    if (commit && !run_frame.good())
      fail($sformatf("%s: commit of failed %s", record.describe(), run_frame.describe()));
    if (!commit && run_frame.good() && !run_frame.may_overflow)
      fail($sformatf("%s: retract of good %s", record.describe(), run_frame.describe()));
    resolved[run_frame.id] = 1'b1;
    if (commit) commits++;
    else begin
      retracts++;
      next_seq = run_first;
    end
    run_frame = null;
  endfunction

  function void check_resolution(gfh_record record);
    out_user_t user = record.user;
    check_single_beat(record, 16'h00ff);
    if (run_frame == null) begin
      fail($sformatf("%s: no speculative run before it", record.describe()));
      return;
    end
    if (user.seq != run_first || record.word() != run_last)
      fail($sformatf(
           "%s: covers %0d to %0d, the run was %0d to %0d",
           record.describe(),
           user.seq,
           record.word(),
           run_first,
           run_last
           ));
    if (user.source != run_frame.source || user.ingress_time != run_frame.ingress_time)
      fail($sformatf("%s: source or time is not that of %s", record.describe(), run_frame.describe()
           ));
    if (user.commit != (user.kind == REC_COMMIT))
      fail($sformatf("%s: commit bit %0d", record.describe(), user.commit));
    resolve(record, user.kind == REC_COMMIT);
  endfunction

  // A LOSS covers only sequences that no server can give and that were stored nowhere
  function void check_loss(gfh_record record);
    out_user_t user = record.user;
    u64_t last = record.word();
    string why_supply;
    check_single_beat(record, 16'h00ff);
    if (user.seq != next_seq || last < user.seq) begin
      fail($sformatf("%s: expected a range from %0d", record.describe(), next_seq));
      if (last >= next_seq) next_seq = last + 1;
      return;
    end
    if (user.source != 0 || user.ingress_time != 0 || user.commit)
      fail($sformatf("%s: source, time or commit not zero", record.describe()));
    losses++;
    lost_messages += last - user.seq + 1;
    for (u64_t seq = user.seq; seq <= last && seq - user.seq < 100_000; seq++) lost_seq[seq] = 1'b1;
    if (!allow_spill_loss && !changing && supply_left(user.seq, last, why_supply))
      fail($sformatf("%s: a server could still supply the range (%s)", record.describe(),
                     why_supply));
    if (!allow_spill_loss && !changing && answers_left(user.seq, last, valid_cycle(record)))
      answered_losses++;
    for (u64_t seq = user.seq; seq <= last; seq++) begin
      u64_t  seen_by = changing ? change_cycle : valid_cycle(record);
      string why;
      if (stored_before(session, seq, seen_by)) begin
        if (!allow_spill_loss) begin
          if (!surely_stored(session, seq, seen_by)) continue;
          fail($sformatf("%s: sequence %0d had arrived and was lost", record.describe(), seq));
          break;
        end
        if (!spill_drop_possible(seq, valid_cycle(record), why)) begin
          fail($sformatf(
               "%s: sequence %0d had arrived and was lost, and %s", record.describe(), seq, why));
          break;
        end
        spill_lost[seq] = 1'b1;
      end else if (allow_spill_loss && !changing) begin
        // A line copy that came just before the record may still have been dropped
        if (spill_drop_possible(seq, valid_cycle(record), why)) spill_lost[seq] = 1'b1;
        else if (supply_left(seq, seq, why_supply)) begin
          fail($sformatf(
               "%s: sequence %0d was not dropped for a full spill ring (%s) and a server could still supply it",
               record.describe(),
               seq,
               why
               ));
          break;
        end
      end
      if (seq - user.seq > 10_000) break;
    end
    if (spill_lost.exists(user.seq)) begin
      if (first_spill_loss == 0) first_spill_loss = user.seq;
      after_spill_loss = 1'b1;
      spill_resume_seq = last + 1;
    end
    next_seq = last + 1;
  endfunction

  // Whether a server that answers every request had not yet been used up for a sequence of a
  // range. A server is used up only after ATTEMPTS timeouts of requests covering the sequence,
  // and a timeout counts even when hold refused the server's answer inside the request that
  // covers N. The ports do not show those refusals, so a server counts as used up once it has
  // been asked ATTEMPTS times for the sequence since the join.
  function bit supply_left(u64_t first, u64_t last, output string why);
    why = "";
    if (!farm.can_supply(join_servers, first, last)) return 1'b0;
    for (u64_t seq = first; seq <= last && seq - first < 10_000; seq++)
      foreach (farm.servers[s]) begin
        int asked = 0;
        if (!join_servers[s] || !farm.servers[s].reliable()) continue;
        for (int i = log_start; i < farm.log.size(); i++)
        if (farm.log[i].valid && farm.log[i].server == s && farm.log[i].cycle >= join_cycle
              && farm.log[i].session == session && farm.log[i].first <= seq
              && seq < farm.log[i].first + u64_t'(farm.log[i].count))
          asked++;
        if (asked < int'(attempts)) begin
          why = $sformatf("server %0d answers every request and was asked for %0d %0d times of %0d",
                          s, seq, asked, attempts);
          return 1'b1;
        end
      end
    return 1'b0;
  endfunction

  // Whether a server that answers every request sent the range intact too often to have used
  // up its ATTEMPTS timeouts on it. A lost, cut or corrupted answer times out like no answer.
  function bit answers_left(u64_t first, u64_t last, u64_t cycle);
    if (!farm.can_supply(join_servers, first, last)) return 1'b0;
    foreach (farm.servers[s])
    if (join_servers[s] && farm.servers[s].reliable()
          && unanswered(s, first, last, cycle) < int'(attempts))
      return 1'b1;
    return 1'b0;
  endfunction

  // Requests to a server for part of a range that brought back no good datagram of that part
  // before a cycle. A good answer counts for the latest request to its server before it.
  function int unanswered(int server, u64_t first, u64_t last, u64_t cycle);
    int asked[$];
    bit answered[int];
    for (int i = log_start; i < farm.log.size(); i++)
    if (farm.log[i].valid && farm.log[i].server == server && farm.log[i].session == session
          && farm.log[i].cycle >= join_cycle && farm.log[i].cycle < cycle
          && farm.log[i].first <= last && first < farm.log[i].first + u64_t'(farm.log[i].count))
      asked.push_back(i);
    foreach (frames[f]) begin
      gfh_frame frame = frames[f];
      u64_t low, high;
      int owner = -1;
      if (frame.source != SRC_REPLAY || !frame.good() || !frame.ended()
          || frame.last_cycle >= cycle || frame.dgram == null || frame.dgram.kind != DG_DATA
          || frame.dgram.session != session || frame.dgram.messages.size() == 0
          || frame.path.src_ip != farm.servers[server].ip)
        continue;
      foreach (asked[a]) begin
        gfh_request_t request = farm.log[asked[a]];
        low  = frame.wire_seq > first ? frame.wire_seq : first;
        high = frame.wire_seq + u64_t'(frame.dgram.messages.size()) - 1;
        if (high > last) high = last;
        if (request.first > low) low = request.first;
        if (request.first + u64_t'(request.count) - 1 < high)
          high = request.first + u64_t'(request.count) - 1;
        if (request.cycle < frame.first_cycle && low <= high) owner = asked[a];
      end
      if (owner >= 0) answered[owner] = 1'b1;
    end
    return asked.size() - answered.size();
  endfunction

  // A live message can be dropped for a full spill ring only if it arrived on a line after the
  // adoption, no replay copy of it came, and at its arrival the ring may have lacked room for
  // it. Room counts as freed only for line messages already delivered from a store, less the
  // last 64 of them, since the ring may free a whole block of up to 64 messages at once.
  function bit spill_drop_possible(u64_t seq, u64_t record_cycle, output string why);
    gfh_copy first = first_line_copy(session, seq);
    u64_t arrival, size, written_bytes, written_messages, freed_bytes, freed_messages;
    u64_t written_blocks, slack;
    gfh_frame last_frame = null;
    int freed_count = 0;
    why = "";
    if (first == null || !first.frame.ended() || first.last_cycle() >= record_cycle
        || !arrived_live(
            first
        )) begin
      why = first == null ? "no line copy of it came" : $sformatf(
          "no line copy came between the adoption and the record (first copy %s message %0d, last byte at %0d, frame ended at %0d, live from %s %0d)",
          first.frame.describe(),
          first.index,
          first.last_cycle(),
          first.frame.last_cycle,
          live_by_frame ? "frames ending at" : "last bytes after",
          live_since
      );
      return 1'b0;
    end
    foreach (copies[session][seq][i])
    if (copies[session][seq][i].frame.source == SRC_REPLAY && copies[session][seq][i].frame.good())
    begin
      why = "a replay copy of it came, so it was requested";
      return 1'b0;
    end
    if (spill_data_bytes == 0 || spill_index_entries == 0) begin
      why = "the spill ring sizes are not known to the model";
      return 1'b0;
    end

    // Live messages accepted before this one
    arrival = first.last_cycle();
    size = u64_t'(first.frame.dgram.messages[first.index].data.size()) + 4;
    written_bytes = carried_bytes;
    written_messages = carried_messages;
    written_blocks = carried_blocks;
    foreach (copies[session][other]) begin
      gfh_copy earlier;
      if (other >= seq) break;
      if (spill_lost.exists(other)) continue;
      earlier = first_line_copy(session, other);
      if (earlier == null || !arrived_live(earlier) || earlier.last_cycle() > arrival) continue;
      written_bytes += u64_t'(earlier.frame.dgram.messages[earlier.index].data.size()) + 4;
      if (written_messages % 64 == 0 || earlier.frame != last_frame) written_blocks++;
      last_frame = earlier.frame;
      written_messages++;
    end

    // Ring room the specification keeps from records: up to 15 bytes after each block, the new
    // record counted in whole 16-byte words plus one, and 128 bytes for records on their way
    slack = 15 * written_blocks + 32 + 128;

    // Room surely freed by then
    foreach (stored_out_cycle[i]) if (stored_out_cycle[i] < arrival) freed_count++;
    freed_bytes = 0;
    freed_messages = 0;
    for (int i = 0; i < freed_count - 64; i++) begin
      freed_bytes += stored_out_bytes[i];
      freed_messages++;
    end
    if (freed_bytes > written_bytes) freed_bytes = written_bytes;
    if (freed_messages > written_messages) freed_messages = written_messages;
    if (written_bytes - freed_bytes + size + slack > spill_data_bytes
        || written_messages - freed_messages + 1 > spill_index_entries)
      return 1'b1;
    why = $sformatf(
        "at most %0d bytes in %0d messages were in the spill ring at cycle %0d, with %0d bytes kept for block ends and records on their way (%0d bytes, %0d index entries)",
        written_bytes - freed_bytes,
        written_messages - freed_messages,
        arrival,
        slack,
        spill_data_bytes,
        spill_index_entries
    );
    return 1'b0;
  endfunction

  function void check_session(gfh_record record);
    out_user_t user = record.user;
    session_t  id = record.session();
    check_single_beat(record, 16'h03ff);
    if (user.epoch != 2'((epoch + 1) % 4))
      fail($sformatf("%s: epoch %0d, expected %0d", record.describe(), user.epoch, (epoch + 1) % 4
           ));
    if (phase == PHASE_WAIT_SESSION) begin
      if (!any_session && id != join_session)
        fail($sformatf("%s: session %h, joined %h", record.describe(), id, join_session));
      if (user.seq != join_first)
        fail($sformatf(
             "%s: first sequence %0d, joined from %0d", record.describe(), user.seq, join_first));
      if (!session_source_ok(record, id, join_cycle))
        fail($sformatf(
             "%s: time %0d is not that of the first good datagram after the join (%s)",
             record.describe(),
             record.user.ingress_time,
             first_good_after(
                 id, join_cycle
             )
             ));
    end else if (phase == PHASE_ACTIVE) begin
      if (!changing || id != change_session)
        fail($sformatf(
             "%s: session change to %h that no line started (first frame of it: %s)",
             record.describe(),
             id,
             first_frame_of(
                 id
             )
             ));
      if (user.seq != 1)
        fail($sformatf("%s: a new session starts at sequence 1", record.describe()));
      if (next_seq <= highest_good_before(session, change_cycle))
        fail($sformatf(
             "%s: old session stopped at %0d below its head %0d",
             record.describe(),
             next_seq,
             highest_good_before(
                 session, change_cycle
             ) + 1
             ));
      if (!session_source_ok(record, id, change_cycle - 1))
        fail($sformatf(
             "%s: time %0d is not that of the datagram that started the change (%s)",
             record.describe(),
             record.user.ingress_time,
             first_good_after(
                 id, change_cycle - 1
             )
             ));
    end
    if (user.commit) fail($sformatf("%s: commit bit set", record.describe()));
    sessions++;
    if (phase == PHASE_ACTIVE) session_changes++;
    session_source = user.source;
    session_time = user.ingress_time;
    adopted_cycle[id] = valid_cycle(record);
    in_cut_run = 1'b0;
    if (phase == PHASE_ACTIVE) carry_spilled();
    live_since = phase == PHASE_WAIT_SESSION ? join_cycle : change_cycle;
    live_by_frame = phase != PHASE_WAIT_SESSION;
    epoch = (epoch + 1) % 4;
    session = id;
    adopted.push_back(id);
    next_seq = user.seq;
    end_seq = '1;
    changing = 1'b0;
    phase = PHASE_ACTIVE;
  endfunction

  function void check_end(gfh_record record);
    out_user_t user = record.user;
    bit found = 1'b0;
    check_single_beat(record, 16'h03ff);
    if (user.seq != next_seq)
      fail($sformatf("%s: expected sequence %0d", record.describe(), next_seq));
    if (record.session() != session)
      fail($sformatf("%s: session %h, current %h", record.describe(), record.session(), session));
    foreach (frames[i])
    if (frames[i].good() && frames[i].dgram != null && frames[i].dgram.kind == DG_END
          && frames[i].dgram.session == session && frames[i].source == user.source
          && frames[i].ingress_time == user.ingress_time && frames[i].dgram.seq <= user.seq)
      found = 1'b1;
    if (!found)
      fail($sformatf(
           "%s: no good end-of-session datagram matches source %0d and time %0d (%s)",
           record.describe(),
           user.source,
           user.ingress_time,
           end_frames()
           ));
    ends++;
    phase = PHASE_ENDED;
  endfunction

  function string end_frames();
    string text = "end-of-session frames:";
    foreach (frames[i])
    if (frames[i].dgram != null && frames[i].dgram.kind == DG_END)
      text = {
        text,
        $sformatf(
            " %s time %0d ended %0d",
            frames[i].describe(),
            frames[i].ingress_time,
            frames[i].last_cycle
        )
      };
    return text;
  endfunction

  function string describe_copy(out_user_t user);
    gfh_copy copy = find_copy(session, user.seq, user.source, user.ingress_time);
    if (copy == null) return "none with that source and time";
    return $sformatf(
        "%s message %0d, last byte at %0d", copy.frame.describe(), copy.index, copy.last_cycle()
    );
  endfunction

  // Session whose message of a sequence carries the given bytes, for a wrong message
  function string bytes_owner(u64_t seq, const ref bytes_t data);
    foreach (publisher.sessions[k])
    if (publisher.sessions[k].has(seq) && publisher.sessions[k].messages[seq].data == data)
      return $sformatf("the bytes are those of session %h", publisher.sessions[k].id);
    return "the bytes match no published message of that sequence";
  endfunction

  // Exact source prediction where the test asks for it. A frame that claims first holds every
  // later copy of its range until it resolves, so with the same datagrams on both lines the line
  // whose frame has the earlier first stamp wins the whole datagram, line A on equal stamps. A
  // winner that a wait within stamp_slack cycles of the modelled one could change is not checked.
  // Where the test allows a full line buffer, a later copy of the other line or of replay may win
  // instead, and the frame of the first copy is noted for the test to account for.
  function void check_source(gfh_record record, gfh_copy copy);
    gfh_copy best = null;
    session_t id = session;
    u64_t seq = record.user.seq;
    u64_t best_low, best_high, low, high;
    if (!strict_source || (copy.frame.source == SRC_REPLAY && !allow_buffer_loss)) return;
    foreach (copies[id][seq][i]) begin
      gfh_copy other = copies[id][seq][i];
      if (other.frame.source == SRC_REPLAY || !other.frame.good()) continue;
      if (best == null || frame_key(
              other
          ) < frame_key(
              best
          ) || (frame_key(
              other
          ) == frame_key(
              best
          ) && other.frame.source < best.frame.source))
        best = other;
    end
    if (best == null) return;

    // Decided only if every wait within the slack gives the same winner
    key_range(best, best_low, best_high);
    foreach (copies[id][seq][i]) begin
      gfh_copy other = copies[id][seq][i];
      if (other == best || other.frame.source == SRC_REPLAY || !other.frame.good()) continue;
      key_range(other, low, high);
      if (!(best_high < low || (best_high == low && best.frame.source < other.frame.source))) begin
        undecided_sources++;
        return;
      end
    end
    decided_sources++;
    if (best != copy && allow_buffer_loss) begin
      if (!replaced.exists(best.frame))
        $display("refmodel: %s: copy from %s won, so the first copy's frame %s was lost",
                 record.describe(), copy.frame.describe(), best.frame.describe());
      replaced[best.frame] = 1'b1;
    end else if (best != copy)
      fail($sformatf(
           "%s: copy from %s won, expected %s (first stamps %0d, %0d, first beats %0d, %0d)",
           record.describe(),
           copy.frame.describe(),
           best.frame.describe(),
           frame_key(
               copy
           ),
           frame_key(
               best
           ),
           copy.frame.first_cycle,
           best.frame.first_cycle
           ));
  endfunction

  // Stamp of a frame's first message, later by its decoder wait beyond the counted 15 cycles
  function u64_t frame_key(gfh_copy copy);
    u64_t low, high;
    key_range(copy, low, high, 1'b1);
    return low;
  endfunction

  function void key_range(gfh_copy copy, output u64_t low, output u64_t high, input bit exact = 0);
    int wait_cycles = decoder_wait(copy.frame);
    int slack = exact ? 0 : int'(stamp_slack);
    u64_t stamp = copy.frame.message_stamp_cycle(0);
    low  = stamp + u64_t'(excess(wait_cycles - slack));
    high = stamp + u64_t'(excess(wait_cycles + slack));
  endfunction

  function int excess(int wait_cycles);
    return wait_cycles > int'(WAIT_COUNTED) ? wait_cycles - int'(WAIT_COUNTED) : 0;
  endfunction

  // Wait of a frame's first message in its line decoder, which sends one step a cycle in order:
  // the datagram header, each 16-byte beat of a message and the datagram result, each no earlier
  // than the line beat that completes it
  function int decoder_wait(gfh_frame frame);
    int line = int'(frame.source);
    u64_t next;
    int wait_cycles;
    if (frame.source == SRC_REPLAY || !frame.releases_messages()) return 0;
    if (first_wait.exists(frame.id)) return first_wait[frame.id];

    // Take the ended frames of the line in order
    while (decoded_index[line] < frames.size()) begin
      gfh_frame earlier = frames[decoded_index[line]];
      if (earlier.source != frame.source || !earlier.releases_messages()) begin
        decoded_index[line]++;
        continue;
      end
      if (!earlier.ended()) break;
      first_wait[earlier.id] = decode_steps(earlier, decoder_next[line]);
      decoded_index[line]++;
    end
    if (first_wait.exists(frame.id)) return first_wait[frame.id];

    // A frame still arriving is worked out without keeping the decoder state
    next = decoder_next[line];
    wait_cycles = decode_steps(frame, next);
    return wait_cycles;
  endfunction

  function int decode_steps(gfh_frame frame, ref u64_t next);
    int first = 0;
    u64_t ready = frame.byte_cycle(frame.payload_offset + DGRAM_HEADER_BYTES - 1);
    if (ready == '1) return 0;
    next = (ready > next ? ready : next) + 1;
    foreach (frame.dgram.messages[m]) begin
      int length = frame.dgram.messages[m].data.size();
      int start = frame.payload_offset + frame.dgram.message_offset[m];
      int steps = length == 0 ? 1 : (length - 1) / 16 + 1;
      for (int k = 0; k < steps; k++) begin
        int covered = 16 * (k + 1) < length ? 16 * (k + 1) : length;
        int last = start + covered - 1;
        u64_t issue;
        ready = frame.byte_cycle(last);
        if (ready == '1) begin
          if (!frame.ended()) return first;
          ready = frame.last_cycle;
        end
        issue = ready > next ? ready : next;
        if (m == 0 && k == 0) first = int'(issue - ready);
        next = issue + 1;
      end
    end
    if (frame.ended()) next = (frame.last_cycle > next ? frame.last_cycle : next) + 1;
    return first;
  endfunction

  // Latency from the delivered copy's last byte, net of the wait behind the predecessor. When the
  // predecessor came in a frame of the other line, that wait lasts until the frame resolves.
  function void measure(gfh_record record, gfh_copy copy);
    u64_t in_cycle, start;
    int latency;
    in_cycle = copy.last_cycle();
    start = in_cycle > previous_in_cycle ? in_cycle : previous_in_cycle;
    if (previous_frame != null && previous_frame.source != copy.frame.source
        && previous_frame.last_cycle + RESOLVE_CYCLES > start)
      start = previous_frame.last_cycle + RESOLVE_CYCLES;
    previous_in_cycle = in_cycle;
    previous_frame = copy.frame;
    if (!measure_latency || copy.frame.source == SRC_REPLAY) return;
    latency = int'(valid_cycle(record) - start);
    latency_count++;
    latency_sum += u64_t'(latency);
    if (latency > latency_max) latency_max = latency;
    if (latency > 10) begin
      latency_over++;
      over_by_length[record.bytes().size()] = over_by_length.exists(record.bytes().size()) ?
          over_by_length[record.bytes().size()] + 1 : 1;
      if (latency_over <= 5)
        $display(
            "refmodel: latency %0d cycles for %s from %s",
            latency,
            record.describe(),
            copy.frame.describe()
        );
    end
  endfunction

  // Status bounds. A status read is issued in one cycle and answered some cycles later, so
  // each field is bounded by what the stimulus and the output had done by those two cycles.
  localparam int unsigned HEAD_SETTLE = 16;
  localparam int unsigned NEXT_SLACK = 24;
  localparam int unsigned REQUEST_LEAD = 16;
  localparam int unsigned OPEN_BLOCK = 64;

  // N after the last record taken at or before a cycle
  function u64_t next_taken_by(u64_t cycle);
    for (int i = history_cycle.size() - 1; i >= 0; i--)
    if (history_cycle[i] <= cycle) return history_next[i];
    return 0;
  endfunction

  // N lies between the output at the issue and the output at the answer, plus what the output
  // FIFO can hold in front of it
  function void next_bounds(u64_t issued, u64_t returned, output u64_t low, output u64_t high);
    low  = next_taken_by(issued);
    high = next_taken_by(returned) + NEXT_SLACK;
  endfunction

  // One past the last sequence a line frame claims, or the sequence of a heartbeat
  function u64_t frame_top(gfh_frame frame);
    if (frame.dgram.kind == DG_DATA) return frame.wire_seq + u64_t'(frame.dgram.messages.size());
    return frame.dgram.seq;
  endfunction

  // The head covers every good line frame that had settled at the issue, and nothing whose
  // first message had not been stamped by the answer
  function void head_bounds(u64_t issued, u64_t returned, output u64_t low, output u64_t high);
    low  = 0;
    high = 0;
    foreach (frames[i]) begin
      gfh_frame frame = frames[i];
      if (frame.source == SRC_REPLAY || !frame.releases_messages()
          || frame.dgram.session != session)
        continue;
      if (frame.good() && frame.ended() && frame.last_cycle + HEAD_SETTLE < issued && frame_top(
              frame
          ) > low)
        low = frame_top(frame);
      if (frame.dgram.kind == DG_DATA) begin
        foreach (frame.dgram.messages[m])
        if (frame.message_stamp_cycle(m) <= returned && frame.wire_seq + u64_t'(m) + 1 > high)
          high = frame.wire_seq + u64_t'(m) + 1;
      end else if (frame.ended() && frame.last_cycle <= returned && frame.dgram.seq > high)
        high = frame.dgram.seq;
    end
  endfunction

  // First sequence spilled: the first message of the datagram the session was learned from
  function u64_t adoption_first();
    foreach (frames[i])
    if (frames[i].source == session_source && frames[i].ingress_time == session_time
          && frames[i].dgram != null && frames[i].dgram.session == session)
      return frames[i].dgram.seq;
    return '1;
  endfunction

  // Before the drain starts, every live message since the adoption is in the spill ring, except
  // an open block that the writer has not published yet
  function bit spilled_bounds(u64_t issued, u64_t returned, output u64_t low, output u64_t high,
                              output string why);
    u64_t first = adoption_first();
    u64_t head_low, head_high, unused;
    why  = "";
    low  = 0;
    high = 0;
    foreach (stored_out_cycle[i])
    if (stored_out_cycle[i] <= returned) begin
      why = "the spill had started to drain";
      return 1'b0;
    end
    if (first == '1) begin
      why = "the datagram the session was learned from is not known";
      return 1'b0;
    end
    head_bounds(issued, returned, head_low, unused);
    head_bounds(returned, returned, unused, head_high);
    low  = head_low > first + OPEN_BLOCK ? head_low - first - OPEN_BLOCK : 0;
    high = head_high > first ? head_high - first : 0;
    return 1'b1;
  endfunction

  // Whether a request asks again for part of an earlier request of the same join
  function bit is_retry(int index);
    gfh_request_t entry = farm.log[index];
    for (int i = index - 1; i >= 0; i--) begin
      gfh_request_t older = farm.log[i];
      if (older.cycle < join_cycle) break;
      if (older.valid && older.session == entry.session && older.first < entry.first + entry.count
          && entry.first < older.first + older.count)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Requests and retries since the join: those whose first byte left before the issue, and
  // those that may have been counted before the answer
  function void request_bounds(u64_t issued, u64_t returned, bit retries, output u64_t low,
                               output u64_t high);
    low  = 0;
    high = 0;
    foreach (farm.log[i]) begin
      if (!farm.log[i].valid || farm.log[i].cycle < join_cycle) continue;
      if (retries && !is_retry(i)) continue;
      if (farm.log[i].cycle < issued) low++;
      if (farm.log[i].cycle <= returned + REQUEST_LEAD) high++;
    end
  endfunction

  // Whether a good copy of a sequence had ended by a cycle, so that it filled its gap
  function bit filled_by(u64_t seq, u64_t cycle);
    if (!copies.exists(session) || !copies[session].exists(seq)) return 1'b0;
    foreach (copies[session][seq][i])
    if (copies[session][seq][i].frame.good() && copies[session][seq][i].frame.ended()
          && copies[session][seq][i].frame.last_cycle < cycle)
      return 1'b1;
    return 1'b0;
  endfunction

  // A request is surely in flight if it was sent before the issue, something of its range was
  // still missing at the answer, and its deadline cannot have passed. It may be in flight if it
  // was counted by the answer, part of it was missing shortly before the issue, and no later
  // request asked again for its range.
  function void in_flight_bounds(u64_t issued, u64_t returned, u64_t timeout, output u64_t low,
                                 output u64_t high);
    low  = 0;
    high = 0;
    foreach (farm.log[i]) begin
      gfh_request_t entry = farm.log[i];
      bit open_at_answer = 1'b0, open_before = 1'b0, asked_again = 1'b0;
      if (!entry.valid || entry.cycle < join_cycle || entry.session != session) continue;
      for (u64_t seq = entry.first; seq < entry.first + entry.count; seq++) begin
        if (!filled_by(seq, returned)) open_at_answer = 1'b1;
        if (!filled_by(seq, issued > 4 * HEAD_SETTLE ? issued - 4 * HEAD_SETTLE : 0))
          open_before = 1'b1;
      end
      for (int j = i + 1; j < farm.log.size(); j++)
      if (farm.log[j].valid && farm.log[j].cycle < issued && farm.log[j].session == entry.session
            && farm.log[j].first < entry.first + entry.count
            && entry.first < farm.log[j].first + farm.log[j].count)
        asked_again = 1'b1;
      if (entry.cycle < issued && open_at_answer && entry.cycle + timeout > returned) low++;
      if (entry.cycle <= returned + REQUEST_LEAD && open_before && !asked_again) high++;
    end
  endfunction

  // The bucket holds no more than PACE_BURST, nor more than every tick could have added less
  // what the requests sent before the issue took
  function void token_bounds(u64_t issued, u64_t returned, u64_t release_cycle, int unsigned tick,
                             int unsigned rate, int unsigned burst, output u64_t low,
                             output u64_t high);
    u64_t added, taken = 0;
    added = tick == 0 || returned < release_cycle ? 0 : ((returned - release_cycle) / tick + 1) * rate;
    foreach (farm.log[i])
    if (farm.log[i].valid && farm.log[i].cycle >= release_cycle && farm.log[i].cycle < issued)
      taken += u64_t'(farm.log[i].count);
    low  = 0;
    high = added > taken ? added - taken : 0;
    if (high > burst) high = burst;
  endfunction

  // The switch to cut-through falls between the stamp of the first message of the last run of
  // cut-through messages and the cycle that message was valid on the output
  function bit live_since_bounds(output u64_t low, output u64_t high);
    low  = cut_stamp;
    high = cut_valid;
    return in_cut_run;
  endfunction

  // End of a test: the expected sequence was reached and nothing is left open
  function void finish(u64_t expected_next, bit expect_end);
    if (run_frame != null)
      fail($sformatf("speculative run of %s never resolved", run_frame.describe()));
    if (expect_end && phase != PHASE_ENDED) fail("END_OF_SESSION never came");
    if (!expect_end && phase != PHASE_ACTIVE)
      fail($sformatf("no session active at the end (phase %s)", phase.name()));
    if (!expect_end && next_seq != expected_next)
      fail($sformatf("output stopped at sequence %0d, expected %0d", next_seq, expected_next));
  endfunction

endclass
