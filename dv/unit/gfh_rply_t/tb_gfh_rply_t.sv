// Build T session client smoke testbench

module tb_gfh_rply_t;
  import gfh_pkg::*;

  localparam int unsigned WatchdogCycles = 400_000;
  localparam logic [31:0] ServerIp0 = 32'h0A00_0101;
  localparam logic [31:0] ServerIp1 = 32'h0A00_0102;
  localparam logic [15:0] ServerPort0 = 16'd7001;
  localparam logic [15:0] ServerPort1 = 16'd7002;
  localparam session_t SessionA = 80'h4755_4144_414C_5550_4531;
  localparam session_t SessionB = 80'h4755_4144_414C_5550_4532;

  // TCP engine states
  localparam logic [1:0] TcpClosed = 2'd0;
  localparam logic [1:0] TcpConnecting = 2'd1;
  localparam logic [1:0] TcpEstablished = 2'd2;
  localparam logic [1:0] TcpFailed = 2'd3;

  typedef byte unsigned bytes_t[$];

  // Message the block should release, with the byte of the stream that starts its Data message
  typedef struct {
    seq_t        seq;
    bytes_t      data;
    int unsigned mark;
  } expected_t;

  logic                                 clk;
  logic                                 rst_n;
  gfh_cfg_t                             cfg;
  time_t                                time_now;
  logic                                 active;
  logic                                 session_valid;
  logic           [        SERVERS-1:0] usable;
  server_t                              named_server;
  logic                                 req_valid;
  logic                                 req_ready;
  request_t                             req;
  logic           [     LINE_WIDTH-1:0] tx_tdata;
  logic           [LINE_KEEP_WIDTH-1:0] tx_tkeep;
  logic                                 tx_tvalid;
  logic                                 tx_tready;
  logic           [     LINE_WIDTH-1:0] rx_tdata;
  logic           [LINE_KEEP_WIDTH-1:0] rx_tkeep;
  logic                                 rx_tvalid;
  logic                                 rx_tready;
  logic                                 open_valid;
  logic                                 open_ready;
  logic           [               31:0] open_ip;
  logic           [               15:0] open_port;
  logic                                 close;
  logic           [                1:0] tcp_state;
  session_t                             session;
  epoch_t                               epoch;
  logic                                 replay_valid;
  logic                                 replay_ready;
  msg_beat_t                            replay;
  server_t                              server;
  logic                                 logged_in;
  logic                                 connection_failed;
  logic                                 exhausted;
  logic                                 moved;
  logic                                 replay_down;
  logic                                 dropped;
  logic                                 refusing;
  csr_rx_events_t                       rx_events;

  gfh_rply_t u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .cfg_i              (cfg),
      .time_i             (time_now),
      .active_i           (active),
      .session_valid_i    (session_valid),
      .usable_i           (usable),
      .server_i           (named_server),
      .req_valid_i        (req_valid),
      .req_ready_o        (req_ready),
      .req_i              (req),
      .tcp_tx_tdata_o     (tx_tdata),
      .tcp_tx_tkeep_o     (tx_tkeep),
      .tcp_tx_tvalid_o    (tx_tvalid),
      .tcp_tx_tready_i    (tx_tready),
      .tcp_rx_tdata_i     (rx_tdata),
      .tcp_rx_tkeep_i     (rx_tkeep),
      .tcp_rx_tvalid_i    (rx_tvalid),
      .tcp_rx_tready_o    (rx_tready),
      .tcp_open_valid_o   (open_valid),
      .tcp_open_ready_i   (open_ready),
      .tcp_open_ip_o      (open_ip),
      .tcp_open_port_o    (open_port),
      .tcp_close_o        (close),
      .tcp_state_i        (tcp_state),
      .session_i          (session),
      .epoch_i            (epoch),
      .replay_valid_o     (replay_valid),
      .replay_ready_i     (replay_ready),
      .replay_o           (replay),
      .server_o           (server),
      .logged_in_o        (logged_in),
      .connection_failed_o(connection_failed),
      .exhausted_o        (exhausted),
      .moved_o            (moved),
      .replay_down_o      (replay_down),
      .dropped_o          (dropped),
      .refusing_o         (refusing),
      .rx_events_o        (rx_events)
  );

  // Results and random source
  longint unsigned cycle = 0;
  int unsigned     passed = 0;
  int unsigned     failed = 0;
  int unsigned     rng_state = 32'h1234_5678;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned below(int unsigned bound);
    return (bound == 0) ? 0 : rnd() % bound;
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 50) $display("[%0d] gfh_rply_t: FAIL %s", cycle, what);
    end
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle    <= cycle + 1;
    time_now <= time_t'(cycle) * 3 + 64'd1000;
    if (cycle > WatchdogCycles) begin
      $display("gfh_rply_t: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "gfh_rply_t: watchdog expired");
    end
  end

  // TCP engine model
  int unsigned        rx_ready_percent = 100;
  int unsigned        rx_valid_percent = 80;
  int unsigned        replay_ready_percent = 100;
  bytes_t             rx_stream;
  int unsigned        rx_marks                   [$];
  int unsigned        sent_bytes = 0;
  time_t              mark_time                  [int unsigned];
  bytes_t             tx_stream;
  int unsigned        opens = 0;
  int unsigned        closes = 0;
  int unsigned        connect_delay = 0;
  logic        [31:0] last_open_ip;
  bit                 fail_now = 1'b0;
  int unsigned        tx_ready_percent = 70;
  bit                 tx_waiting = 1'b0;
  int unsigned        withdrawn = 0;

  // Drop the bytes of a client message that a close cut short
  function automatic void trim_tx();
    int unsigned whole = 0;
    while (tx_stream.size() >= whole + 2 &&
           tx_stream.size() >= whole + 2 + {tx_stream[whole], tx_stream[whole+1]}) begin
      whole += 2 + {tx_stream[whole], tx_stream[whole+1]};
    end
    while (tx_stream.size() > whole) void'(tx_stream.pop_back());
  endfunction

  // Send the next beat of the stream, one to eight bytes
  always @(posedge clk) begin
    if (!rst_n || close) begin
      rx_tvalid <= 1'b0;
    end else begin
      int unsigned count;
      bit          pending;
      pending = rx_tvalid && !rx_tready;
      if (rx_tvalid && rx_tready) begin
        count = $countones(rx_tkeep);
        for (int lane = 0; lane < count; lane++) begin
          foreach (rx_marks[index]) begin
            if (rx_marks[index] == sent_bytes) mark_time[sent_bytes] = time_now;
          end
          if (rx_stream.size() > 0) void'(rx_stream.pop_front());
          sent_bytes++;
        end
      end
      if (!pending) begin
        if (rx_stream.size() > 0 && below(
                100
            ) < rx_valid_percent && tcp_state == TcpEstablished) begin
          count = 1 + below(8);
          if (count > rx_stream.size()) count = rx_stream.size();
          rx_tvalid <= 1'b1;
          rx_tkeep  <= LINE_KEEP_WIDTH'((1 << count) - 1);
          for (int lane = 0; lane < LINE_KEEP_WIDTH; lane++) begin
            rx_tdata[8*lane+:8] <= (lane < count) ? rx_stream[lane] : 8'hEE;
          end
        end else begin
          rx_tvalid <= 1'b0;
        end
      end
    end
  end

  // Take client bytes, open and close connections
  always @(posedge clk) begin
    if (!rst_n) begin
      tx_tready  <= 1'b0;
      open_ready <= 1'b0;
    end else begin
      // A beat not taken stays up, unless the close withdraws it
      if (tx_waiting && !tx_tvalid) begin
        check(close, "tcp_tx beat withdrawn only by a close");
        withdrawn++;
      end
      tx_waiting = tx_tvalid && !tx_tready;
      tx_tready  <= below(100) < tx_ready_percent;
      open_ready <= below(100) < 50;
      if (tx_tvalid && tx_tready) begin
        check(tx_tkeep != '0 && (tx_tkeep & (tx_tkeep + 1'b1)) == '0, "tcp_tx tkeep contiguous");
        for (int lane = 0; lane < LINE_KEEP_WIDTH; lane++) begin
          if (tx_tkeep[lane]) tx_stream.push_back(tx_tdata[8*lane+:8]);
        end
      end
      if (open_valid && open_ready) begin
        check(tcp_state == TcpClosed, "open only while closed");
        opens++;
        last_open_ip <= open_ip;
        tcp_state <= TcpConnecting;
        connect_delay = 6;
      end else if (close) begin
        closes++;
        trim_tx();
        tcp_state <= TcpClosed;
        rx_stream.delete();
        rx_marks.delete();
      end else if (fail_now) begin
        tcp_state <= TcpFailed;
      end else if (tcp_state == TcpConnecting) begin
        if (connect_delay == 0) tcp_state <= TcpEstablished;
        else connect_delay--;
      end
    end
  end

  // Collect released messages
  expected_t   expected      [$];
  bytes_t      gathered;
  seq_t        gathered_seq;
  time_t       gathered_time;
  msg_len_t    gathered_len;
  int unsigned released = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      replay_ready <= 1'b0;
    end else begin
      replay_ready <= below(100) < replay_ready_percent;
      if (replay_valid && replay_ready) begin
        if (replay.first) begin
          gathered.delete();
          gathered_seq  = replay.desc.seq;
          gathered_time = replay.desc.ingress_time;
          gathered_len  = replay.desc.len;
          check(replay.desc.source == SRC_REPLAY && replay.desc.flags.replayed,
                "replay source and flag");
        end
        for (int lane = 0; lane < MSG_KEEP_WIDTH; lane++) begin
          if (gathered.size() < int'(gathered_len)) gathered.push_back(replay.data[8*lane+:8]);
        end
        if (replay.last) begin
          released++;
          if (expected.size() == 0) begin
            check(1'b0, $sformatf("message %0d released but none expected", gathered_seq));
          end else begin
            expected_t want;
            want = expected.pop_front();
            check(gathered_seq == want.seq, $sformatf(
                  "sequence %0d, expected %0d", gathered_seq, want.seq));
            check(gathered == want.data, $sformatf("bytes of message %0d", gathered_seq));
            check(mark_time.exists(want.mark) && gathered_time == mark_time[want.mark], $sformatf(
                  "ingress time of message %0d", gathered_seq));
          end
        end
      end
    end
  end

  // Server message builders
  function automatic bytes_t server_message(byte unsigned kind, bytes_t payload);
    bytes_t message;
    int unsigned length;
    length  = payload.size() + 1;
    message = {byte'(length >> 8), byte'(length), kind};
    return {message, payload};
  endfunction

  function automatic bytes_t session_bytes(session_t value);
    bytes_t result;
    for (int index = 0; index < 10; index++) result.push_back(value[79-8*index-:8]);
    return result;
  endfunction

  // Queue a Data message; expected messages are listed only when want is set
  task automatic send_data(session_t value, seq_t first, int unsigned messages, bit want,
                           bit truncate = 1'b0, int unsigned fixed_length = 0);
    bytes_t datagram;
    bytes_t payload;
    int unsigned mark;
    datagram = session_bytes(value);
    for (int index = 0; index < 8; index++)
      datagram.push_back(byte'(64'(first) >> (56 - 8 * index)));
    datagram.push_back(byte'(messages >> 8));
    datagram.push_back(byte'(messages));
    mark = sent_bytes + rx_stream.size();
    for (int index = 0; index < messages; index++) begin
      expected_t   entry;
      int unsigned length;
      length = (fixed_length != 0) ? fixed_length : 1 + below(60);
      payload.delete();
      for (int b = 0; b < length; b++) payload.push_back(byte'(rnd()));
      if (!(truncate && index == messages - 1)) begin
        datagram.push_back(byte'(length >> 8));
        datagram.push_back(byte'(length));
        datagram = {datagram, payload};
      end
      entry.seq  = first + seq_t'(index);
      entry.data = payload;
      entry.mark = mark;
      if (want) expected.push_back(entry);
    end
    rx_marks.push_back(mark);
    rx_stream = {rx_stream, server_message(8'h53, datagram)};
  endtask

  // Parse one client message from the engine's byte stream
  task automatic expect_client(byte unsigned kind, bytes_t payload, string what,
                               int unsigned limit = 20_000);
    int unsigned waited = 0;
    int unsigned length;
    while (tx_stream.size() < 3 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (tx_stream.size() < 3) begin
      check(1'b0, {what, ": no message"});
      return;
    end
    length = {tx_stream[0], tx_stream[1]};
    check(length == payload.size() + 1, $sformatf("%s: length %0d", what, length));
    check(tx_stream[2] == kind, $sformatf("%s: type %02x", what, tx_stream[2]));
    while (tx_stream.size() < length + 2 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    for (int index = 0; index < payload.size(); index++) begin
      check(tx_stream.size() > 3 + index && tx_stream[3+index] == payload[index], $sformatf(
            "%s: payload byte %0d", what, index));
    end
    repeat (length + 2) begin
      if (tx_stream.size() > 0) void'(tx_stream.pop_front());
    end
    $display("[%0d] gfh_rply_t: %s seen", cycle, what);
  endtask

  task automatic wait_for(ref logic signal, input string what, input int unsigned limit = 20_000);
    int unsigned waited = 0;
    while (!signal && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(signal, {what, " in time"});
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic request(seq_t first, count_t count);
    bytes_t fields;
    req_valid   <= 1'b1;
    req.session <= session;
    req.first   <= first;
    req.count   <= count;
    req.server  <= '0;
    req.epoch   <= epoch;
    @(posedge clk);
    while (!req_ready) @(posedge clk);
    req_valid <= 1'b0;
    fields = session_bytes(session);
    for (int index = 0; index < 8; index++) fields.push_back(byte'(64'(first) >> (56 - 8 * index)));
    fields.push_back(byte'(count >> 8));
    fields.push_back(byte'(count));
    expect_client(8'h52, fields, $sformatf("Request %0d+%0d", first, count));
  endtask

  task automatic drain(int unsigned limit = 50_000);
    int unsigned waited = 0;
    while ((expected.size() > 0 || rx_stream.size() > 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(40);
    check(expected.size() == 0, $sformatf(
          "%0d messages not released, %0d bytes not taken", expected.size(), rx_stream.size()));
  endtask

  bytes_t none;

  // Count connection events
  int unsigned failures_seen = 0;
  int unsigned downs_seen = 0;
  int unsigned moves_seen = 0;
  int unsigned drops_seen = 0;
  int unsigned counted_seen = 0;
  int unsigned frames_seen = 0;
  int unsigned datagrams_seen = 0;
  int unsigned cut_seen = 0;

  // Name servers as gfh_rcv does: the next usable one after a server is given up, the first after
  // REPLAY_DOWN
  always @(posedge clk) begin
    if (rst_n && replay_down) named_server <= '0;
    else if (rst_n && exhausted && server == named_server) named_server <= named_server ^ 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      failures_seen  = 0;
      downs_seen     = 0;
      moves_seen     = 0;
      drops_seen     = 0;
      counted_seen   = 0;
      frames_seen    = 0;
      datagrams_seen = 0;
      cut_seen       = 0;
    end
    if (rst_n && connection_failed) failures_seen++;
    if (rst_n && replay_down) downs_seen++;
    if (rst_n && moved) moves_seen++;
    if (rst_n && dropped) drops_seen++;
    if (rst_n && (rx_events.frame || rx_events.fail_framing || rx_events.datagram)) counted_seen++;
    if (rst_n && rx_events.frame) frames_seen++;
    if (rst_n && rx_events.datagram) datagrams_seen++;
    if (rst_n && u_dut.u_rx.done_valid_o && u_dut.u_rx.done_o.length_error) cut_seen++;
    if ($test$plusargs("trace") && (connection_failed || moved || dropped)) begin
      $display("[%0d] trace: failed %0d moved %0d dropped %0d", cycle, connection_failed, moved,
               dropped);
    end
  end

  initial begin
    int unsigned seed;
    int unsigned closes_before;
    int unsigned released_before;
    int unsigned counted_before;
    int unsigned frames_before;
    int unsigned datagrams_before;
    int unsigned cut_before;
    int unsigned moves_before;
    int unsigned failures_before;
    int unsigned withdrawn_before;
    int unsigned drops_before;
    if ($value$plusargs("seed=%d", seed)) rng_state = 32'h1234_5678 ^ (seed * 32'h9E37_79B9);
    cfg = '0;
    cfg.server[0] = '{enable: 1'b1, mac: '0, ip: ServerIp0, port: ServerPort0};
    cfg.server[1] = '{enable: 1'b1, mac: '0, ip: ServerIp1, port: ServerPort1};
    cfg.attempts = 4'd2;
    cfg.backoff = 32'd40;
    cfg.request_timeout = 32'd3000;
    active = 1'b0;
    session_valid = 1'b0;
    usable = 2'b11;
    named_server = '0;
    req_valid = 1'b0;
    req = '0;
    session = SessionA;
    epoch = 2'd1;
    tcp_state = TcpEstablished;
    rst_n = 1'b0;
    wait_cycles(5);
    rst_n = 1'b1;

    // A connection left over from before the reset is closed first
    $display("[%0d] gfh_rply_t: test leftover connection", cycle);
    wait_for(close, "close of the leftover connection");
    wait_cycles(5);
    check(opens == 0, "no open before join");

    // Join: connect to server 0 and log in with the session
    $display("[%0d] gfh_rply_t: test login", cycle);
    active = 1'b1;
    wait_cycles(30);
    check(opens == 1 && last_open_ip == ServerIp0, "open to server 0");
    check(tx_stream.size() == 0, "no Login before the session is known");
    session_valid = 1'b1;
    expect_client(8'h4C, session_bytes(SessionA), "Login");
    check(!req_ready, "no request before Login accepted");
    send_data(SessionA, 1, 2, 1'b0);
    rx_stream = {rx_stream, server_message(8'h41, session_bytes(SessionA))};
    wait_for(logged_in, "logged in");

    // Requests and replayed data at every byte offset, with heartbeats between
    $display("[%0d] gfh_rply_t: test requests and data", cycle);
    request(100, 3);
    for (int index = 0; index < 40; index++) begin
      send_data(SessionA, seq_t'(100 + 5 * index), 1 + below(5), 1'b1);
      if (below(3) == 0) rx_stream = {rx_stream, server_message(8'h48, none)};
    end
    drain();

    // Back-pressure from the replay path and a slow engine
    $display("[%0d] gfh_rply_t: test back-pressure", cycle);
    replay_ready_percent = 20;
    rx_valid_percent = 100;
    for (int index = 0; index < 40; index++) begin
      send_data(SessionA, seq_t'(1000 + 10 * index), 1 + below(10), 1'b1);
    end
    drain(200_000);
    replay_ready_percent = 100;

    // Datagrams that fill the 256-beat release buffer wait for room, and one that can never fit
    // is dropped whole
    $display("[%0d] gfh_rply_t: test largest datagrams", cycle);
    drops_before = drops_seen;
    replay_ready_percent = 50;
    send_data(SessionA, 3000, 256, 1'b1, 1'b0, 1);
    send_data(SessionA, 3256, 256, 1'b1, 1'b0, 1);
    send_data(SessionA, 3512, 1, 1'b1, 1'b0, 1450);
    send_data(SessionA, 3513, 257, 1'b0, 1'b0, 1);
    send_data(SessionA, 3770, 2, 1'b1);
    drain(200_000);
    check(drops_seen == drops_before, "datagram of 257 messages not reported as another session");
    replay_ready_percent = 100;

    // Failed framing and another session are dropped whole, and only the passed datagram of
    // another session is reported, since a failed frame counts under its first cause
    $display("[%0d] gfh_rply_t: test dropped datagrams", cycle);
    drops_before = drops_seen;
    send_data(SessionA, 5000, 3, 1'b0, 1'b1);
    send_data(SessionB, 6000, 2, 1'b0);
    send_data(SessionA, 7000, 2, 1'b1);
    drain();
    check(drops_seen == drops_before + 1, $sformatf(
          "one datagram of another session reported, saw %0d", drops_seen - drops_before));
    check(logged_in, "still logged in after dropped datagrams");

    // A failed connection is retried on the same server, then moved to the next
    $display("[%0d] gfh_rply_t: test connection failure", cycle);
    fail_now = 1'b1;
    wait_for(connection_failed, "connection failure reported");
    fail_now = 1'b0;
    check(!logged_in, "logged out by the failure");
    expect_client(8'h4C, session_bytes(SessionA), "Login after the first failure");
    check(last_open_ip == ServerIp0, "first retry on server 0");
    rx_stream = {rx_stream, server_message(8'h4A, {8'h01})};
    wait_for(moved, "move after the second failure");
    expect_client(8'h4C, session_bytes(SessionA), "Login on server 1");
    check(last_open_ip == ServerIp1, "second retry on server 1");
    check(failures_seen == 2, $sformatf("two failures, saw %0d", failures_seen));
    rx_stream = {rx_stream, server_message(8'h41, session_bytes(SessionA))};
    wait_for(logged_in, "logged in on server 1");

    // A connection lost in the middle of a Data message releases nothing of it
    $display("[%0d] gfh_rply_t: test connection lost mid-datagram", cycle);
    released_before  = released;
    counted_before   = counted_seen;
    cut_before       = cut_seen;
    rx_valid_percent = 30;
    send_data(SessionA, 8000, 20, 1'b0);
    while (sent_bytes < rx_marks[$] + 200) @(posedge clk);
    fail_now = 1'b1;
    wait_for(connection_failed, "failure mid-datagram");
    fail_now = 1'b0;
    rx_valid_percent = 80;
    expect_client(8'h4C, session_bytes(SessionA), "Login after the cut datagram");
    check(released == released_before, "nothing released from the cut datagram");
    check(cut_seen == cut_before + 1, "cut datagram ends in the decoder marked as cut");
    check(counted_seen == counted_before, "cut datagram counts in no receiver counter");
    rx_stream = {rx_stream, server_message(8'h41, session_bytes(SessionA))};
    wait_for(logged_in, "logged in after the cut datagram");
    send_data(SessionA, 8100, 3, 1'b1);
    drain();

    // An unknown message type counts as a failure
    $display("[%0d] gfh_rply_t: test unknown message", cycle);
    rx_stream = {rx_stream, server_message(8'h99, {8'h00, 8'h01})};
    wait_for(connection_failed, "failure on an unknown type");
    expect_client(8'h4C, session_bytes(SessionA), "Login after the unknown type");
    rx_stream = {rx_stream, server_message(8'h41, session_bytes(SessionA))};
    wait_for(logged_in, "logged in again");

    // The server that the recovery engine names takes the connection, with no failure counted
    $display("[%0d] gfh_rply_t: test move to the named server", cycle);
    moves_before = moves_seen;
    failures_before = failures_seen;
    closes_before = closes;
    released_before = released;
    frames_before = frames_seen;
    datagrams_before = datagrams_seen;
    tx_ready_percent = 0;
    named_server = 2'd0;

    // A Data message that arrives while the engine holds the Logout back is taken whole
    wait_for(tx_tvalid, "Logout waiting on the engine");
    send_data(SessionA, 8200, 4, 1'b1);
    drain();
    check(released == released_before + 4, "Data taken whole while the Logout waits");
    check(frames_seen == frames_before + 1 && datagrams_seen == datagrams_before + 1,
          "Data while the Logout waits counted as a frame and a datagram");
    check(closes == closes_before, "no close before the Logout has gone");
    tx_ready_percent = 70;
    expect_client(8'h4F, none, "Logout before the move");
    expect_client(8'h4C, session_bytes(SessionA), "Login on the named server");
    check(last_open_ip == ServerIp0, "connected to the named server 0");
    check(moves_seen == moves_before + 1, "one move reported");
    check(failures_seen == failures_before, "no failure counted for the move");
    check(closes == closes_before + 1, "close after the Logout before the move");
    rx_stream = {rx_stream, server_message(8'h41, session_bytes(SessionA))};
    wait_for(logged_in, "logged in on the named server");

    // A failure while a Request waits on the engine withdraws it with the close
    $display("[%0d] gfh_rply_t: test failure mid-request", cycle);
    withdrawn_before = withdrawn;
    tx_ready_percent = 0;
    req_valid   <= 1'b1;
    req.session <= session;
    req.first   <= 300;
    req.count   <= 4;
    req.epoch   <= epoch;
    @(posedge clk);
    while (!req_ready) @(posedge clk);
    req_valid <= 1'b0;
    wait_cycles(5);
    check(tx_tvalid, "Request waiting on the engine");
    fail_now = 1'b1;
    wait_for(connection_failed, "failure with a Request waiting");
    fail_now = 1'b0;
    wait_for(close, "close right after the failure", 4);
    wait_cycles(2);
    check(withdrawn == withdrawn_before + 1, "waiting Request withdrawn by the close");
    tx_ready_percent = 70;
    expect_client(8'h4C, session_bytes(SessionA), "Login after the withdrawn Request");
    check(last_open_ip == ServerIp0, "reconnected to server 0");
    rx_stream = {rx_stream, server_message(8'h41, session_bytes(SessionA))};
    wait_for(logged_in, "logged in after the withdrawn Request");

    // Every usable server refuses twice: REPLAY_DOWN, then the first server again
    $display("[%0d] gfh_rply_t: test replay down", cycle);
    failures_before = failures_seen;
    fail_now = 1'b1;
    wait_for(connection_failed, "failure on server 0");
    fail_now = 1'b0;
    expect_client(8'h4C, session_bytes(SessionA), "second Login on server 0");
    rx_stream = {rx_stream, server_message(8'h4A, {8'h01})};
    expect_client(8'h4C, session_bytes(SessionA), "first Login on server 1");
    check(last_open_ip == ServerIp1, "moved to server 1");
    rx_stream = {rx_stream, server_message(8'h4A, {8'h01})};
    expect_client(8'h4C, session_bytes(SessionA), "second Login on server 1");
    check(downs_seen == 0, "no REPLAY_DOWN while server 1 has attempts left");
    rx_stream = {rx_stream, server_message(8'h4A, {8'h01})};
    expect_client(8'h4C, session_bytes(SessionA), "Login on server 0 after REPLAY_DOWN");
    check(downs_seen == 1, $sformatf("one REPLAY_DOWN, saw %0d", downs_seen));
    check(last_open_ip == ServerIp0, "back to server 0 after REPLAY_DOWN");
    check(failures_seen == failures_before + 4, $sformatf(
          "four failures, saw %0d", failures_seen - failures_before));
    rx_stream = {rx_stream, server_message(8'h41, session_bytes(SessionA))};
    wait_for(logged_in, "logged in after REPLAY_DOWN");

    // A session change logs out and logs in with the new session
    $display("[%0d] gfh_rply_t: test session change", cycle);
    closes_before = closes;
    session = SessionB;
    epoch = 2'd2;
    expect_client(8'h4F, none, "Logout at the session change");
    expect_client(8'h4C, session_bytes(SessionB), "Login with the new session");
    check(closes == closes_before + 1, "close after the Logout");
    rx_stream = {rx_stream, server_message(8'h41, session_bytes(SessionB))};
    wait_for(logged_in, "logged in with the new session");
    send_data(SessionB, 1, 4, 1'b1);
    drain();

    // A length that does not fit its type fails the connection, which closes without Logout
    $display("[%0d] gfh_rply_t: test lengths that do not fit", cycle);
    failures_before = failures_seen;
    rx_stream = {rx_stream, server_message(8'h48, {8'h00})};
    wait_for(connection_failed, "failure on a Heartbeat of length 2");
    expect_client(8'h4C, session_bytes(SessionB), "Login after the long Heartbeat");
    rx_stream = {rx_stream, server_message(8'h41, {session_bytes(SessionB), 8'h00})};
    wait_for(connection_failed, "failure on a Login accepted of length 12");
    expect_client(8'h4C, session_bytes(SessionB), "Login after the long Login accepted");
    rx_stream = {rx_stream, server_message(8'h4A, {8'h01, 8'h02})};
    wait_for(connection_failed, "failure on a Login rejected of length 3");
    expect_client(8'h4C, session_bytes(SessionB), "Login after the long Login rejected");
    rx_stream = {rx_stream, server_message(8'h41, session_bytes(SessionB))};
    wait_for(logged_in, "logged in before the short Data");
    rx_stream = {rx_stream, server_message(8'h53, session_bytes(SessionB))};
    wait_for(connection_failed, "failure on a Data message of length 11");
    expect_client(8'h4C, session_bytes(SessionB), "Login after the short Data");
    check(failures_seen == failures_before + 4, $sformatf(
          "four failures, saw %0d", failures_seen - failures_before));

    // Data before Login accepted is skipped without a failure or a release
    $display("[%0d] gfh_rply_t: test data before login accepted", cycle);
    failures_before = failures_seen;
    released_before = released;
    drops_before = drops_seen;
    send_data(SessionB, 50, 3, 1'b0);
    wait_cycles(200);
    rx_stream = {rx_stream, server_message(8'h41, session_bytes(SessionB))};
    wait_for(logged_in, "logged in after early Data");
    send_data(SessionB, 60, 2, 1'b1);
    drain();
    check(failures_seen == failures_before && released == released_before + 2 &&
            drops_seen == drops_before, "early Data skipped with no failure, drop or release");

    // Data sent as soon as the connection is established, before Login, is skipped whole
    $display("[%0d] gfh_rply_t: test data at once on a new connection", cycle);
    fail_now = 1'b1;
    wait_for(connection_failed, "failure before the early Data");
    fail_now = 1'b0;
    wait_for(close, "close before the early Data");
    wait_cycles(2);
    failures_before = failures_seen;
    released_before = released;
    rx_valid_percent = 100;
    send_data(SessionB, 70, 4, 1'b0);
    expect_client(8'h4C, session_bytes(SessionB), "Login after the early Data");
    rx_stream = {rx_stream, server_message(8'h41, session_bytes(SessionB))};
    wait_for(logged_in, "logged in after Data at once");
    send_data(SessionB, 80, 2, 1'b1);
    drain();
    rx_valid_percent = 80;
    check(failures_seen == failures_before && released == released_before + 2,
          "Data at once skipped with no failure or release");

    // A Login left unanswered fails the connection, which closes without Logout
    $display("[%0d] gfh_rply_t: test login timeout", cycle);
    failures_before = failures_seen;
    fail_now = 1'b1;
    wait_for(connection_failed, "failure before the unanswered Login");
    fail_now = 1'b0;
    expect_client(8'h4C, session_bytes(SessionB), "Login left unanswered");
    wait_for(connection_failed, "failure on the Login timeout", 3200);
    expect_client(8'h4C, session_bytes(SessionB), "Login after the timeout");
    check(failures_seen == failures_before + 2, "Login timeout counted as a failure");

    // A leave while the Login awaits its answer logs out before the close
    $display("[%0d] gfh_rply_t: test leave during login", cycle);
    closes_before = closes;
    active = 1'b0;
    expect_client(8'h4F, none, "Logout at leave during login");
    wait_cycles(50);
    check(closes == closes_before + 1, "close after the Logout at leave during login");
    active = 1'b1;
    wait_cycles(30);
    expect_client(8'h4C, session_bytes(SessionB), "Login after the join");
    rx_stream = {rx_stream, server_message(8'h41, session_bytes(SessionB))};
    wait_for(logged_in, "logged in after the join");

    // Leave: log out and close
    $display("[%0d] gfh_rply_t: test leave", cycle);
    closes_before = closes;
    active = 1'b0;
    expect_client(8'h4F, none, "Logout at leave");
    wait_cycles(50);
    check(closes == closes_before + 1, "close after the Logout at leave");
    check(tcp_state == TcpClosed && !logged_in, "closed after leave");

    $display("gfh_rply_t: %0d messages released, %0d opens", released, opens);
    $display("gfh_rply_t: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
