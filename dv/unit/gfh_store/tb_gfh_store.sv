// Merge, hold and output testbench

module tb_gfh_store;
  import gfh_pkg::*;

  localparam int unsigned WatchdogCycles = 6_000_000;
  localparam int unsigned ScenarioCycles = 600_000;
  localparam int unsigned SpillLatency = 120;
  localparam int unsigned SpillBlock = 64;
  localparam int unsigned FrameBytes = 1480;
  localparam int unsigned CutLatency = 2;
  localparam int unsigned FullHoldBacklog = 200;
  localparam int unsigned FullHoldNextBound = 200;

  typedef longint unsigned u64_t;

  // Clock, reset and bookkeeping
  logic        clk;
  logic        rst_n;
  int unsigned cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  string       scenario = "reset";
  int unsigned scenario_start = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "gfh_store: watchdog expired in %s after %0d cycles", scenario, cycle);
    end
    if (rst_n && (cycle - scenario_start > ScenarioCycles)) begin
      $fatal(1, "gfh_store: scenario %s did not finish in %0d cycles", scenario, ScenarioCycles);
    end
  end

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) $display("gfh_store: FAIL %s: cycle %0d: %s", scenario, cycle, what);
    end
  endfunction

  // Random numbers from a fixed seed, in one stream for each process that draws them. The
  // simulator may run the processes of one time step in another order when the design changes,
  // and a shared stream would then hand them other numbers.
  typedef enum int unsigned {
    RngMain,
    RngReplay,
    RngStall,
    RngOut,
    RngSpillWrite,
    RngSpillRead,
    RngStreams
  } rng_stream_e;

  u64_t rng_state[RngStreams];

  function automatic u64_t mix(input u64_t value);
    value = (value ^ (value >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    value = (value ^ (value >> 27)) * 64'h94d0_49bb_1331_11eb;
    return value ^ (value >> 31);
  endfunction

  function automatic void seed_streams(input u64_t seed);
    for (int unsigned i = 0; i < RngStreams; i++) begin
      rng_state[i] = mix(seed + u64_t'(i) * 64'h9e37_79b9_7f4a_7c15) | 64'd1;
    end
  endfunction

  function automatic int unsigned rnd_in(input rng_stream_e stream, input int unsigned range);
    u64_t state;
    state = rng_state[stream];
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    rng_state[stream] = state;
    return (range == 0) ? 0 : int'(state % u64_t'(range));
  endfunction

  function automatic int unsigned rnd(input int unsigned range);
    return rnd_in(RngMain, range);
  endfunction

  // Device under test
  logic                                  live_valid;
  logic                                  live_ready;
  msg_beat_t                             live_beat;
  logic                                  replay_valid;
  logic                                  replay_ready;
  msg_beat_t                             replay_beat;
  logic                                  frame_valid;
  logic                                  frame_ready;
  frame_event_t                          frame_ev;
  seq_t                                  head;
  logic                                  gaps_empty;
  seq_t                                  next;
  logic                                  refuse_valid;
  seq_t                                  refuse_seq;
  logic                                  join_pulse;
  seq_t                                  join_first;
  logic           [                15:0] low_water;
  logic                                  loss_valid;
  logic                                  loss_ready;
  loss_range_t                           loss_range;
  logic                                  session_valid;
  logic                                  session_ready;
  session_event_t                        session_ev;
  logic                                  spill_wr_valid;
  logic                                  spill_wr_ready;
  msg_beat_t                             spill_wr;
  logic                                  spill_frame_valid;
  frame_event_t                          spill_frame;
  logic                                  spill_publish;
  logic                                  spill_rd_valid;
  logic                                  spill_rd_ready;
  msg_beat_t                             spill_rd;
  logic           [                31:0] spill_count;
  logic           [       MSG_WIDTH-1:0] out_tdata;
  logic           [  MSG_KEEP_WIDTH-1:0] out_tkeep;
  logic                                  out_tvalid;
  logic                                  out_tlast;
  logic           [  OUT_USER_WIDTH-1:0] out_tuser;
  logic                                  out_tready;
  mode_e                                 mode;
  logic           [HOLD_COUNT_WIDTH-1:0] free_cells;
  logic                                  retract_event;
  logic                                  loss_event;
  logic                                  replay_drop_event;
  logic                                  replay_refuse_event;
  logic                                  replay_copy_event;
  logic                                  leave_pulse;
  logic                                  idle;
  logic                                  end_sent;
  logic                                  spill_loss_valid;
  seq_t                                  spill_loss_seq;
  epoch_t                                spill_loss_epoch;

  gfh_merge_store u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .live_valid_i         (live_valid),
      .live_ready_o         (live_ready),
      .live_i               (live_beat),
      .replay_valid_i       (replay_valid),
      .replay_ready_o       (replay_ready),
      .replay_i             (replay_beat),
      .frame_valid_i        (frame_valid),
      .frame_ready_o        (frame_ready),
      .frame_i              (frame_ev),
      .head_i               (head),
      .gaps_empty_i         (gaps_empty),
      .next_o               (next),
      .next_skip_o          (),
      .claim_wait_i         (1'b0),
      .query_busy_i         (1'b0),
      .refuse_valid_o       (refuse_valid),
      .refuse_seq_o         (refuse_seq),
      .join_i               (join_pulse),
      .change_i             (1'b0),
      .join_first_i         (join_first),
      .leave_i              (leave_pulse),
      .idle_o               (idle),
      .end_sent_o           (end_sent),
      .draining_o           (),
      .spill_low_water_i    (low_water),
      .loss_valid_i         (loss_valid),
      .loss_ready_o         (loss_ready),
      .loss_i               (loss_range),
      .session_valid_i      (session_valid),
      .session_ready_o      (session_ready),
      .session_i            (session_ev),
      .spill_wr_valid_o     (spill_wr_valid),
      .spill_wr_ready_i     (spill_wr_ready),
      .spill_wr_o           (spill_wr),
      .spill_frame_valid_o  (spill_frame_valid),
      .spill_frame_o        (spill_frame),
      .spill_publish_o      (spill_publish),
      .spill_rd_valid_i     (spill_rd_valid),
      .spill_rd_ready_o     (spill_rd_ready),
      .spill_rd_i           (spill_rd),
      .spill_count_i        (spill_count),
      .spill_loss_valid_i   (spill_loss_valid),
      .spill_loss_seq_i     (spill_loss_seq),
      .spill_loss_epoch_i   (spill_loss_epoch),
      // The spill model never loses a stored message
      .spill_discarded_i    ('0),
      .out_tdata_o          (out_tdata),
      .out_tkeep_o          (out_tkeep),
      .out_tvalid_o         (out_tvalid),
      .out_tlast_o          (out_tlast),
      .out_tuser_o          (out_tuser),
      .out_tready_i         (out_tready),
      .mode_o               (mode),
      .hold_free_cells_o    (free_cells),
      .retract_event_o      (retract_event),
      .loss_event_o         (loss_event),
      .replay_drop_event_o  (replay_drop_event),
      .replay_refuse_event_o(replay_refuse_event),
      .replay_copy_event_o  (replay_copy_event),
      .lane_copy_event_o    ()
  );

  // Payload of a message copy, the same for every good copy of a sequence
  function automatic logic [7:0] good_byte(input u64_t seq, input int unsigned index);
    return 8'(seq * 131 + u64_t'(index) * 7 + (seq >> 9));
  endfunction

  function automatic logic [7:0] bad_byte(input u64_t tag, input int unsigned index);
    return 8'(tag * 29 + u64_t'(index) * 11 + 8'h5a);
  endfunction

  function automatic int unsigned beats_of(input int unsigned len);
    return (len == 0) ? 1 : (len + 15) / 16;
  endfunction

  // Copies sent to the device, by tag (carried in ingress_time)
  typedef struct {
    u64_t        seq;
    int unsigned len;
    source_e     source;
    int          uid;
    bit          failing;
    int unsigned sent_beats;
  } copy_t;

  copy_t       copies         [u64_t];
  u64_t        tag_next;
  int unsigned len_of         [u64_t];
  int unsigned len_mode;
  bit          frame_commit   [int];
  int          uid_next;
  frame_id_t   fid_next       [    3];

  // Arbiter and sequencer model: head, claims and the gap set
  u64_t        m_head;
  bit          m_claimed      [u64_t];
  bit          m_missing      [u64_t];
  int unsigned m_missing_since[u64_t];
  bit          m_committed    [u64_t];
  bit          m_lost         [u64_t];
  bit          m_open;
  u64_t        m_open_low;
  u64_t        open_claims    [    $];
  bit          open_fill      [    $];
  u64_t        m_first;
  u64_t        m_final;
  bit          gaps_busy;

  assign head = seq_t'(m_head);
  assign gaps_empty = (m_missing.num() == 0) && !gaps_busy;

  function automatic int unsigned pick_len();
    int unsigned r;
    r = rnd(100);
    unique case (len_mode)
      1: return 8 + rnd(9);
      2: return 470 + rnd(20);
      3: return 1400 + rnd(78);
      4: return 60 + rnd(8);
      5: return 180 + rnd(40);
      default: begin
        if (r < 25) return rnd(17);
        if (r < 60) return 17 + rnd(48);
        if (r < 92) return 65 + rnd(236);
        return 301 + rnd(1100);
      end
    endcase
  endfunction

  function automatic int unsigned get_len(input u64_t seq);
    if (!len_of.exists(seq)) len_of[seq] = pick_len();
    return len_of[seq];
  endfunction

  function automatic void mark_missing(input u64_t seq);
    if (!m_missing.exists(seq)) begin
      m_missing[seq] = 1'b1;
      m_missing_since[seq] = cycle;
    end
  endfunction

  function automatic void clear_missing(input u64_t seq);
    if (m_missing.exists(seq)) begin
      m_missing.delete(seq);
      m_missing_since.delete(seq);
    end
  endfunction

  function automatic bit is_claimed(input u64_t seq);
    return m_claimed.exists(seq) && m_claimed[seq];
  endfunction

  // Classify a copy as the sequencer would; 0 means a copy the arbiter drops
  function automatic bit model_claim(input u64_t seq, output class_e cls);
    cls = CLS_NONE;
    if (is_claimed(seq) || (seq < m_first)) return 1'b0;
    if (seq == m_head) begin
      cls = CLS_NEW;
      m_head = seq + 1;
    end else if (seq > m_head) begin
      cls = CLS_AHEAD;
      for (u64_t g = m_head; g < seq; g++) begin
        if (!is_claimed(g)) mark_missing(g);
      end
      m_head = seq + 1;
    end else begin
      if (!m_missing.exists(seq)) return 1'b0;
      cls = CLS_FILL;
      clear_missing(seq);
    end
    m_claimed[seq] = 1'b1;
    return 1'b1;
  endfunction

  // Undo a failed frame: NEW and AHEAD claims move head back, FILL claims are listed again
  function automatic void model_undo();
    bit   moved;
    u64_t low;
    moved = 1'b0;
    low   = 0;
    foreach (open_claims[k]) begin
      m_claimed[open_claims[k]] = 1'b0;
      if (open_fill[k]) begin
        mark_missing(open_claims[k]);
      end else if (!moved) begin
        moved = 1'b1;
        low   = open_claims[k];
      end
    end
    if (moved && (low < m_head)) m_head = low;
  endfunction

  function automatic u64_t new_copy(input u64_t seq, input source_e source, input int uid,
                                    input bit failing);
    u64_t tag;
    tag = tag_next++;
    copies[tag] = '{
        seq: seq,
        len: get_len(seq),
        source: source,
        uid: uid,
        failing: failing,
        sent_beats: beats_of(get_len(seq))
    };
    return tag;
  endfunction

  // Beats of one copy; later beats carry a scrambled descriptor on purpose
  function automatic void make_beats(ref msg_beat_t beats[$], input u64_t tag, input class_e cls,
                                     input bit spec, input frame_id_t fid);
    copy_t       c;
    msg_beat_t   b;
    int unsigned n;
    c = copies[tag];
    n = c.sent_beats;
    beats.delete();
    for (int unsigned k = 0; k < n; k++) begin
      b = '0;
      b.first = k == 0;
      b.last = k == n - 1;
      for (int unsigned i = 0; i < 16; i++) begin
        b.data[8*i+:8] = c.failing ? bad_byte(tag, 16 * k + i) : good_byte(c.seq, 16 * k + i);
      end
      if (k == 0) begin
        b.desc.seq = seq_t'(c.seq);
        b.desc.ingress_time = time_t'(tag);
        b.desc.source = c.source;
        b.desc.len = msg_len_t'(c.len);
        b.desc.frame = fid;
        b.desc.cls = cls;
        b.desc.flags.speculative = spec;
        b.desc.flags.aborted = n < beats_of(c.len);
        b.desc.flags.replayed = c.source == SRC_REPLAY;
      end else begin
        logic [191:0] junk;
        junk = {mix(tag * 3 + 1), mix(tag * 3 + 2), mix(tag * 3 + u64_t'(k) + 3)};
        b.desc = junk[$bits(msg_desc_t)-1:0];

        // The closing beat carries flags.aborted, and the low length bits of a cut record give
        // the bytes of that beat
        if (k == n - 1) begin
          b.desc.flags.aborted = n < beats_of(c.len);
          b.desc.len = (n < beats_of(c.len)) ? msg_len_t'(16 * n) : msg_len_t'(c.len);
        end
      end
      beats.push_back(b);
    end
  endfunction

  // Handshakes seen at each edge, read by the drivers half a cycle later
  logic live_fired;
  logic replay_fired;
  logic frame_fired;
  logic loss_fired;
  logic session_fired;

  always @(posedge clk) begin
    live_fired    <= live_valid && live_ready;
    replay_fired  <= replay_valid && replay_ready;
    frame_fired   <= frame_valid && frame_ready;
    loss_fired    <= loss_valid && loss_ready;
    session_fired <= session_valid && session_ready;
  end

  task automatic live_put(input msg_beat_t b);
    live_beat  = b;
    live_valid = 1'b1;
    do @(negedge clk); while (!live_fired);
    live_valid = 1'b0;
  endtask

  task automatic replay_put(input msg_beat_t b);
    replay_beat  = b;
    replay_valid = 1'b1;
    do @(negedge clk); while (!replay_fired);
    replay_valid = 1'b0;
  endtask

  bit frame_pending;

  task automatic frame_put(input frame_event_t ev);
    frame_ev    = ev;
    frame_valid = 1'b1;
    do @(negedge clk); while (!frame_fired);
    frame_valid   = 1'b0;
    frame_pending = 1'b0;
  endtask

  // Post a frame event and go on, so the next frame can meet it at the merge
  task automatic post_event(input frame_event_t ev);
    while (frame_pending) @(negedge clk);
    frame_pending = 1'b1;
    frame_ev      = ev;
    frame_valid   = 1'b1;
    fork
      frame_put(ev);
    join_none
  endtask

  // Live frame: claims at presentation, the event after the last beat
  int unsigned live_bubble;
  int unsigned frame_gap;
  int unsigned frames_sent;

  // Hand each frame to a driver process
  // The simulator compiler inlines a task at every call, and the frame body reached from
  // every scenario made the testbench take minutes to compile, so calls post the frame to
  // one of a few drivers, which let frames of both lines go out side by side.
  localparam int unsigned FrameDrivers = 4;

  source_e     post_src    [FrameDrivers];
  u64_t        post_seqs   [FrameDrivers][$];
  bit          post_commit [FrameDrivers];
  bit          post_spec   [FrameDrivers];
  bit          post_abort  [FrameDrivers];
  int unsigned post_delay  [FrameDrivers];
  bit          post_busy   [FrameDrivers];

  task automatic send_frame(input source_e src, input u64_t seqs[$], input bit commit,
                            input bit spec, input bit abort_last, input int unsigned event_delay);
    int slot;
    slot = -1;
    for (int d = 0; d < FrameDrivers; d++) begin
      if (!post_busy[d]) begin
        slot = d;
        break;
      end
    end
    if (slot < 0) $fatal(1, "more than %0d frames sent at once", FrameDrivers);
    post_src[slot]    = src;
    post_seqs[slot]   = seqs;
    post_commit[slot] = commit;
    post_spec[slot]   = spec;
    post_abort[slot]  = abort_last;
    post_delay[slot]  = event_delay;
    post_busy[slot]   = 1'b1;
    wait (!post_busy[slot]);
  endtask

  for (genvar d = 0; d < FrameDrivers; d++) begin : g_frame_driver
    initial begin
      post_busy[d] = 1'b0;
      forever begin
        wait (post_busy[d]);
        drive_frame(post_src[d], post_seqs[d], post_commit[d], post_spec[d], post_abort[d],
                    post_delay[d]);
        post_busy[d] = 1'b0;
      end
    end
  end

  task automatic drive_frame(input source_e src, input u64_t seqs[$], input bit commit,
                             input bit spec, input bit abort_last, input int unsigned event_delay);
    int           uid;
    frame_id_t    fid;
    class_e       cls;
    u64_t         tag;
    msg_beat_t    beats[$];
    frame_event_t ev;
    uid = uid_next++;
    frames_sent++;
    fid = fid_next[src];
    fid_next[src] = fid + 1'b1;
    frame_commit[uid] = commit;
    open_claims.delete();
    open_fill.delete();
    foreach (seqs[k]) begin
      if (!model_claim(seqs[k], cls)) continue;
      if (spec) begin
        if (!m_open) begin
          m_open     = 1'b1;
          m_open_low = seqs[k];
        end else if (seqs[k] < m_open_low) begin
          m_open_low = seqs[k];
        end
      end else begin
        m_committed[seqs[k]] = 1'b1;
      end
      open_claims.push_back(seqs[k]);
      open_fill.push_back(cls == CLS_FILL);
      tag = new_copy(seqs[k], src, uid, !commit);
      if (abort_last && (k == seqs.size() - 1) && (copies[tag].sent_beats > 1)) begin
        copies[tag].sent_beats = copies[tag].sent_beats - 1;
      end
      make_beats(beats, tag, cls, spec, fid);
      foreach (beats[b]) begin
        if (live_bubble != 0) repeat (rnd(live_bubble + 1)) @(negedge clk);
        live_put(beats[b]);
      end
    end
    if (spec && (open_claims.size() != 0)) begin
      // A long frame ends well after its last released message
      repeat (event_delay) @(negedge clk);
      if (commit) begin
        foreach (open_claims[k]) m_committed[open_claims[k]] = 1'b1;
      end else begin
        model_undo();
      end
      m_open = 1'b0;
      ev.source = src;
      ev.frame = fid;
      ev.commit = commit;
      post_event(ev);
    end
    if (frame_gap != 0) repeat (frame_gap) @(negedge clk);
  endtask

  // Consecutive sequences that fill one frame
  function automatic void frame_seqs(ref u64_t seqs[$], input u64_t first, input u64_t last);
    int unsigned bytes;
    seqs.delete();
    bytes = 0;
    for (u64_t s = first; s <= last; s++) begin
      if ((seqs.size() != 0) && (bytes + get_len(s) + 2 > FrameBytes)) break;
      seqs.push_back(s);
      bytes += get_len(s) + 2;
    end
  endfunction

  // Replay copy, sent only where rule 1 lets it pass
  int unsigned replay_bubble;

  task automatic send_replay(input u64_t seq, output bit sent);
    class_e    cls;
    u64_t      tag;
    msg_beat_t beats[$];
    sent = 1'b0;
    if (m_open && (seq >= m_open_low)) return;
    if (!model_claim(seq, cls)) return;
    m_committed[seq] = 1'b1;
    tag = new_copy(seq, SRC_REPLAY, -1, 1'b0);

    // Replay at the output's next sequence goes straight to the output
    if (seq == chk_next) replay_straight[tag] = 1'b1;
    make_beats(beats, tag, cls, 1'b0, '0);
    foreach (beats[b]) begin
      if (replay_bubble != 0) repeat (rnd_in(RngReplay, replay_bubble + 1)) @(negedge clk);
      replay_put(beats[b]);
    end
    sent = 1'b1;
  endtask

  // Recovery: replay what is listed, near next, after a gap wait
  bit          recovery_on;
  int unsigned recovery_wait;
  int unsigned recovery_window;
  int unsigned recovery_batch;
  bit          recovery_shuffle;

  bit          recovery_running;

  task automatic recovery_loop();
    u64_t list [$];
    u64_t base;
    bit   sent;
    recovery_running = 1'b1;
    while (recovery_on) begin
      repeat (8) @(negedge clk);
      base = u64_t'(next);
      list.delete();
      foreach (m_missing[s]) begin
        if (s < base) continue;
        if (s >= base + u64_t'(recovery_window)) break;
        if (cycle - m_missing_since[s] < recovery_wait) continue;
        list.push_back(s);
        if (list.size() >= recovery_batch) break;
      end
      if (recovery_shuffle) begin
        for (int k = list.size() - 1; k > 0; k--) begin
          int   j;
          u64_t t;
          j = int'(rnd_in(RngReplay, k + 1));
          t = list[k];
          list[k] = list[j];
          list[j] = t;
        end
      end
      foreach (list[k]) begin
        if (!recovery_on) break;
        send_replay(list[k], sent);
      end
    end
    recovery_running = 1'b0;
  endtask

  task automatic stop_recovery();
    recovery_on = 1'b0;
    while (recovery_running) @(negedge clk);
  endtask

  // Sequences below next are no longer listed, as in the gap table. A frame event still
  // waiting at the merge may move next back, so nothing is trimmed until it is taken.
  always @(posedge clk) begin
    if (rst_n && !frame_valid) begin
      foreach (m_missing[s]) begin
        if (s >= u64_t'(next)) break;
        m_missing.delete(s);
        m_missing_since.delete(s);
      end
    end
  end

  // A refused message is listed again
  int unsigned refusals;

  always @(posedge clk) begin
    if (rst_n && refuse_valid) begin
      refusals++;
      m_claimed[u64_t'(refuse_seq)] = 1'b0;
      if (u64_t'(refuse_seq) >= u64_t'(next)) mark_missing(u64_t'(refuse_seq));
      foreach (open_claims[k]) begin
        if (open_claims[k] == u64_t'(refuse_seq)) begin
          open_claims.delete(k);
          open_fill.delete(k);
          break;
        end
      end
    end
  end

  // Output sink
  int unsigned out_ready_percent;
  bit          out_stall;

  always @(negedge clk) begin
    out_tready <= rst_n && !out_stall && (rnd_in(RngOut, 100) < out_ready_percent);
  end

  // Spill stand-in: an open frame buffer, blocks published at a break, at 64 messages or when
  // the merge publishes, then read back in order after the DRAM latency
  msg_beat_t   sp_beats         [$];
  msg_beat_t   sp_open          [$];
  int unsigned sp_open_msgs;
  msg_beat_t   sp_store         [$];
  int unsigned sp_store_len     [$];
  u64_t        sp_store_seq     [$];
  int          sp_ready_at      [$];
  int unsigned sp_block_count;
  u64_t        sp_block_last;
  int unsigned sp_messages;
  int unsigned sp_written;
  int unsigned spill_wr_percent;
  int unsigned spill_rd_percent;

  assign spill_count = sp_messages;

  function automatic void sp_close_block();
    int n;
    n = sp_ready_at.size();
    for (int k = n - int'(sp_block_count); k < n; k++) sp_ready_at[k] = cycle + SpillLatency;
    sp_block_count = 0;
  endfunction

  // A full ring drops whole messages and reports the first of each run, as the spill ring does
  bit          sp_full;
  bit          sp_losing;
  bit          sp_loss_now;
  u64_t        sp_loss_seq_now;
  epoch_t      sp_loss_epoch_now;
  int unsigned sp_dropped;
  int unsigned sp_runs;

  function automatic void sp_commit(ref msg_beat_t beats[$]);
    u64_t seq;
    seq = u64_t'(beats[0].desc.seq);
    if (sp_full) begin
      if (sp_block_count != 0) sp_close_block();
      if (!sp_losing) begin
        sp_losing       = 1'b1;
        sp_loss_now     = 1'b1;
        sp_loss_seq_now = seq;
        sp_loss_epoch_now = beats[0].desc.epoch;
        sp_runs++;
      end
      m_lost[seq] = 1'b1;
      m_committed[seq] = 1'b0;
      sp_dropped++;
      return;
    end
    sp_losing = 1'b0;
    if ((sp_block_count != 0) && ((seq != sp_block_last + 1) || (sp_block_count == SpillBlock))) begin
      sp_close_block();
    end
    foreach (beats[k]) begin
      msg_beat_t b;
      b = beats[k];
      b.desc.flags.stored = 1'b1;
      b.desc.flags.speculative = 1'b0;
      sp_store.push_back(b);
    end
    sp_store_len.push_back(beats.size());
    sp_store_seq.push_back(seq);
    sp_ready_at.push_back(-1);
    sp_block_count++;
    sp_block_last = seq;
    sp_messages++;
  endfunction

  always @(posedge clk) begin
    spill_loss_valid <= sp_loss_now;
    spill_loss_seq   <= seq_t'(sp_loss_seq_now);
    spill_loss_epoch <= sp_loss_epoch_now;
    sp_loss_now = 1'b0;
    if (!rst_n) begin
      sp_beats.delete();
    end else begin
      if (spill_frame_valid) begin
        if (spill_frame.commit) begin
          while (sp_open.size() != 0) begin
            msg_beat_t one[$];
            one.delete();
            do begin
              one.push_back(sp_open.pop_front());
            end while (!one[one.size()-1].last);
            sp_commit(one);
          end
        end
        sp_open.delete();
        sp_open_msgs = 0;
      end
      if (spill_wr_valid && spill_wr_ready) begin
        sp_beats.push_back(spill_wr);
        if (spill_wr.last) begin
          sp_written++;
          if (sp_beats[0].desc.flags.speculative) begin
            foreach (sp_beats[k]) sp_open.push_back(sp_beats[k]);
            sp_open_msgs++;
          end else begin
            sp_commit(sp_beats);
          end
          sp_beats.delete();
        end
      end
      if (spill_publish && (sp_block_count != 0)) sp_close_block();
    end
  end

  always @(negedge clk) begin
    spill_wr_ready <= rst_n && (rnd_in(RngSpillWrite, 100) < spill_wr_percent);
  end

  // Read side of the stand-in; the ready sampled at the last edge keeps a beat until taken
  int unsigned sp_read_beat;
  logic        spill_rd_ready_q;

  always @(posedge clk) spill_rd_ready_q <= spill_rd_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      sp_read_beat = 0;
    end else if (spill_rd_valid && spill_rd_ready) begin
      void'(sp_store.pop_front());
      sp_read_beat++;
      if (sp_read_beat == sp_store_len[0]) begin
        sp_read_beat = 0;
        void'(sp_store_len.pop_front());
        void'(sp_store_seq.pop_front());
        void'(sp_ready_at.pop_front());
        sp_messages--;
      end
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      spill_rd_valid <= 1'b0;
    end else if (!(spill_rd_valid && !spill_rd_ready_q)) begin
      if ((sp_store.size() != 0) && (sp_ready_at[0] >= 0) && (cycle >= sp_ready_at[0]) &&
          (rnd_in(RngSpillRead, 100) < spill_rd_percent)) begin
        spill_rd_valid <= 1'b1;
        spill_rd       <= sp_store[0];
      end else begin
        spill_rd_valid <= 1'b0;
      end
    end
  end


  // Output checker: every message at the expected sequence, speculative ones resolved before
  // anything else, data and length from the copy that the tag names
  u64_t                                chk_next;
  bit                                  chk_active;
  u64_t                                pend_tags             [    $];
  int                                  pend_uid;
  int unsigned                         rec_messages;
  int unsigned                         rec_commits;
  int unsigned                         rec_retracts;
  int unsigned                         rec_losses;
  int unsigned                         rec_sessions;
  int unsigned                         spec_out;
  int unsigned                         stored_replays;
  bit                                  replay_straight       [u64_t];
  u64_t                                cut_from;
  int unsigned                         straight_checks;
  int unsigned                         straight_replays;
  int unsigned                         retract_events;
  int unsigned                         uid_out_before_retract[int];
  session_event_t                      sessions_expected     [    $];
  int unsigned                         latency_count;
  int unsigned                         latency_bad;
  int unsigned                         latency_max;
  int                                  latency_from;
  int unsigned                         accept_at             [u64_t];
  u64_t                                live_tag;

  out_user_t                           rec_user;
  logic           [     MSG_WIDTH-1:0] rec_data              [    $];
  logic           [MSG_KEEP_WIDTH-1:0] rec_keep              [    $];
  int unsigned                         rec_since_q;
  bit                                  rec_waiting;
  int unsigned                         last_beat_since;
  bit                                  user_steady;

  // Arrival of each live message's last beat, for the latency figure
  always @(posedge clk) begin
    if (rst_n && live_valid && live_ready) begin
      if (live_beat.first) live_tag = u64_t'(live_beat.desc.ingress_time);
      if (live_beat.last) accept_at[live_tag] = cycle;
    end
  end

  function automatic void check_message();
    u64_t        tag;
    copy_t       c;
    int unsigned n;
    int unsigned want_beats;
    bit          ok;
    bit          straight;
    tag = u64_t'(rec_user.ingress_time);
    if (!copies.exists(tag)) begin
      check(1'b0, $sformatf("message with unknown tag %0d", tag));
      return;
    end
    c = copies[tag];
    n = rec_data.size();
    want_beats = beats_of(c.len);
    check(u64_t'(rec_user.seq) == c.seq, $sformatf(
          "tag %0d carries seq %0d, sent as %0d", tag, rec_user.seq, c.seq));
    check(rec_user.source == c.source, $sformatf(
          "seq %0d source %0d, sent from %0d", c.seq, rec_user.source, c.source));
    check(rec_user.flags.replayed == (c.source == SRC_REPLAY), $sformatf(
          "seq %0d replayed flag wrong", c.seq));
    check(u64_t'(rec_user.seq) == chk_next, $sformatf(
          "seq %0d on the output, expected %0d", rec_user.seq, chk_next));

    // Check the stored flag of a message that bypassed hold and spill
    straight = (cut_from != 0) && (c.seq >= cut_from) && (c.source != SRC_REPLAY);
    if (replay_straight.exists(tag)) straight = 1'b1;
    if (straight) begin
      straight_checks++;
      if (c.source == SRC_REPLAY) straight_replays++;
      check(!rec_user.flags.stored, $sformatf("seq %0d (tag %0d) sent straight but marked stored",
                                              c.seq, tag));
    end
    check((n == want_beats) || (n == c.sent_beats), $sformatf(
          "seq %0d in %0d beats, expected %0d", c.seq, n, want_beats));

    // Length and bytes
    ok = 1'b1;
    for (int unsigned k = 0; k < n; k++) begin
      int unsigned left;
      logic [MSG_KEEP_WIDTH-1:0] keep;
      left = (c.len > 16 * k) ? c.len - 16 * k : 0;
      keep = (left >= 16) ? '1 : MSG_KEEP_WIDTH'((1 << left) - 1);
      if ((k == n - 1) && (n == want_beats)) ok &= rec_keep[k] == keep;
      else if (k != n - 1) ok &= rec_keep[k] == '1;
      if (k < c.sent_beats) begin
        for (int unsigned i = 0; i < 16; i++) begin
          if (rec_keep[k][i]) begin
            ok &= rec_data[k][8*i+:8] ==
                (c.failing ? bad_byte(tag, 16 * k + i) : good_byte(c.seq, 16 * k + i));
          end
        end
      end
    end
    check(ok, $sformatf("seq %0d (tag %0d) data or keep wrong", c.seq, tag));

    // Rule 2 and the fate of failing copies
    if (rec_user.flags.speculative) begin
      spec_out++;
      check(c.uid >= 0, $sformatf("replayed seq %0d marked speculative", c.seq));
      if (pend_tags.size() != 0) begin
        check(c.uid == pend_uid, $sformatf(
              "seq %0d of frame %0d inside open frame %0d", c.seq, c.uid, pend_uid));
      end
      pend_uid = c.uid;
      pend_tags.push_back(tag);
      if (!uid_out_before_retract.exists(c.uid)) uid_out_before_retract[c.uid] = 0;
      uid_out_before_retract[c.uid]++;
    end else begin
      check(pend_tags.size() == 0, $sformatf("seq %0d passed an unresolved speculative frame", c.seq
            ));
      check(!c.failing, $sformatf("seq %0d of a failed frame delivered as final", c.seq));
      if (rec_user.flags.stored && (c.source == SRC_REPLAY)) stored_replays++;
    end
    chk_next = c.seq + 1;
    rec_messages++;
  endfunction

  function automatic void check_range_record(input record_e kind);
    u64_t first;
    u64_t last;
    first = u64_t'(rec_user.seq);
    last  = u64_t'(rec_data[0][63:0]);
    check(rec_data.size() == 1, "record longer than one beat");
    check(rec_keep[0] == 16'h00ff, $sformatf("%s keep %h", kind.name(), rec_keep[0]));
    check(rec_user.flags == '0, "flags set on a record");
    if (kind == REC_LOSS) begin
      check((rec_user.ingress_time == '0) && (rec_user.source == SRC_LINE_A),
            "LOSS carries a time or a line");
      rec_losses++;
      check(pend_tags.size() == 0, "LOSS inside an open speculative frame");
      check(first == chk_next, $sformatf("LOSS from %0d, expected %0d", first, chk_next));
      for (u64_t s = first; s <= last; s++) begin
        check(m_lost.exists(s) && !(m_committed.exists(s) && m_committed[s]), $sformatf(
              "LOSS covers %0d, which was not declared lost or was stored", s));
        if (s - first > 5000) break;
      end
      chk_next = last + 1;
      return;
    end
    check(pend_tags.size() != 0, $sformatf("%s without speculative messages", kind.name()));
    if (pend_tags.size() == 0) return;
    check(first == copies[pend_tags[0]].seq, $sformatf(
          "%s starts at %0d, open frame at %0d", kind.name(), first, copies[pend_tags[0]].seq));
    check(last == copies[pend_tags[pend_tags.size()-1]].seq, $sformatf(
          "%s ends at %0d, open frame at %0d",
          kind.name(),
          last,
          copies[pend_tags[pend_tags.size()-1]].seq
          ));
    check(rec_user.commit == (kind == REC_COMMIT), "commit bit wrong");
    check(rec_user.source == copies[pend_tags[0]].source, $sformatf("%s line wrong", kind.name()));
    check(u64_t'(rec_user.ingress_time) == pend_tags[0], $sformatf(
          "%s time is not its frame's", kind.name()));
    if (kind == REC_COMMIT) begin
      rec_commits++;
      check(frame_commit[pend_uid], $sformatf("COMMIT for failed frame %0d", pend_uid));
    end else begin
      rec_retracts++;
      check(!frame_commit[pend_uid], $sformatf("RETRACT for committed frame %0d", pend_uid));
      chk_next = first;
    end
    pend_tags.delete();
  endfunction

  function automatic void check_session_record(input record_e kind);
    session_event_t want;
    rec_sessions++;
    check(sessions_expected.size() != 0, "unexpected session record");
    if (sessions_expected.size() == 0) return;
    want = sessions_expected.pop_front();
    check(kind == (want.end_of_session ? REC_END_OF_SESSION : REC_SESSION), "session kind");
    for (int i = 0; i < 10; i++) begin
      check(rec_data[0][8*i+:8] == want.session[79-8*i-:8], $sformatf("session byte %0d", i));
    end
    check(rec_keep[0] == 16'h03ff, "session keep");
    check(rec_user.ingress_time == want.ingress_time, "session time");
    check(rec_user.source == want.source, "session line");
    check(rec_user.flags == '0, "flags set on a session record");
    check(rec_user.seq == want.seq, "session sequence");
    check(pend_tags.size() == 0, "session record inside an open frame");
    if (want.end_of_session) begin
      check(u64_t'(want.seq) == chk_next, "END_OF_SESSION before the last message");
    end else begin
      check(rec_user.epoch == want.epoch, "SESSION epoch");
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_waiting = 1'b0;
      rec_data.delete();
      rec_keep.delete();
    end else begin
      if (out_tvalid && !rec_waiting) begin
        rec_waiting = 1'b1;
        rec_since_q = cycle;
      end
      if (out_tvalid && out_tready) begin
        rec_waiting = 1'b0;
        if (rec_data.size() == 0) begin
          rec_user = out_user_t'(out_tuser);
        end else begin
          check(out_user_t'(out_tuser) == rec_user, "tuser changed inside a record");
        end
        rec_data.push_back(out_tdata);
        rec_keep.push_back(out_tkeep);
        if (out_tlast) begin
          if (chk_active) begin
            unique case (rec_user.kind)
              REC_MESSAGE: begin
                check_message();
                if ((latency_from >= 0) && (cycle >= latency_from) && accept_at.exists(
                        u64_t'(rec_user.ingress_time)
                    )) begin
                  int unsigned latency;
                  latency = rec_since_q - accept_at[u64_t'(rec_user.ingress_time)];
                  latency_count++;
                  if (latency > latency_max) latency_max = latency;
                  if (latency != CutLatency) latency_bad++;
                end
              end
              REC_COMMIT, REC_RETRACT, REC_LOSS: check_range_record(rec_user.kind);
              REC_SESSION, REC_END_OF_SESSION: check_session_record(rec_user.kind);
              default: check(1'b0, "unknown record kind");
            endcase
          end
          rec_data.delete();
          rec_keep.delete();
        end
      end
      if (retract_event) retract_events++;
    end
  end

  // Records on the output, and END_OF_SESSION reports
  int unsigned rec_total;
  int unsigned end_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_total <= 0;
    end else begin
      if (out_tvalid && out_tready && out_tlast) rec_total <= rec_total + 1;
      if (end_sent) end_seen <= end_seen + 1;
    end
  end

  // Counter events, hold discards and beat rates
  int unsigned drop_events;
  int unsigned refuse_events;
  int unsigned copy_events;
  int unsigned hold_discards;
  bit          rate_on;
  int unsigned rate_cycles;
  int unsigned rate_live;
  int unsigned rate_replay;
  int unsigned rate_out;

  // Longest run of cycles a replay beat waits at the port
  int unsigned replay_wait;
  int unsigned replay_wait_max;

  always @(posedge clk) begin
    if (rst_n && replay_valid && !replay_ready) begin
      replay_wait++;
      if (replay_wait > replay_wait_max) replay_wait_max = replay_wait;
    end else begin
      replay_wait = 0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (replay_drop_event) drop_events++;
      if (replay_refuse_event) refuse_events++;
      if (replay_copy_event) copy_events++;
      if (u_dut.u_hold.discard_clear) hold_discards++;
      if (rate_on) begin
        rate_cycles++;
        if (live_valid && live_ready) rate_live++;
        if (replay_valid && replay_ready) rate_replay++;
        if (out_tvalid && out_tready) rate_out++;
      end
    end
  end

  // Mode history
  mode_e       mode_seen[$];
  int unsigned mode_at  [$];

  always @(posedge clk) begin
    if (rst_n && ((mode_seen.size() == 0) || (mode != mode_seen[mode_seen.size()-1]))) begin
      mode_seen.push_back(mode);
      mode_at.push_back(cycle);
    end
  end

  // First return to CUT_THROUGH after a given cycle, and when the hold last held anything before
  int unsigned switch_after;
  int unsigned switch_cut_at;
  int unsigned switch_empty_at;
  int unsigned hold_busy_last;

  always @(posedge clk) begin
    if (rst_n) begin
      if ((mode == MODE_HOLDING) && !u_dut.u_hold.empty_o) hold_busy_last = cycle;
      if ((switch_cut_at == 0) && (cycle > switch_after) && (mode == MODE_CUT_THROUGH) &&
          (mode_seen.size() > 1) && (mode_seen[mode_seen.size()-2] == MODE_HOLDING) &&
          (mode_at[mode_at.size()-1] > switch_after)) begin
        switch_cut_at   = mode_at[mode_at.size()-1];
        switch_empty_at = hold_busy_last + 1;
      end
    end
  end

  function automatic bit saw_modes(input mode_e a, input mode_e b);
    for (int k = 0; k + 1 < mode_seen.size(); k++) begin
      if ((mode_seen[k] == a) && (mode_seen[k+1] == b)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void show_modes();
    string text;
    text = "";
    foreach (mode_seen[k]) text = {text, $sformatf(" %s@%0d", mode_seen[k].name(), mode_at[k])};
    $display("gfh_store: modes%s", text);
  endfunction

  function automatic void show_state();
    $display("gfh_store: state mode %s next %0d hold empty %0d entries %0d avail %0d busy %0d",
             mode.name(), next, u_dut.u_hold.empty_o, u_dut.u_hold.entries_q, u_dut.u_hold.avail_q,
             u_dut.u_hold.busy_o);
    $display(
        "gfh_store: state spill held %0d lane empty %0d lane route %0d live route %0d chan %0d bar %0d gaps_empty %0d missing %0d",
        u_dut.u_merge.spill_held_q, u_dut.u_merge.lane_empty, u_dut.u_merge.lane_route_q,
        u_dut.u_merge.live_route_q, u_dut.u_merge.chan_q, u_dut.u_merge.bar_q, gaps_empty,
        m_missing.num());
    $display("gfh_store: state drain idle %0d discard idle %0d banks idle %0d writers %0d %0d",
             u_dut.u_hold.drain_idle, u_dut.u_hold.discard_idle, u_dut.u_hold.banks_idle,
             u_dut.u_hold.wr_busy[0], u_dut.u_hold.wr_busy[1]);
    $display(
        "gfh_store: state bar %0d/%0d first %0d open %0d %0d/%0d lane open %0d %0d/%0d frame valid %0d pending %0d",
        u_dut.u_merge.bar_source_q, u_dut.u_merge.bar_frame_q, u_dut.u_merge.bar_first_q,
        u_dut.u_merge.open_q, u_dut.u_merge.open_source_q, u_dut.u_merge.open_frame_q,
        u_dut.u_merge.lane_open_q, u_dut.u_merge.lane_open_source_q,
        u_dut.u_merge.lane_open_frame_q, frame_valid, frame_pending);
    $display(
        "gfh_store: state spec bits %0d valid at next %0d spec at next %0d drain valid %0d seq %0d spec %0d src %0d frame %0d",
        $countones(u_dut.u_hold.spec_q), u_dut.u_hold.valid_q[next[HOLD_INDEX_WIDTH-1:0]],
        u_dut.u_hold.spec_q[next[HOLD_INDEX_WIDTH-1:0]], u_dut.u_hold.drain_valid_o,
        u_dut.u_hold.drain_o.desc.seq, u_dut.u_hold.drain_o.desc.flags.speculative,
        u_dut.u_hold.drain_o.desc.source, u_dut.u_hold.drain_o.desc.frame);
    $display(
        "gfh_store: state replay lane valid %0d first %0d seq %0d pos %0d/%0d/%0d valid %0d route %0d hold v/r/f %0d/%0d/%0d tb valid %0d running %0d free %0d",
        u_dut.u_merge.replay_valid, u_dut.u_merge.replay_beat.first,
        u_dut.u_merge.replay_beat.desc.seq, u_dut.u_merge.replay_pos.below,
        u_dut.u_merge.replay_pos.above, u_dut.u_merge.replay_pos.offset,
        u_dut.u_merge.replay_pos_valid, u_dut.u_merge.replay_route_q,
        u_dut.u_merge.hold_replay_valid_o, u_dut.u_merge.hold_replay_ready_i,
        u_dut.u_merge.hold_replay_refuse_i, replay_valid, recovery_running,
        u_dut.u_hold.free_count);
    $display("gfh_store: state cells offered %b fresh %0d lists %0d %0d credit %0d resolve %0d",
             u_dut.u_hold.cell_valid, u_dut.u_hold.u_free.fresh_q,
             u_dut.u_hold.u_free.fifo_count[0], u_dut.u_hold.u_free.fifo_count[1],
             u_dut.u_merge.credit_q, u_dut.u_merge.resolve_pending_q);
  endfunction

  // Ready outputs stay low while the block is in reset; the first edge of the run applies it
  int unsigned reset_edges = 0;

  always @(posedge clk) begin
    reset_edges <= rst_n ? 0 : reset_edges + 1;
    if (!rst_n && (reset_edges != 0 || cycle != 0)) begin
      if (live_ready || replay_ready || frame_ready || spill_rd_ready || loss_ready ||
          session_ready || out_tvalid || spill_wr_valid) begin
        failed++;
        $display("gfh_store: FAIL %s: a ready or valid output is high in reset", scenario);
      end
    end
  end

  // Scenario control
  int unsigned scenario_number;

  task automatic reset_all(input string name);
    scenario = name;
    scenario_number++;
    seed_streams(64'h1234_5678_9abc_def1 ^ (u64_t'(scenario_number) * 64'h9e37_79b9_7f4a_7c15));
    $display("gfh_store: cycle %0d: %s", cycle, name);
    rst_n = 1'b0;
    live_valid = 1'b0;
    replay_valid = 1'b0;
    frame_valid = 1'b0;
    loss_valid = 1'b0;
    session_valid = 1'b0;
    join_pulse = 1'b0;
    leave_pulse = 1'b0;
    publish_halt = 1'b0;
    sp_full = 1'b0;
    sp_losing = 1'b0;
    sp_loss_now = 1'b0;
    sp_dropped = 0;
    sp_runs = 0;
    end_seen = 0;
    live_beat = '0;
    replay_beat = '0;
    frame_ev = '0;
    loss_range = '0;
    session_ev = '0;
    join_first = '0;
    low_water = 16'd256;
    frame_pending = 1'b0;
    gaps_busy = 1'b0;
    copies.delete();
    len_of.delete();
    frame_commit.delete();
    m_claimed.delete();
    m_missing.delete();
    m_missing_since.delete();
    m_committed.delete();
    m_lost.delete();
    accept_at.delete();
    uid_out_before_retract.delete();
    sessions_expected.delete();
    open_claims.delete();
    open_fill.delete();
    pend_tags.delete();
    sp_open.delete();
    sp_store.delete();
    sp_store_len.delete();
    sp_store_seq.delete();
    sp_ready_at.delete();
    mode_seen.delete();
    mode_at.delete();
    sp_block_count = 0;
    sp_messages = 0;
    sp_written = 0;
    sp_open_msgs = 0;
    m_open = 1'b0;
    m_head = 1;
    m_first = 1;
    m_final = 0;
    tag_next = 1000;
    uid_next = 0;
    fid_next = '{default: '0};
    chk_active = 1'b0;
    chk_next = 1;
    rec_messages = 0;
    rec_commits = 0;
    rec_retracts = 0;
    rec_losses = 0;
    rec_sessions = 0;
    spec_out = 0;
    stored_replays = 0;
    replay_straight.delete();
    cut_from = 0;
    retract_events = 0;
    refusals = 0;
    drop_events = 0;
    refuse_events = 0;
    copy_events = 0;
    replay_wait = 0;
    replay_wait_max = 0;
    hold_discards = 0;
    rate_on = 1'b0;
    latency_count = 0;
    latency_bad = 0;
    latency_max = 0;
    latency_from = -1;
    live_bubble = 0;
    frame_gap = 0;
    replay_bubble = 0;
    len_mode = 0;
    out_ready_percent = 100;
    out_stall = 1'b0;
    spill_wr_percent = 100;
    spill_rd_percent = 100;
    recovery_on = 1'b0;
    recovery_wait = 200;
    recovery_window = 900;
    recovery_batch = 16;
    recovery_shuffle = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    scenario_start = cycle;
  endtask

  // Join at first with the live head already at head_at
  task automatic join_at(input u64_t first, input u64_t head_at);
    join_first = seq_t'(first);
    join_pulse = 1'b1;
    @(negedge clk);
    join_pulse = 1'b0;
    m_first = first;
    m_head = head_at;
    for (u64_t s = first; s < head_at; s++) mark_missing(s);
    chk_next   = first;
    chk_active = 1'b1;
  endtask

  // Publish frames of consecutive sequences from alternating lines, until halted
  bit publish_halt;

  task automatic publish(input u64_t first, input u64_t last, input int unsigned fail_percent,
                         input int unsigned loss_percent);
    u64_t    seqs  [$];
    u64_t    keep  [$];
    u64_t    s;
    source_e src;
    bit      fails;
    s   = first;
    src = SRC_LINE_A;
    while ((s <= last) && !publish_halt) begin
      frame_seqs(seqs, s, last);
      s = seqs[seqs.size()-1] + 1;
      keep.delete();
      foreach (seqs[k]) if (rnd(100) >= loss_percent) keep.push_back(seqs[k]);
      fails = rnd(100) < fail_percent;
      send_frame(src, keep, !fails, fails || (rnd(100) >= 4), fails && (rnd(2) == 0), rnd(8));
      if (fails) begin
        // The other line's copy refills the frame
        send_frame(src == SRC_LINE_A ? SRC_LINE_B : SRC_LINE_A, seqs, 1'b1, 1'b1, 1'b0, rnd(8));
      end
      src = (src == SRC_LINE_A) ? SRC_LINE_B : SRC_LINE_A;
    end

    // A heartbeat after the last frame lists a loss at the tail
    if (!publish_halt && (m_head <= last)) begin
      for (u64_t g = m_head; g <= last; g++) begin
        if (!is_claimed(g)) mark_missing(g);
      end
      m_head = last + 1;
    end
  endtask

  // Wait for the output to reach a sequence, then for everything to settle
  task automatic wait_delivered(input u64_t last);
    while (chk_next <= last) @(negedge clk);
    repeat (300) @(negedge clk);
    check(pend_tags.size() == 0, "speculative messages left unresolved");
    check(!frame_pending, "frame event never taken");
    check(chk_next == last + 1, $sformatf("output ran to %0d, expected %0d", chk_next - 1, last));
  endtask

  // Scenarios
  task automatic scenario_cut_through();
    reset_all("cut-through latency");
    join_at(1, 1);
    len_mode = 0;
    live_bubble = 1;
    frame_gap = 12;
    publish(1, 30, 0, 0);
    latency_from = cycle;
    cut_from = 31;
    publish(31, 600, 0, 0);
    wait_delivered(600);
    check(saw_modes(MODE_SPILLING, MODE_HOLDING) && saw_modes(MODE_HOLDING, MODE_CUT_THROUGH),
          "join did not pass through HOLDING to CUT_THROUGH");
    show_modes();
    show_state();
    check(mode == MODE_CUT_THROUGH, "not cutting through at the end");
    check(latency_count > 300, $sformatf("only %0d latencies measured", latency_count));
    check(latency_bad == 0, $sformatf(
          "%0d of %0d messages not at %0d cycles (max %0d)",
          latency_bad,
          latency_count,
          CutLatency,
          latency_max
          ));
    check(rec_commits > 10, "frames were not committed on the output");
    $display("gfh_store: cut-through latency %0d cycles over %0d messages (max %0d)", CutLatency,
             latency_count, latency_max);
  endtask

  task automatic scenario_stall_then_frames(input int unsigned mode_len);
    int unsigned stall_end;
    int unsigned empty_at;
    int unsigned cut_at;
    int unsigned frame_cycles;
    int unsigned start;
    reset_all($sformatf("output stall then full-size frames, length mode %0d", mode_len));
    join_at(1, 1);
    len_mode = mode_len;
    live_bubble = 2;
    frame_gap = 16;
    publish(1, 40, 0, 0);
    out_stall = 1'b1;
    start = cycle;
    frames_sent = 0;
    fork
      publish(41, 200, 0, 0);
      begin
        repeat (1500) @(negedge clk);
        stall_end = cycle;
        out_stall = 1'b0;
      end
    join
    frame_cycles  = (cycle - start) / frames_sent;
    switch_after  = stall_end;
    switch_cut_at = 0;
    latency_from  = -1;
    fork
      publish(201, 700, 0, 0);
      begin
        while (switch_cut_at == 0) @(negedge clk);
        latency_from = cycle + 400;
      end
    join
    wait_delivered(700);
    empty_at = switch_empty_at;
    cut_at   = switch_cut_at;
    check(saw_modes(MODE_CUT_THROUGH, MODE_HOLDING), "the stall did not move the merge to HOLDING");
    check(cut_at != 0, "never back to CUT_THROUGH after the stall");
    check(cut_at - empty_at <= frame_cycles, $sformatf(
          "back to CUT_THROUGH %0d cycles after the hold emptied, a frame takes about %0d",
          cut_at - empty_at,
          frame_cycles
          ));
    check(latency_count > 20, "no latency measured after the switchover");
    check(latency_bad == 0, $sformatf(
          "%0d messages slower than %0d cycles after the switchover", latency_bad, CutLatency));
    $display("gfh_store: stall released at %0d, hold empty at %0d, cut-through at %0d (%0d cycles)",
             stall_end, empty_at, cut_at, cut_at - empty_at);
  endtask

  task automatic scenario_retract_split();
    u64_t seqs[$];
    int failing_uid;
    reset_all("retract of a frame partly on the output and partly in hold");
    join_at(1, 1);
    len_mode = 5;
    live_bubble = 1;
    frame_gap = 12;
    publish(1, 20, 0, 0);
    repeat (50) @(negedge clk);
    check(mode == MODE_CUT_THROUGH, "not cutting through before the frame");

    // Fill part of the output buffer, then let the failing frame overflow it into hold
    out_stall = 1'b1;
    publish(21, 26, 0, 0);
    for (u64_t s = 27; s <= 33; s++) seqs.push_back(s);
    failing_uid = uid_next;
    send_frame(SRC_LINE_A, seqs, 1'b0, 1'b1, 1'b1, 20);
    repeat (100) @(negedge clk);
    out_stall = 1'b0;
    send_frame(SRC_LINE_B, seqs, 1'b1, 1'b1, 1'b0, 0);
    publish(34, 60, 0, 0);
    wait_delivered(60);
    check(rec_retracts == 1, $sformatf("%0d RETRACT records, expected 1", rec_retracts));
    check(retract_events == 1, "retract counter event missing");
    check(hold_discards > 0, "no hold entry of the failed frame was discarded");
    check(
        uid_out_before_retract.exists(failing_uid
        ) && (uid_out_before_retract[failing_uid] > 0) && (uid_out_before_retract[failing_uid] < 7),
        "the failed frame was not split between the output and hold");
    if (uid_out_before_retract.exists(failing_uid)) begin
      $display("gfh_store: %0d of 7 messages of the failed frame reached the output",
               uid_out_before_retract[failing_uid]);
    end
  endtask

  task automatic scenario_case_three(input bit late_commits);
    u64_t seqs[$];
    reset_all($sformatf(
              "speculative fill at next with stored messages behind it, commit %0d", late_commits));
    join_at(1, 1);
    len_mode = 4;
    recovery_wait = 2000;
    publish(1, 20, 0, 0);
    seqs.delete();
    for (u64_t s = 22; s <= 60; s++) seqs.push_back(s);
    send_frame(SRC_LINE_A, seqs, 1'b1, 1'b1, 1'b0, 0);
    repeat (200) @(negedge clk);
    check(mode == MODE_HOLDING, "the gap at 21 did not leave CUT_THROUGH");
    seqs.delete();
    for (u64_t s = 21; s <= 40; s++) seqs.push_back(s);
    spec_out = 0;
    send_frame(SRC_LINE_B, seqs, late_commits, 1'b1, 1'b0, 300);
    while (frame_pending) @(negedge clk);
    check(spec_out == 1, $sformatf("%0d speculative messages out, expected 21 alone", spec_out));
    recovery_wait = 50;
    recovery_on   = 1'b1;
    fork
      recovery_loop();
    join_none
    wait_delivered(60);
    stop_recovery();
    check(late_commits ? (rec_commits != 0) : (rec_retracts == 1), "frame B not resolved");
  endtask

  task automatic scenario_replay_out_of_order();
    reset_all("replay into hold out of order");
    join_at(1, 1);
    len_mode = 0;
    publish(1, 100, 0, 0);
    publish(161, 300, 0, 0);
    check(mode == MODE_HOLDING, "the lost range did not move the merge to HOLDING");
    recovery_wait = 0;
    recovery_batch = 60;
    recovery_shuffle = 1'b1;
    replay_bubble = 1;
    recovery_on = 1'b1;
    fork
      recovery_loop();
    join_none
    wait_delivered(300);
    stop_recovery();
    check(stored_replays > 10, $sformatf(
          "only %0d replayed messages went through hold", stored_replays));
    check(mode == MODE_CUT_THROUGH || mode == MODE_HOLDING, "mode after recovery");
  endtask

  task automatic scenario_spill(input u64_t backlog);
    reset_all($sformatf("late join with a backlog of %0d through the spill", backlog));
    join_at(1, backlog + 1);
    len_mode = 0;
    low_water = 16'd64;
    live_bubble = 2;
    frame_gap = 120;
    spill_wr_percent = 80;
    spill_rd_percent = 90;
    recovery_wait = 0;
    recovery_batch = 24;
    recovery_shuffle = 1'b1;
    recovery_on = 1'b1;
    fork
      recovery_loop();
    join_none
    publish(backlog + 1, backlog + 700, 0, 0);
    frame_gap = 12;
    publish(backlog + 701, backlog + 900, 0, 0);
    wait_delivered(backlog + 900);
    stop_recovery();
    check(sp_written > 100, $sformatf("only %0d messages were spilled", sp_written));
    check(saw_modes(MODE_SPILLING, MODE_HOLDING), "never left SPILLING");
    check(saw_modes(MODE_HOLDING, MODE_CUT_THROUGH), "never reached CUT_THROUGH");
    check(sp_messages == 0, "messages left in the spill");
    check(mode == MODE_CUT_THROUGH, "not cutting through at the end");
  endtask

  task automatic scenario_loss();
    u64_t seqs[$];
    reset_all("loss declared over a range with stored messages");
    join_at(1, 1);
    len_mode = 4;
    publish(1, 20, 0, 0);
    publish(22, 30, 0, 0);
    publish(32, 40, 0, 0);
    publish(1001, 1010, 0, 0);
    repeat (100) @(negedge clk);
    for (u64_t s = 21; s <= 1000; s++) m_lost[s] = 1'b1;
    loss_range.first = seq_t'(21);
    loss_range.last = seq_t'(31);
    loss_valid = 1'b1;
    do @(negedge clk); while (!loss_fired);
    loss_valid = 1'b0;
    loss_range.first = seq_t'(41);
    loss_range.last = seq_t'(1000);
    loss_valid = 1'b1;
    do @(negedge clk); while (!loss_fired);
    loss_valid = 1'b0;
    wait_delivered(1010);
    check(rec_losses == 3, $sformatf("%0d LOSS records, expected 3", rec_losses));
    // A range with nothing stored after it is passed in one step
    for (u64_t s = 1011; s <= 50000; s++) m_lost[s] = 1'b1;
    loss_range.first = seq_t'(1011);
    loss_range.last = seq_t'(50000);
    loss_valid = 1'b1;
    do @(negedge clk); while (!loss_fired);
    loss_valid = 1'b0;
    while (chk_next <= 50000) @(negedge clk);
    m_head = 50001;
    foreach (m_missing[s]) m_missing.delete(s);
    publish(50001, 50030, 0, 0);
    wait_delivered(50030);
    check(rec_losses == 4, $sformatf("%0d LOSS records, expected 4", rec_losses));
  endtask

  task automatic scenario_session();
    session_event_t ev;
    reset_all("session records");
    join_at(1, 1);
    ev = '0;
    ev.session = SESSION_WIDTH'(80'h4142_4344_4546_4748_494a);
    ev.seq = seq_t'(1);
    ev.epoch = 2'd1;
    ev.ingress_time = time_t'(64'h0123_4567_89ab_cdef);
    ev.source = SRC_LINE_B;
    sessions_expected.push_back(ev);
    session_ev = ev;
    session_valid = 1'b1;
    do @(negedge clk); while (!session_fired);
    session_valid = 1'b0;
    ev.end_of_session = 1'b1;
    ev.seq = seq_t'(41);
    sessions_expected.push_back(ev);
    session_ev = ev;
    session_valid = 1'b1;
    do @(negedge clk); while (!session_fired);
    session_valid = 1'b0;
    publish(1, 40, 0, 0);
    wait_delivered(40);
    check(rec_sessions == 2, $sformatf("%0d session records, expected 2", rec_sessions));
    check(sessions_expected.size() == 0, "a session record is missing");
    check(end_seen == 1, $sformatf("END_OF_SESSION reported %0d times", end_seen));
    wait_idle(3000);

    // Nothing follows END_OF_SESSION until the next join
    begin
      int unsigned records;
      records = rec_total;
      publish(41, 60, 0, 0);
      repeat (300) @(negedge clk);
      check(rec_total == records, $sformatf(
            "%0d records after END_OF_SESSION", rec_total - records));
      check(u_dut.u_hold.empty_o && (free_cells == HOLD_COUNT_WIDTH'(HOLD_CELLS)),
            "hold not empty after END_OF_SESSION");
    end
  endtask


  // Wait for the merge to report idle after a leave or an end of session
  task automatic wait_idle(input int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (!idle && (waited < limit)) begin
      @(negedge clk);
      waited++;
    end
    check(idle, $sformatf("not idle %0d cycles after the leave or end of session", limit));
  endtask

  // A range declared lost over messages held in hold and in the spill ring
  task automatic scenario_loss_spill();
    bit sent;
    reset_all("loss declared over messages in hold and in the spill ring");
    join_at(1, 1201);
    len_mode = 4;
    low_water = 16'd64;
    frame_gap = 12;
    publish(1201, 1400, 0, 0);
    for (u64_t s = 1; s <= 10; s++) send_replay(s, sent);
    for (u64_t s = 50; s <= 60; s++) send_replay(s, sent);
    repeat (400) @(negedge clk);
    check(u64_t'(next) == 11, $sformatf("next at %0d before the loss, expected 11", next));
    check(sp_messages > 150, $sformatf("only %0d messages in the spill", sp_messages));

    // The model declares lost every listed sequence in the range
    for (u64_t s = 11; s <= 1250; s++) begin
      if (m_missing.exists(s)) m_lost[s] = 1'b1;
    end
    loss_range.first = seq_t'(11);
    loss_range.last = seq_t'(1250);
    loss_valid = 1'b1;
    do @(negedge clk); while (!loss_fired);
    loss_valid = 1'b0;
    wait_delivered(1400);
    check(rec_losses == 2, $sformatf("%0d LOSS records, expected 2 (11-49, 61-1200)", rec_losses));
    check(sp_messages == 0, "messages left in the spill");
  endtask

  // The spill ring fills twice during a catch-up; each run of drops is reported as LOSS from its
  // first sequence, and every stored message is still delivered
  task automatic scenario_spill_full();
    reset_all("spill ring full during a catch-up");
    join_at(1, 1201);
    len_mode = 4;
    low_water = 16'd64;
    live_bubble = 1;
    frame_gap = 40;
    spill_wr_percent = 90;
    publish(1201, 1300, 0, 0);
    sp_full = 1'b1;
    publish(1301, 1340, 0, 0);
    sp_full = 1'b0;
    publish(1341, 1400, 0, 0);
    sp_full = 1'b1;
    publish(1401, 1420, 0, 0);
    sp_full = 1'b0;
    publish(1421, 1500, 0, 0);
    recovery_wait = 0;
    recovery_batch = 24;
    recovery_shuffle = 1'b1;
    recovery_on = 1'b1;
    fork
      recovery_loop();
    join_none
    publish(1501, 1700, 0, 0);
    wait_delivered(1700);
    stop_recovery();
    frame_gap = 12;
    publish(1701, 1800, 0, 0);
    wait_delivered(1800);
    check(sp_runs == 2, $sformatf("%0d drop runs, expected 2", sp_runs));
    check(rec_losses == sp_runs, $sformatf(
          "%0d LOSS records for %0d drop runs", rec_losses, sp_runs));
    check(sp_messages == 0, "messages left in the spill");
    check(mode == MODE_CUT_THROUGH, "not cutting through after the loss");
    $display("gfh_store: %0d messages dropped in %0d runs, %0d LOSS records", sp_dropped, sp_runs,
             rec_losses);
  endtask

  // Rule 6 against the spill ring: a speculative fill at next, with later messages published in
  // the spill ring, holds the spill back until its frame resolves
  task automatic scenario_spec_fill_spill(input bit late_commits);
    u64_t seqs[$];
    bit   sent;
    reset_all($sformatf("speculative fill at next with spilled messages behind it, commit %0d",
                        late_commits));
    join_at(1, 1201);
    len_mode = 4;
    low_water = 16'd64;
    frame_gap = 12;
    publish(1201, 1300, 0, 0);
    for (u64_t s = 1; s <= 1180; s++) send_replay(s, sent);
    repeat (400) @(negedge clk);
    check(sp_messages != 0, "nothing published in the spill");
    check(u64_t'(next) == 1181, $sformatf("next at %0d, expected 1181", next));
    for (u64_t s = 1181; s <= 1200; s++) seqs.push_back(s);
    spec_out = 0;
    send_frame(SRC_LINE_B, seqs, late_commits, 1'b1, 1'b0, 400);
    while (frame_pending) @(negedge clk);
    check(spec_out != 0, "no speculative message went out");
    recovery_wait = 50;
    recovery_on   = 1'b1;
    fork
      recovery_loop();
    join_none
    wait_delivered(1300);
    stop_recovery();
    check(late_commits ? (rec_commits != 0) : (rec_retracts == 1), "frame B not resolved");
  endtask

  // LEAVE with messages on the output, in hold, in the spill ring and in flight; the output ends
  // at a record boundary, the open run is resolved, and the block takes a new join afterwards
  task automatic scenario_leave(input int unsigned after);
    int unsigned records;
    int unsigned waited;
    reset_all($sformatf("leave in mid-catch-up after %0d records", after));
    join_at(1, 301);
    len_mode = 0;
    low_water = 16'd64;
    live_bubble = 1;
    frame_gap = 20;
    out_ready_percent = 70;
    recovery_wait = 0;
    recovery_batch = 32;
    recovery_shuffle = 1'b1;
    recovery_on = 1'b1;
    fork
      recovery_loop();
      publish(301, 2000, 6, 2);
    join_none
    while (rec_total < after) @(negedge clk);
    leave_pulse = 1'b1;
    @(negedge clk);
    leave_pulse = 1'b0;
    stop_recovery();
    waited = cycle;
    wait_idle(20000);
    waited = cycle - waited;
    check(rec_data.size() == 0, "a record was cut short by the leave");
    check(pend_tags.size() == 0, "a speculative run was left unresolved by the leave");
    check(u_dut.u_hold.empty_o && (free_cells == HOLD_COUNT_WIDTH'(HOLD_CELLS)),
          "hold not emptied by the leave");
    records = rec_total;
    repeat (3000) @(negedge clk);
    check(rec_total == records, $sformatf("%0d records after idle", rec_total - records));
    publish_halt = 1'b1;
    wait fork;
    while ((sp_store.size() != 0) || frame_pending) @(negedge clk);
    repeat (50) @(negedge clk);
    $display("gfh_store: idle %0d cycles after the leave, %0d records before it", waited, records);

    // Join again from a fresh model
    publish_halt = 1'b0;
    m_claimed.delete();
    m_missing.delete();
    m_missing_since.delete();
    m_committed.delete();
    m_lost.delete();
    open_claims.delete();
    open_fill.delete();
    m_open = 1'b0;
    sp_block_count = 0;
    sp_messages = 0;
    out_ready_percent = 100;
    join_at(5001, 5001);
    publish(5001, 5300, 3, 0);
    wait_delivered(5300);
  endtask

  // Hold full of live messages: out-of-order replay takes the reserve, then is refused and
  // listed again, replay beyond the window is dropped and listed again, and next goes straight
  // to the output
  task automatic scenario_refusals();
    reset_all("replay refused by a full hold and beyond the window");
    join_at(1, 1);
    len_mode = 2;
    live_bubble = 1;
    frame_gap = 12;
    publish(1, 20, 0, 0);
    publish(22, 330, 0, 12);
    check(saw_modes(MODE_HOLDING, MODE_SPILLING), "the hold never filled up with live messages");
    len_mode = 1;
    publish(1300, 1320, 0, 0);
    check(free_cells < HOLD_COUNT_WIDTH'(HOLD_RESERVE + 8), $sformatf(
          "the hold kept %0d free cells with live messages refused", free_cells));
    recovery_wait = 0;
    recovery_batch = 48;
    recovery_window = 2000;
    recovery_shuffle = 1'b1;
    recovery_on = 1'b1;
    fork
      recovery_loop();
    join_none
    wait_delivered(1320);
    stop_recovery();
    check(refusals > 0, "no replay was refused");
    check(refuse_events > 0, "no refusal counter event for a full hold");
    check(drop_events > 0, "no drop counter event beyond the window");
    check(stored_replays > 0, "no replay went through hold");
    $display(
        "gfh_store: %0d refusals (%0d for a full hold, %0d beyond the window), %0d replays via hold",
        refusals, refuse_events, drop_events, stored_replays);
  endtask

  // Answers above next fill hold, more answers above next find no cell, and only then comes
  // the answer at next. Those without a cell are dropped and listed again, so the answer at
  // next never waits behind them.
  task automatic scenario_replay_behind_full_hold();
    bit          sent;
    int unsigned stored_free;
    int unsigned refused_above;
    int unsigned sent_at;
    reset_all("answer at next behind answers that hold has no cell for");
    join_at(1, FullHoldBacklog + 1);
    len_mode = 2;

    // Send every answer above next, in order
    for (u64_t s = 2; s <= FullHoldBacklog; s++) begin
      send_replay(s, sent);
      check(sent, $sformatf("replay of %0d not sent", s));
    end
    repeat (20) @(negedge clk);
    stored_free   = free_cells;
    refused_above = refusals;
    check(stored_free < 8, $sformatf(
          "hold kept %0d free cells after the answers above next", stored_free));
    check(refused_above > 0, "no answer above next was refused");
    check(refuse_events == refused_above, $sformatf(
          "%0d refusal counts for %0d answers without a cell", refuse_events, refused_above));
    check(drop_events == 0, $sformatf("%0d answers counted as drops", drop_events));
    check(replay_wait_max < 8, $sformatf(
          "a replay beat waited %0d cycles at the port with hold out of cells", replay_wait_max));

    // Send the answer at next last
    check(next == 1, $sformatf("next moved to %0d before its answer", next));
    send_replay(1, sent);
    check(sent, "replay of 1 not sent");
    sent_at = cycle;
    while ((chk_next <= 1) && (cycle - sent_at < FullHoldNextBound)) @(negedge clk);
    check(chk_next > 1, $sformatf(
          "the answer at next did not reach the output within %0d cycles", FullHoldNextBound));

    // Fill what was refused
    recovery_wait = 0;
    recovery_batch = 48;
    recovery_on = 1'b1;
    fork
      recovery_loop();
    join_none
    wait_delivered(FullHoldBacklog);
    stop_recovery();
    check(stored_replays > 0, "no replay went through hold");
    $display(
        "gfh_store: %0d answers above next refused with %0d cells free, longest replay wait %0d cycles",
        refused_above, stored_free, replay_wait_max);
  endtask

  // Replay copies of a sequence already stored and of one already delivered
  task automatic send_copy(input u64_t seq);
    u64_t      tag;
    msg_beat_t beats[$];
    tag = new_copy(seq, SRC_REPLAY, -1, 1'b0);
    make_beats(beats, tag, CLS_FILL, 1'b0, '0);
    foreach (beats[b]) replay_put(beats[b]);
  endtask

  task automatic scenario_duplicates();
    bit sent;
    reset_all("duplicate replay of stored and delivered sequences");
    join_at(1, 1);
    len_mode = 0;
    live_bubble = 1;
    frame_gap = 12;
    publish(1, 20, 0, 0);
    publish(22, 30, 0, 0);
    repeat (50) @(negedge clk);
    send_copy(25);
    send_copy(5);
    repeat (50) @(negedge clk);
    check(refusals == 1, $sformatf("%0d refusals for a stored copy, expected 1", refusals));
    // Both copies are duplicates, so each counts as a replay drop and neither as a refusal
    check(drop_events == 2, $sformatf("%0d drops for a stored and a delivered copy, expected 2",
                                      drop_events));
    check(copy_events == 2, $sformatf("%0d duplicates for a stored and a delivered copy, expected 2",
                                      copy_events));
    check(refuse_events == 0, $sformatf("%0d refusal counts for a stored copy, expected 0",
                                        refuse_events));
    clear_missing(25);
    m_claimed[25] = 1'b1;
    send_replay(21, sent);
    check(sent, "replay of 21 not sent");
    wait_delivered(30);
    publish(31, 60, 0, 0);
    wait_delivered(60);
  endtask

  // Live and replay writes into hold while the hold drains at next. A listed gap is forced so
  // the merge stays in HOLDING; the replay copies ahead of the live stream are sent outside the
  // sequencer model, since the model cannot list a gap above head.

  task automatic scenario_bandwidth();
    u64_t seqs[$];
    reset_all("hold writes and drain together");
    join_at(1, 1);
    len_mode = 1;
    publish(1, 20, 0, 0);
    repeat (50) @(negedge clk);
    for (u64_t g = 1001; g <= 1400; g++) begin
      m_claimed[g]   = 1'b1;
      m_committed[g] = 1'b1;
    end
    gaps_busy = 1'b1;
    rate_cycles = 0;
    rate_live = 0;
    rate_replay = 0;
    rate_out = 0;
    fork
      begin
        for (u64_t s = 21; s <= 1000; s += 148) begin
          seqs.delete();
          for (u64_t k = s; (k < s + 148) && (k <= 1000); k++) seqs.push_back(k);
          send_frame(SRC_LINE_A, seqs, 1'b1, 1'b0, 1'b0, 0);
        end
      end
      begin
        while (u64_t'(next) < 450) @(negedge clk);
        for (u64_t g = 1001; g <= 1400; g++) send_copy(g);
      end
      begin
        while (u64_t'(next) < 460) @(negedge clk);
        rate_on = 1'b1;
        repeat (400) @(negedge clk);
        rate_on = 1'b0;
      end
    join
    gaps_busy = 1'b0;
    m_head = 1401;
    wait_delivered(1400);
    check(saw_modes(MODE_CUT_THROUGH, MODE_HOLDING) || (mode == MODE_HOLDING),
          "the merge never held the live stream");
    check(rate_live * 100 >= rate_cycles * 84, $sformatf(
          "live writes %0d beats in %0d cycles", rate_live, rate_cycles));
    check(rate_replay * 100 >= rate_cycles * 84, $sformatf(
          "replay writes %0d beats in %0d cycles", rate_replay, rate_cycles));
    check(rate_out * 100 >= rate_cycles * 84, $sformatf(
          "drain %0d beats in %0d cycles", rate_out, rate_cycles));
    $display("gfh_store: over %0d cycles: live %0d, replay %0d, output %0d beats", rate_cycles,
             rate_live, rate_replay, rate_out);
  endtask

  // Long output stalls now and then
  bit stalls_on;
  bit stalls_running;

  task automatic stall_loop();
    stalls_running = 1'b1;
    while (stalls_on) begin
      repeat (2000 + rnd_in(RngStall, 6000)) begin
        if (stalls_on) @(negedge clk);
      end
      if (!stalls_on) break;
      out_stall = 1'b1;
      repeat (rnd_in(RngStall, 1500)) @(negedge clk);
      out_stall = 1'b0;
    end
    stalls_running = 1'b0;
  endtask

  int unsigned random_commits;
  int unsigned random_retracts;
  int unsigned random_spilled;
  int unsigned random_refusals;

  task automatic scenario_random(input int unsigned seed);
    u64_t backlog;
    reset_all($sformatf("random traffic, seed %0d", seed));
    seed_streams(u64_t'(seed) * 64'h9e37_79b9_7f4a_7c15 + 1);
    backlog   = (rnd(2) == 0) ? 0 : u64_t'(rnd(1200)) + 200;
    join_at(1, backlog + 1);
    len_mode = 0;
    low_water = 16'(32 + rnd(200));
    live_bubble = rnd(3);
    frame_gap = rnd(40);
    replay_bubble = rnd(2);
    out_ready_percent = 60 + rnd(41);
    spill_wr_percent = 60 + rnd(41);
    spill_rd_percent = 60 + rnd(41);
    recovery_wait = rnd(400);
    recovery_batch = 4 + rnd(40);
    recovery_shuffle = rnd(2) != 0;
    recovery_on = 1'b1;
    stalls_on = 1'b1;
    fork
      recovery_loop();
      stall_loop();
    join_none
    publish(backlog + 1, backlog + 1500, 8, 3);
    wait_delivered(backlog + 1500);
    stop_recovery();
    stalls_on = 1'b0;
    while (stalls_running) @(negedge clk);
    random_commits += rec_commits;
    random_retracts += rec_retracts;
    random_spilled += sp_written;
    random_refusals += refusals;
    $display(
        "gfh_store: seed %0d: %0d messages, %0d commits, %0d retracts, %0d refusals, %0d spilled",
        seed, rec_messages, rec_commits, rec_retracts, refusals, sp_written);
  endtask

  task automatic scenario_reset_in_traffic();
    reset_all("reset in mid-traffic");
    join_at(1, 1);
    fork
      publish(1, 2000, 5, 0);
    join_none
    repeat (3000) @(negedge clk);
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    disable fork;
    reset_all("first access after reset");
    join_at(1, 1);
    publish(1, 200, 0, 0);
    wait_delivered(200);
  endtask

  // Report the state when a scenario hangs
  always @(posedge clk) begin
    if (rst_n && (cycle - scenario_start == ScenarioCycles)) begin
      show_modes();
      show_state();
    end
  end

  initial begin
    int unsigned seeds;
    int unsigned only;
    int unsigned seed_base;
    if (!$value$plusargs("seeds=%d", seeds)) seeds = 6;
    if (!$value$plusargs("only=%d", only)) only = 0;
    if (!$value$plusargs("seed_base=%d", seed_base)) seed_base = 1;
    seed_streams(64'h1234_5678_9abc_def1);
    rst_n = 1'b0;
    out_stall = 1'b0;
    out_ready_percent = 100;
    spill_wr_percent = 100;
    spill_rd_percent = 100;
    scenario_number = 0;
    if (only == 0 || only == 1) scenario_cut_through();
    scenario_number = 1;
    if (only == 0 || only == 2) scenario_stall_then_frames(3);
    scenario_number = 2;
    if (only == 0 || only == 3) scenario_stall_then_frames(4);
    scenario_number = 3;
    if (only == 0 || only == 4) scenario_retract_split();
    scenario_number = 4;
    if (only == 0 || only == 5) scenario_case_three(1'b0);
    scenario_number = 5;
    if (only == 0 || only == 6) scenario_case_three(1'b1);
    scenario_number = 6;
    if (only == 0 || only == 7) scenario_replay_out_of_order();
    scenario_number = 7;
    if (only == 0 || only == 8) scenario_spill(1500);
    scenario_number = 8;
    if (only == 0 || only == 9) scenario_loss();
    scenario_number = 9;
    if (only == 0 || only == 10) scenario_session();
    scenario_number = 10;
    if (only == 0 || only == 11) scenario_reset_in_traffic();
    scenario_number = 11;
    if (only == 0 || only == 13) scenario_refusals();
    scenario_number = 12;
    if (only == 0 || only == 14) scenario_duplicates();
    scenario_number = 13;
    if (only == 0 || only == 15) scenario_bandwidth();
    scenario_number = 14;
    if (only == 0 || only == 16) scenario_loss_spill();
    scenario_number = 15;
    if (only == 0 || only == 17) scenario_spill_full();
    scenario_number = 16;
    if (only == 0 || only == 18) scenario_spec_fill_spill(1'b0);
    scenario_number = 17;
    if (only == 0 || only == 19) scenario_spec_fill_spill(1'b1);
    scenario_number = 18;
    if (only == 0 || only == 20) scenario_leave(40);
    scenario_number = 19;
    if (only == 0 || only == 21) scenario_leave(400);
    if (only == 0 || only == 12) begin
      random_commits  = 0;
      random_retracts = 0;
      random_spilled  = 0;
      random_refusals = 0;
      for (int unsigned s = seed_base; s < seed_base + seeds; s++) scenario_random(s);
      scenario = "random totals";
      check(random_commits > 0, "no COMMIT in any random run");
      check(random_retracts > 0, "no RETRACT in any random run");
      check(random_spilled > 0, "nothing spilled in any random run");
      $display("gfh_store: random runs: %0d commits, %0d retracts, %0d spilled, %0d refusals",
               random_commits, random_retracts, random_spilled, random_refusals);
    end
    scenario_number = 40;
    if (only == 0 || only == 22) scenario_replay_behind_full_hold();
    $display("gfh_store: stored flag clear on %0d messages sent straight (%0d replayed)",
             straight_checks, straight_replays);
    $display("gfh_store: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "gfh_store: %0d checks failed", failed);
    $finish;
  end

endmodule
