// Counter prediction

typedef enum int {
  RX_FRAMES,
  RX_DROP_RUNT,
  RX_DROP_PROTOCOL,
  RX_DROP_VLAN,
  RX_DROP_HEADER_CHECKSUM,
  RX_DROP_FRAGMENT,
  RX_DROP_LENGTH,
  RX_DROP_ADDRESS,
  RX_FAIL_FCS,
  RX_FAIL_CHECKSUM,
  RX_FAIL_FRAMING,
  RX_DATAGRAMS,
  RX_HEARTBEATS,
  RX_DUPLICATES,
  RX_OTHER_SESSION,
  RX_DROP_BUFFER_FULL,
  RX_PASSED
} rx_counter_e;

localparam int unsigned RX_COUNTERS = 16;

typedef enum int {
  RC_GAPS_OPENED,
  RC_GAP_MERGES,
  RC_GAP_SPLITS_REFUSED,
  RC_REQUESTS,
  RC_RETRIES,
  RC_TIMEOUTS,
  RC_FAILOVERS,
  RC_LOSSES,
  RC_LOST_MESSAGES,
  RC_SPILL_DROPS,
  RC_RETRACTS,
  RC_FRAMES_FAILED,
  RC_REPLAY_DROPS,
  RC_REPLAY_REFUSALS,
  RC_DRAM_ERRORS,
  RC_SESSION_CHANGES
} recovery_counter_e;

localparam int unsigned RECOVERY_COUNTERS = 16;

typedef u64_t rx_counts_t[RX_COUNTERS];
typedef u64_t recovery_counts_t[RECOVERY_COUNTERS];

