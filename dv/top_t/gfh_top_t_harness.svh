// Build T testbench harness

// Record one named check
function automatic void check(bit condition, string name);
  if (condition) begin
    passed++;
    $display("[%0d] check %s: pass", cycle, name);
  end else begin
    failed++;
    $display("[%0d] check %s: FAIL", cycle, name);
    stop_run(name);
  end
  $fflush();
endfunction

// End the run at its first failure, so a failing test never runs on to its watchdog
function automatic void stop_run(string reason);
  $display("[%0d] harness: stopped at the first failure: %s", cycle, reason);
  if (farm.log.size() != 0)
    $display(
        "harness: %0d requests, the first for %0d+%0d at %0d, the last for %0d+%0d at %0d",
        farm.log.size(),
        farm.log[0].first,
        farm.log[0].count,
        farm.log[0].cycle,
        farm.log[$].first,
        farm.log[$].count,
        farm.log[$].cycle
    );
  $display("gfh_top_t: %0d passed, %0d failed", passed, failed);
  $fflush();
  $fatal(1, "test %s failed", test_name);
endfunction

// Build the environment for a seed
function automatic void build_environment();
  gfh_path_t path_a, path_b;
  publisher = new(u64_t'(seed));
  path_a.dst_mac = group_mac(GROUP_A);
  path_a.src_mac = 48'h02_00_00_00_a0_01;
  path_a.vlan = -1;
  path_a.src_ip = 32'h0a01_0001;
  path_a.dst_ip = GROUP_A;
  path_a.src_port = 16'd4000;
  path_a.dst_port = PORT_A;
  path_a.option_words = 0;
  path_b = path_a;
  path_b.dst_mac = group_mac(GROUP_B);
  path_b.src_mac = 48'h02_00_00_00_b0_01;
  path_b.src_ip = 32'h0a01_0002;
  path_b.dst_ip = GROUP_B;
  path_b.dst_port = PORT_B;
  model_a = new(SRC_LINE_A, path_a, u64_t'(seed) * 3 + 1);
  model_b = new(SRC_LINE_B, path_b, u64_t'(seed) * 3 + 2);
  farm = new(publisher, u64_t'(seed) * 3 + 3);
  farm.spacing = 40;
  tcp.farm = farm;
  refmodel = new(publisher, farm);
  rng = new(u64_t'(seed) * 7 + 5);
endfunction

// Pass stimulus and output to the reference model every cycle
always @(posedge clk) begin
  while (line_a.started.size() != 0) take_frame(line_a.started.pop_front());
  while (line_b.started.size() != 0) take_frame(line_b.started.pop_front());
  while (tcp.delivered.size() != 0) take_frame(tcp.delivered.pop_front());
  while (requests_checked < farm.log.size()) begin
    check_request(farm.log[requests_checked]);
    if (farm.log[requests_checked].valid)
      check_asked_again(farm.log[requests_checked], requests_checked);
    requests_checked++;
  end
  while (out.records.size() != 0) begin
    gfh_record record;
    record = out.records.pop_front();
    records.push_back(record);
    last_progress_cycle = cycle;
    if (record.user.kind == REC_LOSS)
      $display("[%0d] LOSS record from %0d to %0d", cycle, record.user.seq, record.word());
    sample_record(record);
    refmodel.record(record);
  end
  if (rst_n) pace_tick();
end

function automatic void take_frame(gfh_frame frame);
  if (frame.source == SRC_REPLAY && frame.dgram != null)
    $display(
        "[%0d] Data message with %0d+%0d%s",
        cycle,
        frame.wire_seq,
        frame.dgram.messages.size(),
        frame.framing_error ? ", length prefix overruns" : ""
    );
  sample_frame(frame);
  refmodel.frame_received(frame);
endfunction

// Pacing and the limit in flight for each request the engine passed to the servers
function automatic void check_request(gfh_request_t entry);
  if (!entry.valid) return;
  $display("[%0d] request to server %0d for %0d+%0d", entry.cycle, entry.server, entry.first,
           entry.count);
  sample_request(entry);
  check_pacing(entry);
  check_in_flight(entry);
endfunction

// Token bucket shadow, ticking from the cycle the block leaves reset
function automatic void pace_tick();
  if (shadow_tick != 0 && cycle > reset_release_cycle
      && (cycle - reset_release_cycle) % shadow_tick == 0) begin
    shadow_tokens += shadow_rate;
    if (shadow_tokens > shadow_burst) shadow_tokens = shadow_burst;
  end
endfunction

// A request never takes more tokens than the bucket held, give or take one tick
function automatic void check_pacing(gfh_request_t entry);
  shadow_tokens -= longint'(entry.count);
  if (entry.count > shadow_burst) begin
    pacing_errors++;
    $display("harness: ERROR request for %0d messages above the burst %0d", entry.count,
             shadow_burst);
  end
  if (shadow_tokens < -longint'(shadow_rate)) begin
    pacing_errors++;
    $display("harness: ERROR request for %0d messages overdraws the bucket (%0d)", entry.count,
             shadow_tokens);
    shadow_tokens = 0;
  end
endfunction

function automatic bit ended_between(u64_t from, u64_t to);
  foreach (tcp.end_cycles[i]) if (tcp.end_cycles[i] >= from && tcp.end_cycles[i] < to) return 1'b1;
  return 1'b0;
endfunction

// Requests that are surely in flight: sent within the timeout, nothing of their range seen since
function automatic void check_in_flight(gfh_request_t entry);
  int unsigned in_flight = 0;
  foreach (farm.log[i]) begin
    gfh_request_t older = farm.log[i];
    bit seen = 1'b0;
    if (!older.valid || older.cycle >= entry.cycle || i == farm.log.size() - 1) continue;
    if (older.cycle + u64_t'(timeout_cycles) <= entry.cycle) continue;

    // A reset, a join or a leave cancels what was in flight, and so does a new session
    if (older.cycle <= reset_release_cycle || older.cycle <= cancel_cycle
        || older.session != entry.session)
      continue;

    // A failed or closed connection ends every request on it
    if (ended_between(older.cycle, entry.cycle)) continue;
    for (u64_t seq = older.first; seq < older.first + older.count && !seen; seq++)
    if (refmodel.copies.exists(older.session) && refmodel.copies[older.session].exists(seq))
      foreach (refmodel.copies[older.session][seq][k])
      if (refmodel.copies[older.session][seq][k].frame.first_cycle < entry.cycle) seen = 1'b1;
    if (!seen) in_flight++;
  end
  if (in_flight + 1 > shadow_outstanding) begin
    pacing_errors++;
    $display("harness: ERROR request at %0d makes %0d in flight, limit %0d", entry.cycle,
             in_flight + 1, shadow_outstanding);
  end
endfunction


// A request ends before its deadline only once a copy of a sequence in its range has arrived
// or its connection has ended, so a sequence with no copy yet is asked again only after the
// deadline of the request that covers it. The deadline starts a few cycles before the request's
// frame leaves.
localparam int unsigned AskLag = 32;
int unsigned timeout_of[int];

function automatic void check_asked_again(gfh_request_t entry, int index);
  timeout_of[index] = timeout_cycles;
  foreach (farm.log[i]) begin
    gfh_request_t older = farm.log[i];
    u64_t first, last;
    int unsigned timeout;
    if (!older.valid || older.cycle >= entry.cycle || i == index) continue;
    timeout = timeout_of.exists(i) && timeout_of[i] < timeout_cycles ? timeout_of[i] :
        timeout_cycles;
    if (older.cycle + u64_t'(timeout) <= entry.cycle + AskLag) continue;
    if (older.cycle <= reset_release_cycle || older.cycle <= cancel_cycle
        || older.session != entry.session)
      continue;
    if (ended_between(older.cycle, entry.cycle)) continue;
    first = older.first > entry.first ? older.first : entry.first;
    last = older.first + older.count < entry.first + entry.count ?
        older.first + older.count : entry.first + entry.count;
    for (u64_t seq = first; seq < last; seq++) begin
      bit arrived = 1'b0;
      if (refmodel.copies.exists(entry.session) && refmodel.copies[entry.session].exists(seq))
        foreach (refmodel.copies[entry.session][seq][k])
        if (refmodel.copies[entry.session][seq][k].frame.first_cycle < entry.cycle) arrived = 1'b1;
      if (arrived) continue;
      pacing_errors++;
      $display("harness: ERROR request for %0d+%0d at %0d asks again for %0d, %s %0d+%0d at %0d",
               entry.first, entry.count, entry.cycle, seq, "covered by", older.first, older.count,
               older.cycle);
      break;
    end
  end
endfunction

// Power-up: clock the block from its random state with rst_ni high, so that its reset
// synchronizer holds a defined level, then assert reset as a real one, at a random phase. The
// design's assertions are off until then, since no invariant holds before the first reset.
task automatic power_up();
  repeat (3) @(posedge clk);
  #(0.25 + 0.5 * real'(rng.below(3)));
  rst_n = 1'b0;
  $asserton;
endtask

initial $assertoff;

function automatic logic [17:0] reset_low_outputs();
  return {
    line_a_tready,
    line_b_tready,
    tcp_tx_tvalid,
    tcp_rx_tready,
    tcp_open_valid,
    tcp_close,
    out_tvalid,
    dram_awvalid,
    dram_wvalid,
    dram_bready,
    dram_arvalid,
    dram_rready,
    csr_awready,
    csr_wready,
    csr_bvalid,
    csr_arready,
    csr_rvalid,
    irq
  };
endfunction

function automatic void reset_error(string text);
  reset_errors++;
  if (reset_errors <= 5) $display("[%0d] harness: ERROR %s", cycle, text);
endfunction

// In reset from the fall of rst_ni to the second rising edge after it rises
always @(negedge rst_n) begin
  reset_count++;
  in_reset = 1'b1;
  #0.1;
  if (reset_low_outputs() !== '0)
    reset_error($sformatf("outputs %b not low right after rst_ni fell", reset_low_outputs()));
end

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    reset_edges <= 0;
  end else if (reset_count != 0 && reset_edges < 3) begin
    reset_edges <= reset_edges + 1;
    if (reset_edges == 1) begin
      in_reset <= 1'b0;
      reset_release_cycle = cycle + 1;

      // Registers are back at their reset values
      shadow_tokens = 0;
      shadow_rate = 6;
      shadow_burst = 512;
      shadow_tick = 600;
      shadow_outstanding = 8;
      timeout_cycles = 60_000;
    end
  end
end

// Every ready and valid output and irq_o low in reset, the receivers ready and the control
// outputs known after it
always @(posedge clk) begin
  if (in_reset) begin
    if (reset_low_outputs() !== '0)
      reset_error($sformatf("outputs %b not low in reset", reset_low_outputs()));
  end else if (reset_count != 0 && rst_n && reset_edges >= 3) begin
    if ({line_a_tready, line_b_tready} !== 2'b11)
      reset_error("a line receiver is not ready after reset");
    if ($isunknown(
            {
              tcp_tx_tvalid,
              tcp_rx_tready,
              tcp_open_valid,
              tcp_close,
              out_tvalid,
              dram_awvalid,
              dram_wvalid,
              dram_arvalid,
              dram_bready,
              dram_rready,
              csr_bvalid,
              csr_rvalid,
              irq
            }
        ))
      reset_error("a control output is unknown");
  end
end

// Stop at the first finding of a model or of the request and reset checks
always @(posedge clk) begin
  automatic string finding = "";
  if (out.protocol_errors != 0) finding = "output stream protocol";
  else if (tcp.protocol_errors != 0) finding = "TCP engine port protocol";
  else if (tcp.session_errors != 0) finding = "session messages";
  else if (line_a.protocol_errors + line_b.protocol_errors != 0) finding = "receiver ready";
  else if (csr.protocol_errors != 0) finding = "register port protocol";
  else if (dram.errors != 0) finding = "DRAM protocol and hazards";
  else if (farm.errors != 0) finding = "requests";
  else if (pacing_errors != 0) finding = "request pacing and size";
  else if (reset_errors != 0) finding = "reset values of outputs";
  if (finding != "") begin
    failed++;
    stop_run(finding);
  end
end

// Whether the server still owes Data messages on the connection
function automatic bit answers_owed();
  foreach (tcp.items[i]) if (tcp.items[i].frame != null) return 1'b1;
  return 1'b0;
endfunction

// Round trips of the replay session before the first request, the login at the join
function automatic int unsigned session_round_trips();
  return 1;
endfunction

// Longest wait for a record, at least twice the request timeout in force
function automatic u64_t progress_limit();
  return stall_limit > 2 * u64_t'(timeout_cycles) ? stall_limit : 2 * u64_t'(timeout_cycles);
endfunction

// Stop a run whose output has stalled while published messages remain to be delivered. The
// answer at N comes behind every answer that the server owes on the connection, so the limit
// counts only from the end of those.
always @(posedge clk) begin
  if (stall_limit != 0 && refmodel.phase inside {PHASE_WAIT_SESSION, PHASE_ACTIVE}
      && !out.hold_off && publisher.current != null && !answers_owed()
      && refmodel.next_seq < publisher.current.next_seq) begin
    if (cycle - last_progress_cycle > progress_limit()) begin
      $display("harness: ERROR no output record for %0d cycles, output at sequence %0d of %0d",
               progress_limit(), refmodel.next_seq, publisher.current.next_seq);
      failed++;
      stop_run("output progress");
    end
  end else last_progress_cycle = cycle;
end

// Watchdog for a run that hangs
always @(posedge clk) begin
  if (max_cycles != 0 && cycle > max_cycles) begin
    $display("harness: ERROR watchdog expired at cycle %0d in test %s", cycle, test_name);
    failed++;
    stop_run("watchdog");
  end
end

// Replay port monitor. It parses both byte streams from the ports alone and keeps a log of
// opens, closes, state changes and whole session messages, which the tests read back.
typedef enum int {
  PORT_OPEN,
  PORT_CLOSE,
  PORT_STATE,
  PORT_CLIENT,
  PORT_SERVER
} port_event_e;

typedef struct {
  u64_t         cycle;
  port_event_e  kind;
  int           server;
  logic [1:0]   state;
  byte unsigned message_type;
  int           length;
  session_t     session;
  u64_t         first;
  int unsigned  count;
  int           pending;
  byte unsigned pending_type;
} port_event_t;

localparam byte unsigned MSG_LOGIN = 8'h4c;
localparam byte unsigned MSG_REQUEST = 8'h52;
localparam byte unsigned MSG_LOGOUT = 8'h4f;
localparam byte unsigned MSG_DATA = 8'h53;
localparam byte unsigned MSG_HEARTBEAT = 8'h48;
localparam int unsigned DATA_HEADER_SPLITS = 24;

port_event_t port_log[$];
bytes_t client_bytes;
bytes_t server_bytes;
logic [1:0] port_state_q = 2'd0;
int port_server = -1;
int server_start_lane;
int server_splits[$];

// Data messages by the lane of their first and last byte, and by where a beat ends inside their
// length, type and house header
int unsigned data_start_lanes[LINE_KEEP_WIDTH];
int unsigned data_end_lanes[LINE_KEEP_WIDTH];
int unsigned data_splits[DATA_HEADER_SPLITS];

function automatic int server_at(logic [31:0] ip, logic [15:0] port);
  foreach (farm.servers[i]) if (farm.servers[i].ip == ip && farm.servers[i].port == port) return i;
  return -1;
endfunction

function automatic void port_event(port_event_e kind, byte unsigned message_type,
                                   const ref bytes_t message);
  port_event_t entry;
  entry.cycle = cycle;
  entry.kind = kind;
  entry.server = port_server;
  entry.state = tcp_state;
  entry.message_type = message_type;
  entry.length = message.size() >= 2 ? int'(get_bytes(message, 0, 2)) : 0;
  entry.session = '0;
  entry.first = 0;
  entry.count = 0;
  entry.pending = client_bytes.size();
  entry.pending_type = client_bytes.size() >= 3 ? client_bytes[2] : 8'h00;
  if (kind == PORT_CLIENT && message_type inside {MSG_LOGIN, MSG_REQUEST} && message.size() >= 13)
    entry.session = {get_bytes(message, 3, 8), 16'(get_bytes(message, 11, 2))};
  if (kind == PORT_CLIENT && message_type == MSG_REQUEST && message.size() >= 23) begin
    entry.first = get_bytes(message, 13, 8);
    entry.count = int'(get_bytes(message, 21, 2));
  end
  port_log.push_back(entry);
endfunction

// Take one byte of the server stream, with whether the beat ends after it
function automatic void server_byte(byte unsigned value, int lane, bit beat_ends);
  if (server_bytes.size() == 0) begin
    server_start_lane = lane;
    server_splits.delete();
  end
  server_bytes.push_back(value);
  if (server_bytes.size() < 3 || server_bytes.size() != int'(get_bytes(
          server_bytes, 0, 2
      )) + 2) begin
    if (beat_ends) server_splits.push_back(server_bytes.size());
    return;
  end
  if (server_bytes[2] == MSG_DATA) begin
    data_start_lanes[server_start_lane]++;
    data_end_lanes[lane]++;
    foreach (server_splits[i])
    if (server_splits[i] < DATA_HEADER_SPLITS) data_splits[server_splits[i]]++;
  end
  port_event(PORT_SERVER, server_bytes[2], server_bytes);
  server_bytes.delete();
endfunction

always @(posedge clk) begin
  bytes_t none, message;
  if (rst_n) begin
    // Client bytes, cut into messages
    if (tcp_tx_tvalid && tcp_tx_tready)
      for (int i = 0; i < LINE_KEEP_WIDTH; i++) begin
        if (!tcp_tx_tkeep[i]) continue;
        client_bytes.push_back(tcp_tx_tdata[8*i+:8]);
        if (client_bytes.size() >= 3 && client_bytes.size() == int'(get_bytes(
                client_bytes, 0, 2
            )) + 2) begin
          message = client_bytes;
          client_bytes.delete();
          port_event(PORT_CLIENT, message[2], message);
        end
      end

    // Server bytes
    if (tcp_rx_tvalid && tcp_rx_tready)
      for (int i = 0; i < LINE_KEEP_WIDTH; i++)
      if (tcp_rx_tkeep[i])
        server_byte(tcp_rx_tdata[8*i+:8], i, i == LINE_KEEP_WIDTH - 1 || !tcp_rx_tkeep[i+1]);

    // Sideband. A new connection starts both streams afresh.
    if (tcp_close) begin
      port_event(PORT_CLOSE, 0, none);
      client_bytes.delete();
      server_bytes.delete();
      port_server = -1;
    end
    if (tcp_open_valid && tcp_open_ready) begin
      port_server = server_at(tcp_open_ip, tcp_open_port);
      client_bytes.delete();
      server_bytes.delete();
      port_event(PORT_OPEN, 0, none);
    end
  end
  if (tcp_state !== port_state_q) begin
    port_event(PORT_STATE, 0, none);
    if (tcp_state != 2'd2) server_bytes.delete();
  end
  port_state_q <= tcp_state;
end
