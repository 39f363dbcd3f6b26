// Recovery engine and replay port testbench

module tb_gfh_rcv;
  import gfh_pkg::*;

  localparam int unsigned WatchdogCycles = 4_000_000;
  localparam int unsigned Window = HOLD_WINDOW;
  localparam int unsigned CellWidth = $clog2(HOLD_CELLS + 1);
  localparam int unsigned LatencyBudget = 8;
  localparam int unsigned FrameBytes = 62;
  localparam int unsigned FrameBeats = 8;
  localparam int unsigned History = 16;
  // Cycles from next_i to the block's view of which request covers next
  localparam int unsigned NextLag = 3;
  localparam int unsigned TokenHistory = 400;
  // Cycles of free cells, figures and owed messages kept for the cell rule of requests
  localparam int unsigned CellHistory = 64;
  // Cycles from the free cells that the room is taken from to the request leaving the pipeline
  localparam int unsigned RoomLag = 30;

  // Flight phases
  localparam int unsigned FlightActive = 0;
  localparam int unsigned FlightResend = 1;
  localparam int unsigned FlightLost = 2;
  localparam int unsigned FlightDone = 3;

  // Block phases as the testbench expects them
  localparam int unsigned PhaseIdle = 0;
  localparam int unsigned PhaseJoined = 1;
  localparam int unsigned PhaseSession = 2;
  localparam int unsigned PhaseLeaving = 3;

  typedef struct {
    seq_t first;
    seq_t last;
  } span_t;

  typedef int unsigned server_list_t[$];

  // Gap table entry of the stand-in for gfh_seq
  typedef struct {
    seq_t            first;
    seq_t            last;
    bit              requested;
    longint unsigned ready_at;
  } entry_t;

  typedef struct {
    longint unsigned due;
    seq_t            seq;
    epoch_t          epoch;
  } arrival_t;

  typedef struct {
    bit    part;
    span_t span;
    bit    last;
  } answer_t;

  typedef struct {
    longint unsigned low;
    longint unsigned high;
    bit              optional;
    int unsigned     flight;
  } window_t;

  typedef struct {
    longint unsigned cycle;
    request_t        request;
    bit              retry;
    bit              optional;
  } sent_t;

  typedef struct {
    longint unsigned cycle;
    int unsigned     count;
  } spend_t;

  typedef struct {
    seq_t            seq;
    msg_len_t        len;
    longint unsigned done_cycle;
  } replay_msg_t;

  // One request the block should still be tracking
  class flight_c;
    int unsigned                   id;
    seq_t                          first;
    seq_t                          last;
    int unsigned                   server;
    int unsigned                   target;
    int unsigned                   attempt;
    bit              [SERVERS-1:0] used;
    int unsigned                   phase;
    bit                            retry;
    bit                            failover;
    longint unsigned               sent;
    longint unsigned               remaining;
    bit                            spared;
    longint unsigned               timeout_at;
    longint unsigned               seen_at;
    bit                            seen;
    longint unsigned               due;
    longint unsigned               empty_since;
    bit                            empty;
    bit                            parts_known;
    span_t                         parts       [$];
    span_t                         unsent      [$];
    int unsigned                   parts_sent;
    bit                            drained;
    longint unsigned               drained_at;
    span_t                         pending     [$];
    bit                            old;
    bit                            refused_in;
    seq_t                          refused_low;
    bit                            reached;
    longint unsigned               unpushed;
  endclass

  // Answer given to one query
  class snapshot_c;
    span_t           range;
    span_t           parts [$];
    longint unsigned at;
  endclass

  logic                                clk;
  logic                                rst_n;
  gfh_cfg_t                            cfg;
  gfh_cmd_t                            cmd;

  logic                                learning;
  session_t                            join_session;
  logic                                join_any_out;
  logic                                learn_valid;
  learn_t                              learn;
  logic                                adopt_valid;
  learn_t                              adopt;
  logic                                init_valid;
  seq_t                                init_next;
  seq_t                                init_head;
  logic                                leave;
  logic                                session_end;
  session_t                            session;
  epoch_t                              epoch;

  seq_t                                next;
  mode_e                               mode;
  logic          [      CellWidth-1:0] hold_free;
  logic                                refusing_tb;
  logic                                refusing;
  logic                                store_refused;
  logic                                connection_failed;
  logic                                connection_moved;
  logic          [$clog2(OUTSTANDING):0] connection_timeouts;
  logic                                output_stalled;

  logic                                offer_valid;
  logic                                offer_ready;
  seq_range_t                          offer;
  logic                                query_valid;
  logic                                query_ready;
  seq_range_t                          query;
  logic                                answer_valid;
  logic                                answer_ready;
  logic                                answer_part;
  seq_range_t                          answer;
  logic                                answer_end;
  logic                                fill_valid;
  seq_t                                fill_seq;
  seq_t                                refused_seq;

  logic                                req_valid;
  logic                                req_ready;
  request_t                            req;
  logic                                req_sent;
  logic                                lost_valid;
  logic                                lost_ready;
  seq_range_t                          lost;

  rcv_state_e                          state;
  logic          [               31:0] requests;
  logic          [               31:0] retries;
  rcv_events_t                         events;

  logic          [     LINE_WIDTH-1:0] tx_tdata;
  logic          [LINE_KEEP_WIDTH-1:0] tx_tkeep;
  logic                                tx_tvalid;
  logic                                tx_tlast;
  logic                                tx_tready;

  logic                                msg_valid;
  msg_beat_t                           msg;
  logic                                header_valid;
  dgram_header_t                       header;
  logic                                done_valid;
  frame_done_t                         done;
  logic                                replay_valid;
  logic                                replay_ready;
  msg_beat_t                           replay;
  logic                                replay_dropped;
  logic                                replay_refusing;
  logic          [                2:0] seen_valid;
  msg_len_t      [                2:0] seen_len;

  assign refusing = refusing_tb | replay_refusing;

  gfh_rcv u_rcv (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .cfg_i              (cfg),
      .cmd_i              (cmd),
      .learning_o         (learning),
      .join_session_o     (join_session),
      .join_any_o         (join_any_out),
      .learn_valid_i      (learn_valid),
      .learn_i            (learn),
      .adopt_valid_i      (adopt_valid),
      .adopt_i            (adopt),
      .init_valid_o       (init_valid),
      .init_next_o        (init_next),
      .init_head_o        (init_head),
      .leave_o            (leave),
      .session_end_i      (session_end),
      .session_o          (session),
      .epoch_o            (epoch),
      .next_i             (next),
      .mode_i             (mode),
      .hold_free_cells_i  (hold_free),
      .refusing_i         (refusing),
      .replay_refused_i   (store_refused),
      .refuse_seq_i       (refused_seq),
      .output_stalled_i   (output_stalled),
      .seen_valid_i       (seen_valid),
      .seen_len_i         (seen_len),
      .offer_valid_i      (offer_valid),
      .offer_ready_o      (offer_ready),
      .offer_i            (offer),
      .query_valid_o      (query_valid),
      .query_ready_i      (query_ready),
      .query_o            (query),
      .answer_valid_i     (answer_valid),
      .answer_ready_o     (answer_ready),
      .answer_part_i      (answer_part),
      .answer_i           (answer),
      .answer_end_i       (answer_end),
      .connection_failed_i(connection_failed),
      .connection_moved_i (connection_moved),
      .replay_fill_valid_i(fill_valid),
      .replay_fill_seq_i  (fill_seq),
      .req_valid_o        (req_valid),
      .req_ready_i        (req_ready),
      .req_o              (req),
      .lost_valid_o       (lost_valid),
      .lost_ready_i       (lost_ready),
      .lost_o             (lost),
      .state_o            (state),
      .usable_servers_o   (),
      .requests_o         (requests),
      .retries_o          (retries),
      .events_o           (events),
      .connection_timeouts_o(connection_timeouts)
  );

  gfh_rply_u u_rply (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .req_valid_i   (req_valid),
      .req_ready_o   (req_ready),
      .req_i         (req),
      .req_sent_o    (req_sent),
      .tx_tdata_o    (tx_tdata),
      .tx_tkeep_o    (tx_tkeep),
      .tx_tvalid_o   (tx_tvalid),
      .tx_tlast_o    (tx_tlast),
      .tx_tready_i   (tx_tready),
      .msg_valid_i   (msg_valid),
      .msg_i         (msg),
      .header_valid_i(header_valid),
      .header_i      (header),
      .done_valid_i  (done_valid),
      .done_i        (done),
      .session_i     (session),
      .epoch_i       (epoch),
      .replay_valid_o(replay_valid),
      .replay_ready_i(replay_ready),
      .replay_o      (replay),
      .dropped_o     (replay_dropped),
      .refusing_o    (replay_refusing)
  );

  // ---------------------------------------------------------------------------------------------
  // Results and random source

  longint unsigned cycle = 0;
  int unsigned     passed;
  int unsigned     failed;
  string           test_name;
  bit              reported  [string];
  longint unsigned rng_state;
  bit              trace;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int unsigned below(int unsigned bound);
    return (bound == 0) ? 0 : rnd() % bound;
  endfunction

  function automatic bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  function automatic void fail(string what);
    failed++;
    if (failed <= 400) $display("[%0d] gfh_rcv: FAIL (%s) %s", cycle, test_name, what);
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else fail(what);
  endfunction

  // Count every failure of a kind but print only its first in a test
  function automatic void check_quiet(bit ok, string key, string what);
    if (ok) begin
      passed++;
    end else if (reported.exists(key)) begin
      failed++;
    end else begin
      reported[key] = 1'b1;
      fail({what, " (further failures of this kind are counted, not printed)"});
    end
  endfunction

  // Report a condition checked every cycle once per test
  function automatic void fail_once(string key, string what);
    if (!reported.exists(key)) begin
      reported[key] = 1'b1;
      fail(what);
    end
  endfunction

  function automatic seq_t seq_min(seq_t a, seq_t b);
    return (a < b) ? a : b;
  endfunction

  function automatic seq_t seq_max(seq_t a, seq_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic string span_text(seq_t first, seq_t last);
    return $sformatf("[%0d, %0d]", first, last);
  endfunction

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("gfh_rcv: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "gfh_rcv: watchdog expired after %0d cycles in %s", cycle, test_name);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Gap table stand-in

  entry_t table_q[$];
  span_t  runs_q [$];

  function automatic void table_add(seq_t first, seq_t last, longint unsigned ready_at);
    entry_t item;
    int index;
    item.first = first;
    item.last = last;
    item.requested = 1'b0;
    item.ready_at = ready_at;
    index = 0;
    while (index < table_q.size() && table_q[index].first < first) index++;
    table_q.insert(index, item);
  endfunction

  // Delist every listed sequence of a range
  function automatic void table_cut(seq_t first, seq_t last);
    entry_t kept[$];
    foreach (table_q[i]) begin
      entry_t item;
      item = table_q[i];
      if (item.last < first || item.first > last) begin
        kept.push_back(item);
      end else begin
        if (item.first < first) begin
          entry_t left;
          left = item;
          left.last = first - 1;
          kept.push_back(left);
        end
        if (item.last > last) begin
          entry_t right;
          right = item;
          right.first = last + 1;
          kept.push_back(right);
        end
      end
    end
    table_q = kept;
  endfunction

  // Mark a range requested, splitting entries at its ends
  function automatic void table_mark(seq_t first, seq_t last);
    entry_t kept[$];
    foreach (table_q[i]) begin
      entry_t item;
      item = table_q[i];
      if (item.last < first || item.first > last) begin
        kept.push_back(item);
      end else begin
        entry_t middle;
        if (item.first < first) begin
          entry_t left;
          left = item;
          left.last = first - 1;
          kept.push_back(left);
        end
        middle = item;
        middle.first = seq_max(item.first, first);
        middle.last = seq_min(item.last, last);
        middle.requested = 1'b1;
        kept.push_back(middle);
        if (item.last > last) begin
          entry_t right;
          right = item;
          right.first = last + 1;
          kept.push_back(right);
        end
      end
    end
    table_q = kept;
  endfunction

  function automatic bit table_listed(seq_t seq);
    foreach (table_q[i]) begin
      if (seq >= table_q[i].first && seq <= table_q[i].last) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit table_any(seq_t first, seq_t last);
    foreach (table_q[i]) begin
      if (!(table_q[i].last < first || table_q[i].first > last)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Listed runs inside a range, adjacent entries joined
  function automatic void table_runs(seq_t first, seq_t last);
    runs_q.delete();
    foreach (table_q[i]) begin
      seq_t low;
      seq_t high;
      if (table_q[i].last < first || table_q[i].first > last) continue;
      low  = seq_max(first, table_q[i].first);
      high = seq_min(last, table_q[i].last);
      if (runs_q.size() != 0 && runs_q[$].last + 1 == low) runs_q[$].last = high;
      else runs_q.push_back(span_t'{low, high});
    end
  endfunction

  // Lowest requestable part that is not requested
  function automatic bit table_offer(output span_t span);
    for (int i = 0; i < table_q.size(); i++) begin
      if (!table_q[i].requested && table_q[i].ready_at <= cycle) begin
        span.first = table_q[i].first;
        span.last  = table_q[i].last;
        for (int j = i + 1; j < table_q.size(); j++) begin
          if (table_q[j].requested || table_q[j].ready_at > cycle ||
              table_q[j].first != span.last + 1) begin
            break;
          end
          span.last = table_q[j].last;
        end
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Environment state

  // Test knobs
  int unsigned                           tready_percent;
  int unsigned                           lost_ready_percent;
  int unsigned                           query_ready_percent;
  int unsigned                           answer_delay;
  int unsigned                           replay_ready_percent;
  int unsigned                           refusing_permille;
  int unsigned                           stall_permille;
  bit                                    refusing_force;
  bit                                    refusal_pulse;
  seq_t                                  refusal_seq;
  bit                                    refusal_latched;
  longint unsigned                       cells_short_at;
  longint unsigned                       level_next_at;
  int unsigned                           refusal_free;
  bit                                    stall_force;
  bit                                    hold_force;
  int unsigned                           hold_force_value;
  bit                                    mode_force;
  mode_e                                 mode_force_value;
  bit                                    offers_enabled;
  bit                                    count_exact;
  bit                                    tight_timing;
  int unsigned                           switch_delay;
  int unsigned                           next_steps;
  bit                                    quiet_requests;

  // Servers
  bit                                    server_silent        [SERVERS];
  int                                    server_budget        [SERVERS];
  int unsigned                           server_rtt           [SERVERS];
  int unsigned                           server_spread        [SERVERS];
  bit                                    server_shuffle       [SERVERS];
  int unsigned                           server_drop          [SERVERS];
  int unsigned                           drop_left            [  seq_t];
  int unsigned                           frames_to            [SERVERS];

  // Join and session
  int unsigned                           block_phase;
  longint unsigned                       join_cycle;
  longint unsigned                       init_cycle;
  longint unsigned                       leave_cycle;
  longint unsigned                       learn_cycle;
  bit                                    init_expected;
  bit                                    init_adopt;
  seq_t                                  join_first;
  session_t                              join_value;
  bit                                    join_any_value;
  bit              [        SERVERS-1:0] usable;
  epoch_t                                epoch_before;
  learn_t                                learned;
  learn_t                                adopted;
  bit                                    session_active;
  session_t                              current_session;
  epoch_t                                current_epoch;
  epoch_t                                epoch_at_leave;
  bit                                    left_since_init;
  int unsigned                           inits_seen;
  bit                                    leave_seen;
  bit                                    leave_grace;
  longint unsigned                       grace_until;

  // Sequence state of the merge stand-in
  seq_t                                  next_model;
  seq_t                                  head_model;
  bit                                    held                 [  seq_t];
  bit                                    mode_init;
  int unsigned                           settle;
  mode_e                                 mode_hist            [      $];
  seq_t                                  next_hist            [      $];
  int unsigned                           free_hist            [      $];
  int unsigned                           figure_hist          [      $];
  int unsigned                           owed_hist            [      $];
  int unsigned                           seen_length;
  int unsigned                           figure_last;
  int unsigned                           figure_top;
  int unsigned                           req_wait;

  // Offers, queries and fills
  span_t                                 owed_q               [      $];
  int unsigned                           offer_pause;
  longint unsigned                       offer_rise;
  int unsigned                           offers_taken;
  answer_t                               answer_q             [      $];
  int unsigned                           answer_wait;
  snapshot_c                             snapshots            [      $];
  int unsigned                           queries_seen;
  arrival_t                              arrival_q            [      $];
  int unsigned                           fills_reported;
  int unsigned                           replay_refused;

  // Requests and expectations
  flight_c                               flights              [      $];
  int unsigned                           flight_ids;
  sent_t                                 sent_q               [      $];
  sent_t                                 req_log              [      $];
  spend_t                                spend_q              [      $];
  longint unsigned                       pacing_start;
  bit                                    pacing_from_reset;
  int unsigned                           requests_seen;
  int unsigned                           retries_seen;
  int unsigned                           timeouts_expected;
  int unsigned                           connection_expected;
  int unsigned                           connection_counted;
  bit                                    failure_pulse;
  bit                                    move_pulse;
  int unsigned                           failovers_expected;
  int unsigned                           losses_seen;
  span_t                                 lost_log             [      $];
  window_t                               timeout_expect       [      $];
  window_t                               failover_expect      [      $];
  int unsigned                           server_now;
  int unsigned                           server_before;
  longint unsigned                       server_changed;
  int unsigned                           request_events;
  int unsigned                           retry_events;
  int unsigned                           timeout_events;
  int unsigned                           failover_events;
  int unsigned                           loss_events;
  int unsigned                           sent_pulses;

  // Request frames
  byte unsigned                          frame_q              [      $];
  int unsigned                           frame_beats;
  int unsigned                           frames_seen;
  bit                                    tx_stalled;
  logic            [     LINE_WIDTH-1:0] tx_held_data;
  logic            [LINE_KEEP_WIDTH-1:0] tx_held_keep;
  logic                                  tx_held_last;

  // Latency from an offer to the first request beat
  bit                                    latency_armed;
  bit                                    latency_offer;
  longint unsigned                       latency_start;
  string                                 latency_label;
  int unsigned                           latency_q            [      $];
  string                                 latency_where        [      $];

  // Replay port output
  replay_msg_t                           replay_expect        [      $];
  byte unsigned                          replay_bytes         [      $];
  msg_desc_t                             replay_desc;
  bit                                    replay_open;
  int unsigned                           replay_messages;
  int unsigned                           replay_drops;

  // Handshake stability
  bit                                    query_stalled;
  seq_range_t                            query_held;
  bit                                    req_stalled;
  request_t                              req_held;
  bit                                    lost_stalled;
  seq_range_t                            lost_held;

  // Reset every model variable at a block reset
  function automatic void model_reset();
    reported.delete();
    table_q.delete();
    held.delete();
    mode_hist.delete();
    next_hist.delete();
    free_hist.delete();
    figure_hist.delete();
    owed_hist.delete();
    seen_length = 0;
    figure_last = 1;
    figure_top = 1;
    req_wait = 0;
    cells_short_at = 0;
    level_next_at = 0;
    owed_q.delete();
    answer_q.delete();
    snapshots.delete();
    arrival_q.delete();
    flights.delete();
    sent_q.delete();
    req_log.delete();
    spend_q.delete();
    lost_log.delete();
    timeout_expect.delete();
    failover_expect.delete();
    frame_q.delete();
    replay_expect.delete();
    replay_bytes.delete();
    drop_left.delete();
    tready_percent = 100;
    lost_ready_percent = 100;
    query_ready_percent = 100;
    answer_delay = 0;
    replay_ready_percent = 100;
    refusing_permille = 0;
    stall_permille = 0;
    refusing_force = 1'b0;
    refusal_pulse = 1'b0;
    refusal_seq = '0;
    refusal_latched = 1'b0;
    refusal_free = 0;
    stall_force = 1'b0;
    hold_force = 1'b0;
    hold_force_value = 0;
    mode_force = 1'b0;
    mode_force_value = MODE_CUT_THROUGH;
    offers_enabled = 1'b1;
    count_exact = 1'b0;
    tight_timing = 1'b1;
    switch_delay = 6;
    next_steps = 2;
    quiet_requests = 1'b0;
    for (int n = 0; n < SERVERS; n++) begin
      server_silent[n] = 1'b0;
      server_budget[n] = -1;
      server_rtt[n] = 80;
      server_spread[n] = 2;
      server_shuffle[n] = 1'b0;
      server_drop[n] = 0;
      frames_to[n] = 0;
    end
    block_phase = PhaseIdle;
    join_cycle = 0;
    init_cycle = 0;
    leave_cycle = 0;
    learn_cycle = 0;
    init_expected = 1'b0;
    init_adopt = 1'b0;
    join_first = '0;
    join_value = '0;
    join_any_value = 1'b0;
    usable = '0;
    epoch_before = '0;
    learned = '0;
    adopted = '0;
    session_active = 1'b0;
    current_session = '0;
    current_epoch = '0;
    epoch_at_leave = '0;
    left_since_init = 1'b0;
    inits_seen = 0;
    leave_seen = 1'b0;
    leave_grace = 1'b0;
    grace_until = 0;
    next_model = '0;
    head_model = '0;
    mode_init = 1'b0;
    settle = 0;
    offer_pause = 0;
    offer_rise = 0;
    offers_taken = 0;
    answer_wait = 0;
    queries_seen = 0;
    fills_reported = 0;
    replay_refused = 0;
    flight_ids = 0;
    pacing_start = cycle;
    pacing_from_reset = 1'b1;
    requests_seen = 0;
    retries_seen = 0;
    timeouts_expected = 0;
    connection_expected = 0;
    connection_counted = 0;
    failure_pulse = 1'b0;
    move_pulse = 1'b0;
    failovers_expected = 0;
    losses_seen = 0;
    server_now = 0;
    server_before = 0;
    server_changed = 0;
    request_events = 0;
    retry_events = 0;
    timeout_events = 0;
    failover_events = 0;
    loss_events = 0;
    sent_pulses = 0;
    frame_beats = 0;
    frames_seen = 0;
    tx_stalled = 1'b0;
    latency_armed = 1'b0;
    latency_offer = 1'b0;
    replay_open = 1'b0;
    replay_messages = 0;
    replay_drops = 0;
    query_stalled = 1'b0;
    req_stalled = 1'b0;
    lost_stalled = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Pacing, servers and expectations

  function automatic int unsigned attempts_allowed();
    return (cfg.attempts == 0) ? 1 : int'(cfg.attempts);
  endfunction

  function automatic int unsigned outstanding_allowed();
    return (cfg.pace_outstanding > 4'd8) ? 8 : int'(cfg.pace_outstanding);
  endfunction

  function automatic longint unsigned backoff_of(int unsigned attempt);
    longint unsigned value;
    if (attempt == 0) return 0;
    if (attempt > 32) return 64'hFFFF_FFFF;
    value = longint'(cfg.backoff) << (attempt - 1);
    return (value > 64'hFFFF_FFFF) ? 64'hFFFF_FFFF : value;
  endfunction

  // Next usable server after a given one, wrapping, that the range has not used up
  function automatic int server_after(int unsigned from, bit [SERVERS-1:0] used_set);
    for (int step = 1; step <= SERVERS; step++) begin
      int unsigned candidate;
      candidate = (from + step) % SERVERS;
      if (usable[candidate] && !used_set[candidate]) return candidate;
    end
    return -1;
  endfunction

  function automatic int unsigned lowest_usable();
    for (int n = 0; n < SERVERS; n++) if (usable[n]) return n;
    return 0;
  endfunction

  function automatic flight_c flight_new(seq_t first, seq_t last, int unsigned server);
    flight_c item;
    item = new();
    flight_ids++;
    item.id = flight_ids;
    item.first = first;
    item.last = last;
    item.server = server;
    item.target = server;
    item.attempt = 0;
    item.used = '0;
    item.phase = FlightActive;
    item.retry = 1'b0;
    item.failover = 1'b0;
    item.sent = cycle;
    item.remaining = cfg.request_timeout;
    item.unpushed = cfg.request_timeout;
    item.refused_in = 1'b0;
    item.reached = 1'b0;
    item.spared = 1'b0;
    item.seen = 1'b0;
    item.empty = 1'b0;
    item.parts_known = 1'b0;
    item.parts_sent = 0;
    item.drained = 1'b0;
    flights.push_back(item);
    return item;
  endfunction

  function automatic window_t window_at(longint unsigned at, bit optional, int unsigned id);
    window_t item;
    item.low = tight_timing ? at - 3 : at - 8;
    item.high = tight_timing ? at + 12 : at + 40;
    item.optional = optional;
    item.flight = id;
    return item;
  endfunction

  // Deadline reached with parts still listed
  function automatic void flight_timeout(flight_c item, bit listed);
    if (!listed) begin
      if (cycle - item.empty_since < 64) timeout_expect.push_back(window_at(cycle, 1'b1, item.id));
      item.phase = FlightDone;
      return;
    end
    item.timeout_at = cycle;
    timeouts_expected++;
    timeout_expect.push_back(window_at(cycle, 1'b0, item.id));
    if (trace) begin
      $display("[%0d] trace: model timeout %s server %0d attempt %0d%s", cycle,
               span_text(item.first, item.last), item.server, item.attempt,
               item.spared ? " spared" : "");
    end

    // A deadline that ran on the block's own refusal is no attempt
    if (item.spared) begin
      item.phase = FlightResend;
      item.failover = 1'b0;
      item.target = item.server;
      item.due = cycle + backoff_of(item.attempt + 1);
      return;
    end
    item.attempt++;
    if (item.attempt < attempts_allowed()) begin
      item.phase = FlightResend;
      item.failover = 1'b0;
      item.target = item.server;
      item.due = cycle + backoff_of(item.attempt);
    end else begin
      int target;
      item.used[item.server] = 1'b1;
      target = server_after(item.server, item.used);
      if (target >= 0) begin
        item.phase = FlightResend;
        item.failover = 1'b1;
        item.target = target;
        item.due = cycle;
        failovers_expected++;
        failover_expect.push_back(window_at(cycle, 1'b0, item.id));

        // Failovers of ranges that time out together leave one at a time through the request port
        failover_expect[$].high = cycle + 200;
        server_before = server_now;
        server_now = target;
        server_changed = cycle;
      end else begin
        item.phase = FlightLost;
        table_runs(item.first, item.last);
        item.pending = runs_q;
      end
    end
  endfunction

  // A failed connection times out each request in flight on it at once, counted with the failure
  // The block times them out one a cycle and re-sends their parts one range after another, so
  // each range is due a little after the one before
  function automatic void flight_expire(flight_c item, bit listed, int unsigned order);
    int unsigned counted;
    connection_expected++;
    counted = timeouts_expected;
    flight_timeout(item, listed);
    if (timeout_expect.size() != 0 && timeout_expect[$].flight == item.id) begin
      void'(timeout_expect.pop_back());
    end
    timeouts_expected = counted;
    item.seen = 1'b1;
    item.seen_at = cycle + 16 * order;
  endfunction

  // Parts a timed-out range must be re-sent as: the latest answer covering it, else the table
  function automatic void derive_parts(flight_c item);
    snapshot_c best;
    best = null;
    foreach (snapshots[i]) begin
      if (snapshots[i].at + 4 >= item.timeout_at && snapshots[i].range.first <= item.first &&
          snapshots[i].range.last >= item.last) begin
        best = snapshots[i];
      end
    end
    item.parts.delete();
    item.unsent.delete();
    if (best != null) begin
      foreach (best.parts[i]) begin
        if (best.parts[i].last < item.first || best.parts[i].first > item.last) continue;
        item.parts.push_back(span_t
'{seq_max(best.parts[i].first, item.first), seq_min(best.parts[i].last, item.last)});
      end
    end else begin
      table_runs(item.first, item.last);
      item.parts = runs_q;
    end
    item.unsent = item.parts;
    item.parts_known = 1'b1;
  endfunction

  function automatic string parts_text(flight_c item);
    string text;
    text = "";
    foreach (item.unsent[i]) begin
      text = {text, span_text(item.unsent[i].first, item.unsent[i].last), " "};
    end
    return text;
  endfunction

  // Keep only what is still listed of the parts not yet re-sent, since a fill that comes first
  // takes a sequence out of the retry
  function automatic void prune_unsent(flight_c item);
    span_t kept[$];
    foreach (item.unsent[i]) begin
      table_runs(item.unsent[i].first, item.unsent[i].last);
      foreach (runs_q[j]) kept.push_back(runs_q[j]);
    end
    item.unsent = kept;
  endfunction

  function automatic bit unsent_has(flight_c item, seq_t seq);
    foreach (item.unsent[i]) begin
      if (seq >= item.unsent[i].first && seq <= item.unsent[i].last) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void unsent_cut(flight_c item, seq_t first, seq_t last);
    span_t kept[$];
    foreach (item.unsent[i]) begin
      if (item.unsent[i].last < first || item.unsent[i].first > last) begin
        kept.push_back(item.unsent[i]);
      end else begin
        if (item.unsent[i].first < first) kept.push_back(span_t'{item.unsent[i].first, first - 1});
        if (item.unsent[i].last > last) kept.push_back(span_t'{last + 1, item.unsent[i].last});
      end
    end
    item.unsent = kept;
  endfunction

  // Advance every request the block should be tracking by one cycle
  function automatic void flights_step();
    flight_c kept[$];
    // Requests in flight whose range holds this cycle's fill
    flight_c answered[$];
    bit      next_covered;
    bit      held_off;
    seq_t    seen_next;

    // A store refusal holds the deadlines above next until hold frees a cell, while a request
    // covers next. The block retires a request once nothing in its range is listed, and it sees
    // next a few cycles late.
    seen_next = (next_hist.size() >= NextLag) ? next_hist[next_hist.size()-NextLag] : next;
    next_covered = 1'b0;
    foreach (flights[i]) begin
      if (flights[i].phase == FlightActive && seen_next >= flights[i].first &&
          seen_next <= flights[i].last && table_any(flights[i].first, flights[i].last))
        next_covered = 1'b1;
    end
    held_off = refusing || ((store_refused || refusal_latched) && next_covered);
    foreach (flights[i]) begin
      if (next >= flights[i].first && next <= flights[i].last &&
          (flights[i].phase == FlightResend || (flights[i].phase == FlightActive && flights[i].retry)))
        level_next_at = cycle;
    end
    if (store_refused) begin
      refusal_latched = 1'b1;
      refusal_free = hold_free;
    end else if (hold_free > refusal_free) begin
      refusal_latched = 1'b0;
    end
    if (fill_valid) begin
      foreach (flights[i]) begin
        if (flights[i].phase == FlightActive && fill_seq >= flights[i].first &&
            fill_seq <= flights[i].last) begin
          answered.push_back(flights[i]);
        end
      end
    end
    foreach (flights[i]) begin
      flight_c item;
      item = flights[i];
      if (item.phase == FlightActive) begin
        bit listed;
        bit covers_next;
        bit pushed;
        listed = table_any(item.first, item.last);
        if (!listed && !item.empty) begin
          item.empty = 1'b1;
          item.empty_since = cycle;
        end
        if (listed) item.empty = 1'b0;
        covers_next = (next >= item.first) && (next <= item.last);
        // A server answers in order, so a fill also pushes the later requests to its server
        pushed = 1'b0;
        foreach (answered[j]) begin
          if (answered[j].server == item.server && answered[j].id < item.id) pushed = 1'b1;
        end

        // Every answer shares the replay port, so a fill in any earlier request also pushes the
        // request at next. The block sees next a few cycles late, so either view pushes it.
        if (covers_next || (seen_next >= item.first && seen_next <= item.last)) begin
          foreach (answered[j]) begin
            if (answered[j].id < item.id) pushed = 1'b1;
          end
        end
        if (fill_valid && fill_seq >= item.first && fill_seq <= item.last) begin
          item.remaining = cfg.request_timeout;
          item.spared = 1'b0;
        end else if (pushed) begin
          item.remaining = cfg.request_timeout;
          item.spared = 1'b0;
        end else if (!(output_stalled || (held_off && !covers_next))) begin
          if (item.remaining != 0) item.remaining--;
          if ((store_refused || refusal_latched) && !next_covered) item.spared = 1'b1;
        end

        // Once next reaches a sequence that a store refused from the request's answer, the request
        // ends when its deadline has run REQUEST_TIMEOUT since it was sent, pushed or not, and the
        // timeout is no attempt
        if (!output_stalled && item.unpushed != 0) item.unpushed--;
        if (store_refused && refused_seq >= item.first && refused_seq <= item.last &&
            (!item.refused_in || refused_seq < item.refused_low)) begin
          item.refused_in  = 1'b1;
          item.refused_low = refused_seq;
        end
        if (item.refused_in && seen_next >= item.refused_low && seen_next <= item.last) begin
          item.reached = 1'b1;
        end
        if (item.reached && item.remaining != 0 && item.unpushed == 0) begin
          item.spared = 1'b1;
          item.remaining = 0;
        end
        if (item.remaining == 0) begin
          if (item.reached) item.spared = 1'b1;
          flight_timeout(item, listed);
        end
      end else if (item.phase == FlightResend) begin
        longint unsigned limit;
        if (!item.parts_known && cycle > item.due + 40) derive_parts(item);
        // A range whose parts were all re-sent or filled stays a little longer, since a re-send
        // decided just before a fill may still be on its way
        if (item.parts_known) begin
          prune_unsent(item);
          if (item.unsent.size() != 0) begin
            item.drained = 1'b0;
          end else if (!item.drained) begin
            item.drained = 1'b1;
            item.drained_at = cycle;
          end else if (cycle > item.drained_at + 64) begin
            item.phase = FlightDone;
          end
        end
        limit = tight_timing ? item.due + 64 + 24 * item.parts.size() : item.due + 80_000;

        // Parts above next wait while hold has no room, and while a range at next is being
        // retried, since the entry whose next level holds next sends none of its work above it
        if (item.parts_known && item.unsent.size() != 0 && item.unsent[0].first > next) begin
          longint unsigned since;
          since = (cells_short_at > level_next_at) ? cells_short_at : level_next_at;
          if (since >= item.due) begin
            since += tight_timing ? 64 + 24 * item.parts.size() : 80_000;
            if (since > limit) limit = since;
          end
        end
        if (item.phase == FlightResend && item.parts_known && !item.drained && cycle > limit) begin
          fail($sformatf(
               "range %s timed out at %0d but parts %swere not all re-sent by %0d",
               span_text(
                   item.first, item.last
               ),
               item.timeout_at,
               parts_text(
                   item
               ),
               limit
               ));
          item.phase = FlightDone;
        end
      end else if (item.phase == FlightLost) begin
        longint unsigned limit;
        limit = tight_timing ? item.timeout_at + 64 : item.timeout_at + 40_000;
        if (cycle > limit) begin
          fail($sformatf(
               "range %s used up every server at %0d but was not declared lost",
               span_text(
                   item.first, item.last
               ),
               item.timeout_at
               ));
          item.phase = FlightDone;
        end
      end
      if (item.phase != FlightDone) kept.push_back(item);
    end
    flights = kept;
  endfunction

  function automatic void mark_seen(int unsigned id);
    foreach (flights[i]) begin
      if (flights[i].id == id && !flights[i].seen) begin
        flights[i].seen = 1'b1;
        flights[i].seen_at = cycle;
      end
    end
  endfunction

  // Match event pulses against the windows the expectations opened
  function automatic void watch_events();
    if (events.request) request_events++;
    if (events.retry) retry_events++;
    if (events.loss) loss_events++;
    if (events.timeout) begin
      int index;
      index = -1;
      timeout_events++;
      foreach (timeout_expect[i]) begin
        if (index < 0 && cycle >= timeout_expect[i].low && cycle <= timeout_expect[i].high)
          index = i;
      end
      if (index < 0) begin
        fail("timeout event with no request reaching its deadline");
      end else begin
        mark_seen(timeout_expect[index].flight);
        timeout_expect.delete(index);
      end
    end
    if (events.failover) begin
      int index;
      index = -1;
      failover_events++;
      foreach (failover_expect[i]) begin
        if (index < 0 && cycle >= failover_expect[i].low && cycle <= failover_expect[i].high) begin
          index = i;
        end
      end
      if (index < 0) fail("failover event with no range leaving its server");
      else failover_expect.delete(index);
    end
    // The block sees fills two cycles late, so its deadline can lag the model's by a cycle or
    // two, and a refusal or stall that starts in between holds it back further
    if (output_stalled || refusing || store_refused || refusal_latched) begin
      foreach (timeout_expect[i]) timeout_expect[i].high++;
      foreach (failover_expect[i]) failover_expect[i].high++;
    end
    for (int i = timeout_expect.size() - 1; i >= 0; i--) begin
      if (timeout_expect[i].high < cycle) begin
        if (!timeout_expect[i].optional) begin
          fail($sformatf(
               "no timeout event in [%0d, %0d]", timeout_expect[i].low, timeout_expect[i].high));
        end
        timeout_expect.delete(i);
      end
    end
    for (int i = failover_expect.size() - 1; i >= 0; i--) begin
      if (failover_expect[i].high < cycle) begin
        fail($sformatf(
             "no failover event in [%0d, %0d]", failover_expect[i].low, failover_expect[i].high));
        failover_expect.delete(i);
      end
    end
  endfunction

  // Sum of counts over any run of requests against the bucket: burst plus a rate per tick
  function automatic void check_bucket(int unsigned count);
    longint unsigned sum;
    spend_q.push_back(spend_t'{cycle, count});
    if (spend_q.size() > TokenHistory) begin
      spend_t oldest;
      oldest = spend_q.pop_front();
      pacing_start = oldest.cycle;
      pacing_from_reset = 1'b0;
    end
    sum = 0;
    for (int i = spend_q.size() - 1; i >= 0; i--) begin
      longint unsigned since;
      longint unsigned ticks;
      longint unsigned bound;
      sum += spend_q[i].count;
      since = (i == 0) ? pacing_start : spend_q[i-1].cycle;
      ticks = (cfg.tick_cycles == 0) ? 0 : (cycle - since) / cfg.tick_cycles + 1;
      bound = longint'(cfg.pace_rate) * ticks;
      if (!(i == 0 && pacing_from_reset)) bound += cfg.pace_burst;
      if (sum > bound) begin
        fail($sformatf(
             "requests since cycle %0d ask for %0d messages, the bucket allows %0d",
             since,
             sum,
             bound
             ));
        break;
      end
    end
  endfunction

  function automatic void pacing_restart();
    spend_q.delete();
    pacing_start = cycle;
    pacing_from_reset = 1'b0;
  endfunction

  function automatic void owed_add(seq_t first, seq_t last);
    int index;
    index = 0;
    while (index < owed_q.size() && owed_q[index].first < first) index++;
    owed_q.insert(index, span_t'{first, last});
    for (int i = owed_q.size() - 1; i > 0; i--) begin
      if (owed_q[i-1].last + 1 == owed_q[i].first) begin
        owed_q[i-1].last = owed_q[i].last;
        owed_q.delete(i);
      end
    end
  endfunction

  // Cells of a message of the given length
  function automatic int unsigned cells_of(int unsigned length);
    return (length == 0) ? 1 : (length + 63) / 64;
  endfunction

  // Messages still owed by the requests surely in flight, counted as what is listed in their
  // ranges. A request close to its deadline may already have ended in the block.
  function automatic int unsigned owed_listed();
    int unsigned total;
    total = 0;
    foreach (flights[i]) begin
      if (flights[i].phase != FlightActive || flights[i].remaining < 16) continue;
      table_runs(flights[i].first, flights[i].last);
      foreach (runs_q[j]) total += int'(runs_q[j].last - runs_q[j].first) + 1;
    end
    return total;
  endfunction

  // Most messages that the requests in flight can have reserved
  function automatic int unsigned owed_most();
    int unsigned total;
    total = 0;
    foreach (flights[i]) begin
      if (flights[i].phase == FlightActive ||
          (flights[i].phase == FlightResend && cycle < flights[i].timeout_at + 48)) begin
        total += int'(flights[i].last - flights[i].first) + 1;
      end
    end
    return total;
  endfunction

  // Record what the cell rule of requests reads this cycle. Hold is short of room once the free
  // cells of the last cycles, divided by the largest figure the block can hold, leave nothing
  // beyond what the requests in flight may have reserved.
  function automatic void cells_step();
    int unsigned free_least;
    free_hist.push_back(hold_free);
    if (free_hist.size() > CellHistory) void'(free_hist.pop_front());
    figure_hist.push_back(figure_last);
    if (figure_hist.size() > CellHistory) void'(figure_hist.pop_front());
    owed_hist.push_back(owed_listed());
    if (owed_hist.size() > CellHistory) void'(owed_hist.pop_front());
    free_least = hold_free;
    for (int i = free_hist.size() - 1; i >= 0 && i + RoomLag + 4 >= free_hist.size(); i--) begin
      if (free_hist[i] < free_least) free_least = free_hist[i];
    end
    if (free_least / figure_top <= owed_most()) cells_short_at = cycle;
  endfunction

  // Largest count the cell rule allows a request taken now: the room of the free cells of the
  // last RoomLag cycles and of the time the request waited for the replay port, beyond the
  // messages owed, plus the message at next
  function automatic int unsigned cells_allow(bit at_next, output int unsigned free_most,
                                              output int unsigned figure_least);
    int unsigned span;
    int unsigned room;
    int unsigned owed;
    span = RoomLag + req_wait + 2;
    free_most = hold_free;
    figure_least = figure_last;
    for (int i = free_hist.size() - 1; i >= 0 && i + span >= free_hist.size(); i--) begin
      if (free_hist[i] > free_most) free_most = free_hist[i];
      if (figure_hist[i] < figure_least) figure_least = figure_hist[i];
    end
    room = free_most / figure_least;
    owed = owed_hist.size() != 0 ? owed_hist[$] : 0;
    return ((room > owed) ? room - owed : 0) + (at_next ? 1 : 0);
  endfunction

  // A request for timed-out parts: each of its sequences lies in a part not yet re-sent. A part
  // may go out in pieces when tokens run short, and parts of timed-out ranges that touch may go
  // out together.
  function automatic bit match_retry(request_t request, seq_t last);
    flight_c owners[$];
    flight_c host;
    flight_c child;
    bit covered;
    covered = 1'b1;
    host = null;
    for (seq_t seq = request.first; seq <= last; seq++) begin
      flight_c owner;
      bit filled;
      owner  = null;
      filled = 1'b0;
      foreach (flights[i]) begin
        if (flights[i].phase == FlightResend && seq >= flights[i].first &&
            seq <= flights[i].last) begin
          if (!flights[i].parts_known) derive_parts(flights[i]);
          if (unsent_has(flights[i], seq)) owner = flights[i];
          if (!table_listed(seq)) filled = 1'b1;
          if (host == null) host = flights[i];
        end
      end
      if (owner == null) begin
        // A sequence filled since the block read its parts is tolerated
        if (!filled) covered = 1'b0;
      end else begin
        bit known;
        known = 1'b0;
        foreach (owners[j]) if (owners[j] == owner) known = 1'b1;
        if (!known) owners.push_back(owner);
      end
    end
    if (host == null) return 1'b0;
    if (owners.size() == 0) owners.push_back(host);
    if (!covered) begin
      fail($sformatf(
           "retry %s is not made of listed parts of timed-out ranges (parts %s)",
           span_text(
               request.first, last
           ),
           parts_text(
               owners[0]
           )
           ));
    end
    foreach (owners[j]) begin
      flight_c found;
      longint unsigned due;
      found = owners[j];
      unsent_cut(found, request.first, last);
      found.parts_sent++;
      due = found.seen ? found.seen_at : found.timeout_at;
      if (!found.failover) due += backoff_of(found.spared ? found.attempt + 1 : found.attempt);
      check(cycle + 3 >= due, $sformatf(
            "retry %s sent at %0d, before %0d (%s)",
            span_text(
                request.first, last
            ),
            cycle,
            due,
            found.failover ? "failover" : "backoff"
            ));
      // A retry above next waits while hold has no cell. The bound allows one cycle for the
      // registered pick of the oldest retry work.
      if (tight_timing && !(request.first != next && cells_short_at >= due &&
                            cycle <= cells_short_at + 25 + 16 * found.parts_sent)) begin
        check(cycle <= due + 25 + 16 * found.parts_sent, $sformatf(
              "retry %s sent at %0d, due at %0d (%s)",
              span_text(
                  request.first, last
              ),
              cycle,
              due,
              found.failover ? "failover" : "backoff"
              ));
      end
      check(int'(request.server) == found.target, $sformatf(
            "retry %s went to server %0d, expected server %0d",
            span_text(
                request.first, last
            ),
            request.server,
            found.target
            ));
      if (found.unsent.size() == 0) found.phase = FlightDone;
    end
    child = flight_new(request.first, last, request.server);
    child.retry = 1'b1;
    child.attempt = owners[0].failover ? 0 : owners[0].attempt;
    child.used = owners[0].used;
    return 1'b1;
  endfunction

  // A request taken from rcv by the replay port
  function automatic void take_request();
    request_t    request;
    seq_t        last;
    seq_t        oldest_next;
    int unsigned free_most;
    int unsigned figure_least;
    int unsigned allowed;
    bit          at_next;
    int unsigned surely;
    bit          fresh;
    sent_t       entry;
    request = req;
    last = request.first + seq_t'(request.count) - 1;
    entry = '{cycle, request, 1'b0, 1'b0};

    // Stale requests of a cancelled session
    if (block_phase != PhaseSession || request.epoch != current_epoch) begin
      if (leave_grace && cycle <= grace_until) begin
        entry.optional = 1'b1;
        sent_q.push_back(entry);
        return;
      end
      fail($sformatf(
           "request %s (epoch %0d) with no session of that epoch active",
           span_text(
               request.first, last
           ),
           request.epoch
           ));
      entry.optional = 1'b1;
      sent_q.push_back(entry);
      return;
    end

    // Fields and limits
    check(request.count != 0 && request.count <= cfg.pace_burst, $sformatf(
          "request count %0d outside 1 to PACE_BURST %0d", request.count, cfg.pace_burst));
    check(request.session == current_session, $sformatf(
          "request session %h, current %h", request.session, current_session));
    check(int'(request.server) < SERVERS && usable[request.server], $sformatf(
          "request to server %0d outside the usable set %b", request.server, usable));

    // Window from next
    oldest_next = next;
    foreach (next_hist[i]) if (next_hist[i] < oldest_next) oldest_next = next_hist[i];
    check(request.first >= oldest_next && last <= next + Window - 1, $sformatf(
          "request %s outside the window from next %0d", span_text(request.first, last), next));

    // Room of hold in messages of the figure beyond those owed, one more at next, and the reach
    // of hold from next
    at_next = (request.first == next);
    foreach (next_hist[i]) if (next_hist[i] == request.first) at_next = 1'b1;
    allowed = cells_allow(at_next, free_most, figure_least);
    check(request.count <= allowed, $sformatf(
          "request %s asks for %0d messages but hold had room for at most %0d (%0d free cells, %0d per message, %0d owed%s)",
          span_text(
              request.first, last
          ),
          request.count,
          allowed,
          free_most,
          figure_least,
          owed_hist.size() != 0 ? owed_hist[$] : 0,
          at_next ? ", at next" : ""
          ));
    check(last <= next + seq_t'(HOLD_CELLS / figure_least), $sformatf(
          "request %s ends beyond the reach of hold from next %0d (%0d cells per message)",
          span_text(
              request.first, last
          ),
          next,
          figure_least
          ));

    // Requests surely in flight
    surely = 0;
    foreach (flights[i]) begin
      if (flights[i].phase == FlightActive && table_any(flights[i].first, flights[i].last)) begin
        surely++;
      end
    end
    check(surely < outstanding_allowed(), $sformatf(
          "request %s sent with %0d requests surely in flight, PACE_OUTSTANDING allows %0d",
          span_text(
              request.first, last
          ),
          surely,
          outstanding_allowed()
          ));

    check_bucket(request.count);

    // Lowest part taken from an offer, else a retry
    fresh = (owed_q.size() != 0) && (request.first == owed_q[0].first) && (last <= owed_q[0].last);
    if (fresh) begin
      flight_c item;
      if (count_exact) begin
        seq_t   low_end;
        seq_t   high_end;
        longint low_count;
        longint high_count;
        low_end = seq_min(owed_q[0].last, oldest_next + Window - 1);
        high_end = seq_min(owed_q[0].last, next + Window - 1);
        low_count = (low_end >= request.first) ? longint'(low_end - request.first + 1) : 1;
        high_count = longint'(high_end - request.first + 1);
        if (low_count > cfg.pace_burst) low_count = cfg.pace_burst;
        if (high_count > cfg.pace_burst) high_count = cfg.pace_burst;
        check(request.count >= low_count && request.count <= high_count, $sformatf(
              "request at %0d asks for %0d, expected %0d to %0d (part %s, burst %0d, next %0d)",
              request.first,
              request.count,
              low_count,
              high_count,
              span_text(
                  owed_q[0].first, owed_q[0].last
              ),
              cfg.pace_burst,
              next
              ));
      end
      if (cycle > server_changed + 24) begin
        check(int'(request.server) == server_now, $sformatf(
              "new request %s went to server %0d, current server is %0d",
              span_text(
                  request.first, last
              ),
              request.server,
              server_now
              ));
      end else begin
        check(int'(request.server) == server_now || int'(request.server) == server_before,
              $sformatf(
              "new request %s went to server %0d during a change to %0d",
              span_text(
                  request.first, last
              ),
              request.server,
              server_now
              ));
      end
      if (last == owed_q[0].last) void'(owed_q.pop_front());
      else owed_q[0].first = last + 1;
      item = flight_new(request.first, last, request.server);
    end else if (match_retry(request, last)) begin
      entry.retry = 1'b1;
      retries_seen++;
    end else begin
      fail($sformatf(
           "request %s matches neither the lowest taken part %s nor a timed-out range",
           span_text(
               request.first, last
           ),
           (owed_q.size() != 0) ? span_text(
               owed_q[0].first, owed_q[0].last
           ) : "(none)"
           ));
    end
    requests_seen++;
    sent_q.push_back(entry);
    req_log.push_back(entry);
    if (trace) begin
      $display("[%0d] trace: request %s server %0d%s", cycle, span_text(request.first, last),
               request.server, entry.retry ? " retry" : "");
    end
  endfunction

  // A range declared lost
  function automatic void take_lost();
    flight_c found;
    seq_range_t range;
    range = lost;
    found = null;
    check(range.first <= range.last, $sformatf(
          "lost range %s is empty", span_text(range.first, range.last)));
    foreach (flights[i]) begin
      if (flights[i].phase == FlightLost && range.first >= flights[i].first &&
          range.last <= flights[i].last) begin
        found = flights[i];
      end
    end
    if (found == null) begin
      fail($sformatf(
           "range %s declared lost while it still had a server to try",
           span_text(
               range.first, range.last
           )
           ));
    end else begin
      span_t kept[$];
      foreach (found.pending[i]) begin
        if (found.pending[i].last < range.first || found.pending[i].first > range.last) begin
          kept.push_back(found.pending[i]);
        end else begin
          if (found.pending[i].first < range.first) begin
            kept.push_back(span_t'{found.pending[i].first, range.first - 1});
          end
          if (found.pending[i].last > range.last) begin
            kept.push_back(span_t'{range.last + 1, found.pending[i].last});
          end
        end
      end
      found.pending = kept;
      if (found.pending.size() == 0) found.phase = FlightDone;
      passed++;
    end
    if (trace) $display("[%0d] trace: lost %s", cycle, span_text(range.first, range.last));
    table_cut(range.first, range.last);
    losses_seen++;
    lost_log.push_back(span_t'{range.first, range.last});
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Replay servers

  function automatic void arrival_add(arrival_t item);
    int index;
    index = arrival_q.size();
    while (index > 0 && arrival_q[index-1].due > item.due) index--;
    arrival_q.insert(index, item);
  endfunction

  function automatic void serve(int unsigned server, seq_t first, int unsigned count,
                                epoch_t epoch_value);
    seq_t order[$];
    longint unsigned when;
    frames_to[server]++;
    if (server_silent[server]) return;
    for (int i = 0; i < count; i++) order.push_back(first + seq_t'(i));
    if (server_shuffle[server]) begin
      for (int i = order.size() - 1; i > 0; i--) begin
        int   j;
        seq_t swap;
        j = below(i + 1);
        swap = order[i];
        order[i] = order[j];
        order[j] = swap;
      end
    end
    when = cycle + server_rtt[server];
    foreach (order[i]) begin
      if (server_budget[server] == 0) break;
      if (server_budget[server] > 0) server_budget[server]--;
      when += 1 + below(server_spread[server]);
      if (drop_left.exists(order[i]) && drop_left[order[i]] != 0) begin
        drop_left[order[i]]--;
        continue;
      end
      if (server_drop[server] != 0 && chance(server_drop[server])) continue;
      arrival_add('{when, order[i], epoch_value});
    end
  endfunction

  // Replay messages the testbench injects directly, as if a server had answered
  function automatic void inject(seq_t first, seq_t last);
    for (seq_t seq = first; seq <= last; seq++) arrival_add('{0, seq, current_epoch});
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Request frame decoding

  function automatic longint unsigned frame_field(int unsigned offset, int unsigned bytes);
    longint unsigned value;
    value = 0;
    for (int i = 0; i < bytes; i++) value = (value << 8) | longint'(frame_q[offset+i]);
    return value;
  endfunction

  function automatic logic [15:0] fold(longint unsigned sum);
    while (sum > 64'hFFFF) sum = (sum & 64'hFFFF) + (sum >> 16);
    return sum[15:0];
  endfunction

  function automatic logic [15:0] ip_checksum_of();
    longint unsigned sum;
    sum = 0;
    for (int offset = 14; offset < 34; offset += 2) begin
      if (offset != 24) sum += frame_field(offset, 2);
    end
    return ~fold(sum);
  endfunction

  function automatic logic [15:0] udp_checksum_of();
    longint unsigned sum;
    logic [15:0] value;
    sum = frame_field(26, 2) + frame_field(28, 2) + frame_field(30, 2) + frame_field(32, 2);
    sum += 17 + 28;
    for (int offset = 34; offset < FrameBytes; offset += 2) begin
      if (offset != 40) sum += frame_field(offset, 2);
    end
    value = ~fold(sum);
    return (value == 16'h0000) ? 16'hFFFF : value;
  endfunction

  function automatic session_t frame_session();
    session_t value;
    value = '0;
    for (int i = 0; i < 10; i++) value = {value[SESSION_WIDTH-9:0], frame_q[42+i]};
    return value;
  endfunction

  function automatic bit frame_matches(request_t request);
    return frame_field(52, 8) == request.first && frame_field(60, 2) == request.count &&
        frame_session() == request.session;
  endfunction

  logic  [15:0] last_udp_field;
  string        frame_wrong;

  function automatic void expect_field(string name, int unsigned offset, int unsigned bytes,
                                       longint unsigned value);
    if (frame_field(offset, bytes) != value) begin
      frame_wrong = {
        frame_wrong, $sformatf(" %s (%0h, %0h expected)", name, frame_field(offset, bytes), value)
      };
    end
  endfunction

  function automatic void frame_done();
    sent_t       entry;
    int unsigned server;
    string       wrong;
    frames_seen++;
    if (frame_q.size() != FrameBytes) begin
      fail($sformatf("request frame of %0d bytes, 62 expected", frame_q.size()));
      return;
    end
    while (sent_q.size() != 0 && sent_q[0].optional && !frame_matches(
        sent_q[0].request
    )) begin
      void'(sent_q.pop_front());
    end
    if (sent_q.size() == 0) begin
      fail("request frame with no request taken before it");
      return;
    end
    entry = sent_q.pop_front();
    server = entry.request.server;

    // Every fixed and configured field
    frame_wrong = "";
    expect_field("destination MAC", 0, 6, cfg.server[server].mac);
    expect_field("source MAC", 6, 6, cfg.local_mac);
    expect_field("EtherType", 12, 2, 16'h0800);
    expect_field("version", 14, 1, 8'h45);
    expect_field("DSCP", 15, 1, 8'h00);
    expect_field("total length", 16, 2, 48);
    expect_field("identification", 18, 2, 16'h0000);
    expect_field("flags", 20, 2, 16'h4000);
    expect_field("TTL", 22, 1, 64);
    expect_field("protocol", 23, 1, 17);
    expect_field("source address", 26, 4, cfg.local_ip);
    expect_field("destination address", 30, 4, cfg.server[server].ip);
    expect_field("source port", 34, 2, cfg.local_port);
    expect_field("destination port", 36, 2, cfg.server[server].port);
    expect_field("UDP length", 38, 2, 28);
    check_quiet(frame_wrong == "", "frame_fields", $sformatf(
                "request frame to server %0d has a wrong%s", server, frame_wrong));
    check(frame_field(24, 2) == ip_checksum_of(), $sformatf(
          "IPv4 header checksum %h, expected %h", frame_field(24, 2), ip_checksum_of()));
    check(frame_field(40, 2) == udp_checksum_of(), $sformatf(
          "UDP checksum %h, expected %h", frame_field(40, 2), udp_checksum_of()));
    last_udp_field = 16'(frame_field(40, 2));
    check(frame_matches(entry.request), $sformatf(
          "request frame asks for %0d from %0d in session %h, the request was %0d from %0d in %h",
          frame_field(
              60, 2
          ),
          frame_field(
              52, 8
          ),
          frame_session(),
          entry.request.count,
          entry.request.first,
          entry.request.session
          ));
    serve(server, seq_t'(frame_field(52, 8)), int'(frame_field(60, 2)), entry.request.epoch);
  endfunction

  // Request frame beats on tx
  function automatic void watch_tx();
    if (tx_stalled) begin
      if (!tx_tvalid) begin
        fail_once("tx_valid", "tx_tvalid dropped before its beat was taken");
      end else if (tx_tdata != tx_held_data || tx_tkeep != tx_held_keep ||
                   tx_tlast != tx_held_last) begin
        fail_once("tx_stable", "tx beat changed while it waited for tx_tready");
      end
    end
    tx_stalled   = tx_tvalid && !tx_tready;
    tx_held_data = tx_tdata;
    tx_held_keep = tx_tkeep;
    tx_held_last = tx_tlast;
    if (tx_tvalid && tx_tready) begin
      logic [LINE_KEEP_WIDTH-1:0] keep_expected;
      if (frame_beats == 0 && latency_armed && latency_offer) begin
        int unsigned latency;
        latency = int'(cycle - latency_start);
        latency_q.push_back(latency);
        latency_where.push_back(latency_label);
        $display("[%0d] gfh_rcv: latency from offer to first request beat %0d cycles (%s)", cycle,
                 latency, latency_label);
        check(latency <= LatencyBudget, $sformatf(
              "offer to first request beat took %0d cycles, budget %0d", latency, LatencyBudget));
        latency_armed = 1'b0;
      end
      keep_expected = (frame_beats == FrameBeats - 1) ? 8'h3F : 8'hFF;
      if (tx_tkeep != keep_expected || tx_tlast != (frame_beats == FrameBeats - 1)) begin
        fail_once("tx_beat", $sformatf(
                  "request beat %0d has tkeep %h and tlast %0d", frame_beats, tx_tkeep, tx_tlast));
      end
      for (int lane = 0; lane < LINE_KEEP_WIDTH; lane++) begin
        if (tx_tkeep[lane]) frame_q.push_back(tx_tdata[8*lane+:8]);
      end
      frame_beats++;
      if (tx_tlast || frame_beats > FrameBeats) begin
        frame_done();
        frame_q.delete();
        frame_beats = 0;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Replay port output

  function automatic byte unsigned pattern(seq_t seq, int unsigned index);
    return 8'(seq * 37 + seq_t'(index) * 11 + 3);
  endfunction

  function automatic msg_len_t length_of(seq_t seq);
    msg_len_t lengths[8];
    lengths = '{11'd1, 11'd8, 11'd16, 11'd17, 11'd40, 11'd64, 11'd100, 11'd200};
    return lengths[seq%8];
  endfunction

  longint unsigned replay_first_cycle;

  function automatic void replay_finish();
    replay_msg_t expected;
    string       wrong;
    replay_messages++;
    if (replay_expect.size() == 0) begin
      fail($sformatf(
           "replay_o carried sequence %0d, which no released datagram holds", replay_desc.seq));
      return;
    end
    expected = replay_expect.pop_front();
    wrong = "";
    if (replay_desc.seq != expected.seq) wrong = {wrong, $sformatf(" seq %0d", replay_desc.seq)};
    if (replay_desc.len != expected.len) wrong = {wrong, $sformatf(" len %0d", replay_desc.len)};
    if (replay_desc.source != SRC_REPLAY) wrong = {wrong, " source"};
    if (!replay_desc.flags.replayed) wrong = {wrong, " replayed flag"};
    if (replay_bytes.size() != 16 * msg_beats(expected.len)) wrong = {wrong, " beat count"};
    for (int i = 0; i < expected.len && i < replay_bytes.size(); i++) begin
      if (replay_bytes[i] != pattern(expected.seq, i)) begin
        wrong = {wrong, $sformatf(" byte %0d", i)};
        break;
      end
    end
    check(wrong == "", $sformatf(
          "replay_o message for sequence %0d has a wrong%s", expected.seq, wrong));
    check(replay_first_cycle >= expected.done_cycle, $sformatf(
          "replay_o sent sequence %0d at %0d, before its datagram ended at %0d",
          expected.seq,
          replay_first_cycle,
          expected.done_cycle
          ));
  endfunction

  function automatic void watch_replay();
    if (replay_dropped) replay_drops++;
    if (trace && (msg_valid || header_valid || done_valid)) begin
      $display(
          "[%0d] trace: in msg %0d first %0d last %0d seq %0d len %0d header %0d seq %0d count %0d done %0d ok %0d frame %0d",
          cycle, msg_valid, msg.first, msg.last, msg.desc.seq, msg.desc.len, header_valid,
          header.seq, header.count, done_valid, done.ok, done.frame);
    end
    if (trace && replay_valid) begin
      $display(
          "[%0d] trace: replay_o ready %0d first %0d last %0d seq %0d len %0d source %0d flags %b dropped %0d refusing %0d",
          cycle, replay_ready, replay.first, replay.last, replay.desc.seq, replay.desc.len,
          replay.desc.source, replay.desc.flags, replay_dropped, replay_refusing);
    end
    if (replay_valid && replay_ready) begin
      if (replay.first) begin
        if (replay_open) fail("replay_o started a message before the previous one ended");
        replay_open = 1'b1;
        replay_desc = replay.desc;
        replay_bytes.delete();
        replay_first_cycle = cycle;
      end else if (!replay_open) begin
        fail_once("replay_orphan", "replay_o beat outside a message");
      end
      for (int lane = 0; lane < MSG_KEEP_WIDTH; lane++)
      replay_bytes.push_back(replay.data[8*lane+:8]);
      if (replay.last && replay_open) begin
        replay_open = 1'b0;
        replay_finish();
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Join, learn, adoption and leave as the block sees them

  bit          offer_drop;
  bit          skip_mode_sample;
  bit          adopt_pending;
  bit          leave_check;
  int unsigned refusing_left;
  int unsigned stall_left;
  int unsigned requests_total;
  int unsigned retries_total;
  int unsigned losses_total;

  // Drop everything of the session that ends
  function automatic void end_session(longint unsigned grace);
    session_active = 1'b0;
    refusal_latched = 1'b0;
    table_q.delete();
    owed_q.delete();
    flights.delete();
    timeout_expect.delete();
    failover_expect.delete();
    arrival_q.delete();
    held.delete();
    offer_drop = 1'b1;
    foreach (sent_q[i]) sent_q[i].optional = 1'b1;
    leave_grace = 1'b1;
    grace_until = cycle + grace;
  endfunction

  function automatic void take_init();
    seq_t     expect_next;
    seq_t     expect_head;
    session_t expect_session;
    inits_seen++;
    if (!init_expected) begin
      fail("init_valid_o pulsed with no learn or adoption before it");
      return;
    end
    if (init_adopt) begin
      expect_next = 1;
      expect_head = seq_max(adopted.seq, 1);
      expect_session = adopted.session;
    end else begin
      if (join_first == 0) begin
        expect_next = learned.seq;
        expect_head = learned.seq;
      end else if (join_first < learned.seq) begin
        expect_next = join_first;
        expect_head = learned.seq;
      end else begin
        expect_next = join_first;
        expect_head = join_first;
      end
      expect_session = join_any_value ? learned.session : join_value;
    end
    check(init_next == expect_next && init_head == expect_head, $sformatf(
          "init next %0d head %0d, expected next %0d head %0d",
          init_next,
          init_head,
          expect_next,
          expect_head
          ));
    check(epoch == epoch_t'(epoch_before + 1), $sformatf(
          "epoch %0d at init, expected %0d", epoch, epoch_t'(epoch_before + 1)));
    if (left_since_init) begin
      check(epoch == epoch_t'(epoch_at_leave + 1), $sformatf(
            "epoch %0d at the init after a leave from epoch %0d", epoch, epoch_at_leave));
    end
    left_since_init = 1'b0;
    check(session == expect_session, $sformatf(
          "session %h at init, expected %h", session, expect_session));
    check(cycle - learn_cycle <= 16, $sformatf(
          "init %0d cycles after the learn or adoption", cycle - learn_cycle));
    end_session(init_adopt ? 4 : 0);
    session_active = 1'b1;
    block_phase = PhaseSession;
    init_cycle = cycle;
    init_expected = 1'b0;
    adopt_pending = 1'b0;
    current_session = expect_session;
    current_epoch = epoch_t'(epoch_before + 1);
    next_model = expect_next;
    head_model = expect_head;
    if (expect_next != expect_head) table_add(expect_next, expect_head - 1, 0);
    mode_init = 1'b1;
    mode_hist.delete();
    skip_mode_sample = 1'b1;
    offer_pause = 1;
  endfunction

  function automatic void watch_commands();
    if (cmd.join_session) begin
      block_phase = PhaseJoined;
      join_cycle = cycle;
      join_first = cmd.first;
      join_value = cmd.session;
      join_any_value = cmd.session_any;
      for (int n = 0; n < SERVERS; n++) usable[n] = cmd.servers[n] && cfg.server[n].enable;
      server_now = lowest_usable();
      server_before = server_now;
      server_changed = cycle;
      epoch_before = epoch;
      init_expected = 1'b0;
      init_adopt = 1'b0;
      requests_seen = 0;
      retries_seen = 0;
      session_active = 1'b0;
    end
    if (session_end && block_phase == PhaseSession) begin
      block_phase = PhaseLeaving;
      leave_cycle = cycle;
      end_session(4);
    end
    if (cmd.leave_session) begin
      epoch_at_leave = epoch;
      left_since_init = 1'b1;
      block_phase = PhaseLeaving;
      leave_cycle = cycle;
      leave_seen = 1'b0;
      leave_check = 1'b1;
      end_session(4);
    end
    if (learn_valid) begin
      learned = learn;
      learn_cycle = cycle;
      init_expected = 1'b1;
      init_adopt = 1'b0;
    end
    if (adopt_valid) begin
      adopted = adopt;
      learn_cycle = cycle;
      init_expected = 1'b1;
      init_adopt = 1'b1;
      adopt_pending = 1'b1;
      epoch_before = epoch;
    end
    if (init_valid) take_init();
    if (leave) leave_seen = 1'b1;
  endfunction

  rcv_state_e state_seen;
  logic [31:0] retries_traced;

  function automatic void watch_state();
    bit any_cut;
    bit all_cut;
    bit none_cut;
    // The block registers the mode and waits for its retire checks, so it may read LIVE a few
    // cycles after the merge cuts through
    any_cut = 1'b0;
    all_cut = mode_hist.size() >= 6;
    foreach (mode_hist[i]) begin
      if (mode_hist[i] == MODE_CUT_THROUGH) begin
        if (i + 4 >= mode_hist.size()) any_cut = 1'b1;
      end else begin
        all_cut = 1'b0;
      end
    end
    none_cut = (mode_hist.size() >= 4) && !any_cut;
    if (trace && state != state_seen)
      $display("[%0d] trace: state %0d mode %0d", cycle, state, mode);
    if (trace && retries != retries_traced) begin
      $display("[%0d] trace: RETRIES %0d REQUESTS %0d, testbench %0d of %0d", cycle, retries,
               requests, retries_seen, requests_seen);
    end
    retries_traced = retries;
    state_seen = state;
    case (block_phase)
      PhaseIdle: begin
        if (state != RCV_IDLE)
          fail_once("idle_state", $sformatf("STATE reads %0d while idle", state));
      end
      PhaseJoined: begin
        if (cycle > join_cycle + 3) begin
          if (state != RCV_WAIT_LIVE) begin
            fail_once("wait_state", $sformatf(
                      "STATE reads %0d after JOIN, WAIT_LIVE expected", state));
          end
          if (!learning && !init_expected) begin
            fail_once("learning", "learning_o low while waiting for the first datagram");
          end
          if (join_any_out != join_any_value || (!join_any_value && join_session != join_value)) begin
            fail_once("join_out", "join_any_o or join_session_o differ from the JOIN");
          end
          if (requests != 0 || retries != 0) begin
            fail_once("counters_zero", "REQUESTS or RETRIES not zero after JOIN");
          end
        end
      end
      PhaseSession: begin
        if (!adopt_pending) begin
          if (state == RCV_LIVE && !any_cut) begin
            fail_once("live_early", $sformatf(
                      "STATE reads LIVE at %0d, but mode_i has not shown CUT_THROUGH since the init at %0d",
                      cycle,
                      init_cycle
                      ));
          end
          if (cycle > init_cycle + 3) begin
            if (state == RCV_IDLE || state == RCV_WAIT_LIVE) begin
              fail_once("session_state", $sformatf("STATE reads %0d after the init", state));
            end
            if (all_cut && state != RCV_LIVE) begin
              fail_once("not_live", "STATE not LIVE while the merge cuts through");
            end
            if (none_cut && state != RCV_CATCHUP) begin
              fail_once(
                  "not_catchup", $sformatf(
                  "STATE reads %0d while the merge is not cutting through, CATCHUP expected", state
                  ));
            end
            if (learning) fail_once("learning_after", "learning_o high after the init");
          end
        end
        if (retries > retries_seen + 1) begin
          fail_once("retries_ahead", $sformatf(
                    "RETRIES reads %0d while %0d requests were sent after a timeout or failover",
                    retries,
                    retries_seen
                    ));
        end
        if (requests > requests_seen + 1 || requests + 2 < requests_seen) begin
          fail_once("requests_count", $sformatf(
                    "REQUESTS reads %0d after %0d requests", requests, requests_seen));
        end
      end
      PhaseLeaving: begin
        if (state == RCV_IDLE) block_phase = PhaseIdle;
        else if (cycle > leave_cycle + 2000) begin
          fail_once("leave_idle", "STATE did not return to IDLE within 2000 cycles of LEAVE");
        end
      end
      default: ;
    endcase
    if (leave_check && cycle >= leave_cycle + 8) begin
      check(leave_seen, "leave_o not raised within 8 cycles of LEAVE");
      leave_check = 1'b0;
    end
  endfunction

  function automatic void take_query();
    snapshot_c snapshot;
    queries_seen++;
    if (query.first > query.last) fail_once("query_range", "query_o with first above last");
    table_runs(query.first, query.last);
    snapshot = new();
    snapshot.range = '{query.first, query.last};
    snapshot.parts = runs_q;
    snapshot.at = cycle;
    snapshots.push_back(snapshot);
    if (snapshots.size() > 64) void'(snapshots.pop_front());
    if (runs_q.size() == 0) begin
      answer_q.push_back(answer_t'{1'b0, span_t'{query.first, query.last}, 1'b1});
    end else begin
      foreach (runs_q[i]) answer_q.push_back(answer_t'{1'b1, runs_q[i], i == runs_q.size() - 1});
    end
    answer_wait = below(answer_delay + 1);
    if (trace) begin
      string text;
      text = "";
      foreach (runs_q[i]) text = {text, " ", span_text(runs_q[i].first, runs_q[i].last)};
      $display("[%0d] trace: query %s answered%s", cycle, span_text(query.first, query.last),
               (runs_q.size() == 0) ? " with nothing" : text);
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Environment: gfh_seq, gfh_merge and the servers around the two units

  always @(posedge clk) begin : environment
    logic       offer_valid_d;
    seq_range_t offer_d;
    logic       answer_valid_d;
    logic       answer_part_d;
    seq_range_t answer_d;
    logic       answer_end_d;
    logic       fill_valid_d;
    seq_t       fill_seq_d;
    mode_e      mode_d;
    span_t      span;
    arrival_t   item;
    if (!rst_n) begin
      if (cycle > 2 && (init_valid || req_valid || lost_valid || tx_tvalid || replay_valid ||
                        learning || query_valid || leave)) begin
        fail_once("reset_outputs", "a valid output is high in reset");
      end
      offer_valid <= 1'b0;
      offer <= '0;
      query_ready <= 1'b0;
      answer_valid <= 1'b0;
      answer_part <= 1'b0;
      answer <= '0;
      answer_end <= 1'b0;
      fill_valid <= 1'b0;
      fill_seq <= '0;
      lost_ready <= 1'b0;
      next <= '0;
      mode <= MODE_CUT_THROUGH;
      hold_free <= CellWidth'(HOLD_CELLS);
      refusing_tb <= 1'b0;
      store_refused <= 1'b0;
      refused_seq <= '0;
      connection_failed <= 1'b0;
      connection_moved <= 1'b0;
      output_stalled <= 1'b0;
      tx_tready <= 1'b0;
      replay_ready <= 1'b0;
      seen_valid <= '0;
      seen_len <= '0;
    end else begin
      // Commands and state
      watch_commands();
      watch_state();

      // Outputs that wait for ready keep their payload
      if (query_stalled && (!query_valid || query != query_held)) begin
        fail_once("query_stable", "query_o changed or dropped before query_ready");
      end
      if (req_stalled && !(leave_grace && cycle <= grace_until) &&
          (!req_valid || req != req_held)) begin
        fail_once("req_stable", "req_o changed or dropped before req_ready");
      end
      if (lost_stalled && (!lost_valid || lost != lost_held)) begin
        fail_once("lost_stable", "lost_o changed or dropped before lost_ready");
      end
      query_stalled = query_valid && !query_ready;
      query_held = query;
      req_stalled = req_valid && !req_ready;
      req_held = req;
      lost_stalled = lost_valid && !lost_ready;
      lost_held = lost;

      // Offer taken: the whole range becomes requested
      offer_valid_d = offer_valid;
      offer_d = offer;
      if (offer_drop) begin
        offer_valid_d = 1'b0;
      end else if (offer_valid && offer_ready) begin
        if (session_active) begin
          table_mark(offer.first, offer.last);
          owed_add(offer.first, offer.last);
          offers_taken++;
          if (trace)
            $display("[%0d] trace: offer %s taken", cycle, span_text(offer.first, offer.last));
        end
        offer_valid_d = 1'b0;
        offer_pause   = 1 + below(2);
      end
      offer_drop = 1'b0;

      // Queries and answers
      if (query_valid && query_ready) take_query();
      answer_valid_d = answer_valid;
      answer_part_d = answer_part;
      answer_d = answer;
      answer_end_d = answer_end;
      if (answer_valid && answer_ready) begin
        void'(answer_q.pop_front());
        answer_valid_d = 1'b0;
      end

      // Requests, losses, events and frames
      if (req_valid && req_ready) take_request();
      if (lost_valid && lost_ready) take_lost();
      if (trace && (events != '0 || answer_valid && answer_ready)) begin
        $display("[%0d] trace: events %b answer_taken %0d part %0d %s end %0d state %0d next %0d",
                 cycle, events, answer_valid && answer_ready, answer_part, span_text(
                 answer.first, answer.last), answer_end, state, next);
      end
      if (trace && cycle % 100 == 0) begin
        $display("[%0d] trace: refusing %0d/%0d stalled %0d free %0d mode %0d next %0d state %0d",
                 cycle, refusing_tb, replay_refusing, output_stalled, hold_free, mode, next, state);
      end
      watch_events();
      connection_counted += connection_timeouts;
      if (connection_failed) begin
        int unsigned order;
        order = 0;
        foreach (flights[i]) begin
          if (flights[i].phase == FlightActive && !flights[i].old) begin
            flight_expire(flights[i], table_any(flights[i].first, flights[i].last), order);
            order++;
          end
        end
      end
      if (connection_moved) begin
        foreach (flights[i]) if (flights[i].phase == FlightActive) flights[i].old = 1'b1;
      end
      if (req_sent) sent_pulses++;
      watch_tx();
      watch_replay();
      flights_step();

      // Replay arrivals fill the table, one a cycle
      fill_valid_d = 1'b0;
      fill_seq_d   = fill_seq;
      if (arrival_q.size() != 0 && arrival_q[0].due <= cycle) begin
        item = arrival_q.pop_front();
        if (session_active && item.epoch == current_epoch && table_listed(
                item.seq
            ) && item.seq >= next_model && item.seq < next_model + Window &&
                item.seq < head_model) begin
          if (refusing_tb && item.seq != next_model) begin
            replay_refused++;
          end else begin
            table_cut(item.seq, item.seq);
            if (item.seq != next_model) held[item.seq] = 1'b1;
            fill_valid_d = 1'b1;
            fill_seq_d   = item.seq;
            fills_reported++;
          end
        end
      end

      // Next steps over what is no longer listed
      if (session_active && !output_stalled) begin
        for (int step = 0; step < next_steps; step++) begin
          if (next_model < head_model && !table_listed(next_model)) begin
            held.delete(next_model);
            next_model++;
          end
        end
      end

      // Merge mode
      mode_d = mode;
      if (mode_force) begin
        mode_d = mode_force_value;
      end else if (mode_init) begin
        mode_d = (next_model != head_model) ? MODE_SPILLING : MODE_HOLDING;
        mode_init = 1'b0;
        settle = 0;
      end else if (session_active) begin
        if (mode == MODE_CUT_THROUGH) begin
          if (table_q.size() != 0 || next_model != head_model) mode_d = MODE_HOLDING;
        end else if (next_model == head_model && table_q.size() == 0 && held.size() == 0) begin
          settle++;
          if (settle >= switch_delay) mode_d = MODE_CUT_THROUGH;
        end else begin
          settle = 0;
        end
      end

      // Offer the lowest requestable part
      if (!offer_valid_d) begin
        if (offer_pause != 0) begin
          offer_pause--;
        end else if (session_active && offers_enabled && table_offer(span)) begin
          offer_valid_d = 1'b1;
          offer_d = '{span.first, span.last};
          if (latency_armed && !latency_offer) begin
            latency_offer = 1'b1;
            latency_start = cycle + 1;
          end
        end
      end

      // Next answer beat
      if (!answer_valid_d && answer_q.size() != 0) begin
        if (answer_wait != 0) begin
          answer_wait--;
        end else begin
          answer_valid_d = 1'b1;
          answer_part_d = answer_q[0].part;
          answer_d = '{answer_q[0].span.first, answer_q[0].span.last};
          answer_end_d = answer_q[0].last;
        end
      end

      // Refusal and stall bursts
      if (refusing_left != 0) refusing_left--;
      else if (refusing_permille != 0 && below(1000) < refusing_permille)
        refusing_left = 1 + below(60);
      if (stall_left != 0) stall_left--;
      else if (stall_permille != 0 && below(1000) < stall_permille) stall_left = 1 + below(60);

      // History of what the block saw
      if (block_phase == PhaseSession && !skip_mode_sample) mode_hist.push_back(mode);
      skip_mode_sample = 1'b0;
      if (mode_hist.size() > 6) void'(mode_hist.pop_front());
      next_hist.push_back(next);
      if (next_hist.size() > History) void'(next_hist.pop_front());
      cells_step();
      if (req_valid && !req_ready) req_wait++;
      else req_wait = 0;
      if (leave_grace && cycle > grace_until) leave_grace = 1'b0;

      offer_valid <= offer_valid_d;
      offer <= offer_d;
      query_ready <= (answer_q.size() == 0) && !answer_valid_d && chance(query_ready_percent);
      answer_valid <= answer_valid_d;
      answer_part <= answer_part_d;
      answer <= answer_d;
      answer_end <= answer_end_d;
      fill_valid <= fill_valid_d;
      fill_seq <= fill_seq_d;
      lost_ready <= chance(lost_ready_percent);
      next <= next_model;
      mode <= mode_d;
      hold_free <= hold_force ? CellWidth'(hold_force_value) : CellWidth'(HOLD_CELLS - held.size());
      refusing_tb <= refusing_force || refusing_left != 0;
      store_refused <= refusal_pulse;
      refused_seq <= refusal_seq;
      refusal_pulse = 1'b0;
      connection_failed <= failure_pulse;
      failure_pulse = 1'b0;
      connection_moved <= move_pulse;
      move_pulse = 1'b0;
      output_stalled <= stall_force || stall_left != 0;
      tx_tready <= chance(tready_percent);
      replay_ready <= chance(replay_ready_percent);

      // Message starts on the decoders, one every 16 cycles on each in turn
      seen_valid <= '0;
      if (seen_length != 0 && cycle % 16 == 0) begin
        seen_valid <= 3'(1) << ((cycle / 16) % 3);
        seen_len <= msg_len_t'(seen_length);
        figure_last = cells_of(seen_length);
        if (figure_last > figure_top) figure_top = figure_last;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stimulus

  gfh_cfg_t setup;

  function automatic void setup_default();
    setup = '0;
    setup.local_mac = 48'h02_1A_2B_3C_4D_5E;
    setup.local_ip = 32'h0A00_0001;
    setup.local_port = 16'd30001;
    for (int n = 0; n < SERVERS; n++) begin
      setup.server[n].enable = 1'b1;
      setup.server[n].mac = 48'h02_00_5E_10_00_00 + 48'(n * 257 + 17);
      setup.server[n].ip = 32'hC0A8_0A00 + 32'(n * 3 + 21);
      setup.server[n].port = 16'd40000 + 16'(n * 111);
    end
    setup.tick_cycles = 1;
    setup.pace_rate = 512;
    setup.pace_burst = 512;
    setup.pace_outstanding = 8;
    setup.gap_wait = 1200;
    setup.skew_window = 1200;
    setup.line_down_timeout = 600000;
    setup.request_timeout = 200000;
    setup.backoff = 1000;
    setup.attempts = 3;
    setup.data_ring_base = 40'h1_0000_0000;
    setup.data_ring_size = 40'h100_0000;
    setup.index_ring_base = 40'h2_0000_0000;
    setup.index_ring_size = 40'h10_0000;
    setup.spill_low_water = 256;
  endfunction

  task automatic apply_setup();
    @(posedge clk);
    cfg <= setup;
    @(posedge clk);
  endtask

  // Reset the block and the environment, then release reset with the setup applied
  task automatic begin_test(string name);
    test_name = name;
    $display("[%0d] gfh_rcv: test %s", cycle, name);
    @(negedge clk);
    rst_n = 1'b0;
    cmd = '0;
    session_end = 1'b0;
    learn_valid = 1'b0;
    adopt_valid = 1'b0;
    msg_valid = 1'b0;
    header_valid = 1'b0;
    done_valid = 1'b0;
    cfg = setup;
    repeat (2) @(negedge clk);
    model_reset();
    offer_drop = 1'b0;
    skip_mode_sample = 1'b0;
    adopt_pending = 1'b0;
    leave_check = 1'b0;
    refusing_left = 0;
    stall_left = 0;
    requests_total = 0;
    retries_total = 0;
    losses_total = 0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    pacing_start = cycle;
    repeat (4) @(posedge clk);
    check(
        state == RCV_IDLE && !learning && !req_valid && !lost_valid && !init_valid &&
          !tx_tvalid && requests == 0 && retries == 0,
        "outputs and counters after reset");
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic send_join(session_t value, bit any, seq_t first, bit [SERVERS-1:0] servers);
    gfh_cmd_t command;
    command = '0;
    command.join_session = 1'b1;
    command.session_any = any;
    command.session = value;
    command.first = first;
    command.servers = servers;
    @(posedge clk);
    cmd <= command;
    @(posedge clk);
    cmd <= '0;
  endtask

  task automatic send_leave();
    gfh_cmd_t command;
    command = '0;
    command.leave_session = 1'b1;
    @(posedge clk);
    cmd <= command;
    @(posedge clk);
    cmd <= '0;
  endtask

  // The first datagram that passed every check, reported while learning_o is high
  task automatic send_learn(session_t value, seq_t seq, int unsigned delay);
    int unsigned waited;
    waited = 0;
    while (!learning && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    check(learning, "learning_o never rose after JOIN");
    repeat (delay) @(posedge clk);
    @(posedge clk);
    learn_valid <= 1'b1;
    learn <= '{value, seq, '0, SRC_LINE_A};
    @(posedge clk);
    learn_valid <= 1'b0;
  endtask

  task automatic send_session_end();
    @(posedge clk);
    session_end <= 1'b1;
    @(posedge clk);
    session_end <= 1'b0;
  endtask

  task automatic send_adopt(session_t value, seq_t seq);
    @(posedge clk);
    adopt_valid <= 1'b1;
    adopt <= '{value, seq, '0, SRC_LINE_A};
    @(posedge clk);
    adopt_valid <= 1'b0;
  endtask

  task automatic wait_init(int unsigned count_before, int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (inits_seen == count_before && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(inits_seen > count_before, $sformatf("no init_valid_o within %0d cycles", limit));
  endtask

  task automatic wait_state(rcv_state_e value, int unsigned limit, string what);
    int unsigned waited;
    int unsigned held_for;
    waited   = 0;
    held_for = 0;
    while (held_for < 3 && waited < limit) begin
      @(posedge clk);
      waited++;
      held_for = (state == value) ? held_for + 1 : 0;
    end
    check(held_for >= 3, $sformatf(
          "%s: STATE reads %0d after %0d cycles, %0d expected", what, state, limit, value));
  endtask

  task automatic wait_requests(int unsigned count, int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (req_log.size() < count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(req_log.size() >= count, $sformatf(
          "%0d requests after %0d cycles, %0d expected", req_log.size(), limit, count));
  endtask

  task automatic wait_losses(int unsigned count, int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (losses_seen < count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(losses_seen >= count, $sformatf(
          "%0d ranges declared lost after %0d cycles, %0d expected", losses_seen, limit, count));
  endtask

  // Recovery finished: nothing listed or tracked and the block cutting through
  task automatic wait_settled(int unsigned limit, string what);
    int unsigned waited;
    waited = 0;
    while ((table_q.size() != 0 || flights_open() != 0 || state != RCV_LIVE) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(table_q.size() == 0 && flights_open() == 0 && state == RCV_LIVE, $sformatf(
          "%s: not settled after %0d cycles (%0d entries listed, %0d requests open, STATE %0d, last request at %0d, lowest part taken and not requested %s, offer %0d/%0d query %0d/%0d answer %0d/%0d request %0d/%0d)",
          what,
          limit,
          table_q.size(),
          flights_open(),
          state,
          (req_log.size() != 0) ? req_log[$].cycle : 0,
          (owed_q.size() != 0) ? span_text(
              owed_q[0].first, owed_q[0].last
          ) : "none",
          offer_valid,
          offer_ready,
          query_valid,
          query_ready,
          answer_valid,
          answer_ready,
          req_valid,
          req_ready
          ));
  endtask

  // Requests still owed an answer, a retry or a loss
  function automatic int unsigned flights_open();
    int unsigned count;
    count = 0;
    foreach (flights[i]) begin
      if (flights[i].phase != FlightActive || table_any(flights[i].first, flights[i].last)) count++;
    end
    return count;
  endfunction

  // A loss on both lines while live: the gap is listed and the head moves past it
  function automatic void live_gap(int unsigned length, int unsigned beyond);
    seq_t first;
    first = head_model;
    head_model = head_model + length + beyond;
    table_add(first, first + length - 1, cycle);
  endfunction

  // A gap above the head, with the head moved past it
  function automatic void add_gap(seq_t first, seq_t last, seq_t head_value);
    head_model = head_value;
    table_add(first, last, cycle);
  endfunction

  function automatic void arm_latency(string label);
    latency_armed = 1'b1;
    latency_offer = 1'b0;
    latency_label = label;
  endfunction

  // Counters, events and frames agree at the end of a test
  task automatic end_test();
    wait_cycles(200);
    requests_total += requests_seen;
    retries_total += retries_seen;
    check(request_events == req_log.size(), $sformatf(
          "%0d request events for %0d requests", request_events, req_log.size()));
    check(retry_events == count_retries(), $sformatf(
          "%0d retry events for %0d retries", retry_events, count_retries()));
    check(loss_events == losses_seen, $sformatf(
          "%0d loss events for %0d lost ranges", loss_events, losses_seen));
    check(timeout_events >= timeouts_expected, $sformatf(
          "%0d timeout events, %0d expected", timeout_events, timeouts_expected));
    check(failover_events == failovers_expected, $sformatf(
          "%0d failover events, %0d expected", failover_events, failovers_expected));
    check(sent_pulses == frames_seen, $sformatf(
          "req_sent_o pulsed %0d times for %0d frames", sent_pulses, frames_seen));
    if (block_phase == PhaseSession) begin
      check(requests == requests_seen && retries == retries_seen, $sformatf(
            "REQUESTS %0d and RETRIES %0d, expected %0d and %0d",
            requests,
            retries,
            requests_seen,
            retries_seen
            ));
    end
    $display("[%0d] gfh_rcv: %s done, %0d requests (%0d retries), %0d frames, %0d lost ranges",
             cycle, test_name, req_log.size(), count_retries(), frames_seen, losses_seen);
  endtask

  function automatic int unsigned count_retries();
    int unsigned count;
    count = 0;
    foreach (req_log[i]) if (req_log[i].retry) count++;
    return count;
  endfunction

  function automatic string servers_text(server_list_t servers);
    string text;
    text = "";
    foreach (servers[i])
    text = (i == 0) ? $sformatf("%0d", servers[i]) : $sformatf("%s %0d", text, servers[i]);
    return text;
  endfunction

  function automatic server_list_t log_servers();
    server_list_t servers;
    foreach (req_log[i]) servers.push_back(req_log[i].request.server);
    return servers;
  endfunction

  function automatic string log_text(int unsigned from);
    string text;
    text = "";
    for (int i = from; i < req_log.size(); i++) begin
      text = {
        text,
        $sformatf(
            " %0d:%s@s%0d",
            req_log[i].cycle,
            span_text(
                req_log[i].request.first,
                req_log[i].request.first + seq_t'(req_log[i].request.count) - 1
            ),
            req_log[i].request.server
        )
      };
    end
    return text;
  endfunction

  // Replay datagram as the replay gfh_dgram presents it
  task automatic send_datagram(session_t value, seq_t first, int unsigned count, bit ok,
                               frame_id_t frame, bit released, int unsigned pause_percent);
    replay_msg_t   pending[$];
    dgram_header_t head;
    frame_done_t   result;
    head = '0;
    head.session = value;
    head.seq = first;
    head.count = count_t'(count);
    head.kind = (count == 0) ? DG_HEARTBEAT : DG_DATA;
    head.frame = frame;
    head.ingress_time = time_t'(cycle);
    @(posedge clk);
    header_valid <= 1'b1;
    header <= head;
    @(posedge clk);
    header_valid <= 1'b0;
    for (int i = 0; i < count; i++) begin
      seq_t        seq;
      msg_len_t    len;
      int unsigned beats;
      seq   = first + seq_t'(i);
      len   = length_of(seq);
      beats = msg_beats(len);
      for (int b = 0; b < beats; b++) begin
        msg_beat_t beat;
        beat = '0;
        beat.first = (b == 0);
        beat.last = (b == beats - 1);
        for (int lane = 0; lane < MSG_KEEP_WIDTH; lane++) begin
          if (b * MSG_KEEP_WIDTH + lane < len) begin
            beat.data[8*lane+:8] = pattern(seq, b * MSG_KEEP_WIDTH + lane);
          end
        end
        beat.desc.seq = seq;
        beat.desc.ingress_time = head.ingress_time;
        beat.desc.source = SRC_REPLAY;
        beat.desc.len = len;
        beat.desc.frame = frame;
        beat.desc.cls = CLS_NONE;
        msg_valid <= 1'b1;
        msg <= beat;
        @(posedge clk);

        // Write valid once a cycle: a second write in the same step is not reliably ordered
        if (chance(pause_percent)) begin
          msg_valid <= 1'b0;
          do @(posedge clk); while (chance(pause_percent));
        end
      end
      pending.push_back(replay_msg_t'{seq, len, 0});
    end
    msg_valid <= 1'b0;
    result = '0;
    result.frame = frame;
    result.ok = ok;
    result.checksum_error = !ok;
    done_valid <= 1'b1;
    done <= result;
    if (released) begin
      foreach (pending[i]) begin
        pending[i].done_cycle = cycle + 1;
        replay_expect.push_back(pending[i]);
      end
    end
    @(posedge clk);
    done_valid <= 1'b0;
  endtask

  // Session whose request for count messages from first to a server has a UDP sum of zero
  function automatic session_t zero_checksum_session(seq_t first, int unsigned count,
                                                     int unsigned server);
    session_t        value;
    longint unsigned sum;
    value = 80'h5A5A_1234_5678_9ABC_0000;
    sum = setup.local_ip[31:16] + setup.local_ip[15:0] + setup.server[server].ip[31:16] +
        setup.server[server].ip[15:0] + 17 + 28;
    sum += setup.local_port + setup.server[server].port + 28;
    sum += value[79:64] + value[63:48] + value[47:32] + value[31:16];
    sum += first[63:48] + first[47:32] + first[31:16] + first[15:0] + count;
    value[15:0] = ~fold(sum);
    return value;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Tests

  localparam session_t SessionA = 80'h4741_5441_4C55_5045_3031;
  localparam session_t SessionB = 80'h4741_5441_4C55_5045_3032;
  localparam session_t SessionC = 80'h4F54_4845_525F_5345_5353;

  task automatic test_join();
    setup_default();
    begin_test("join and leave");
    switch_delay = 20;

    // Join any session from the live head
    send_join(SessionA, 1'b1, '0, 4'b0011);
    wait_cycles(40);
    check(state == RCV_WAIT_LIVE && learning && join_any_out,
          "WAIT_LIVE and learning_o after JOIN");
    send_learn(SessionA, 5000, 0);
    wait_init(0, 64);
    wait_cycles(4);
    check(state == RCV_CATCHUP, $sformatf(
          "STATE %0d after a join at the head, CATCHUP expected", state));
    wait_state(RCV_LIVE, 200, "join at the live head");
    wait_cycles(50);
    check(req_log.size() == 0 && offers_taken == 0, "no request for a join at the head");
    send_leave();
    wait_state(RCV_IDLE, 2000, "leave after a join at the head");
    wait_cycles(20);

    // Join a named session from above the head
    send_join(SessionB, 1'b0, 7000, 4'b0101);
    wait_cycles(20);
    check(!join_any_out && join_session == SessionB, "join_session_o carries the named session");
    send_learn(SessionB, 5000, 5);
    wait_init(1, 64);
    wait_state(RCV_LIVE, 200, "join above the head");
    check(req_log.size() == 0, "no request when the first sequence is above the head");
    send_leave();
    wait_state(RCV_IDLE, 2000, "second leave");

    // Join below the head: a short backlog
    send_join(SessionA, 1'b1, 4990, 4'b0001);
    send_learn(SessionA, 5000, 0);
    wait_init(2, 64);
    wait_cycles(4);
    check(state == RCV_CATCHUP, "CATCHUP while the backlog is recovered");
    wait_settled(20000, "ten-message backlog");
    check(req_log.size() == 1 && req_log[0].request.first == 4990 && req_log[0].request.count == 10,
          $sformatf("backlog requests:%s", log_text(0)));
    end_test();
  endtask

  task automatic test_tokens();
    int unsigned base;
    setup_default();
    setup.tick_cycles = 300;
    setup.pace_rate   = 40;
    setup.pace_burst  = 200;
    begin_test("token bucket");
    send_join(SessionA, 1'b1, 1, 4'b0001);
    send_learn(SessionA, 1001, 0);
    wait_init(0, 64);

    // The bucket starts empty, then gains 40 a tick
    wait_requests(6, 3000);
    if (req_log.size() >= 6) begin
      check(req_log[0].cycle + 3 >= pacing_start + 300 && req_log[0].cycle <= pacing_start + 330,
            $sformatf(
            "first request %0d cycles after reset, the first tick is at 300",
            req_log[0].cycle - pacing_start
            ));
      for (int i = 0; i < 6; i++) begin
        check(req_log[i].request.count == 40, $sformatf(
              "request %0d asks for %0d, 40 expected", i, req_log[i].request.count));
      end
      for (int i = 1; i < 6; i++) begin
        longint unsigned gap;
        gap = req_log[i].cycle - req_log[i-1].cycle;
        check(gap >= 292 && gap <= 308, $sformatf(
              "requests %0d and %0d are %0d cycles apart, 300 expected", i - 1, i, gap));
      end
      check(
          req_log[5].cycle - req_log[0].cycle >= 1492 && req_log[5].cycle - req_log[0].cycle <= 1508,
          $sformatf("five ticks took %0d cycles, 1500 expected", req_log[5].cycle - req_log[0].cycle
          ));
    end
    wait_settled(20000, "backlog at 40 a tick");
    check(req_log.size() == 25 && count_retries() == 0, $sformatf(
          "%0d requests for a 1000-message backlog at 40 a tick", req_log.size()));

    // The bucket fills to the burst and no further
    wait_cycles(300 * 8);
    base = req_log.size();
    arm_latency("live gap, bucket full");
    live_gap(500, 20);
    wait_requests(base + 3, 1200);
    if (req_log.size() >= base + 3) begin
      check(req_log[base].request.count == 200, $sformatf(
            "first request of the live gap asks for %0d, the burst of 200 expected",
            req_log[base].request.count
            ));
      check(req_log[base+1].request.count == 40 && req_log[base+2].request.count == 40, $sformatf(
            "requests after the burst ask for %0d and %0d, one tick of 40 expected",
            req_log[base+1].request.count,
            req_log[base+2].request.count
            ));
      check(
          req_log[base+2].cycle - req_log[base+1].cycle >= 292 &&
            req_log[base+2].cycle - req_log[base+1].cycle <= 308,
          $sformatf(
          "requests after the burst are %0d cycles apart, one tick expected:%s",
          req_log[base+2].cycle - req_log[base+1].cycle,
          log_text(
              base
          )
          ));
    end
    wait_settled(20000, "live gap");
    end_test();
  endtask

  task automatic test_request_sizes();
    setup_default();
    setup.tick_cycles = 1000;
    setup.pace_rate   = 100;
    setup.pace_burst  = 100;
    begin_test("request sizes");
    send_join(SessionA, 1'b1, 1, 4'b0001);
    while (cycle < pacing_start + 1100) @(posedge clk);
    arm_latency("first request after the init");
    send_learn(SessionA, 291, 0);
    wait_requests(3, 3000);
    if (req_log.size() >= 3) begin
      check(
          req_log[0].request.count == 100 && req_log[1].request.count == 100 &&
            req_log[2].request.count == 90,
          $sformatf("290-message gap with 100 tokens:%s", log_text(0)));
      check(req_log[1].cycle - req_log[0].cycle <= 1005,
            "second request waits for more than one tick");
      check(
          req_log[2].cycle - req_log[1].cycle >= 992 && req_log[2].cycle - req_log[1].cycle <= 1008,
          $sformatf("third request is not one tick after the second:%s", log_text(0)));
    end
    wait_settled(20000, "290-message gap");
    end_test();
  endtask

  task automatic test_frame();
    session_t name;
    setup_default();
    begin_test("request frame");
    name = zero_checksum_session(1000, 7, 1);
    send_join(name, 1'b0, 1000, 4'b0010);
    arm_latency("first request, bucket full");
    send_learn(name, 1007, 0);
    wait_requests(1, 500);
    wait_cycles(40);
    check(frames_seen >= 1, "no request frame");
    if (req_log.size() >= 1) begin
      check(
          req_log[0].request.first == 1000 && req_log[0].request.count == 7 &&
            req_log[0].request.server == 1,
          $sformatf("request:%s", log_text(0)));
      check(last_udp_field == 16'hFFFF, $sformatf(
            "UDP checksum that computes to zero sent as %h, FFFF expected", last_udp_field));
    end
    wait_settled(5000, "seven-message backlog");
    end_test();
  endtask

  task automatic test_window();
    seq_t        window_end;
    bit          window_runs;
    int unsigned window_first;
    setup_default();
    begin_test("request window");
    count_exact = 1'b1;
    for (int n = 0; n < SERVERS; n++) server_silent[n] = 1'b1;
    send_join(SessionA, 1'b1, 1, 4'b0001);
    send_learn(SessionA, 3001, 0);
    wait_init(0, 64);
    wait_requests(2, 500);
    wait_cycles(500);
    check(
        req_log.size() == 2 && req_log[0].request.first == 1 && req_log[0].request.count == 512 &&
          req_log[1].request.first == 513 && req_log[1].request.count == 512,
        $sformatf("3000-message backlog with next at 1:%s", log_text(0)));

    // Delivering 1 to 300 at once moves the window end to 1324. Hold frees the 299 cells at the
    // same time, and the room can follow a little later, so the range may go in two requests.
    stall_force = 1'b1;
    wait_cycles(3);
    inject(1, 300);
    wait_cycles(320);
    next_steps  = 4096;
    stall_force = 1'b0;
    wait_requests(3, 1000);
    wait_cycles(300);
    next_steps = 2;
    window_end = 1024;
    window_runs = 1'b1;
    for (int i = 2; i < req_log.size(); i++) begin
      if (req_log[i].request.first != window_end + 1) window_runs = 1'b0;
      window_end = req_log[i].request.first + seq_t'(req_log[i].request.count) - 1;
    end
    check(req_log.size() >= 3 && req_log.size() <= 4 && window_runs && window_end == 1324,
          $sformatf("after next moved to 301:%s", log_text(2)));
    window_first = req_log.size();

    // Next moving one message at a time opens the window a little at a time
    inject(301, 400);
    wait_cycles(400);
    for (int i = window_first; i < req_log.size(); i++) begin
      check(
          req_log[i].request.first == req_log[i-1].request.first + req_log[i-1].request.count &&
            req_log[i].request.first + req_log[i].request.count <= 1425,
          $sformatf(
          "requests after next moved to 401 do not run on from 1325 within the window:%s",
          log_text(
              2
          )
          ));
    end
    end_test();
  endtask

  task automatic test_admission();
    int unsigned asked;
    seq_t        reach_end;
    bit          reach_runs;
    setup_default();
    setup.pace_burst = 50;
    begin_test("hold admission");
    for (int n = 0; n < SERVERS; n++) server_silent[n] = 1'b1;
    hold_force = 1'b1;
    hold_force_value = 0;

    // Let the room follow the empty hold of the reset before the join
    wait_cycles(40);
    send_join(SessionA, 1'b1, 1, 4'b0001);
    send_learn(SessionA, 1001, 0);
    wait_init(0, 64);
    wait_requests(1, 500);
    wait_cycles(400);
    check(
        req_log.size() == 1 && req_log[0].request.first == 1 && req_log[0].request.count == 1,
        $sformatf("with no free cell only the message at next:%s", log_text(0)));

    // 120 free cells hold 119 messages beside the one owed at next
    hold_force_value = 120;
    wait_cycles(400);
    asked = 0;
    for (int i = 1; i < req_log.size(); i++) asked += req_log[i].request.count;
    check(req_log.size() == 4 && asked == 119, $sformatf(
          "120 free cells admit 119 messages in requests of 50:%s", log_text(0)));
    hold_force_value = 170;
    wait_cycles(400);
    check(req_log.size() == 5 && req_log[4].request.count == 50, $sformatf(
          "170 free cells admit 50 more:%s", log_text(0)));

    // Messages of 200 bytes take four cells each, so a free hold holds 256 of them
    seen_length = 200;
    wait_cycles(100);
    hold_force_value = HOLD_CELLS;
    wait_cycles(400);
    check(req_log.size() == 7 && req_log[6].request.first + seq_t'(req_log[6].request.count) == 257,
          $sformatf("a free hold admits 86 more messages of four cells:%s", log_text(0)));
    end_test();

    // A part above next asks only for what hold reaches from next: 1,024 cells hold 64 messages
    // of 1,000 bytes, so a part from 41 ends at 65 while next stays at 1
    setup_default();
    begin_test("hold reach");
    for (int n = 0; n < SERVERS; n++) server_silent[n] = 1'b1;
    hold_force = 1'b1;
    hold_force_value = HOLD_CELLS;
    seen_length = 1000;
    wait_cycles(100);
    send_join(SessionA, 1'b1, 1, 4'b0001);
    send_learn(SessionA, 2, 0);
    wait_init(0, 64);
    wait_requests(1, 500);
    add_gap(41, 100, 101);
    wait_requests(2, 2000);
    wait_cycles(400);
    check(
        req_log.size() == 2 && req_log[1].request.first == 41 && req_log[1].request.count == 25,
        $sformatf("the part from 41 with next at 1 and 64 messages in reach:%s", log_text(0)));

    // As next moves up to 41, the rest of the gap comes into reach, and it is asked for in parts
    // that run on from 66 as it does
    inject(1, 1);
    wait_requests(3, 2000);
    wait_cycles(200);
    reach_end = 65;
    reach_runs = 1'b1;
    for (int i = 2; i < req_log.size(); i++) begin
      if (req_log[i].request.first != reach_end + 1) reach_runs = 1'b0;
      reach_end = req_log[i].request.first + seq_t'(req_log[i].request.count) - 1;
    end
    check(reach_runs && reach_end == 100, $sformatf(
          "the rest of the gap as next moves to 41:%s", log_text(0)));
    end_test();
  endtask

  // The room follows the free cells with a delay: a part offered as hold fills may still be
  // sized on the cells free before, but one offered after the delay waits for a free cell
  task automatic test_room_lag();
    longint unsigned filled_at;
    setup_default();
    begin_test("room lag");
    for (int n = 0; n < SERVERS; n++) server_silent[n] = 1'b1;
    hold_force = 1'b1;
    hold_force_value = HOLD_CELLS;
    send_join(SessionA, 1'b1, 1, 4'b0001);
    send_learn(SessionA, 2, 0);
    wait_init(0, 64);
    wait_requests(1, 500);
    wait_cycles(100);

    // Hold fills as a gap is listed
    hold_force_value = 0;
    filled_at = cycle;
    add_gap(20, 40, 41);
    wait_cycles(200);
    foreach (req_log[i]) begin
      if (i > 0) begin
        check(req_log[i].cycle <= filled_at + RoomLag + 2, $sformatf(
              "request %0d taken %0d cycles after hold filled, the room lags by at most %0d:%s", i,
              req_log[i].cycle - filled_at, RoomLag, log_text(0)));
      end
    end

    // A gap listed after the delay waits until hold frees cells
    add_gap(50, 60, 61);
    wait_cycles(1500);
    foreach (req_log[i]) begin
      check(req_log[i].request.first != 50, $sformatf(
            "the gap at 50 was requested with no free cell:%s", log_text(0)));
    end
    hold_force_value = 40;
    wait_cycles(400);
    check(req_log[$].request.first == 50 && req_log[$].request.count == 11, $sformatf(
          "the gap at 50 once hold has 40 free cells:%s", log_text(0)));
    end_test();
  endtask

  task automatic test_outstanding();
    setup_default();
    setup.pace_outstanding = 2;
    setup.pace_burst = 100;
    begin_test("outstanding limit");
    for (int n = 0; n < SERVERS; n++) server_silent[n] = 1'b1;
    send_join(SessionA, 1'b1, 1, 4'b0001);
    send_learn(SessionA, 1001, 0);
    wait_init(0, 64);
    wait_requests(2, 500);
    wait_cycles(1000);
    check(req_log.size() == 2, $sformatf("PACE_OUTSTANDING 2:%s", log_text(0)));

    // The first request retires once its range is filled
    inject(1, 100);
    wait_requests(3, 600);
    wait_cycles(500);
    check(req_log.size() == 3 && req_log[2].request.first == 201, $sformatf(
          "after the first range filled:%s", log_text(0)));
    end_test();

    setup_default();
    setup.pace_outstanding = 15;
    setup.pace_burst = 100;
    begin_test("outstanding above eight");
    for (int n = 0; n < SERVERS; n++) server_silent[n] = 1'b1;
    send_join(SessionA, 1'b1, 1, 4'b0001);
    send_learn(SessionA, 2001, 0);
    wait_init(0, 64);
    wait_requests(8, 1000);
    wait_cycles(1000);
    check(req_log.size() == 8, $sformatf(
          "PACE_OUTSTANDING 15 acts as 8: %0d requests", req_log.size()));
    end_test();

    setup_default();
    setup.pace_outstanding = 0;
    setup.pace_burst = 100;
    begin_test("pacing stopped");
    for (int n = 0; n < SERVERS; n++) server_silent[n] = 1'b1;
    send_join(SessionA, 1'b1, 1, 4'b0001);
    send_learn(SessionA, 1001, 0);
    wait_init(0, 64);
    wait_cycles(1000);
    check(req_log.size() == 0, "PACE_OUTSTANDING 0 sends no request");
    setup.pace_outstanding = 4;
    setup.pace_burst = 0;
    apply_setup();
    pacing_restart();
    wait_cycles(1000);
    check(req_log.size() == 0, "PACE_BURST 0 sends no request");
    setup.pace_burst = 100;
    apply_setup();
    pacing_restart();
    wait_requests(4, 1000);
    wait_cycles(500);
    check(req_log.size() == 4, $sformatf("PACE_OUTSTANDING 4 after the restart:%s", log_text(0)));
    end_test();
  endtask

  task automatic test_timeouts_at_next();
    longint unsigned start;
    longint unsigned gaps[5];
    longint unsigned expected[5];
    setup_default();
    setup.request_timeout = 400;
    setup.backoff = 150;
    setup.attempts = 3;
    setup.server[2].enable = 1'b0;
    begin_test("timeouts at next");
    for (int n = 0; n < SERVERS; n++) server_silent[n] = 1'b1;
    hold_force = 1'b1;
    hold_force_value = 0;

    // One message at next, which hold with no cell still lets each request ask for
    wait_cycles(40);
    send_join(SessionA, 1'b1, 100, 4'b1101);
    send_learn(SessionA, 101, 0);
    wait_init(0, 64);
    wait_requests(1, 200);
    start = req_log[0].cycle;

    // Hold full does not stop the deadline of the request at next
    while (cycle < start + 50) @(posedge clk);
    refusing_force = 1'b1;
    wait_cycles(200);
    refusing_force = 1'b0;

    // An output stall does, here during the third attempt
    wait_requests(3, 2000);
    if (req_log.size() >= 3) begin
      while (cycle < req_log[2].cycle + 50) @(posedge clk);
      stall_force = 1'b1;
      wait_cycles(100);
      stall_force = 1'b0;
    end
    wait_requests(6, 4000);
    wait_losses(1, 2000);
    wait_settled(2000, "loss at next");

    // Backoff 150 then 300 on each server, failover at once after the third timeout
    expected = '{550, 700, 500, 550, 700};
    if (req_log.size() == 6) begin
      check(servers_text(log_servers()) == "0 0 0 3 3 3", $sformatf(
            "servers 0, 0, 0, 3, 3, 3 expected:%s", log_text(0)));
      for (int i = 0; i < 5; i++) begin
        gaps[i] = req_log[i+1].cycle - req_log[i].cycle;
        check(gaps[i] + 6 >= expected[i] && gaps[i] <= expected[i] + 16, $sformatf(
              "request %0d went %0d cycles after request %0d, %0d expected:%s",
              i + 1,
              gaps[i],
              i,
              expected[i],
              log_text(
                  0
              )
              ));
      end
    end else begin
      fail($sformatf("6 requests expected:%s", log_text(0)));
    end
    check(lost_log.size() == 1 && lost_log[0].first == 100 && lost_log[0].last == 100, $sformatf(
          "%0d ranges declared lost, [100, 100] expected", lost_log.size()));
    check(requests == 6 && retries == 5, $sformatf(
          "REQUESTS %0d and RETRIES %0d, 6 and 5 expected", requests, retries));
    end_test();
  endtask

  // A store refusal held while hold stays full stops the deadline above next, never the one at
  // next
  task automatic test_refusal_at_next();
    longint unsigned start;
    longint unsigned upper_start;
    longint unsigned gaps[2];
    longint unsigned expected[2];
    longint unsigned upper[$];
    setup_default();
    setup.request_timeout = 400;
    setup.backoff = 150;
    setup.attempts = 3;
    setup.server[2].enable = 1'b0;
    begin_test("refusal at next");
    for (int n = 0; n < SERVERS; n++) server_silent[n] = 1'b1;
    hold_force = 1'b1;
    hold_force_value = 0;
    wait_cycles(40);
    send_join(SessionA, 1'b1, 100, 4'b1101);
    send_learn(SessionA, 101, 0);
    wait_init(0, 64);
    wait_requests(1, 200);
    start = req_log[0].cycle;

    // A range above next, sent while hold has a few free cells
    hold_force_value = 20;
    add_gap(120, 121, 130);
    wait_requests(2, 300);
    upper_start = req_log[1].cycle;
    hold_force_value = 0;

    // Refuse a message above next, and keep hold full so the refusal stays held. The range above
    // next runs only while no request covers next, so it times out near 1,150 cycles.
    while (cycle < start + 50) @(posedge clk);
    refusal_seq = 121;
    refusal_pulse = 1'b1;
    wait_requests(3, 2000);
    while (cycle < upper_start + 1300) @(posedge clk);
    hold_force_value = HOLD_CELLS;
    wait_cycles(2000);

    // The request at next times out after 400 cycles and backs off 150
    expected = '{550, 700};
    foreach (req_log[i]) begin
      if (req_log[i].request.first == 100) upper.push_back(req_log[i].cycle);
    end
    if (upper.size() >= 3) begin
      for (int i = 0; i < 2; i++) begin
        gaps[i] = upper[i+1] - upper[i];
        check(gaps[i] + 6 >= expected[i] && gaps[i] <= expected[i] + 16, $sformatf(
              "request %0d at next went %0d cycles after the one before, %0d expected:%s",
              i + 1,
              gaps[i],
              expected[i],
              log_text(
                  0
              )
              ));
      end
    end else begin
      fail($sformatf("three requests at next expected:%s", log_text(0)));
    end
    upper.delete();
    foreach (req_log[i]) begin
      if (req_log[i].request.first == 120) upper.push_back(req_log[i].cycle);
    end
    check(upper.size() >= 2 && upper[1] > upper_start + 1100, $sformatf(
          "the range above next was re-sent before its held deadline:%s", log_text(0)));
    end_test();
  endtask

  // The answer to the request at next arrives as next moves past it. The fill still pushes the
  // deadline of the later request to the same server, which is re-sent only after the pushed
  // deadline and the backoff.
  task automatic test_push_at_next();
    longint unsigned upper_start;
    longint unsigned filled;
    longint unsigned resent;
    setup_default();
    setup.request_timeout = 400;
    setup.backoff = 150;
    setup.attempts = 3;
    begin_test("push from the request at next");
    for (int n = 0; n < SERVERS; n++) server_silent[n] = 1'b1;
    send_join(SessionA, 1'b1, 100, 4'b0001);
    send_learn(SessionA, 101, 0);
    wait_init(0, 64);
    wait_requests(1, 200);
    add_gap(120, 120, 130);
    wait_requests(2, 300);
    upper_start = req_log[1].cycle;

    // Answer the request at next halfway through the later request's deadline
    while (cycle < upper_start + 200) @(posedge clk);
    inject(100, 100);
    filled = cycle;
    wait_cycles(1200);
    resent = 0;
    foreach (req_log[i]) begin
      if (resent == 0 && req_log[i].request.first == 120 && req_log[i].cycle > upper_start) begin
        resent = req_log[i].cycle;
      end
    end
    check(resent > filled + 400 + 150 - 8, $sformatf(
          "the later request was re-sent at %0d, before the deadline pushed by the fill at %0d:%s",
          resent, filled, log_text(0)));
    end_test();
  endtask

  // A failed connection times out the requests sent on it at once and counts each, while those
  // sent before the connection moved keep their deadlines
  task automatic test_connection_failure();
    longint unsigned failed_at;
    int unsigned     old_sent;
    setup_default();
    setup.request_timeout = 3000;
    setup.backoff = 100;
    setup.attempts = 3;
    begin_test("connection failure");
    for (int n = 0; n < SERVERS; n++) server_silent[n] = 1'b1;
    send_join(SessionA, 1'b1, 0, 4'b0011);
    send_learn(SessionA, 300, 0);
    wait_init(0, 64);
    wait_cycles(20);
    add_gap(310, 311, 320);
    add_gap(330, 331, 340);
    wait_requests(2, 400);
    old_sent = req_log.size();

    // Move the connection, then send three more ranges on the new one
    move_pulse = 1'b1;
    wait_cycles(10);
    add_gap(350, 351, 360);
    add_gap(370, 371, 380);
    add_gap(390, 391, 400);
    wait_requests(old_sent + 3, 400);
    wait_cycles(50);
    failure_pulse = 1'b1;
    failed_at = cycle;
    wait_cycles(40);
    check(connection_counted == 3 && timeout_events == 0, $sformatf(
          "%0d requests counted with the failure and %0d timeout events, 3 and 0 expected",
          connection_counted, timeout_events));

    // The three are re-sent after the backoff, the two older ones time out on their deadlines
    wait_requests(old_sent + 6, 400);
    foreach (req_log[i]) begin
      if (i >= old_sent + 3) begin
        check(req_log[i].retry && req_log[i].cycle >= failed_at + 100 &&
                req_log[i].cycle <= failed_at + 200 && req_log[i].request.first >= 350, $sformatf(
              "re-send %0d at %0d, after the failure at %0d:%s", i, req_log[i].cycle, failed_at,
              log_text(0)));
      end
    end
    wait_requests(old_sent + 8, 4000);
    check(timeout_events == 2, $sformatf("%0d timeout events, 2 expected", timeout_events));
    check(connection_counted == connection_expected, $sformatf(
          "%0d requests counted with failures, %0d expected", connection_counted,
          connection_expected));
    end_test();
  endtask

  // Every request slot times out: eight ranges at once to silent servers
  task automatic test_slots();
    setup_default();
    setup.request_timeout = 400;
    setup.backoff = 150;
    setup.attempts = 1;
    begin_test("every slot times out");
    for (int n = 0; n < SERVERS; n++) server_silent[n] = 1'b1;
    send_join(SessionA, 1'b1, 0, 4'b1010);
    send_learn(SessionA, 200, 0);
    wait_init(0, 64);
    wait_cycles(20);

    // A gap at next that is never requestable keeps the eight ranges above next
    table_add(200, 204, cycle + 1_000_000);
    for (int i = 0; i < 8; i++) add_gap(seq_t'(210 + 10 * i), seq_t'(211 + 10 * i), 300);
    wait_losses(8, 4000);
    check(req_log.size() == 16 && count_retries() == 8, $sformatf(
          "eight requests on server 1 and eight failovers to server 3 expected:%s", log_text(0)));
    end_test();
  endtask

  task automatic test_freeze_and_wrap();
    longint unsigned a_start;
    longint unsigned b_start;
    int unsigned     waited;
    bit              moved;
    server_list_t    servers_a;
    server_list_t    servers_b;
    server_list_t    servers_c;
    longint unsigned times_b   [$];
    setup_default();
    setup.request_timeout = 400;
    setup.backoff = 150;
    setup.attempts = 2;
    begin_test("deadline freeze and wrap");
    for (int n = 0; n < SERVERS; n++) server_silent[n] = 1'b1;
    send_join(SessionA, 1'b1, 200, 4'b1010);
    send_learn(SessionA, 205, 0);
    wait_init(0, 64);
    add_gap(220, 229, 300);
    wait_requests(2, 300);
    a_start = req_log[0].cycle;
    b_start = req_log[1].cycle;

    // Hold full stops the deadline of the request above next only
    while (cycle < b_start + 30) @(posedge clk);
    refusing_force = 1'b1;
    wait_cycles(200);
    refusing_force = 1'b0;

    // A new range after the move to server 3 starts there and wraps to server 1
    waited = 0;
    moved = 1'b0;
    while (!moved && waited < 3000) begin
      @(posedge clk);
      waited++;
      foreach (req_log[i]) if (req_log[i].request.server == 3) moved = 1'b1;
    end
    check(moved, "no failover to server 3");
    add_gap(320, 329, 400);
    wait_losses(3, 8000);
    wait_settled(3000, "three ranges lost");
    foreach (req_log[i]) begin
      if (req_log[i].request.first == 200) servers_a.push_back(req_log[i].request.server);
      if (req_log[i].request.first == 220) begin
        servers_b.push_back(req_log[i].request.server);
        times_b.push_back(req_log[i].cycle);
      end
      if (req_log[i].request.first == 320) servers_c.push_back(req_log[i].request.server);
    end
    check(servers_text(servers_a) == "1 1 3 3" && servers_text(servers_b
          ) == "1 1 3 3" && servers_text(servers_c) == "3 3 1 1", $sformatf(
          "servers 1,1,3,3 / 1,1,3,3 / 3,3,1,1 expected:%s", log_text(0)));
    if (times_b.size() >= 2) begin
      check(times_b[1] >= b_start + 740 && times_b[1] <= b_start + 766, $sformatf(
            "retry of the range above next %0d cycles after it, 750 expected (200 refused)",
            times_b[1] - b_start
            ));
    end
    check(lost_log.size() == 3, $sformatf("%0d ranges lost, 3 expected", lost_log.size()));
    end_test();
  endtask

  task automatic test_partial();
    span_t parts[$];
    setup_default();
    setup.request_timeout = 600;
    setup.backoff = 200;
    setup.attempts = 3;
    begin_test("partial answers");
    server_shuffle[0] = 1'b1;
    server_rtt[0] = 60;
    server_spread[0] = 3;
    drop_left[1003] = 1;
    drop_left[1004] = 1;
    drop_left[1010] = 1;
    drop_left[1020] = 1;
    drop_left[1021] = 1;
    drop_left[1022] = 1;
    send_join(SessionA, 1'b1, 1000, 4'b0001);
    arm_latency("first request of a join backlog");
    send_learn(SessionA, 1030, 0);
    wait_requests(4, 3000);
    wait_settled(5000, "partial answers");
    check(req_log.size() == 4 && count_retries() == 3, $sformatf(
          "one request and three retries expected:%s", log_text(0)));
    for (int i = 1; i < req_log.size(); i++) begin
      parts.push_back(span_t
'{req_log[i].request.first, req_log[i].request.first + seq_t'(req_log[i].request.count) - 1});
    end
    parts.sort() with (item.first);
    check(
        parts.size() == 3 && parts[0].first == 1003 && parts[0].last == 1004 &&
          parts[1].first == 1010 && parts[1].last == 1010 && parts[2].first == 1020 &&
          parts[2].last == 1022,
        "retries do not ask for exactly the three unfilled parts");
    check(losses_seen == 0, "loss with an answering server");
    end_test();
  endtask

  // Retries of two ranges share the two slots their requests held
  task automatic test_busy_retries();
    setup_default();
    setup.pace_outstanding = 2;
    setup.pace_burst = 10;
    setup.request_timeout = 400;
    setup.backoff = 150;
    setup.attempts = 3;
    begin_test("retries with every slot busy");
    tight_timing = 1'b0;
    server_shuffle[0] = 1'b1;
    server_rtt[0] = 60;
    drop_left[3] = 1;
    drop_left[7] = 1;
    drop_left[13] = 1;
    drop_left[17] = 1;
    send_join(SessionA, 1'b1, 1, 4'b0001);
    send_learn(SessionA, 21, 0);
    wait_init(0, 64);
    wait_settled(6000, "partial answers at PACE_OUTSTANDING 2");
    check(req_log.size() == 6 && count_retries() == 4 && losses_seen == 0, $sformatf(
          "two requests and four retries of single messages expected:%s", log_text(0)));
    end_test();
  endtask

  // Three ranges time out together with parts to re-send while new ranges wait
  task automatic test_retry_queue();
    setup_default();
    setup.pace_outstanding = 3;
    setup.pace_burst = 16;
    setup.request_timeout = 400;
    setup.backoff = 150;
    setup.attempts = 2;
    begin_test("retry queue");
    tight_timing = 1'b0;
    server_shuffle[0] = 1'b1;
    server_rtt[0] = 60;
    drop_left[2] = 1;
    drop_left[11] = 1;
    drop_left[20] = 1;
    drop_left[31] = 1;
    drop_left[33] = 1;
    drop_left[39] = 1;
    drop_left[42] = 1;
    send_join(SessionA, 1'b1, 1, 4'b0001);
    send_learn(SessionA, 97, 0);
    wait_init(0, 64);
    wait_settled(8000, "three ranges with parts to re-send");
    check(count_retries() == 7 && losses_seen == 0, $sformatf(
          "seven retries of single messages expected:%s", log_text(0)));
    end_test();
  endtask

  task automatic test_server_dies();
    int unsigned base;
    setup_default();
    setup.request_timeout = 500;
    setup.backoff = 100;
    setup.attempts = 0;
    begin_test("server dies");
    server_budget[0] = 8;
    send_join(SessionA, 1'b1, 500, 4'b0011);
    send_learn(SessionA, 520, 0);
    wait_requests(2, 2000);
    wait_settled(3000, "failover after the server died");
    if (req_log.size() >= 2) begin
      check(
          req_log[1].retry && req_log[1].request.first == 508 && req_log[1].request.count == 12 &&
            req_log[1].request.server == 1,
          $sformatf("failover of [508, 519] to server 1:%s", log_text(0)));
    end
    base = req_log.size();
    arm_latency("live gap after a failover");
    live_gap(10, 5);
    wait_requests(base + 1, 500);
    if (req_log.size() > base) begin
      check(req_log[base].request.server == 1,
            "new request did not go to the server failed over to");
    end
    wait_settled(3000, "gap after the failover");
    check(losses_seen == 0, "loss with a live second server");
    end_test();
  endtask

  task automatic test_leave();
    int unsigned count;
    int unsigned earlier;
    setup_default();
    setup.request_timeout = 300;
    setup.backoff = 200;
    setup.pace_burst = 100;
    begin_test("leave cancels recovery");
    server_silent[0] = 1'b1;
    send_join(SessionA, 1'b1, 1, 4'b0001);
    send_learn(SessionA, 501, 0);
    wait_init(0, 64);
    wait_requests(5, 1000);
    while (cycle < req_log[0].cycle + 360) @(posedge clk);
    count = req_log.size();
    send_leave();
    wait_state(RCV_IDLE, 2000, "leave during recovery");
    wait_cycles(3000);
    check(req_log.size() == count && losses_seen == 0, $sformatf(
          "requests or losses after LEAVE:%s", log_text(count)));

    // A new join starts clean
    server_silent[0] = 1'b0;
    send_join(SessionB, 1'b1, 1, 4'b0001);
    wait_cycles(6);
    check(requests == 0 && retries == 0, "REQUESTS and RETRIES not cleared by JOIN");
    earlier = req_log.size();
    send_learn(SessionB, 201, 0);
    wait_init(1, 64);
    wait_settled(5000, "join after a leave");
    check(req_log.size() - earlier == 2, $sformatf("new session requests:%s", log_text(earlier)));
    end_test();
  endtask

  task automatic test_adopt();
    int unsigned earlier;
    setup_default();
    setup.request_timeout = 400;
    setup.backoff = 200;
    setup.pace_burst = 100;
    begin_test("session adoption");
    server_silent[0] = 1'b1;
    send_join(SessionA, 1'b1, 1, 4'b0001);
    send_learn(SessionA, 401, 0);
    wait_init(0, 64);
    wait_requests(4, 1000);
    wait_cycles(100);
    server_silent[0] = 1'b0;
    earlier = req_log.size();
    send_adopt(SessionB, 301);
    wait_init(1, 64);
    wait_settled(10000, "backlog of the adopted session");
    check(req_log.size() - earlier == 3 && count_retries() == 0, $sformatf(
          "adopted session requests:%s", log_text(earlier)));
    end_test();
  endtask

  task automatic test_replay_port();
    int unsigned drops;
    int unsigned waited;
    setup_default();
    begin_test("replay port");
    send_join(SessionA, 1'b0, '0, 4'b0001);
    send_learn(SessionA, 5000, 0);
    wait_init(0, 64);
    wait_state(RCV_LIVE, 200, "join before the replay datagrams");
    replay_ready_percent = 70;

    // Good, failed, other session, good with pauses, heartbeat
    send_datagram(SessionA, 100, 3, 1'b1, 1, 1'b1, 0);
    send_datagram(SessionA, 103, 2, 1'b0, 2, 1'b0, 0);
    drops = replay_drops;
    send_datagram(SessionC, 105, 2, 1'b1, 3, 1'b0, 0);
    wait_cycles(10);
    check(replay_drops > drops, "dropped_o not raised for a datagram of another session");
    send_datagram(SessionA, 107, 5, 1'b1, 4, 1'b1, 30);
    send_datagram(SessionA, 112, 0, 1'b1, 5, 1'b1, 0);

    // Datagrams wait in the buffer while replay_ready is low
    replay_ready_percent = 0;
    send_datagram(SessionA, 112, 4, 1'b1, 6, 1'b1, 0);
    send_datagram(SessionA, 116, 3, 1'b1, 7, 1'b1, 10);
    send_datagram(SessionA, 119, 2, 1'b1, 8, 1'b1, 0);
    wait_cycles(60);
    replay_ready_percent = 100;
    waited = 0;
    while (replay_expect.size() != 0 && waited < 3000) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(20);
    check(replay_expect.size() == 0 && !replay_open, $sformatf(
          "%0d released messages did not come out", replay_expect.size()));
    check(replay_messages == 17, $sformatf("%0d messages on replay_o, 17 expected", replay_messages
          ));
    end_test();
  endtask


  // Four attempts on a server double the backoff each time, then fail over at once
  task automatic test_backoff_doubling();
    longint unsigned expected[7];
    setup_default();
    setup.request_timeout = 400;
    setup.backoff = 150;
    setup.attempts = 4;
    begin_test("backoff doubling");
    for (int n = 0; n < SERVERS; n++) server_silent[n] = 1'b1;
    send_join(SessionA, 1'b1, 50, 4'b0011);
    send_learn(SessionA, 60, 0);
    wait_init(0, 64);
    wait_losses(1, 12000);
    wait_settled(2000, "loss after two servers");
    for (int i = 0; i < 7; i++) expected[i] = 400 + ((i % 4 == 3) ? 0 : backoff_of(i % 4 + 1));
    if (req_log.size() == 8) begin
      check(servers_text(log_servers()) == "0 0 0 0 1 1 1 1", $sformatf(
            "servers 0 x4 then 1 x4 expected:%s", log_text(0)));
      for (int i = 0; i < 7; i++) begin
        longint unsigned gap;
        gap = req_log[i+1].cycle - req_log[i].cycle;
        check(gap + 6 >= expected[i] && gap <= expected[i] + 24, $sformatf(
              "request %0d went %0d cycles after request %0d, %0d expected:%s",
              i + 1,
              gap,
              i,
              expected[i],
              log_text(
                  0
              )
              ));
      end
    end else begin
      fail($sformatf("8 requests expected:%s", log_text(0)));
    end
    end_test();
  endtask

  // Out-of-order partial answers, then the server dies with two requests in flight
  task automatic test_partial_then_dead();
    setup_default();
    setup.pace_outstanding = 2;
    setup.pace_burst = 20;
    setup.request_timeout = 500;
    setup.backoff = 100;
    setup.attempts = 2;
    begin_test("partial answers then a dead server");
    tight_timing = 1'b0;
    server_shuffle[0] = 1'b1;
    server_rtt[0] = 60;
    server_budget[0] = 30;
    for (int seq = 3; seq < 80; seq += 7) drop_left[seq] = 1;
    send_join(SessionA, 1'b1, 1, 4'b0011);
    send_learn(SessionA, 81, 0);
    wait_init(0, 64);
    wait_settled(40000, "recovery after the server died");
    check(losses_seen == 0 && failover_events != 0, $sformatf(
          "no loss and a failover expected, %0d lost, %0d failovers:%s",
          losses_seen,
          failover_events,
          log_text(
              0
          )
          ));
    end_test();
  endtask

  // A timed-out range with many parts and only two requests allowed in flight
  task automatic test_many_parts();
    setup_default();
    setup.pace_outstanding = 2;
    setup.pace_burst = 64;
    setup.request_timeout = 400;
    setup.backoff = 100;
    setup.attempts = 1;
    begin_test("many parts with two in flight");
    tight_timing  = 1'b0;
    server_rtt[0] = 60;
    for (int seq = 2; seq <= 128; seq += 4) drop_left[seq] = 1;
    send_join(SessionA, 1'b1, 1, 4'b0011);
    send_learn(SessionA, 129, 0);
    wait_init(0, 64);
    wait_settled(40000, "32 parts re-sent two at a time");
    check(losses_seen == 0 && count_retries() == 32, $sformatf(
          "32 retries of single messages and no loss expected:%s", log_text(0)));
    end_test();
  endtask

  // TICK_CYCLES 0 stops the ticks, so an empty bucket sends nothing
  task automatic test_tick_zero();
    setup_default();
    setup.tick_cycles = 0;
    setup.pace_rate   = 50;
    begin_test("ticks stopped");
    send_join(SessionA, 1'b1, 1, 4'b0001);
    send_learn(SessionA, 101, 0);
    wait_init(0, 64);
    wait_cycles(2000);
    check(req_log.size() == 0, $sformatf("requests with the ticks stopped:%s", log_text(0)));
    setup.tick_cycles = 100;
    apply_setup();
    pacing_restart();
    wait_settled(3000, "requests once the ticks run");
    check(req_log.size() == 2 && req_log[0].request.count == 50, $sformatf(
          "two requests of 50 expected:%s", log_text(0)));
    end_test();
  endtask

  // The end of session ends recovery from any point, and a new join starts clean
  task automatic test_session_end();
    int unsigned count;
    setup_default();
    setup.request_timeout = 300;
    setup.backoff = 200;
    setup.pace_burst = 50;
    begin_test("end of session");
    server_silent[0] = 1'b1;
    send_join(SessionA, 1'b1, 1, 4'b0001);
    send_learn(SessionA, 301, 0);
    wait_init(0, 64);
    wait_requests(6, 2000);
    while (cycle < req_log[0].cycle + 450) @(posedge clk);
    count = req_log.size();
    send_session_end();
    wait_state(RCV_IDLE, 20, "end of session during recovery");
    wait_cycles(3000);
    check(req_log.size() == count && losses_seen == 0, $sformatf(
          "requests or losses after the end of session:%s", log_text(count)));
    server_silent[0] = 1'b0;
    send_join(SessionB, 1'b1, 1, 4'b0001);
    send_learn(SessionB, 101, 0);
    wait_init(1, 64);
    wait_settled(5000, "join after an end of session");
    end_test();
  endtask

  // LEAVE while waiting for the first datagram, during the init and during a backoff
  task automatic test_leave_states();
    setup_default();
    setup.request_timeout = 300;
    setup.backoff = 2000;
    begin_test("leave from every state");
    send_join(SessionA, 1'b1, 1, 4'b0001);
    wait_cycles(20);
    send_leave();
    wait_state(RCV_IDLE, 20, "leave while waiting for the first datagram");
    // The LEAVE is written with the first datagram, so it meets the init under way
    send_join(SessionA, 1'b1, 1, 4'b0001);
    wait_cycles(10);
    @(posedge clk);
    learn_valid <= 1'b1;
    learn <= '{SessionA, 101, '0, SRC_LINE_A};
    cmd <= '{leave_session: 1'b1, default: '0};
    @(posedge clk);
    learn_valid <= 1'b0;
    cmd <= '0;
    wait_state(RCV_IDLE, 20, "leave during the init");
    wait_cycles(100);
    check(inits_seen == 0 && req_log.size() == 0, "init or request after a leave during the init");
    server_silent[0] = 1'b1;
    send_join(SessionA, 1'b1, 1, 4'b0001);
    send_learn(SessionA, 101, 0);
    wait_init(0, 64);
    wait_requests(1, 200);
    wait_cycles(500);
    send_leave();
    wait_state(RCV_IDLE, 20, "leave during a backoff");
    wait_cycles(3000);
    check(req_log.size() == 1 && losses_seen == 0, $sformatf(
          "requests after a leave during a backoff:%s", log_text(0)));
    end_test();
  endtask


  // Hold is full and retry work above next finds no cells: the part at next is still re-sent. With
  // six ranges the table has free entries, with eight it is full.
  task automatic test_full_hold_retry(int unsigned ranges);
    bit resent;
    setup_default();
    setup.request_timeout = 400;
    setup.backoff = 100;
    setup.attempts = 3;
    setup.pace_burst = 50;
    begin_test($sformatf("retry at next with hold full, %0d ranges", ranges));
    tight_timing = 1'b0;
    for (int n = 0; n < SERVERS; n++) server_silent[n] = 1'b1;
    hold_force = 1'b1;
    hold_force_value = HOLD_CELLS;
    send_join(SessionA, 1'b1, 1, 4'b0001);
    send_learn(SessionA, seq_t'(50 * ranges + 1), 0);
    wait_init(0, 64);
    wait_requests(ranges, 500);
    hold_force_value = 0;
    wait_cycles(200);

    // A late fill keeps the range at next from timing out with the others
    inject(10, 10);
    wait_cycles(20);
    live_gap(20, 5);
    wait_cycles(2000);
    resent = 1'b0;
    foreach (req_log[i]) if (req_log[i].retry && req_log[i].request.first == 1) resent = 1'b1;
    check(resent, $sformatf("the part at next was not re-sent with hold full:%s", log_text(ranges)
          ));
    end_test();
  endtask

  task automatic test_random();
    setup_default();
    setup.tick_cycles = 40;
    setup.pace_rate = 16;
    setup.pace_burst = 96;
    setup.pace_outstanding = 3;
    setup.request_timeout = 4000;
    setup.backoff = 400;
    setup.attempts = 2;
    begin_test("random");
    tight_timing = 1'b0;
    tready_percent = 70;
    lost_ready_percent = 60;
    query_ready_percent = 60;
    answer_delay = 3;
    refusing_permille = 1;
    stall_permille = 1;
    server_drop[0] = 8;
    server_shuffle[0] = 1'b1;
    server_rtt[0] = 150;
    server_spread[0] = 3;
    server_drop[1] = 25;
    server_rtt[1] = 220;
    server_silent[2] = 1'b1;
    server_budget[3] = 150;
    server_rtt[3] = 100;
    send_join(SessionA, 1'b1, 1, 4'b1111);
    send_learn(SessionA, 2001, 0);
    wait_init(0, 64);
    for (int gap = 0; gap < 10; gap++) begin
      seq_t first;
      int unsigned length;
      wait_cycles(3000 + below(3000));
      first  = head_model + seq_t'(5 + below(30));
      length = 1 + below(60);
      add_gap(first, first + seq_t'(length) - 1, first + seq_t'(length + below(40)));
    end
    wait_settled(600000, "random recovery");
    end_test();
  endtask




  // ---------------------------------------------------------------------------------------------
  // Sequence

  string only;

  // Tests named in +test=, separated by commas
  function automatic bit selected(string name);
    string item;
    if (only == "") return 1'b1;
    item = "";
    for (int i = 0; i <= only.len(); i++) begin
      if (i == only.len() || only[i] == ",") begin
        if (item == name) return 1'b1;
        item = "";
      end else begin
        item = {item, only.substr(i, i)};
      end
    end
    return 1'b0;
  endfunction

  initial begin
    int unsigned seed;
    int unsigned worst;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("test=%s", only)) only = "";
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    passed = 0;
    failed = 0;
    test_name = "reset";
    cmd = '0;
    session_end = 1'b0;
    learn_valid = 1'b0;
    learn = '0;
    adopt_valid = 1'b0;
    adopt = '0;
    msg_valid = 1'b0;
    msg = '0;
    header_valid = 1'b0;
    header = '0;
    done_valid = 1'b0;
    done = '0;
    setup_default();
    cfg = setup;
    model_reset();

    // Make a falling edge on rst_ni even where the random initial value is low
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;

    if (selected("join")) test_join();
    if (selected("tokens")) test_tokens();
    if (selected("request_sizes")) test_request_sizes();
    if (selected("frame")) test_frame();
    if (selected("window")) test_window();
    if (selected("admission")) test_admission();
    if (selected("room_lag")) test_room_lag();
    if (selected("outstanding")) test_outstanding();
    if (selected("timeouts_at_next")) test_timeouts_at_next();
    if (selected("slots")) test_slots();
    if (selected("freeze_and_wrap")) test_freeze_and_wrap();
    if (selected("partial")) test_partial();
    if (selected("busy_retries")) test_busy_retries();
    if (selected("retry_queue")) test_retry_queue();
    if (selected("server_dies")) test_server_dies();
    if (selected("leave")) test_leave();
    if (selected("adopt")) test_adopt();
    if (selected("replay_port")) test_replay_port();
    if (selected("backoff_doubling")) test_backoff_doubling();
    if (selected("partial_then_dead")) test_partial_then_dead();
    if (selected("many_parts")) test_many_parts();
    if (selected("tick_zero")) test_tick_zero();
    if (selected("session_end")) test_session_end();
    if (selected("leave_states")) test_leave_states();
    if (selected("full_hold_retry")) test_full_hold_retry(6);
    if (selected("full_table_hold_retry")) test_full_hold_retry(8);
    if (selected("random")) test_random();

    // Run after the random test, so that its stream stays the one it was tuned on
    if (selected("refusal_at_next")) test_refusal_at_next();
    if (selected("connection_failure")) test_connection_failure();
    if (selected("push_at_next")) test_push_at_next();

    // Offer to first request beat
    worst = 0;
    foreach (latency_q[i]) if (latency_q[i] > worst) worst = latency_q[i];
    if (only == "") check(latency_q.size() != 0, "no latency measured");
    $display(
        "gfh_rcv: offer to first request beat, worst %0d cycles over %0d measurements (budget %0d)",
        worst, latency_q.size(), LatencyBudget);

    $display("gfh_rcv: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "gfh_rcv: %0d checks failed", failed);
    $finish;
  end

endmodule
