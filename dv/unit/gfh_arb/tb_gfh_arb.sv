// Line arbiter testbench

`timescale 1ns / 1ps

module tb_gfh_arb;
  import gfh_pkg::*;

  typedef longint unsigned u64;

  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned QuietCycles = 2000;
  localparam session_t Session = 80'h47_46_48_5f_53_45_53_53_31_30;
  localparam session_t OtherSession = 80'h47_46_48_5f_53_45_53_53_39_39;

  // ---------------------------------------------------------------------------------------------
  // Clock, reset and the unit

  logic clk = 1'b0;
  logic rst_n;
  always #0.833 clk = !clk;

  gfh_cfg_t            cfg;
  logic          [1:0] msg_valid;
  msg_beat_t     [1:0] msg;
  logic          [1:0] header_valid;
  dgram_header_t [1:0] header;
  logic          [1:0] done_valid;
  frame_done_t   [1:0] done;
  logic          [1:0] msg_late;
  logic     [1:0][3:0] msg_wait;
  logic                late_next_a;
  logic                replay_valid;
  logic                replay_ready;
  msg_beat_t           replay_beat;
  logic                replay_header_valid;
  dgram_header_t       replay_header;
  rcv_state_e          state;
  logic                learning;
  session_t            session;
  epoch_t              epoch;
  logic                init_valid;
  seq_t                init_next;
  seq_t                init_head;
  logic                learn_valid;
  learn_t              learn;
  logic                adopt_valid;
  learn_t              adopt;
  logic          [2:0] query_valid;
  seq_query_t    [2:0] query;
  seq_result_t   [2:0] result;
  logic                live_valid;
  logic                live_ready;
  msg_beat_t           live;
  logic                replay_out_valid;
  logic                replay_out_ready;
  msg_beat_t           replay_out;
  logic                frame_valid;
  logic                frame_ready;
  frame_event_t        frame;
  logic          [1:0] line_up;
  logic                skew_valid;
  source_e             skew_line;
  stamp_t              skew;
  logic                end_valid;
  seq_t                end_seq;
  arb_events_t         events;
  logic                replay_fill_valid;
  seq_t                replay_fill_seq;
  int                  replay_fills;
  int                  replay_fill_messages;
  seq_t                next;
  seq_t                head;
  logic                gaps_empty;

  gfh_arb dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .cfg_i                (cfg),
      .line_a_msg_valid_i   (msg_valid[0]),
      .line_a_msg_i         (msg[0]),
      .line_a_header_valid_i(header_valid[0]),
      .line_a_header_i      (header[0]),
      .line_a_done_valid_i  (done_valid[0]),
      .line_a_done_i        (done[0]),
      .line_b_msg_valid_i   (msg_valid[1]),
      .line_b_msg_i         (msg[1]),
      .line_b_header_valid_i(header_valid[1]),
      .line_b_header_i      (header[1]),
      .line_b_done_valid_i  (done_valid[1]),
      .line_b_done_i        (done[1]),
      .msg_late_i           (msg_late),
      .msg_wait_i           (msg_wait),
      .line_a_late_next_i   (late_next_a),
      .replay_valid_i       (replay_valid),
      .replay_ready_o       (replay_ready),
      .replay_i             (replay_beat),
      .replay_header_valid_i(replay_header_valid),
      .replay_header_i      (replay_header),
      .state_i              (state),
      .learning_i           (learning),
      .join_session_i       (Session),
      .join_any_i           (1'b1),
      .session_i            (session),
      .epoch_i              (epoch),
      .init_valid_i         (init_valid),
      .draining_i           (1'b0),
      .learn_valid_o        (learn_valid),
      .learn_o              (learn),
      .adopt_valid_o        (adopt_valid),
      .adopt_o              (adopt),
      .query_valid_o        (query_valid),
      .query_o              (query),
      .result_i             (result),
      .live_valid_o         (live_valid),
      .live_ready_i         (live_ready),
      .live_o               (live),
      .replay_out_valid_o   (replay_out_valid),
      .replay_out_ready_i   (replay_out_ready),
      .replay_out_o         (replay_out),
      .frame_valid_o        (frame_valid),
      .frame_ready_i        (frame_ready),
      .frame_o              (frame),
      .line_up_o            (line_up),
      .skew_valid_o         (skew_valid),
      .skew_line_o          (skew_line),
      .skew_o               (skew),
      .replay_fill_valid_o  (replay_fill_valid),
      .replay_fill_seq_o    (replay_fill_seq),
      .end_valid_o          (end_valid),
      .end_seq_o            (end_seq),
      .events_o             (events)
  );

`ifndef GFH_ARB_STUB
  seq_gap_t    [GAP_ENTRIES-1:0] gap_table;
  seq_events_t                   seq_events;

  gfh_seq u_seq (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .query_valid_i     (query_valid),
      .query_i           (query),
      .result_o          (result),
      .init_valid_i      (init_valid),
      .init_next_i       (init_next),
      .init_head_i       (init_head),
      .next_i            (next),
      .head_o            (head),
      .gaps_empty_o      (gaps_empty),
      .relist_valid_i    (1'b0),
      .relist_ready_o    (),
      .relist_i          ('0),
      .relist_immediate_i(1'b0),
      .mark_valid_i      (1'b0),
      .mark_index_i      ('0),
      .mark_taken_o      (),
      .edit_o            (),
      .past_o            (),
      .stamp_o           (),
      .ask_valid_i       (1'b0),
      .ask_ready_o       (),
      .ask_i             ('0),
      .answer_valid_o    (),
      .answer_ready_i    (1'b0),
      .answer_part_o     (),
      .answer_o          (),
      .answer_end_o      (),
      .gaps_o            (gap_table),
      .events_o          (seq_events)
  );

  function automatic int gap_count();
    int count = 0;
    for (int i = 0; i < GAP_ENTRIES; i++) count += gap_table[i].valid;
    return count;
  endfunction

  function automatic u64 gap_first(int index);
    return gap_table[index].gap.first;
  endfunction

  function automatic u64 gap_last(int index);
    return gap_table[index].gap.last;
  endfunction
`else
  tb_gfh_seq_stub u_seq (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .query_valid_i(query_valid),
      .query_i      (query),
      .result_o     (result),
      .init_valid_i (init_valid),
      .init_next_i  (init_next),
      .init_head_i  (init_head),
      .next_i       (next),
      .head_o       (head),
      .gaps_empty_o (gaps_empty)
  );

  function automatic int gap_count();
    return u_seq.model.gaps.size();
  endfunction

  function automatic u64 gap_first(int index);
    return u_seq.model.gaps[index].first;
  endfunction

  function automatic u64 gap_last(int index);
    return u_seq.model.gaps[index].last;
  endfunction
`endif

  // ---------------------------------------------------------------------------------------------
  // Results

  int passed = 0;
  int failed = 0;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Publisher plan: datagrams of consecutive sequences

  typedef struct {
    u64          seq;
    int          count;
    int          lens[$];
    dgram_kind_e kind;
    session_t    session;
  } datagram_s;

  typedef struct {
    bit lose;
    bit fcs;
    bit corrupt_seq;
    bit corrupt_session;
  } fault_s;

  datagram_s       plan            [  $];
  session_t        plan_session;
  fault_s          faults          [  2] [$];
  int              length_of       [u64];
  u64              last_seq;

  // Test settings
  int              skew_b;
  bit              b_down;
  int              ready_pct;
  int              frame_ready_pct;
  bit              use_replay;
  logic      [1:0] lines_up_at_end;
  int              only_random;
  logic      [1:0] dut_report_q;
  bit              show_late;

  // Expected deliveries
  bit              expected        [u64];

  function automatic logic [MSG_WIDTH-1:0] payload(u64 seq, int beat, int len);
    return {seq, 32'(beat), 16'ha5c3, 16'(len)};
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Line drivers: datagram decoder outputs scheduled on a byte timeline at 16 bytes per 3 cycles

  msg_beat_t     beat_at   [2] [longint];
  dgram_header_t header_at [2] [longint];
  frame_done_t   done_at   [2] [longint];
  longint        last_in   [2] [u64];
  longint        cycle = 0;
  longint        line_end  [2];

  // Decoder waits of first beats, and the stamp and arrival of each datagram's first message
  localparam int WaitLimit = 15;
  int            wait_at   [2] [longint];
  longint        first_stamp [2] [int];
  longint        first_at  [2] [int];
  int            first_wait [2] [int];
  // Idle cycles a line leaves before each datagram
  int            gap_before [2] [int];

  function automatic longint arrival(longint start, int byte_index);
    return start + (longint'(byte_index) * 3) / 16;
  endfunction

  function automatic void place_beat(int line, longint when, msg_beat_t beat);
    while (beat_at[line].exists(when)) when++;
    beat_at[line][when] = beat;
    if (beat.last) last_in[line][beat.desc.seq] = when;
    if (when > line_end[line]) line_end[line] = when;
  endfunction

  function automatic void schedule_line(int line, longint start);
    longint time0 = start;
    int     frame_id = 0;
    longint floor = 0;
    foreach (plan[f]) begin
      datagram_s     dgram = plan[f];
      fault_s        fault = faults[line][f];
      int            payload_bytes = 20;
      int            offset;
      dgram_header_t head;
      frame_done_t   result;
      longint        when;
      foreach (dgram.lens[k]) payload_bytes += 2 + dgram.lens[k];
      if (gap_before[line].exists(f)) time0 += longint'(gap_before[line][f]);
      if (!fault.lose && !(line == 1 && b_down)) begin
        head = '0;
        head.session = fault.corrupt_session ? OtherSession : dgram.session;
        head.seq = fault.corrupt_seq ? (dgram.seq ^ (u64'(1) << 40)) : dgram.seq;
        head.count = count_t'(dgram.kind == DG_DATA ? dgram.count : 0);
        head.kind = dgram.kind;
        head.frame = frame_id_t'(frame_id);
        head.ingress_time = time_t'(time0);
        when = arrival(time0, 14 + 20 + 8 + 20 - 1) + 2;
        if (when <= floor) when = floor + 1;
        header_at[line][when] = head;
        floor = when;
        offset = 20;
        foreach (dgram.lens[k]) begin
          int len = dgram.lens[k];
          for (int b = 0; b * 16 < len; b++) begin
            msg_beat_t beat;
            longint natural;
            int waited;
            int last_byte = (b * 16 + 15 < len - 1) ? b * 16 + 15 : len - 1;
            beat = '0;
            beat.first = b == 0;
            beat.last = (b + 1) * 16 >= len;
            beat.data = payload(dgram.seq + u64'(k), b, len);
            beat.desc.seq = head.seq + u64'(k);
            beat.desc.ingress_time = time_t'(time0);
            beat.desc.source = line == 0 ? SRC_LINE_A : SRC_LINE_B;
            beat.desc.len = msg_len_t'(len);
            beat.desc.frame = frame_id_t'(frame_id);
            natural = arrival(time0, 42 + offset + 2 + last_byte) + 2;
            when = natural <= floor ? floor + 1 : natural;
            place_beat(line, when, beat);
            floor = when;

            // Report the wait of a first beat behind the decoder's earlier steps, which stamps
            // it with its line beat, or later by the wait beyond the limit
            if (b == 0) begin
              waited = int'(when - natural);
              if (waited != 0) wait_at[line][when] = waited > WaitLimit ? WaitLimit : waited;
              if (k == 0) begin
                first_stamp[line][f] = when - longint'(waited > WaitLimit ? WaitLimit : waited);
                first_at[line][f] = when;
                first_wait[line][f] = waited;
              end
            end
          end
          offset += 2 + len;
        end
        result = '0;
        result.frame = frame_id_t'(frame_id);
        result.fcs_error = fault.fcs || fault.corrupt_seq || fault.corrupt_session;
        result.ok = !result.fcs_error;
        when = arrival(time0, 42 + payload_bytes + 4 - 1) + 4;
        if (when <= floor) when = floor + 1;
        done_at[line][when] = result;
        floor = when;
        frame_id++;
      end
      time0 = arrival(time0, 42 + payload_bytes + 4 + 20) + 1;
    end
    if (time0 > line_end[line]) line_end[line] = time0;
  endfunction

  // Drive the scheduled outputs of both decoders
  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always_comb begin
    for (int line = 0; line < 2; line++) begin
      msg_valid[line]    = beat_at[line].exists(cycle);
      msg[line]          = msg_valid[line] ? beat_at[line][cycle] : '0;
      header_valid[line] = header_at[line].exists(cycle);
      header[line]       = header_valid[line] ? header_at[line][cycle] : '0;
      done_valid[line]   = done_at[line].exists(cycle);
      done[line]         = done_valid[line] ? done_at[line][cycle] : '0;
      msg_wait[line]     = msg_valid[line] && wait_at[line].exists(cycle) ?
          4'(wait_at[line][cycle]) : '0;
      msg_late[line]     = msg_wait[line] != '0;
    end
    // Warn of line A's first beat a cycle late next cycle
    late_next_a = beat_at[0].exists(cycle + 1) && wait_at[0].exists(cycle + 1) &&
        wait_at[0][cycle+1] == 1;
  end

  // ---------------------------------------------------------------------------------------------
  // Recovery engine stand-in: learn the session, then initialise the sequence state

  int     learn_delay;
  int     adopt_delay;
  learn_t adopted;
  longint learned_at;
  bit     adopt_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= RCV_WAIT_LIVE;
      learning    <= 1'b1;
      session     <= '0;
      epoch       <= 2'd1;
      init_valid  <= 1'b0;
      init_next   <= '0;
      init_head   <= '0;
      learn_delay <= 0;
      adopt_delay <= 0;
    end else begin
      init_valid <= 1'b0;
      if (learning && learn_valid) begin
        learning    <= 1'b0;
        init_head   <= learn.seq;
        init_next   <= 64'd1;
        learn_delay <= 2;
        check(learn.session == Session, "learned session is the published one");
      end
      if (learn_delay != 0) begin
        learn_delay <= learn_delay - 1;
        if (learn_delay == 1) begin
          learned_at = cycle;
          init_valid <= 1'b1;
          session    <= learn.session;
          state      <= RCV_CATCHUP;
        end
      end
      // Take a session change and join it again from sequence 1
      if (adopt_valid && learn_delay == 0 && !learning) begin
        adopt_seen  <= 1'b1;
        adopted     <= adopt;
        epoch       <= epoch + 1'b1;
        adopt_delay <= 2;
      end
      if (adopt_delay != 0) begin
        adopt_delay <= adopt_delay - 1;
        if (adopt_delay == 1) begin
          init_valid <= 1'b1;
          init_next  <= 64'd1;
          init_head  <= adopted.seq;
          session    <= adopted.session;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Replay source

  msg_beat_t replay_queue       [$];
  bit        replay_first_header[$];

  // Offer a header pulse before each datagram, then its beats
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_valid        <= 1'b0;
      replay_header_valid <= 1'b0;
    end else begin
      replay_header_valid <= 1'b0;
      if (replay_valid && replay_ready) begin
        void'(replay_queue.pop_front());
        void'(replay_first_header.pop_front());
      end
      if (!(replay_valid && !replay_ready)) begin
        if (replay_queue.size() == 0) begin
          replay_valid <= 1'b0;
        end else if (replay_first_header[0]) begin
          replay_header_valid   <= 1'b1;
          replay_header         <= '0;
          replay_header.session <= Session;
          replay_first_header[0] = 1'b0;
          replay_valid <= 1'b0;
        end else begin
          replay_valid <= 1'b1;
          replay_beat  <= replay_queue[0];
        end
      end
    end
  end

  // Send every listed sequence again, one datagram per gap
  task automatic replay_gaps();
    int listed = gap_count();
    for (int i = 0; i < listed; i++) begin
      u64 first = gap_first(i);
      u64 last = gap_last(i);
      for (u64 seq = first; seq <= last; seq++) begin
        int len;
        if (!length_of.exists(seq)) continue;
        len = length_of[seq];
        for (int b = 0; b * 16 < len; b++) begin
          msg_beat_t beat = '0;
          beat.first = b == 0;
          beat.last = (b + 1) * 16 >= len;
          beat.data = payload(seq, b, len);
          beat.desc.seq = seq;
          beat.desc.source = SRC_REPLAY;
          beat.desc.len = msg_len_t'(len);
          beat.desc.flags.replayed = 1'b1;
          replay_queue.push_back(beat);
          replay_first_header.push_back(seq == first && b == 0);
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Merge stand-in: take the streams, follow speculation and record what was delivered

  int        delivered            [u64];
  source_e   delivered_from       [u64];
  source_e   adopted_from         [u64];
  u64        pending              [  $];
  bit        owner_valid;
  source_e   owner_source;
  frame_id_t owner_frame;
  bit        in_message;
  msg_desc_t message_desc;
  int        message_beat;
  bit        replay_in_message;
  msg_desc_t replay_desc;
  int        replay_beats;
  longint    last_output;
  int        latency_max;
  int        latency_count;
  int        latency_over;
  u64        last_live_seq;
  bit        order_broken;
  u64        last_head_seq;
  u64        head_order_broken_at;
  int        head_moves;
  int        retracts;
  longint    first_copy_delay     [u64];

  // The arbiter's share of the live latency takes a cycle each for the registered query, the
  // answer, the registered claim and the output register
  localparam int LatencyBound = 4;

  always_ff @(posedge clk) begin
    live_ready       <= ($urandom_range(99) < ready_pct);
    replay_out_ready <= ($urandom_range(99) < ready_pct);
    frame_ready      <= ($urandom_range(99) < frame_ready_pct);
  end

  always @(posedge clk) begin
    if (rst_n && live_valid && live_ready) begin
      last_output = cycle;
      if (live.first) begin
        check(!in_message, "live message starts after the previous one ended");
        check(live.desc.cls inside {CLS_NEW, CLS_AHEAD, CLS_FILL}, "live class is a claim");
        if (owner_valid) begin
          check(
              live.desc.source == owner_source && live.desc.frame == owner_frame &&
                live.desc.flags.speculative,
              $sformatf(
              "rule 2: %0d from %0d while frame %0d of %0d is open",
              live.desc.seq,
              live.desc.source,
              owner_frame,
              owner_source
              ));
        end
        if (live.desc.flags.speculative && !owner_valid) begin
          owner_valid  = 1'b1;
          owner_source = live.desc.source;
          owner_frame  = live.desc.frame;
        end
        in_message   = 1'b1;
        message_desc = live.desc;
        message_beat = 0;
      end
      check(in_message, "live beat belongs to a message");
      check(live.data == payload(message_desc.seq, message_beat, int'(message_desc.len)), $sformatf(
            "live payload of %0d beat %0d", message_desc.seq, message_beat));
      check(live.last == ((message_beat + 1) * 16 >= int'(message_desc.len)), $sformatf(
            "live last flag of %0d", message_desc.seq));
      message_beat++;
      if (live.last) begin
        int     line;
        longint latency;
        line = message_desc.source == SRC_LINE_B ? 1 : 0;
        in_message = 1'b0;
        // The datagram a session is learned from waits for its checks, and the messages behind it
        // wait for it, so the first 300 cycles after the join are not timed
        if (last_in[line].exists(
                message_desc.seq
            ) && last_in[line][message_desc.seq] > learned_at + 300) begin
          latency = cycle - last_in[line][message_desc.seq];
          first_copy_delay[message_desc.seq] = latency;
          if (latency > latency_max) latency_max = int'(latency);
          if (latency > LatencyBound) begin
            latency_over++;
            if (show_late)
              $display(
                  "    late %0d by %0d cycles (len %0d, line %0d) at %0d",
                  message_desc.seq,
                  latency,
                  message_desc.len,
                  line,
                  cycle
              );
          end
          latency_count++;
        end
        if (message_desc.seq != last_live_seq + 1) order_broken = 1'b1;
        // Messages that move the head leave in the order they moved it, which is sequence order
        if (message_desc.cls inside {CLS_NEW, CLS_AHEAD}) begin
          if (message_desc.seq <= last_head_seq && head_order_broken_at == 0)
            head_order_broken_at = message_desc.seq;
          last_head_seq = message_desc.seq;
          head_moves++;
        end
        last_live_seq = message_desc.seq;
        delivered_from[message_desc.seq] = message_desc.source;
        if (adopt_seen) adopted_from[message_desc.seq] = message_desc.source;
        if (message_desc.flags.speculative) pending.push_back(message_desc.seq);
        else deliver(message_desc.seq);
      end
    end
    if (rst_n && frame_valid && frame_ready) begin
      check(
          owner_valid && frame.source == owner_source && frame.frame == owner_frame && !in_message,
          "resolution follows the frame's messages");
      if (frame.commit) begin
        foreach (pending[i]) deliver(pending[i]);
      end else begin
        retracts++;
        // A retract returns the head, so its messages move it again
        last_head_seq = 0;
      end
      pending.delete();
      owner_valid = 1'b0;
    end
    if (rst_n && replay_out_valid && replay_out_ready) begin
      last_output = cycle;
      if (replay_out.first) begin
        replay_in_message = 1'b1;
        replay_desc = replay_out.desc;
        replay_beats = 0;
        check(!replay_out.desc.flags.speculative, "replay never speculative");
        check(replay_out.desc.cls inside {CLS_FILL, CLS_NEW}, "replay class");
      end
      check(replay_out.data == payload(replay_desc.seq, replay_beats, int'(replay_desc.len)),
            "replay payload");
      replay_beats++;
      if (replay_out.last) begin
        replay_in_message = 1'b0;
        deliver(replay_desc.seq);
      end
    end
  end

  function automatic void deliver(u64 seq);
    if (delivered.exists(seq)) delivered[seq]++;
    else delivered[seq] = 1;
  endfunction

  // Next sequence the output would carry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next <= 64'd1;
    end else if (delivered.exists(next)) begin
      next <= next + 1;
    end
  end

  // Line buffer overflow never happens
  always @(posedge clk) begin
    if (rst_n && |events.overflow) begin
      overflows++;
    end
  end
  // Every replayed fill is reported once, with its sequence
  always @(posedge clk) begin
    if (rst_n && replay_fill_valid) begin
      replay_fills++;
      check(length_of.exists(replay_fill_seq), "replay fill report names a published sequence");
    end
    if (rst_n && replay_out_valid && replay_out_ready && replay_out.first &&
        replay_out.desc.cls == CLS_FILL)
      replay_fill_messages++;
  end
  int overflows;
  int skipped_frames;
  always @(posedge clk) begin
    if (rst_n && |events.frame_skipped) skipped_frames++;
  end

  // Trace a window of cycles on request
  longint trace_from = -1;
  longint trace_to = -1;
  initial begin
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
  end
  always @(posedge clk) begin
    if (cycle >= trace_from && cycle <= trace_to && (learn_valid || init_valid ||
        dut.report_valid != dut_report_q)) begin
      $display(
          "%0d: report %b learn %b init %b learning %b state %0d hold %b intake0 v%0d k%0d s%0d slot%0d res%b",
          cycle, dut.report_valid, learn_valid, init_valid, learning, state, dut.hold_q,
          dut.g_line[0].u_line.u_buffer.intake_valid, dut.g_line[0].u_line.u_buffer.intake.kind,
          dut.g_line[0].u_line.u_buffer.intake.seq, dut.g_line[0].u_line.u_buffer.intake.slot,
          dut.g_line[0].u_line.u_buffer.u_slots.slot_resolved_q);
    end
    dut_report_q <= dut.report_valid;
    if (cycle >= trace_from && cycle <= trace_to && $test$plusargs("trace_grant")) begin
      $display(
          "%0d: A open %b/%0d due %b | owner %b/%0d | bv %b st %b top %b tk %0d own %b | topv %b tk %0d %0d | may %b g %b | seq open %b line %0d low %0d head %0d",
          cycle, dut.g_line[0].u_line.open_valid_q, dut.g_line[0].u_line.open_slot_q,
          dut.g_line[0].u_line.resolve_due, dut.owner_valid_q, dut.owner_line_q, dut.beat_valid,
          dut.beat_start, dut.beat_top, dut.beat_ticket[0], dut.beat_owner, dut.top_valid,
          dut.top_ticket[0], dut.top_ticket[1], dut.may_start, dut.grant, u_seq.open_valid_q,
          u_seq.open_line_q, u_seq.open_low_q, u_seq.head_q);
    end
    if (cycle >= trace_from && cycle <= trace_to && (header_valid[0] || done_valid[0])) begin
      $display(
          "%0d: line A header %b frame %0d seq %0d take %b | done %b frame %0d ok %b take %b waiting %0d doneslot %0d frameid %0d",
          cycle, header_valid[0], header[0].frame, header[0].seq,
          dut.g_line[0].u_line.u_buffer.header_take, done_valid[0], done[0].frame, done[0].ok,
          dut.g_line[0].u_line.u_buffer.u_slots.done_take,
          dut.g_line[0].u_line.u_buffer.u_slots.slot_waiting_q,
          dut.g_line[0].u_line.u_buffer.u_slots.slot_done_q,
          dut.g_line[0].u_line.u_buffer.u_slots.slot_frame_q[dut.g_line[0].u_line.u_buffer.u_slots.slot_done_q]);
    end
    if (cycle >= trace_from && cycle <= trace_to && frame_valid && frame_ready) begin
      $display("%0d: frame event source %0d frame %0d commit %0d", cycle, frame.source,
               frame.frame, frame.commit);
    end
    if (cycle >= trace_from && cycle <= trace_to && live_valid && live_ready && live.first) begin
      $display("%0d: live %0d from %0d frame %0d speculative %0d class %s", cycle, live.desc.seq,
               live.desc.source, live.desc.frame, live.desc.flags.speculative,
               live.desc.cls.name());
    end
  end
  always @(posedge clk) begin
    if (cycle >= trace_from && cycle <= trace_to && $test$plusargs("trace_beats")) begin
      $display(
          "%0d: in v%0d f%0d l%0d s%0d h%0d d%0d | q v%0d op%0d s%0d | r cls%0d rt%0d | bv%0d st%0d g%0d | live v%0d s%0d | eq%0d pr%0d cl%0d str%0d want%0d",
          cycle, msg_valid[0], msg[0].first, msg[0].last, msg[0].desc.seq, header_valid[0],
          done_valid[0], query_valid[0], query[0].op, query[0].seq, result[0].cls, result[0].retry,
          dut.g_line[0].u_line.beat_valid_o, dut.g_line[0].u_line.beat_start_o, dut.grant[0],
          live_valid, live.desc.seq, dut.g_line[0].u_line.queue_count,
          dut.g_line[0].u_line.present_ready, dut.g_line[0].u_line.claim_count,
          dut.g_line[0].u_line.u_beats.streaming_q, dut.g_line[0].u_line.u_beats.want);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Test flow

  int watchdog;

  always @(posedge clk) begin
    if ($test$plusargs("progress") && cycle % 20000 == 0) begin
      $display("cycle %0d watchdog %0d delivered %0d replay queue %0d", cycle, watchdog,
               delivered.size(), replay_queue.size());
      $fflush();
    end
    watchdog++;
    if (watchdog > WatchdogCycles) begin
      $display("FAIL watchdog expired");
      $display("gfh_arb: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  task automatic clear_test();
    plan.delete();
    faults[0].delete();
    faults[1].delete();
    length_of.delete();
    expected.delete();
    delivered.delete();
    delivered_from.delete();
    adopted_from.delete();
    pending.delete();
    for (int line = 0; line < 2; line++) begin
      beat_at[line].delete();
      header_at[line].delete();
      done_at[line].delete();
      last_in[line].delete();
      line_end[line] = 0;
      wait_at[line].delete();
      first_stamp[line].delete();
      first_at[line].delete();
      first_wait[line].delete();
      gap_before[line].delete();
    end
    first_copy_delay.delete();
    show_late = $test$plusargs("show_late");
    replay_queue.delete();
    replay_first_header.delete();
    owner_valid = 0;
    in_message = 0;
    latency_max = 0;
    latency_count = 0;
    latency_over = 0;
    last_live_seq = 0;
    order_broken = 0;
    last_head_seq = 0;
    head_order_broken_at = 0;
    head_moves = 0;
    retracts = 0;
    overflows = 0;
    replay_fills = 0;
    replay_fill_messages = 0;
    skipped_frames = 0;
    adopt_seen = 0;
    skew_b = 0;
    b_down = 0;
    ready_pct = 100;
    frame_ready_pct = 100;
    use_replay = 0;
    watchdog = 0;
    plan_session = Session;
    cfg = '0;
    cfg.skew_window = 16'd1200;
    cfg.line_down_timeout = 32'd0;
  endtask

  // Add datagrams of count messages each, lengths drawn from a range
  function automatic void add_datagrams(int datagrams, int count_min, int count_max, int len_min,
                                        int len_max);
    u64 seq = plan.size() == 0 ? 1 : last_seq + 1;
    for (int d = 0; d < datagrams; d++) begin
      datagram_s dgram;
      dgram.seq = seq;
      dgram.count = $urandom_range(count_max, count_min);
      dgram.kind = DG_DATA;
      dgram.session = plan_session;
      dgram.lens.delete();
      for (int k = 0; k < dgram.count; k++) begin
        int len = $urandom_range(len_max, len_min);
        dgram.lens.push_back(len);
        length_of[seq+u64'(k)] = len;
      end
      seq += u64'(dgram.count);
      last_seq = seq - 1;
      plan.push_back(dgram);
      faults[0].push_back('{default: 0});
      faults[1].push_back('{default: 0});
    end
  endfunction

  function automatic void add_heartbeat();
    datagram_s dgram;
    dgram.seq = last_seq + 1;
    dgram.count = 0;
    dgram.kind = DG_HEARTBEAT;
    dgram.session = plan_session;
    dgram.lens.delete();
    plan.push_back(dgram);
    faults[0].push_back('{default: 0});
    faults[1].push_back('{default: 0});
  endfunction

  // Everything carried by a good copy is expected once; with replay, everything
  function automatic void expect_all();
    foreach (plan[f]) begin
      bit good = use_replay;
      for (int line = 0; line < 2; line++) begin
        if (!faults[line][f].lose && !faults[line][f].fcs && !faults[line][f].corrupt_seq &&
            !faults[line][f].corrupt_session && !(line == 1 && b_down))
          good = 1;
      end
      if (good) begin
        for (int k = 0; k < plan[f].count; k++) expected[plan[f].seq+u64'(k)] = 1;
      end
    end
  endfunction

  task automatic run_traffic(string name);
    longint start = cycle + 20;
    $display("test %s: %0d datagrams, messages 1 to %0d", name, plan.size(), last_seq);
    schedule_line(0, start + (skew_b < 0 ? -skew_b : 0));
    schedule_line(1, start + (skew_b > 0 ? skew_b : 0));
    expect_all();
    // Wait for the lines to finish and the output to go quiet
    while (cycle < line_end[0] || cycle < line_end[1]) @(posedge clk);
    lines_up_at_end = line_up;
    last_output = cycle;
    while (cycle - last_output < QuietCycles) @(posedge clk);
    if (use_replay) begin
      replay_gaps();
      last_output = cycle;
      while (replay_queue.size() != 0 || cycle - last_output < QuietCycles) @(posedge clk);
    end
  endtask

  task automatic check_delivery(string name);
    int missing = 0;
    int extra = 0;
    int twice = 0;
    foreach (expected[seq]) begin
      if (!delivered.exists(seq) && missing < 8) $display("    missing %0d", seq);
      if (!delivered.exists(seq)) missing++;
      else if (delivered[seq] != 1) twice++;
    end
    foreach (delivered[seq]) begin
      if (!expected.exists(seq)) extra++;
    end
    check(missing == 0, $sformatf("%s: %0d expected sequences not delivered", name, missing));
    check(twice == 0, $sformatf("%s: %0d sequences delivered more than once", name, twice));
    check(extra == 0, $sformatf("%s: %0d unexpected sequences delivered", name, extra));
    check(!owner_valid && pending.size() == 0, $sformatf("%s: no frame left open", name));
    check(overflows == 0, $sformatf("%s: no line buffer overflow", name));
    check(replay_fills == replay_fill_messages, $sformatf(
          "%s: %0d replay fills reported for %0d replayed", name, replay_fills, replay_fill_messages
          ));
    $display("  %s: delivered %0d, retracts %0d, latency max %0d over %0d messages, head %0d",
             name, delivered.size(), retracts, latency_max, latency_count, head);
  endtask

  task automatic start_test();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests

  task automatic test_clean();
    clear_test();
    start_test();
    add_datagrams(30, 1, 12, 8, 200);
    run_traffic("clean");
    check_delivery("clean");
    check(latency_over == 0, $sformatf(
          "clean: every message within %0d cycles (max %0d)", LatencyBound, latency_max));
    check(!order_broken, "clean: live output in sequence order");
    check(gap_count() == 0 && head == last_seq + 1, "clean: no gap, head one past the last");
  endtask

  // R2: both lines present the same sequence; the winning copy's frame fails at tlast
  task automatic test_fcs_on_winner(int skew);
    string name = $sformatf("fcs on winner, skew %0d", skew);
    clear_test();
    skew_b = skew;
    start_test();
    add_datagrams(20, 2, 10, 8, 64);
    faults[0][5].fcs  = 1;
    faults[0][6].fcs  = 1;
    faults[0][12].fcs = 1;
    run_traffic(name);
    check_delivery(name);
    check(retracts != 0, $sformatf("%s: the failed frame was retracted", name));
    check(gap_count() == 0, $sformatf("%s: no gap left, the other line refilled", name));
    check(head == last_seq + 1, $sformatf("%s: head one past the last", name));
  endtask

  // R10: eight-byte messages, line B 10 cycles behind, line A loses one frame
  task automatic test_late_line_loss();
    longint worst = 0;
    clear_test();
    skew_b = 10;
    start_test();
    add_datagrams(12, 100, 140, 8, 8);
    faults[0][6].lose = 1;
    run_traffic("late line with a loss");
    check_delivery("late line with a loss");
    for (int k = 0; k < plan[6].count; k++) begin
      u64 seq = plan[6].seq + u64'(k);
      if (first_copy_delay.exists(seq) && first_copy_delay[seq] > worst)
        worst = first_copy_delay[seq];
    end
    $display(
        "  first-copy delay of the frame lost on line A: at most %0d cycles, %0d frames skipped",
        worst, skipped_frames);
    check(skipped_frames != 0, "R10: buffered frames of committed copies are skipped whole");
    check(worst <= 10, $sformatf("R10: first copies from line B within 10 cycles (%0d)", worst));
    check(gap_count() == 0, "R10: no gap left");
  endtask

  // R12: skew window at its maximum at full line rate with small messages
  task automatic test_window(int len);
    string name = $sformatf("skew window, %0d-byte messages", len);
    clear_test();
    cfg.skew_window = 16'd1200;
    skew_b = 1150;
    start_test();
    cfg.skew_window = 16'd1200;
    add_datagrams(40, 60, 80, len, len);
    faults[0][10].lose = 1;
    run_traffic(name);
    check_delivery(name);
    check(overflows == 0, $sformatf("%s: no overflow", name));
    check(gap_count() == 0, $sformatf("%s: no gap left", name));
  endtask

  // Both lines carry every datagram, the output takes a quarter of the cycles, so the claim
  // queues fill and each line waits in turn. The earlier line's copy of every message wins, line A
  // on equal stamps.
  task automatic test_first_copy(int skew);
    string   name = $sformatf("first copy under back-pressure, skew %0d", skew);
    source_e winner = skew < 0 ? SRC_LINE_B : SRC_LINE_A;
    int      lost = 0;
    u64      first_lost = 0;
    clear_test();
    skew_b = skew;
    ready_pct = 25;
    start_test();
    add_datagrams(30, 2, 10, 8, 120);
    run_traffic(name);
    check_delivery(name);
    foreach (delivered_from[seq]) begin
      if (delivered_from[seq] != winner) begin
        if (lost == 0) first_lost = seq;
        lost++;
      end
    end
    check(lost == 0, $sformatf(
          "%s: %0d messages came from the later line, the first %0d", name, lost, first_lost));
  endtask

  // Each line loses every other datagram, so the head moves on both lines by turns, and the output
  // takes a quarter of the cycles, so most frames have resolved before their messages are
  // classified and no open frame owns the output. The messages of the two lines that move the
  // head must still leave in the order they moved it, which is sequence order.
  task automatic test_head_order(int skew);
    string name = $sformatf("head order across the lines, skew %0d", skew);
    clear_test();
    skew_b = skew;
    ready_pct = 25;
    start_test();
    add_datagrams(40, 4, 10, 8, 120);
    foreach (plan[f]) faults[f%2][f].lose = 1;
    run_traffic(name);
    check_delivery(name);
    $display("  %s: %0d messages moved the head", name, head_moves);
    // Without skew the datagrams reach the arbiter in sequence order, so none is a fill
    if (skew == 0)
      check(head_moves == int'(last_seq), $sformatf("%s: every message moved the head", name));
    check(head_order_broken_at == 0, $sformatf(
          "%s: messages that move the head leave in sequence order (%0d left late)",
          name,
          head_order_broken_at
          ));
  endtask

  // Case 1: a flipped sequence bit that only the frame check reveals
  task automatic test_corrupt_seq();
    clear_test();
    skew_b = 3;
    start_test();
    add_datagrams(20, 2, 8, 8, 100);
    faults[0][8].corrupt_seq = 1;
    run_traffic("corrupt sequence");
    check_delivery("corrupt sequence");
    check(gap_count() == 0, "case 1: the false gap was delisted");
    check(head == last_seq + 1, "case 1: head came back");
  endtask

  // R8: a late line's fill frame fails, its fills are listed again and replay refills them
  task automatic test_fill_retract();
    clear_test();
    skew_b = 400;
    use_replay = 1;
    start_test();
    add_datagrams(20, 4, 8, 8, 64);
    faults[0][7].lose = 1;
    faults[1][7].fcs  = 1;
    run_traffic("fill retract");
    check_delivery("fill retract");
    check(gap_count() == 0, "R8: replay refilled the listed fills");
  endtask

  // Case 4: line B down, a frame of line A with a corrupt session fails its frame check
  task automatic test_corrupt_session();
    clear_test();
    b_down = 1;
    use_replay = 1;
    start_test();
    cfg.line_down_timeout = 32'd3000;
    add_datagrams(16, 2, 6, 8, 64);
    faults[0][9].corrupt_session = 1;
    run_traffic("corrupt session");
    check_delivery("corrupt session");
    check(!adopt_seen, "case 4: the corrupt session was never adopted");
    check(lines_up_at_end == 2'b01, "line B is down, line A is up");
  endtask

  // A new session on both lines, line B 300 cycles late: adopted once line B shows it too
  task automatic test_session_change();
    u64 first_new;
    clear_test();
    skew_b = 300;
    start_test();
    cfg.line_down_timeout = 32'd100000;
    add_datagrams(10, 2, 6, 8, 64);
    plan_session = OtherSession;
    last_seq = 4999;
    first_new = 5000;
    add_datagrams(10, 2, 6, 8, 64);
    run_traffic("session change");
    check_delivery("session change");
    check(adopt_seen && adopted.session == OtherSession && adopted.seq == first_new,
          "session change: the new session is adopted at its first datagram");
  endtask

  // A new session whose first datagram reaches one line a cycle before the other, so both copies
  // wait for the adoption and are released together. The earlier line delivers the whole of the
  // new session, line A on equal stamps.
  task automatic test_session_skew(int skew);
    string   name = $sformatf("session change, skew %0d", skew);
    source_e winner = skew < 0 ? SRC_LINE_B : SRC_LINE_A;
    int      lost = 0;
    u64      first_lost = 0;
    u64      first_new;
    clear_test();
    skew_b = skew;
    start_test();
    cfg.line_down_timeout = 32'd100000;
    add_datagrams(10, 2, 6, 8, 64);
    plan_session = OtherSession;
    last_seq = 4999;
    first_new = 5000;
    add_datagrams(10, 2, 6, 8, 64);
    run_traffic(name);
    check_delivery(name);
    check(adopt_seen && adopted.session == OtherSession && adopted.seq == first_new, $sformatf(
          "%s: the new session is adopted at its first datagram", name));
    foreach (adopted_from[seq]) begin
      if (adopted_from[seq] != winner) begin
        if (lost == 0) first_lost = seq;
        lost++;
      end
    end
    check(lost == 0, $sformatf(
          "%s: %0d messages came from the later line, the first %0d", name, lost, first_lost));
    check(adopted_from.size() == int'(last_seq - first_new + 1), $sformatf(
          "%s: %0d of the new session's messages delivered", name, adopted_from.size()));
  endtask

  // Heartbeat after a loss on both lines lists the gap below it
  task automatic test_heartbeat();
    clear_test();
    start_test();
    add_datagrams(6, 2, 4, 8, 32);
    faults[0][5].lose = 1;
    faults[1][5].lose = 1;
    add_heartbeat();
    run_traffic("heartbeat");
    check_delivery("heartbeat");
    check(gap_count() == 1 && gap_first(0) == plan[5].seq && gap_last(0) == last_seq,
          "heartbeat lists the gap below it");
    check(head == last_seq + 1, "heartbeat moves head");
  endtask

  // Reset in the middle of traffic: every output drops at once, and a replay beat offered in
  // the first cycle after reset waits for ready
  task automatic test_reset_midway();
    int quiet_outputs = 1;
    clear_test();
    start_test();
    add_datagrams(20, 2, 10, 8, 120);
    schedule_line(0, cycle + 20);
    schedule_line(1, cycle + 24);
    $display("test reset in traffic");
    repeat (400) @(posedge clk);
    rst_n = 1'b0;
    for (int line = 0; line < 2; line++) begin
      beat_at[line].delete();
      header_at[line].delete();
      done_at[line].delete();
    end
    repeat (3) begin
      @(negedge clk);
      if (live_valid || frame_valid || replay_out_valid || replay_ready || learn_valid ||
          |query_valid)
        quiet_outputs = 0;
    end
    check(quiet_outputs, "reset: every valid and ready output is low in reset");
    owner_valid = 0;
    in_message  = 0;
    pending.delete();
    @(negedge clk);
    rst_n = 1'b1;
    #0.1;
    check(!replay_ready, "reset: replay is not taken at the first edge after reset");
    @(negedge clk);
    check(replay_ready, "reset: replay is taken from the next cycle on");
    test_clean();
  endtask

  // Random losses, errors, skew, sizes and back-pressure, completed by replay
  task automatic test_random(int seed);
    string name = $sformatf("random %0d", seed);
    bit    harsh;
    void'($urandom(seed));
    clear_test();
    // Every fourth seed is harsher: more faults, wider skew, heavier back-pressure
    harsh = seed % 4 == 0;
    skew_b = harsh ? int'($urandom_range(600)) - 300 : int'($urandom_range(40)) - 20;
    ready_pct = (harsh ? 40 : 70) + $urandom_range(30);
    frame_ready_pct = 60 + $urandom_range(40);
    use_replay = 1;
    start_test();
    add_datagrams(40, 1, 10, 8, 300);
    for (int f = 1; f < 40; f++) begin
      for (int line = 0; line < 2; line++) begin
        int draw = $urandom_range(99) / (harsh ? 2 : 1);
        faults[line][f].lose = draw < 6;
        faults[line][f].fcs = draw >= 6 && draw < 11;
        faults[line][f].corrupt_seq = draw >= 11 && draw < 13;
      end
    end
    // A closing heartbeat shows a loss at the tail
    add_heartbeat();
    run_traffic(name);
    check_delivery(name);
    check(gap_count() == 0, $sformatf("%s: every gap refilled", name));
  endtask

  // Both lines carry every datagram with runs of one to five-byte messages, so each decoder falls
  // behind its line, and each line idles a random while before each datagram. The first message
  // of a datagram is stamped with its line beat, later by its wait beyond 15 cycles, and the line
  // with the earlier stamp delivers the whole datagram, line A on equal stamps. A datagram whose
  // stamps lie within two cycles is not judged, since a wait that has not yet shown may still
  // reorder the copies there.
  int late_rounds;
  int floor_rounds;

  task automatic test_decoder_waits(int seed);
    string name = $sformatf("decoder waits %0d", seed);
    int judged = 0, lost = 0;
    int offset, previous = 0, idle;
    u64 first_lost = 0;
    void'($urandom(seed));
    clear_test();
    start_test();
    for (int f = 0; f < 40; f++) begin
      unique case ($urandom_range(3))
        0: add_datagrams(1, 10, 60, 1, 5);
        1: add_datagrams(1, 1, 6, 8, 200);
        2: add_datagrams(1, 4, 20, 1, 24);
        default: add_datagrams(1, 20, 80, 1, 2);
      endcase
      // Move line B's offset from line A by a few cycles at each datagram
      offset = int'($urandom_range(16)) - 8;
      idle = $urandom_range(3) == 0 ? int'($urandom_range(30)) : 0;
      gap_before[0][f] = idle + (offset < previous ? previous - offset : 0);
      gap_before[1][f] = idle + (offset > previous ? offset - previous : 0);
      previous = offset;
    end
    run_traffic(name);
    check_delivery(name);
    check(!order_broken, $sformatf("%s: live output in sequence order", name));
    foreach (plan[f]) begin
      source_e winner;
      longint  difference;
      if (!first_stamp[0].exists(f) || !first_stamp[1].exists(f)) continue;
      difference = first_stamp[1][f] - first_stamp[0][f];
      if (difference >= -2 && difference <= 2) continue;
      winner = difference > 0 ? SRC_LINE_A : SRC_LINE_B;
      judged++;
      // Count the rounds where the winner's first message reached the arbiter last
      if ((winner == SRC_LINE_A) == (first_at[0][f] > first_at[1][f])) begin
        late_rounds++;
        if (first_wait[winner == SRC_LINE_A ? 0 : 1][f] >= 2) floor_rounds++;
      end
      for (int k = 0; k < plan[f].count; k++) begin
        u64 seq = plan[f].seq + u64'(k);
        if (delivered_from.exists(seq) && delivered_from[seq] != winner) begin
          if (lost == 0) first_lost = seq;
          lost++;
        end
      end
    end
    $display("  %s: %0d datagrams judged by their stamps", name, judged);
    check(judged != 0, $sformatf("%s: datagrams judged", name));
    check(lost == 0, $sformatf(
          "%s: %0d messages came from the line with the later stamp, the first %0d", name, lost,
          first_lost));
  endtask

  initial begin
    rst_n = 1'b0;
    clear_test();
    test_clean();
    if ($test$plusargs("only_clean")) $finish;
    if ($value$plusargs("only_waits=%d", only_random)) begin
      test_decoder_waits(only_random);
      $display("decoder waits: %0d late, %0d floor", late_rounds, floor_rounds);
      $display("gfh_arb: %0d passed, %0d failed", passed, failed);
      $finish;
    end
    if ($value$plusargs("only_random=%d", only_random)) begin
      test_random(only_random);
      $display("gfh_arb: %0d passed, %0d failed", passed, failed);
      $finish;
    end
    if ($test$plusargs("only_late")) begin
      test_late_line_loss();
      $finish;
    end
    test_fcs_on_winner(0);
    test_fcs_on_winner(1);
    test_fcs_on_winner(2);
    test_late_line_loss();
    test_first_copy(0);
    test_first_copy(1);
    test_first_copy(-1);
    test_first_copy(40);
    test_first_copy(-40);
    test_head_order(0);
    test_head_order(30);
    test_window(8);
    test_window(17);
    test_corrupt_seq();
    test_fill_retract();
    test_corrupt_session();
    test_heartbeat();
    test_session_change();
    test_session_skew(-1);
    test_session_skew(1);
    test_reset_midway();
    for (int seed = 1; seed <= 40; seed++) test_random(seed);
    for (int seed = 1; seed <= 12; seed++) test_decoder_waits(seed);
    $display("decoder waits: %0d datagrams won by a first message that arrived last, %0d of them after a wait of two cycles or more",
             late_rounds, floor_rounds);
    check(late_rounds != 0 && floor_rounds != 0,
          "decoder waits: the late stamps and the decoder floor decided datagrams");
    $display("gfh_arb: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "gfh_arb failed");
    $finish;
  end

endmodule