class gfh_counter_model;

  gfh_refmodel model;

  // Receiver settings as the test wrote them
  logic [31:0] line_group[2];
  logic [15:0] line_port[2];
  bit vlan_check;
  int vlan_id;

  // Replay release buffer
  localparam int RELEASE_BEATS = 256;
  localparam int RELEASE_BEAT_BYTES = 16;

  // Requests before this cycle belong to an earlier period
  u64_t count_from;

  // Build T carries replay as Data messages of a TCP stream, not as frames
  bit tcp_replay;

  // Log every message's verdict for diagnosis (+counter_log)
  bit log_messages;

  function new(gfh_refmodel model);
    this.model = model;
    vlan_check = 1'b0;
    vlan_id = 0;
    count_from = 0;
    tcp_replay = 1'b0;
    log_messages = $test$plusargs("counter_log");
  endfunction

  // Receiver verdict of one frame, in the order of the counter table
  virtual function rx_counter_e classify(gfh_frame frame);
    bytes_t bytes = frame.bytes;
    int l3, header_bytes, total_length, udp_offset, udp_length, sum;
    logic [15:0] ether_type;
    int vlan = -1;
    bit cut;
    bytes_t payload;
    gfh_decoded decoded;

    // A Data message of the TCP stream is only decoded
    if (frame.source == SRC_REPLAY && tcp_replay) begin
      decoded = decode_datagram(bytes);
      return frame.framing_error || !decoded.ok ? RX_FAIL_FRAMING : RX_PASSED;
    end

    // Ethernet II with at most one 802.1Q tag, then the IPv4 and UDP headers
    if (bytes.size() < 14) return RX_DROP_RUNT;
    l3 = 14;
    ether_type = 16'(get_bytes(bytes, 12, 2));
    if (ether_type == 16'h8100) begin
      if (bytes.size() < 18) return RX_DROP_RUNT;
      vlan = int'(get_bytes(bytes, 14, 2) & 12'hfff);
      ether_type = 16'(get_bytes(bytes, 16, 2));
      l3 = 18;
    end
    header_bytes = bytes.size() > l3 ? 4 * int'(bytes[l3][3:0]) : 20;
    if (header_bytes < 20) header_bytes = 20;
    if (bytes.size() < l3 + header_bytes + UDP_HEADER_BYTES) return RX_DROP_RUNT;
    if (ether_type != 16'h0800 || bytes[l3][7:4] != 4 || bytes[l3][3:0] < 5 || bytes[l3+9] != 17)
      return RX_DROP_PROTOCOL;
    if (frame.source != SRC_REPLAY && vlan_check && vlan != vlan_id) return RX_DROP_VLAN;
    if (fold_sum(ones_sum(bytes, l3, header_bytes, 0)) != 16'hffff) return RX_DROP_HEADER_CHECKSUM;
    if ((get_bytes(bytes, l3 + 6, 2) & 16'h3fff) != 0) return RX_DROP_FRAGMENT;

    // Lengths: the IPv4 total length within the MTU, the UDP datagram within the IPv4 payload.
    // Bytes after the UDP length are ignored, so a frame may end before its IPv4 length.
    total_length = int'(get_bytes(bytes, l3 + 2, 2));
    udp_offset   = l3 + header_bytes;
    udp_length   = int'(get_bytes(bytes, udp_offset + 4, 2));
    if (total_length > 1_500 || total_length < header_bytes + UDP_HEADER_BYTES
        || udp_length < UDP_HEADER_BYTES || udp_length > total_length - header_bytes)
      return RX_DROP_LENGTH;
    if (!address_ok(frame, bytes, l3, udp_offset)) return RX_DROP_ADDRESS;

    // A frame that ends before its UDP length fails on a line and is dropped by the replay
    // receiver, whose datagram never passes
    cut = bytes.size() < udp_offset + udp_length;
    if (cut && frame.source == SRC_REPLAY) return RX_DROP_LENGTH;
    if (frame.fcs_error) return RX_FAIL_FCS;
    if (cut) return get_bytes(bytes, udp_offset + 6, 2) != 0 ? RX_FAIL_CHECKSUM : RX_FAIL_FRAMING;
    if (get_bytes(bytes, udp_offset + 6, 2) != 0) begin
      sum = ones_sum(bytes, l3 + 12, 8, 17 + udp_length);
      sum = ones_sum(bytes, udp_offset, udp_length, sum);
      if (fold_sum(sum) != 16'hffff) return RX_FAIL_CHECKSUM;
    end
    for (int i = udp_offset + UDP_HEADER_BYTES; i < udp_offset + udp_length; i++)
    payload.push_back(bytes[i]);
    decoded = decode_datagram(payload);
    if (!decoded.ok) return RX_FAIL_FRAMING;
    return RX_PASSED;
  endfunction

  // Lines filter on group and port, the replay receiver on the local address and a server that
  // is enabled and in the join set
  function bit address_ok(gfh_frame frame, const ref bytes_t bytes, input int l3,
                          input int udp_offset);
    logic [31:0] src_ip = 32'(get_bytes(bytes, l3 + 12, 4));
    logic [31:0] dst_ip = 32'(get_bytes(bytes, l3 + 16, 4));
    logic [15:0] src_port = 16'(get_bytes(bytes, udp_offset, 2));
    logic [15:0] dst_port = 16'(get_bytes(bytes, udp_offset + 2, 2));
    if (frame.source != SRC_REPLAY)
      return dst_ip == line_group[frame.source] && dst_port == line_port[frame.source];
    if (dst_ip != model.farm.local_ip || dst_port != model.farm.local_port) return 1'b0;
    foreach (model.farm.servers[i])
    if (model.farm.servers[i].enabled && model.join_servers[i]
          && model.farm.servers[i].ip == src_ip && model.farm.servers[i].port == src_port)
      return 1'b1;
    return 1'b0;
  endfunction

  // Receiver counters of one source. The first frame after reset is discarded uncounted by
  // every frame receiver. DROP_BUFFER_FULL is predicted as zero, since the model does not follow
  // the fill of the line buffers. A test that lets them fill bounds it instead.
  virtual function void predict_receiver(source_e source, output rx_counts_t counts);
    bit first = !(source == SRC_REPLAY && tcp_replay);
    foreach (counts[i]) counts[i] = 0;
    foreach (model.frames[i]) begin
      gfh_frame frame = model.frames[i];
      rx_counter_e verdict;
      if (frame.source != source || !frame.ended()) continue;
      if (first) begin
        first = 1'b0;
        continue;
      end
      counts[RX_FRAMES]++;
      verdict = classify(frame);
      if (verdict != RX_PASSED) counts[verdict]++;
      else begin
        counts[RX_DATAGRAMS]++;
        if (frame.dgram.kind == DG_HEARTBEAT) counts[RX_HEARTBEATS]++;
        if (other_session(frame)) counts[RX_OTHER_SESSION]++;
      end
      counts[RX_DUPLICATES] += duplicates_in(frame, verdict);
    end
  endfunction

  // Copies of one frame that were not delivered, of a sequence another good copy claimed first.
  // A line frame that fails at its end has had its messages classified as it arrived.
  function u64_t duplicates_in(gfh_frame frame, rx_counter_e verdict);
    u64_t count = 0;
    if (frame.dgram == null || frame.dgram.kind != DG_DATA || !(verdict == RX_PASSED
        || (frame.source != SRC_REPLAY
        && verdict inside {RX_FAIL_FCS, RX_FAIL_CHECKSUM, RX_FAIL_FRAMING})) || never_fits(frame))
      return 0;

    // A datagram of a session adopted earlier is dropped whole, so none of its messages is
    // classified
    if (frame.source != SRC_REPLAY && other_session(frame)) return 0;
    foreach (frame.dgram.messages[m]) begin
      u64_t seq = frame.wire_seq + u64_t'(m);
      session_t id = frame.dgram.session;
      if (model.delivered.exists(
              id
          ) && model.delivered[id].exists(
              seq
          ) && model.delivered[id][seq].frame != frame && (claimed_before(
              frame, m
          ) || overtaken(
              frame, model.delivered[id][seq]
          )))
        count++;
      if (log_messages) log_message(frame, m);
    end
    return count;
  endfunction

  // Bounds of a full line buffer. The ports do not show which frames a line buffer lost, only
  // the frames whose first copy lost to a later one, so DROP_BUFFER_FULL of a line lies between
  // those and the line's frames that passed, and the lost frames take away at most the
  // duplicates of as many frames as the counter reads, taken from those with the most. A frame
  // whose first copy lost only to replay may have been kept whole and dropped at the merge
  // instead, so the low bound leaves it out.
  function u64_t passed_frames(source_e source);
    u64_t count = 0;
    foreach (model.frames[i])
      if (model.frames[i].source == source && model.frames[i].ended()
          && classify(model.frames[i]) == RX_PASSED)
        count++;
    return count;
  endfunction

  function u64_t replaced_frames(source_e source);
    u64_t count = 0;
    foreach (model.replaced[frame]) if (frame.source == source) count++;
    return count;
  endfunction

  // Whether a frame whose first copy lost may have been kept by its line buffer. Fills of the
  // other line above it can leave that line first and be spilled, and its own messages then
  // reach the merge at or below the last spilled sequence, find no cell in hold and are listed
  // again, while the frame delivers the messages that hold did take. Such a frame cannot be told
  // from one that its buffer lost when replay supplied every message it did not deliver.
  function bit kept_by_buffer(gfh_frame frame);
    session_t id = frame.dgram.session;
    foreach (frame.dgram.messages[m]) begin
      u64_t seq = frame.wire_seq + u64_t'(m);
      gfh_copy winner;
      if (!model.delivered.exists(id) || !model.delivered[id].exists(seq)) return 1'b0;
      winner = model.delivered[id][seq];
      if (winner.frame != frame && winner.frame.source != SRC_REPLAY) return 1'b0;
    end
    return 1'b1;
  endfunction

  function u64_t kept_frames(source_e source);
    u64_t count = 0;
    foreach (model.replaced[frame]) if (frame.source == source && kept_by_buffer(frame)) count++;
    return count;
  endfunction

  function u64_t buffer_full_low(source_e source);
    return replaced_frames(source) - kept_frames(source);
  endfunction

  function bit buffer_full_fits(source_e source, u64_t value);
    return value >= buffer_full_low(source) && value <= passed_frames(source);
  endfunction

  function u64_t buffer_lost_duplicates(source_e source, u64_t frames);
    u64_t each[$];
    u64_t count = 0;
    foreach (model.frames[i]) begin
      gfh_frame frame = model.frames[i];
      if (frame.source != source || !frame.ended() || classify(frame) != RX_PASSED) continue;
      each.push_back(duplicates_in(frame, RX_PASSED));
    end
    each.rsort();
    foreach (each[i]) if (u64_t'(i) < frames) count += each[i];
    return count;
  endfunction

  // Messages that a frame lost to a full line buffer delivered, which must be none
  function int replaced_delivered(gfh_frame frame);
    int count = 0;
    foreach (frame.dgram.messages[m]) begin
      u64_t seq = frame.wire_seq + u64_t'(m);
      session_t id = frame.dgram.session;
      if (model.delivered.exists(id) && model.delivered[id].exists(seq)
          && model.delivered[id][seq].frame == frame)
        count++;
    end
    return count;
  endfunction

  // Log the verdict on one copy next to the copy that was delivered
  function void log_message(gfh_frame frame, int index);
    u64_t seq = frame.wire_seq + u64_t'(index);
    session_t id = frame.dgram.session;
    gfh_copy winner;
    string verdict;
    if (!model.delivered.exists(id) || !model.delivered[id].exists(seq)) begin
      $display("counter log: %s seq %0d claim %0d stamp %0d: not delivered", frame.describe(), seq,
               claim_cycle(frame), frame.source == SRC_REPLAY ? frame.last_cycle :
               frame.message_stamp_cycle(index));
      return;
    end
    winner = model.delivered[id][seq];
    if (winner.frame == frame) return;
    if (claimed_before(frame, index)) verdict = "duplicate, claimed before";
    else if (overtaken(frame, winner)) verdict = "duplicate, overtaken";
    else verdict = "not counted, claimed first but another copy was delivered";
    $display("counter log: %s seq %0d claim %0d stamp %0d ended %0d: %s (delivered %s claim %0d)",
             frame.describe(), seq, claim_cycle(frame), frame.source == SRC_REPLAY ?
             frame.last_cycle : frame.message_stamp_cycle(index), frame.last_cycle, verdict,
             winner.frame.describe(), claim_cycle(winner.frame));
  endfunction

  // A line frame claims its whole range from the stamp of its first message, since copies of
  // the other line wait while it is open. Replay claims once its datagram has passed its checks.
  function u64_t claim_cycle(gfh_frame frame);
    if (frame.source == SRC_REPLAY) return frame.last_cycle;
    return frame.message_stamp_cycle(0);
  endfunction

  // Whether a replay answer needs more than the release buffer holds, so that it is refused
  // whole before any of its messages is classified
  function bit never_fits(gfh_frame frame);
    int beats = 0;
    if (frame.source != SRC_REPLAY || frame.dgram == null || frame.dgram.kind != DG_DATA)
      return 1'b0;
    foreach (frame.dgram.messages[m]) begin
      int length = frame.dgram.messages[m].data.size();
      beats += length == 0 ? 1 : (length - 1) / RELEASE_BEAT_BYTES + 1;
    end
    return beats > RELEASE_BEATS;
  endfunction

  // Whether a passed replay answer may have found the release buffer or its table of 16
  // datagrams full. Build U drops such an answer whole and counts its messages under
  // REPLAY_REFUSALS. The model does not follow how fast the block takes replay, so an answer
  // counts here when the answers that ended in the RELEASE_WAIT cycles up to it need more than
  // the buffer holds. Build T waits for room.
  localparam u64_t RELEASE_WAIT = 3_000;
  localparam int RELEASE_DATAGRAMS = 16;
  bit may_find_full[gfh_frame];

  function int release_beats(gfh_frame frame);
    int beats = 0;
    foreach (frame.dgram.messages[m]) begin
      int length = frame.dgram.messages[m].data.size();
      beats += length == 0 ? 1 : (length - 1) / RELEASE_BEAT_BYTES + 1;
    end
    return beats;
  endfunction

  function bit release_full(gfh_frame frame);
    int beats, datagrams = 0;
    if (tcp_replay || frame.source != SRC_REPLAY || frame.dgram == null
        || frame.dgram.kind != DG_DATA)
      return 1'b0;
    if (may_find_full.exists(frame)) return may_find_full[frame];
    beats = release_beats(frame);
    foreach (model.frames[i]) begin
      gfh_frame earlier = model.frames[i];
      if (earlier == frame || earlier.source != SRC_REPLAY || !earlier.ended()
          || earlier.dgram == null || earlier.dgram.kind != DG_DATA
          || earlier.last_cycle > frame.last_cycle
          || earlier.last_cycle + RELEASE_WAIT <= frame.last_cycle)
        continue;
      beats += release_beats(earlier);
      datagrams++;
    end
    may_find_full[frame] = beats > RELEASE_BEATS || datagrams >= RELEASE_DATAGRAMS;
    return may_find_full[frame];
  endfunction

  // Duplicates predicted after an earlier copy that may have been refused: a replay answer
  // refused whole for want of room, or an earlier copy that was not delivered, which a full gap
  // table may have dropped because it would split an entry
  function u64_t refused_duplicates(source_e source);
    u64_t count = 0;
    foreach (model.frames[i]) begin
      gfh_frame frame = model.frames[i];
      bit whole;
      if (frame.source != source || !frame.ended() || frame.dgram == null
          || frame.dgram.kind != DG_DATA || classify(frame) != RX_PASSED || never_fits(frame))
        continue;
      if (frame.source != SRC_REPLAY && other_session(frame)) continue;
      whole = frame.source == SRC_REPLAY && release_full(frame);
      foreach (frame.dgram.messages[m]) begin
        u64_t seq = frame.wire_seq + u64_t'(m);
        session_t id = frame.dgram.session;
        if (model.delivered.exists(id) && model.delivered[id].exists(seq)
            && model.delivered[id][seq].frame != frame && claimed_before(frame, m)
            && (whole || (!accepted_before(frame, m)
            && !overtaken(frame, model.delivered[id][seq]))))
          count++;
      end
    end
    return count;
  endfunction

  // Whether the delivered copy of a message claimed it before this copy
  function bit accepted_before(gfh_frame frame, int index);
    u64_t seq = frame.wire_seq + u64_t'(index);
    u64_t claim = claim_cycle(frame);
    session_t id = frame.dgram.session;
    gfh_copy winner = model.delivered[id][seq];
    return winner.frame != frame && (claim_cycle(winner.frame) < claim
        || (claim_cycle(winner.frame) == claim && winner.frame.source < frame.source));
  endfunction

  // Messages of passed frames of a source that were refused whole
  function u64_t refused_whole(source_e source);
    u64_t count = 0;
    foreach (model.frames[i])
    if (model.frames[i].source == source && model.frames[i].ended()
          && classify(model.frames[i]) == RX_PASSED && never_fits(model.frames[i]))
      count += u64_t'(model.frames[i].dgram.messages.size());
    return count;
  endfunction

  // Whether another good copy of a message claimed it first, by claim and then by source. A
  // replay copy that was not delivered was refused or dropped, so it was never accepted and a
  // later copy is not its duplicate. Which replay copies hold refused depends on its cells,
  // which the model does not follow, so the delivered copy tells.
  function bit claimed_before(gfh_frame frame, int index);
    u64_t seq = frame.wire_seq + u64_t'(index);
    u64_t claim = claim_cycle(frame);
    session_t id = frame.dgram.session;
    foreach (model.copies[id][seq][k]) begin
      gfh_copy other = model.copies[id][seq][k];
      if (other.frame == frame || !other.frame.good()) continue;
      if (other.frame.source == SRC_REPLAY && !(model.delivered.exists(id)
          && model.delivered[id].exists(seq) && model.delivered[id][seq] == other))
        continue;
      if (claim_cycle(
              other.frame
          ) < claim || (claim_cycle(
              other.frame
          ) == claim && other.frame.source < frame.source))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Duplicates that the receiver counters predict in line frames that failed. Such a message
  // is counted only if it was classified before its frame ended.
  function u64_t failed_duplicates(source_e source);
    u64_t count = 0;
    if (source == SRC_REPLAY) return 0;
    foreach (model.frames[i]) begin
      gfh_frame frame = model.frames[i];
      if (frame.source != source || !frame.ended() || frame.dgram == null
          || frame.dgram.kind != DG_DATA
          || !(classify(frame) inside {RX_FAIL_FCS, RX_FAIL_CHECKSUM, RX_FAIL_FRAMING}))
        continue;
      foreach (frame.dgram.messages[m]) begin
        u64_t seq = frame.wire_seq + u64_t'(m);
        session_t id = frame.dgram.session;
        if (model.delivered.exists(id) && model.delivered[id].exists(seq)
            && model.delivered[id][seq].frame != frame
            && (claimed_before(frame, m) || overtaken(frame, model.delivered[id][seq])))
          count++;
      end
    end
    return count;
  endfunction

  // A line copy that follows a higher sequence on its own line waits behind the message held
  // ahead of its gap, so the other line's copy that fills the gap is classified first
  function bit overtaken(gfh_frame frame, gfh_copy winner);
    if (frame.source == SRC_REPLAY || winner.frame.source == SRC_REPLAY
        || winner.frame.source == frame.source)
      return 1'b0;
    return behind_higher(frame, winner.seq);
  endfunction

  // Copies left out of the prediction that the block may still count. A line copy held behind a
  // higher sequence of its own line is passed by the other line's copy, which claims the sequence.
  // The merge can then drop that copy at or below the last spilled sequence and list the sequence
  // again, so that replay delivers it. The held copy is a duplicate if it is classified before
  // the sequence is listed again, and counts nowhere after that.
  function u64_t passed_then_dropped(source_e source);
    u64_t count = 0;
    if (source == SRC_REPLAY) return 0;
    foreach (model.frames[i]) begin
      gfh_frame frame = model.frames[i];
      rx_counter_e verdict;
      if (frame.source != source || !frame.ended() || frame.dgram == null
          || frame.dgram.kind != DG_DATA)
        continue;
      verdict = classify(frame);
      if (!(verdict inside {RX_PASSED, RX_FAIL_FCS, RX_FAIL_CHECKSUM, RX_FAIL_FRAMING})
          || other_session(frame))
        continue;
      foreach (frame.dgram.messages[m]) begin
        u64_t seq = frame.wire_seq + u64_t'(m);
        session_t id = frame.dgram.session;
        if (!model.delivered.exists(id) || !model.delivered[id].exists(seq)) continue;
        if (model.delivered[id][seq].frame.source != SRC_REPLAY || claimed_before(frame, m))
          continue;
        if (other_line_copy(frame, seq) && behind_higher(frame, seq)) count++;
      end
    end
    return count;
  endfunction

  // Whether the other line carried a good copy of a sequence
  function bit other_line_copy(gfh_frame frame, u64_t seq);
    session_t id = frame.dgram.session;
    if (!model.copies.exists(id) || !model.copies[id].exists(seq)) return 1'b0;
    foreach (model.copies[id][seq][k]) begin
      gfh_frame other = model.copies[id][seq][k].frame;
      if (other.source != SRC_REPLAY && other.source != frame.source && other.good()
          && other.ended())
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit behind_higher(gfh_frame frame, u64_t seq);
    foreach (model.frames[i]) begin
      gfh_frame earlier = model.frames[i];
      if (earlier.source != frame.source || earlier == frame || !earlier.releases_messages()
          || earlier.dgram.kind != DG_DATA || earlier.dgram.session != frame.dgram.session
          || earlier.first_cycle >= frame.first_cycle)
        continue;
      if (model.frame_top(earlier) > seq + 1) return 1'b1;
    end
    return 1'b0;
  endfunction

  // After a join, a fixed session drops every other one, and any session drops the earlier
  // sessions it has left
  function bit other_session(gfh_frame frame);
    session_t id = frame.dgram.session;
    if (model.phase == PHASE_IDLE || frame.last_cycle <= model.join_cycle) return 1'b0;
    if (!model.any_session) return id != model.join_session;
    return model.was_adopted(
        id
    ) && id != model.session && frame.first_cycle > model.adopted_cycle[model.session];
  endfunction

  // Whether a failed line frame released a message: it held the first copy of a sequence
  function bit released(gfh_frame frame);
    foreach (frame.dgram.messages[m]) begin
      u64_t seq = frame.wire_seq + u64_t'(m);
      bit   first = 1'b1;
      foreach (model.copies[frame.dgram.session][seq][k]) begin
        gfh_copy other = model.copies[frame.dgram.session][seq][k];
        if (other.frame == frame || other.frame.source == SRC_REPLAY) continue;
        if (other.stamp() < frame.message_stamp_cycle(
                m
            ) || (other.stamp() == frame.message_stamp_cycle(
                m
            ) && other.frame.source < frame.source))
          first = 1'b0;
      end
      if (first) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Whether a failed line frame carried a sequence that no other copy carried, so that it
  // surely released it
  function bit released_alone(gfh_frame frame);
    if (frame.corrupt) return 1'b0;
    foreach (frame.dgram.messages[m]) begin
      u64_t seq = frame.wire_seq + u64_t'(m);
      if (model.copies[frame.dgram.session][seq].size() == 1) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Runs of sequences that no line carried, below the highest one a line carried, and the
  // backlog of the join
  function u64_t gaps_opened();
    u64_t first = model.adoption_first();
    u64_t top = 0, count = 0;
    bit missing = 1'b0;
    if (first == '1) return 0;
    if (model.join_first < first) count++;
    foreach (model.frames[i])
    if (model.frames[i].source != SRC_REPLAY && model.frames[i].good()
          && model.frames[i].dgram != null && model.frames[i].dgram.session == model.session
          && model.frame_top(
            model.frames[i]
        ) > top)
      top = model.frame_top(model.frames[i]);
    for (u64_t seq = first; seq < top; seq++) begin
      bit carried = model.first_line_copy(model.session, seq) != null;
      if (!carried && !missing) count++;
      missing = !carried;
    end
    return count;
  endfunction

  // Recovery counters from the requests, the output and the stimulus
  virtual function void predict_recovery(int unsigned dram_errors, output recovery_counts_t counts);
    foreach (counts[i]) counts[i] = 0;
    counts[RC_GAPS_OPENED] = gaps_opened();

    // Requests, retries, timeouts and failovers from the request log
    foreach (model.farm.log[i]) begin
      gfh_request_t entry = model.farm.log[i];
      int previous = -1;
      bit later = 1'b0, lost = 1'b0;
      if (!entry.valid || entry.cycle < count_from || i < model.log_start) continue;
      counts[RC_REQUESTS]++;
      for (int j = i - 1; j >= 0 && previous < 0; j--)
      if (model.farm.log[j].valid && model.farm.log[j].cycle >= count_from && j >= model.log_start
          && overlap(
              model.farm.log[j], entry
          ))
        previous = j;
      if (previous >= 0) begin
        counts[RC_RETRIES]++;
        if (model.farm.log[previous].server != entry.server) counts[RC_FAILOVERS]++;
      end
      for (int j = i + 1; j < model.farm.log.size(); j++)
      if (model.farm.log[j].valid && overlap(entry, model.farm.log[j])) later = 1'b1;
      for (u64_t seq = entry.first; seq < entry.first + entry.count; seq++)
      if (model.lost_seq.exists(seq)) lost = 1'b1;
      if (later || lost) counts[RC_TIMEOUTS]++;
    end

    // Records and stores
    counts[RC_LOSSES] = u64_t'(model.losses - model.losses_base);
    counts[RC_LOST_MESSAGES] = model.lost_messages - model.lost_messages_base;
    counts[RC_SPILL_DROPS] = u64_t'(model.spill_lost.size()) + model.spill_lost_before;
    counts[RC_RETRACTS] = u64_t'(model.retracts - model.retracts_base);
    counts[RC_DRAM_ERRORS] = u64_t'(dram_errors);
    counts[RC_SESSION_CHANGES] = u64_t'(model.session_changes);

    // Failed line frames that released something, and replay copies that were not delivered
    foreach (model.frames[i]) begin
      gfh_frame frame = model.frames[i];
      rx_counter_e verdict;
      if (!frame.ended() || frame.dgram == null) continue;
      verdict = classify(frame);
      if (frame.source != SRC_REPLAY) begin
        if (verdict inside {RX_FAIL_FCS, RX_FAIL_CHECKSUM, RX_FAIL_FRAMING}
            && frame.dgram.kind == DG_DATA && released(
                frame
            ))
          counts[RC_FRAMES_FAILED]++;
        continue;
      end
      if (verdict != RX_PASSED || frame.dgram.kind != DG_DATA) continue;
      if (never_fits(frame)) begin
        counts[RC_REPLAY_REFUSALS] += u64_t'(frame.dgram.messages.size());
        continue;
      end
      foreach (frame.dgram.messages[m]) begin
        u64_t seq = frame.wire_seq + u64_t'(m);
        session_t id = frame.dgram.session;
        if (!(model.delivered.exists(
                id
            ) && model.delivered[id].exists(
                seq
            ) && model.delivered[id][seq].frame == frame))
          counts[RC_REPLAY_DROPS]++;
      end
    end
  endfunction

  localparam u64_t CLAIM_WAIT = 2_400;

  // Bounds for the counters that a random test cannot predict exactly, each with its reason.
  // low holds the exact predictions on entry.
  virtual function void bound_random(u64_t timeout, ref recovery_counts_t low,
                                     ref recovery_counts_t high,
                                     ref string reason[RECOVERY_COUNTERS]);
    u64_t line_frames = 0, failed_messages = 0, replay_lost = 0, replay_late = 0, replay_full = 0;
    u64_t open_at_deadline = 0, failovers = low[RC_FAILOVERS];
    u64_t failed_frames = 0, surely_released = 0, fills = 0;

    // Line frames, messages of failed line frames and replay messages that were not delivered
    foreach (model.frames[i]) begin
      gfh_frame frame = model.frames[i];
      rx_counter_e verdict;
      if (!frame.ended() || frame.dgram == null || frame.dgram.kind != DG_DATA) continue;
      verdict = classify(frame);
      if (frame.source != SRC_REPLAY) begin
        if (verdict inside {RX_PASSED, RX_FAIL_FCS, RX_FAIL_CHECKSUM, RX_FAIL_FRAMING}) begin
          line_frames++;
          fills += u64_t'(frame.dgram.messages.size());
        end
        if (verdict inside {RX_FAIL_FCS, RX_FAIL_CHECKSUM, RX_FAIL_FRAMING}) begin
          failed_messages += u64_t'(frame.dgram.messages.size());
          failed_frames++;
          if (released_alone(frame)) surely_released++;
        end
        continue;
      end
      if (verdict != RX_PASSED || never_fits(frame)) continue;
      fills += u64_t'(frame.dgram.messages.size());
      foreach (frame.dgram.messages[m]) begin
        u64_t seq = frame.wire_seq + u64_t'(m);
        session_t id = frame.dgram.session;
        if (model.delivered.exists(id) && model.delivered[id].exists(seq)
            && model.delivered[id][seq].frame == frame)
          continue;
        replay_lost++;
        if (!(model.delivered.exists(id) && model.delivered[id].exists(seq)
            && claimed_before(frame, m)))
          replay_late++;
        else if (release_full(frame)) replay_full++;
      end
    end

    // Requests with a sequence whose delivered copy had not arrived well before their first
    // deadline. A copy can wait up to SKEW_WINDOW behind a held message before it claims.
    foreach (model.farm.log[i]) begin
      gfh_request_t entry = model.farm.log[i];
      bit open = 1'b0;
      if (!entry.valid || i < model.log_start) continue;
      for (u64_t seq = entry.first; seq < entry.first + entry.count && !open; seq++)
      if (!delivered_before(entry.session, seq, entry.cycle + timeout - CLAIM_WAIT)) open = 1'b1;
      if (open) open_at_deadline++;
    end

    reason[RC_FRAMES_FAILED] = "whether a failed frame claimed before the other line's copy depends on the skew window and on waits behind an open frame, and a frame whose sequence field was hit is left out of the low bound";
    low[RC_FRAMES_FAILED] = surely_released;
    high[RC_FRAMES_FAILED] = failed_frames;

    reason[RC_GAPS_OPENED] = "a gap listed for a while behind a reordered, late or failed line frame, or listed again after a failed fill or a refusal, is counted as well";
    high[RC_GAPS_OPENED] = low[RC_GAPS_OPENED] + line_frames + failed_messages + replay_lost;

    reason[RC_GAP_MERGES] = "the gap table fills when answers come back out of order or partly lost, which the model does not follow";
    high[RC_GAP_MERGES] = high[RC_GAPS_OPENED];

    reason[RC_GAP_SPLITS_REFUSED] = {
      reason[RC_GAP_MERGES], ", and every line or replay copy inside an entry of a full table is refused"
    };
    high[RC_GAP_SPLITS_REFUSED] = fills;

    reason[RC_RETRIES] = "a sequence listed again after a refusal is asked for again without a timeout";
    low[RC_RETRIES] = failovers;

    reason[RC_TIMEOUTS] = "deadlines stop while the block refuses replay or the output stalls, and a range filled during its backoff is not asked for again";
    low[RC_TIMEOUTS] = 0;
    high[RC_TIMEOUTS] = open_at_deadline;
    if (tcp_replay) begin
      reason[RC_TIMEOUTS] = {
        reason[RC_TIMEOUTS], ", and a failed connection times out every request on it"
      };
      high[RC_TIMEOUTS] = low[RC_REQUESTS];
    end

    reason[RC_FAILOVERS] = "the parts of one range may move to the next server together";
    low[RC_FAILOVERS] = failovers != 0 ? 1 : 0;

    reason[RC_REPLAY_DROPS] = "a replay message that hold had no cell for, that came after a refused copy before its sequence was listed again, or whose answer found the release buffer full, is counted under REPLAY_REFUSALS instead";
    low[RC_REPLAY_DROPS] = low[RC_REPLAY_DROPS] - replay_late - replay_full;

    reason[RC_REPLAY_REFUSALS] = "hold and the release buffer run out of room only under load the model does not follow";
    high[RC_REPLAY_REFUSALS] = low[RC_REPLAY_REFUSALS] + replay_late + replay_full;
  endfunction

  // Whether the copy that was delivered had ended before a cycle, so its sequence was claimed
  function bit delivered_before(session_t id, u64_t seq, u64_t cycle);
    if (!model.delivered.exists(id) || !model.delivered[id].exists(seq)) return 1'b0;
    return model.delivered[id][seq].frame.last_cycle < cycle;
  endfunction

  function bit overlap(gfh_request_t first, gfh_request_t second);
    return first.session == second.session && first.first < second.first + second.count
        && second.first < first.first + first.count;
  endfunction

endclass
