// Tests of the build T testbench

// Common steps
task start(logic [SERVERS-1:0] servers = 4'b0011, int round_trip = 1_200);
  apply_reset();
  prime_receivers();
  configure(servers, round_trip);
  publisher.start_session(gfh_publisher::session_name(seed * 100 + publisher.sessions.size()));
endtask

// Publish messages that only the servers carry
function void prepublish(int messages);
  for (int i = 0; i < messages; i++) void'(publisher.new_message(publisher.draw_length()));
endfunction

// Join at the live head, announce it with a heartbeat and wait for cut-through
task go_live(logic [SERVERS-1:0] servers = 4'b0011);
  bit reached;
  join_session(1'b1, '0, publisher.current.next_seq, servers);
  wait_cycles(32);
  feed_heartbeat();
  wait_cycles(400);
  feed(8, 4, 200);
  wait_state(STATE_LIVE, 200_000, reached);
  check(reached, "block reached LIVE");
  check(tcp.accept_delivered && tcp.state == 2, "connected and logged in by LIVE");
endtask

// Keep heartbeats going so a lost tail is seen, until everything published is out
task expect_complete(u64_t limit);
  u64_t target = publisher.current.next_seq;
  u64_t begin_cycle = cycle;
  while (refmodel.next_seq < target && cycle - begin_cycle < limit) begin
    feed_heartbeat();
    wait_cycles(600);
  end
  wait_lines_idle();
  wait_cycles(2_000);
  refmodel.finish(target, 1'b0);
  check(refmodel.next_seq == target, $sformatf(
        "output reached sequence %0d (at %0d)", target, refmodel.next_seq));
endtask

task expect_irq_status(int bit_index, bit expected, string name);
  logic [31:0] status;
  read(REG_IRQ_STATUS, status);
  check(status[bit_index] == expected, $sformatf("IRQ_STATUS.%s is %0d", name, expected));
endtask

function int requests_to(int server);
  int count = 0;
  foreach (farm.log[i]) if (farm.log[i].valid && farm.log[i].server == server) count++;
  return count;
endfunction

// Requests to a server ask only for what had not arrived a while before
function void check_retry_exact(int server);
  int overlap = 0;
  foreach (farm.log[i]) begin
    gfh_request_t entry = farm.log[i];
    if (!entry.valid || entry.server != server) continue;
    for (u64_t seq = entry.first; seq < entry.first + entry.count; seq++)
    if (entry.cycle > 2_000 && refmodel.stored_before(
            entry.session, seq, entry.cycle - 2_000
        )) begin
      overlap++;
      break;
    end
  end
  check(overlap == 0, $sformatf("retries ask only for the unfilled range (%0d overlap)", overlap));
endfunction

// Parts re-sent on a new connection go out in sequence order
function void check_resent_in_order(u64_t after);
  int   disorder = 0;
  int   resent = 0;
  u64_t previous = 0;
  foreach (farm.log[i]) begin
    bit again = 1'b0;
    if (!farm.log[i].valid || farm.log[i].cycle < after) continue;
    foreach (farm.log[j])
    if (farm.log[j].valid && farm.log[j].cycle < after && farm.log[i].first >= farm.log[j].first
          && farm.log[i].first < farm.log[j].first + farm.log[j].count)
      again = 1'b1;
    if (!again) continue;
    resent++;
    if (farm.log[i].first < previous) disorder++;
    previous = farm.log[i].first;
  end
  check(resent != 0 && disorder == 0, $sformatf(
        "%0d parts re-sent on the new connection, in sequence order (%0d not)", resent, disorder));
endfunction

// Reset with a register read, a write, its read-back and a frame on each line waiting, so that
// each is presented in the first cycle after reset
task reset_with_access(int cycles, string when);
  logic [31:0] enable;
  int unsigned id_ticket, write_ticket, back_ticket, frames_a, frames_b;
  gfh_datagram dgram = new();
  #(0.25 + 0.5 * real'(rng.below(3)));
  rst_n = 1'b0;
  repeat (cycles) @(posedge clk);
  line_a.flush();
  line_b.flush();
  tcp.block_reset();
  refmodel.reset();

  // Queue the accesses and the frames while in reset
  dgram.session = '0;
  dgram.seq = 1;
  dgram.kind = DG_HEARTBEAT;
  frames_a = line_a.frames_sent;
  frames_b = line_b.frames_sent;
  line_a.schedule(model_a.frame(dgram, 0));
  line_b.schedule(model_b.frame(dgram, 0));
  enable = 32'(rng.range(1, 32'h7ff));
  id_ticket = csr.push(1'b0, REG_ID, '0, '0);
  write_ticket = csr.push(1'b1, REG_IRQ_ENABLE, enable, 4'hf);
  back_ticket = csr.push(1'b0, REG_IRQ_ENABLE, '0, '0);
  #0.5;
  rst_n = 1'b1;
  $display("[%0d] reset %s released with accesses waiting", cycle, when);

  // Check each access and that the lines were taken
  while (csr.completed_count <= back_ticket) wait_cycles(1);
  check(csr.done[id_ticket].data == 32'h4746_4854 && csr.done[id_ticket].response == 0, $sformatf(
        "ID read in the first cycle after the reset %s", when));
  check(csr.done[write_ticket].response == 0, $sformatf(
        "write in the first cycle after the reset %s answered OKAY", when));
  check(csr.done[back_ticket].data == enable && csr.done[back_ticket].response == 0, $sformatf(
        "write after the reset %s took effect (%h)", when, csr.done[back_ticket].data));
  wait_lines_idle();
  check(line_a.frames_sent > frames_a && line_b.frames_sent > frames_b, $sformatf(
        "line frames taken right after the reset %s", when));
endtask

// Reset alone: outputs low in reset, nothing opened or sent after it
task test_reset_only();
  logic [31:0] value;
  apply_reset(20);
  wait_cycles(200);
  read(REG_ID, value);
  check(value == 32'h4746_4854, $sformatf("ID reads GFHT (%h)", value));
  read(REG_STATUS, value);
  check(value == 0, "STATUS is zero after reset");
  check(records.size() == 0, "no output record");
  check(tcp.opens == 0 && tcp.tx_bytes == 0, "no connection opened and no byte sent");
  check(dram.reads_accepted + dram.writes_accepted == 0, "no DRAM access");
  check(irq == 1'b0, "irq low");
  reset_with_access(3, "alone");
  wait_cycles(50);
  check(records.size() == 0 && tcp.opens == 0, "second reset leaves the block quiet");
  check(dram.reads_accepted + dram.writes_accepted == 0, "no DRAM access after the second reset");
endtask

// Accesses in the first cycle after reset, then the block connects, logs in and goes live
task test_reset_first_cycle();
  apply_reset();
  publisher.start_session(gfh_publisher::session_name(seed));
  reset_with_access(4, "from idle");
  configure();
  go_live();
  feed(40, 4, 150);
  expect_complete(200_000);
  check(tcp.opens_to[0] == 1 && tcp.logins_to[0] == 1, "one connection and one login");
endtask

// Reset while the connection carries a backlog, then a clean restart at the live head. The
// engine keeps its connection and its queued bytes, so the block must close it before it opens
// its own and discard what arrives meanwhile.
task test_reset_mid_traffic();
  u64_t dram_before;
  int unsigned closes_before, opens_before;
  start();
  prepublish(3_000);
  out.ready_percent = 60;
  dram.set_backpressure(70, 70, 1, 200);
  join_session(1'b1, '0, 1, 4'b0011);
  fork
    feed(400, 5, 120);
  join_none
  while (tcp.data_sent < 4 && cycle < 400_000) wait_cycles(16);
  wait_cycles(rng.below(400));
  stop_feeds();
  $display("[%0d] reset in mid-traffic: %0d records, %0d Data messages, connection %0d", cycle,
           records.size(), tcp.data_sent, tcp.state);
  check(tcp.state == 2 && tcp.items.size() != 0, "reset falls while the connection carries data");
  records.delete();
  closes_before = tcp.closes;
  opens_before  = tcp.opens;
  reset_with_access(5, "in mid-traffic");
  dram_before = dram.writes_accepted + dram.reads_accepted;

  // Nothing that was in flight before the reset comes out after it
  wait_cycles(2_000);
  check(records.size() == 0 && tcp.opens == opens_before, "no record and no open after the reset");
  check(dram.writes_accepted + dram.reads_accepted == dram_before,
        "no DRAM access after the reset");
  configure();
  publisher.start_session(gfh_publisher::session_name(seed + 7000));
  go_live();
  check(tcp.closes > closes_before, "the old connection was closed before the new open");
  feed(100, 4, 150);
  expect_complete(200_000);
endtask

// Join at the head and stay live
task test_live_basic();
  start();
  go_live();
  feed(60, 4, 200);
  expect_complete(100_000);
  check(tcp.logins_to[0] == 1 && requests_to(0) == 0, "logged in once, nothing requested");
endtask

// Late join: the backlog comes over the replay session
task test_join_backlog();
  start();
  prepublish(400);
  join_session(1'b1, '0, 1, 4'b0011);
  feed(150, 4, 300);
  expect_complete(600_000);
  check(refmodel.replayed_messages > 0, "backlog came from replay");
  check(tcp.opens == 1 && tcp.logins_to[0] == 1, "one connection and one login for the session");
endtask

// Catch-up of a 10,000-message backlog, live 2/us, pace 6/us, 20 us round trip
task test_catchup();
  bit reached;
  u64_t join_accepted;
  start(4'b0011, 12_000);
  tcp.connect_cycles = 6_000;
  write(REG_REQUEST_TIMEOUT, 120_000);
  write(REG_TICK_CYCLES, 600);
  write(REG_PACE_RATE, 6);
  write(REG_PACE_BURST, 512);
  write(REG_PACE_OUTSTANDING, 8);
  publisher.min_length = 32;
  publisher.max_length = 64;
  prepublish(10_000);
  join_session(1'b1, '0, 1, 4'b0011);
  join_accepted = last_command_accepted();
  fork
    feed(6_000, 1, 300);
  join_none
  wait_state(STATE_LIVE, 1_900_000, reached);
  check(reached, "block reached LIVE");
  stop_feeds();
  check_catchup(join_accepted);
  expect_complete(400_000);
endtask

// R13: a gap during the day is requested on the session logged in at join
task test_gap_request();
  gfh_datagram beyond;
  gfh_frame frame_a, frame_b;
  u64_t start_cycle, request_cycle;
  int unsigned opens_before, logins_before;
  int figure;
  start();
  write(REG_GAP_WAIT, 1_200);
  go_live();
  wait_cycles(3_000);
  feed(5, 4, 200);
  wait_lines_idle();
  opens_before  = tcp.opens;
  logins_before = tcp.logins_to[0];
  void'(publisher.datagram(3));
  beyond  = publisher.datagram(3);
  frame_a = model_a.frame(beyond, cycle);
  frame_b = model_b.frame(beyond, cycle);
  line_a.schedule(frame_a);
  line_b.schedule(frame_b);
  while (farm.log.size() == 0 && cycle < frame_a.not_before + 20_000) wait_cycles(1);
  wait_lines_idle();
  start_cycle = frame_a.byte_cycle(frame_a.payload_offset + beyond.message_offset[0]);
  if (frame_b.ended()) begin
    u64_t other = frame_b.byte_cycle(frame_b.payload_offset + beyond.message_offset[0]);
    if (other < start_cycle) start_cycle = other;
  end
  check(farm.log.size() != 0, "a request was sent");
  check(tcp.opens == opens_before && tcp.logins_to[0] == logins_before,
        "the request went out on the session logged in at join");
  if (farm.log.size() != 0) begin
    request_cycle = farm.log[0].cycle;
    figure = int'(request_cycle - start_cycle);
    $display("gap request on the open session: %0d cycles, bound %0d", figure, 1_200 + 16);
    check(figure <= 1_200 + 16, $sformatf("gap request within GAP_WAIT + 16 (%0d)", figure));
  end
  feed(10, 4, 200);
  expect_complete(200_000);
endtask

// R7: a long output stall during a gap recovery, with the replay path closing the window
task test_r7_stall_during_gap();
  logic [31:0] status;
  int unsigned opens_before;
  start();
  publisher.min_length = 400;
  publisher.max_length = 600;
  go_live();
  feed(10, 2, 200);
  for (int i = 0; i < 60; i++) void'(publisher.datagram(2));
  opens_before = tcp.opens;
  out.hold_off = 1'b1;
  feed(200, 2, 200);
  wait_cycles(8 * timeout_cycles);
  $display("[%0d] output released after %0d Data messages, window closed for up to %0d cycles",
           cycle, tcp.data_sent, tcp.longest_window_closed);
  out.hold_off = 1'b0;
  expect_complete(600_000);
  check(refmodel.losses == 0, "no LOSS");
  read(REG_IRQ_STATUS, status);
  check(!status[IRQ_FAILOVER], "no failover");
  check(tcp.opens == opens_before && requests_to(1) == 0, "the connection stayed on server 0");
  check(tcp.longest_window_closed > 0, "the block closed the window during the stall");
endtask

// A server that stops answering mid-request: the connection moves to the next server
task test_server_dies();
  logic [31:0] status;
  start(4'b0011);
  write(REG_ATTEMPTS, 1);
  farm.servers[0].answer_limit = 3;
  prepublish(1_500);
  join_session(1'b1, '0, 1, 4'b0011);
  feed(100, 4, 300);
  expect_complete(800_000);
  check(requests_to(1) > 0, "requests failed over to server 1");
  check(tcp.opens_to[1] > 0 && tcp.logins_to[1] > 0, "connected and logged in to server 1");
  check(refmodel.losses == 0, "no LOSS");
  read(REG_IRQ_STATUS, status);
  check(status[IRQ_FAILOVER], "FAILOVER raised");
  check_retry_exact(1);
endtask

// The engine drops the connection inside a Data message, as FAILED or as CLOSED
task test_connection_drop(bit to_closed);
  logic [31:0] status;
  u64_t reopen;
  start(4'b0011);
  write(REG_ATTEMPTS, 3);
  tcp.drop_after_data[0] = 5;
  tcp.drop_to_closed = to_closed;
  prepublish(2_000);
  join_session(1'b1, '0, 1, 4'b0011);
  fork
    feed(100, 4, 300);
  join_none
  while (tcp.drops == 0 && cycle < 400_000) wait_cycles(16);
  check(tcp.drops == 1, "connection dropped inside a Data message");
  reopen = cycle;

  // The backoff after one failure is 600 cycles, and the engine connects in 300
  while (port_find(PORT_OPEN, reopen) < 0 && cycle < reopen + 20_000) wait_cycles(64);
  check(port_find(PORT_OPEN, reopen) >= 0, "connection opened again");
  wait_feeds();
  expect_complete(800_000);
  check(tcp.opens_to[0] >= 2 && tcp.logins_to[0] >= 2, "reconnected and logged in again");
  check(requests_to(1) == 0, "no failover after a single drop");
  check(refmodel.losses == 0, "no LOSS");
  check_resent_in_order(reopen);
  check_retry_exact(0);
  read(REG_IRQ_STATUS, status);
  check(!status[IRQ_FAILOVER], "no FAILOVER");
  check_failure_rules(to_closed ? "connection closed" : "connection failed", 1);
endtask

// The server ends the session or sends a type not in the table: the block connects again
task test_server_message_failure(bit end_of_session);
  logic [31:0] status;
  start(4'b0011);
  write(REG_ATTEMPTS, 3);
  if (end_of_session) tcp.end_after_data[0] = 4;
  else tcp.unknown_after_data[0] = 4;
  tcp.heartbeat_per_mille = 5;
  prepublish(1_500);
  join_session(1'b1, '0, 1, 4'b0011);
  feed(100, 4, 300);
  expect_complete(800_000);
  check(tcp.opens_to[0] >= 2 && tcp.logins_to[0] >= 2, "reconnected and logged in again");
  check(requests_to(1) == 0, "no failover");
  check(refmodel.losses == 0, "no LOSS");
  read(REG_IRQ_STATUS, status);
  check(!status[IRQ_FAILOVER], "no FAILOVER");
  check_failure_rules(end_of_session ? "server end of session" : "unknown type", 1);
endtask

// The first server refuses every login, the second takes the session
task test_login_refused();
  logic [31:0] status;
  start(4'b0011);
  write(REG_ATTEMPTS, 2);
  tcp.reject_logins[0] = 1_000;
  prepublish(600);
  join_session(1'b1, '0, 1, 4'b0011);
  feed(100, 4, 300);
  expect_complete(800_000);
  check(tcp.logins_to[0] == 2, $sformatf("two logins to server 0 (%0d)", tcp.logins_to[0]));
  check(requests_to(0) == 0, "nothing requested from the server that refused");
  check(tcp.logins_to[1] > 0 && requests_to(1) > 0, "logged in to server 1 and requested there");
  check(refmodel.losses == 0, "no LOSS");
  read(REG_IRQ_STATUS, status);
  check(status[IRQ_FAILOVER], "FAILOVER raised");
  check_failure_rules("login refused", 2);
endtask

// Server 0 never answers a Login. Each Login is given up after REQUEST_TIMEOUT, the same
// server is tried again, and the connection then moves to server 1.
task test_login_timeout();
  logic [31:0] status;
  int open_index, logins = 0;
  start(4'b0011);
  write(REG_ATTEMPTS, 2);
  farm.servers[0].silent = 1'b1;
  prepublish(600);
  join_session(1'b1, '0, 1, 4'b0011);
  fork
    feed(100, 4, 300);
  join_none
  open_index = -1;
  while (open_index < 0 && cycle < 200_000) begin
    wait_cycles(64);
    open_index = port_find(PORT_OPEN, 0, 1);
  end
  check(open_index >= 0, "the connection moved to server 1");
  check(tcp.logins_to[0] == 2, $sformatf("two logins to server 0 (%0d)", tcp.logins_to[0]));
  while (!tcp.accept_delivered && cycle < port_log[open_index].cycle + 20_000) wait_cycles(64);
  read(REG_STATUS, status);
  check(status[13:12] == 2'd1 && status[17:16] == 2'd2, $sformatf(
        "STATUS shows server 1 and ESTABLISHED once logged in there (%h)", status));

  // Allow a few cycles for the bytes of the Login ahead of its last one
  foreach (port_log[i])
    if (port_log[i].kind == PORT_CLIENT && port_log[i].message_type == MSG_LOGIN
        && port_log[i].server == 0) begin
      int closing = port_find(PORT_CLOSE, port_log[i].cycle);
      logins++;
      check(closing >= 0 && port_log[closing].cycle + 16 >= port_log[i].cycle + timeout_cycles,
            $sformatf("login %0d to server 0 given up no earlier than REQUEST_TIMEOUT", logins));
    end
  wait_feeds();
  expect_complete(800_000);
  check(requests_to(0) == 0, "nothing requested from server 0");
  check(refmodel.losses == 0, "no LOSS");
  read(REG_IRQ_STATUS, status);
  check(status[IRQ_FAILOVER], "FAILOVER raised");
  check_failure_rules("login unanswered", 2);
endtask

// Login accepted with another session counts as a failure, then the same server is retried
task test_login_wrong_session();
  start(4'b0011);
  write(REG_ATTEMPTS, 2);
  tcp.wrong_session_logins[0] = 1;
  prepublish(600);
  join_session(1'b1, '0, 1, 4'b0011);
  feed(100, 4, 300);
  expect_complete(800_000);
  check(tcp.logins_to[0] == 2, $sformatf("second login to server 0 (%0d)", tcp.logins_to[0]));
  check(requests_to(1) == 0, "no failover");
  check(refmodel.losses == 0, "no LOSS");
  check_failure_rules("login for another session", 1);
endtask

// Random traffic with the faults of build U, over a session split at random bytes
task test_random(int resets, bit all_faults = 1'b0);
  int datagrams = 400;
  int both_lost = 0;
  start(all_faults ? 4'b0111 : 4'b0011);
  publisher.min_length = 1;
  publisher.max_length = rng.chance(50) ? 64 : 600;
  model_a.per_mille = '{
      loss: 20,
      duplicate: 20,
      reorder: 20,
      fcs: 10,
      checksum: 10,
      overrun: 5,
      corrupt_seq: 3,
      header_checksum: 5,
      foreign: 5
  };
  model_b.per_mille = model_a.per_mille;
  model_b.skew = rng.range(0, 800);
  out.ready_percent = rng.range(50, 100);
  out.stall_per_mille = 2;
  out.stall_max = 3_000;
  dram.set_backpressure(rng.range(60, 100), rng.range(70, 100), 1, 200);
  refmodel.allow_buffer_loss = 1'b1;
  foreach (farm.servers[i]) begin
    farm.servers[i].drop_per_mille = 50;
    farm.servers[i].duplicate_per_mille = 50;
    farm.servers[i].shuffle = 1'b1;
    farm.servers[i].jitter = 400;
  end
  tcp.rx_valid_percent = rng.range(60, 100);
  tcp.tx_ready_percent = rng.range(50, 100);

  // Keep engine stalls short, well inside REQUEST_TIMEOUT, so that a reliable server stays one
  tcp.stall_per_mille = 1;
  tcp.stall_max = 300;
  tcp.heartbeat_per_mille = 1;
  line_a.duty_percent = rng.range(50, 90);
  line_b.duty_percent = rng.range(50, 90);
  model_a.path.vlan = rng.chance(50) ? rng.range(0, 4095) : -1;
  model_b.path.vlan = rng.chance(50) ? rng.range(0, 4095) : -1;
  model_a.path.option_words = rng.chance(50) ? rng.range(0, 10) : 0;
  model_b.path.option_words = rng.chance(50) ? rng.range(0, 10) : 0;
  publisher.option_words = model_a.path.option_words > model_b.path.option_words ?
      model_a.path.option_words : model_b.path.option_words;
  foreach (farm.servers[i]) farm.servers[i].overrun_next = 1;
  if (all_faults) begin
    int dying = rng.range(0, 2);
    model_a.per_mille.loss = 30;
    model_a.per_mille.reorder = 40;
    model_a.per_mille.duplicate = 40;
    model_b.per_mille = model_a.per_mille;
    model_b.skew = rng.range(400, 1_100);
    out.ready_percent = rng.range(40, 90);
    out.stall_per_mille = 3;
    farm.servers[dying].answer_limit = rng.range(3, 40);
    farm.servers[(dying+1)%3].silent = 1'b1;
    tcp.drop_after_data[(dying+2)%3] = rng.range(1, 20);
    tcp.reject_logins[dying] = 1;
  end
  prepublish(rng.range(0, 2_000));
  join_session(1'b1, '0, 1, all_faults ? 4'b0111 : 4'b0011);
  for (int r = 0; r <= resets; r++) begin
    for (int i = 0; i < datagrams; i++) begin
      gfh_datagram dgram = publisher.datagram(rng.range(1, 12));
      if (all_faults && rng.chance_per_mille(15)) both_lost++;
      else send_both(dgram, cycle);
      wait_cycles(rng.range(20, 400));
    end
    if (r < resets) begin
      $display("[%0d] reset under traffic", cycle);
      apply_reset(rng.range(2, 20));
      records.delete();
      prime_receivers();
      configure();
      publisher.start_session(gfh_publisher::session_name(seed * 100 + 10 + r));
      prepublish(rng.range(0, 1_000));
      join_session(1'b1, '0, 1, all_faults ? 4'b0111 : 4'b0011);
    end
  end
  model_a.per_mille = '{default: 0};
  model_b.per_mille = '{default: 0};
  $display("[%0d] traffic done, %0d datagrams lost on both lines", cycle, both_lost);
  expect_complete(1_200_000);
  check_random_counters(1'b1);
  if (all_faults) check(refmodel.losses == 0, "no LOSS while a server stays reliable");
endtask

// Port log helpers
function string port_event_text(port_event_t entry);
  case (entry.kind)
    PORT_OPEN: return $sformatf("[%0d] open to server %0d", entry.cycle, entry.server);
    PORT_CLOSE:
    return $sformatf("[%0d] close with %0d client bytes pending", entry.cycle, entry.pending);
    PORT_STATE: return $sformatf("[%0d] state %0d", entry.cycle, entry.state);
    PORT_CLIENT:
    return $sformatf(
        "[%0d] client type %h length %0d", entry.cycle, entry.message_type, entry.length
    );
    default:
    return $sformatf(
        "[%0d] server type %h length %0d", entry.cycle, entry.message_type, entry.length
    );
  endcase
endfunction

// Print the port log around an entry, for the diagnosis of a failed check
function void show_port_log(int around);
  for (int i = around - 6; i <= around + 2; i++)
  if (i >= 0 && i < port_log.size()) $display("  port: %s", port_event_text(port_log[i]));
endfunction

function int port_find(port_event_e kind, u64_t from, int server = -1);
  foreach (port_log[i])
  if (port_log[i].kind == kind && port_log[i].cycle >= from
        && (server < 0 || port_log[i].server == server))
    return i;
  return -1;
endfunction

// The client ends a logged-in connection with Logout as its last message and then
// tcp_close_o, with no part of a message left behind
function void check_logout_close(int close_index, u64_t after, string when);
  int logout = -1;
  if (close_index < 0) begin
    check(1'b0, $sformatf("tcp_close_o pulsed %s", when));
    return;
  end
  for (int i = close_index - 1; i >= 0 && port_log[i].kind != PORT_OPEN; i--)
  if (port_log[i].kind == PORT_CLIENT) begin
    logout = i;
    break;
  end
  if (!(logout >= 0 && port_log[logout].message_type == MSG_LOGOUT
        && port_log[logout].length == 1 && port_log[logout].cycle >= after
        && port_log[logout].state == 2'd2 && port_log[close_index].pending == 0))
    show_port_log(close_index);
  check(logout >= 0 && port_log[logout].message_type == MSG_LOGOUT, $sformatf(
        "Logout is the last client message %s", when));
  if (logout < 0) return;
  check(port_log[logout].length == 1 && port_log[logout].cycle >= after, $sformatf(
        "Logout of length 1 sent %s", when));
  check(port_log[close_index].pending == 0, $sformatf(
        "tcp_close_o follows the whole Logout %s", when));
endfunction

// The close that ends the connection before an open
function int close_before(int open_index);
  for (int i = open_index - 1; i >= 0; i--) if (port_log[i].kind == PORT_CLOSE) return i;
  return -1;
endfunction

// The session changes while the backlog is being recovered. The client logs out, closes, and
// connects and logs in again with the new session.
task test_session_change_recovery();
  session_t old_session, new_session;
  u64_t change_cycle;
  int login_index, open_index;
  start();
  write(REG_PACE_RATE, 2);
  prepublish(2_000);
  join_session(1'b1, '0, 1, 4'b0011);
  feed(80, 4, 300);
  check(tcp.accept_delivered, "logged in before the session change");
  old_session  = publisher.current.id;
  new_session  = gfh_publisher::session_name(seed * 100 + 50);
  change_cycle = cycle;
  publisher.start_session(new_session);
  $display("[%0d] session change from %h to %h", cycle, old_session, new_session);
  fork
    feed(150, 4, 300);
  join_none

  // Wait for the Login of the new session
  login_index = -1;
  while (login_index < 0 && cycle < change_cycle + 200_000) begin
    wait_cycles(64);
    foreach (port_log[i])
    if (port_log[i].kind == PORT_CLIENT && port_log[i].message_type == MSG_LOGIN
          && port_log[i].session == new_session) begin
      login_index = i;
      break;
    end
  end
  check(login_index >= 0, "Login with the new session");
  open_index = -1;
  for (int i = login_index - 1; i >= 0 && open_index < 0; i--)
    if (port_log[i].kind == PORT_OPEN) open_index = i;
  check(open_index >= 0 && port_log[open_index].cycle > change_cycle,
        "a new connection carries the new Login");
  check_logout_close(close_before(open_index), change_cycle, "at the session change");
  wait_feeds();
  expect_complete(800_000);
  check(refmodel.sessions == 2, "two SESSION records");
  foreach (port_log[i])
    if (i > login_index && port_log[i].kind == PORT_CLIENT
        && port_log[i].message_type == MSG_REQUEST && port_log[i].session != new_session) begin
      check(1'b0, $sformatf(
            "no request for the old session after the new Login (%0d+%0d)",
            port_log[i].first,
            port_log[i].count
            ));
      break;
    end
endtask

// Server 0 refuses every login, and the connection to server 1 then drops inside a Data
// message. Server 1 has failed only once, so the block connects to it again.
task test_login_refused_then_drop();
  logic [31:0] status;
  u64_t reopen;
  start(4'b0011);
  write(REG_ATTEMPTS, 2);
  tcp.reject_logins[0]   = 1_000;
  tcp.drop_after_data[1] = 5;
  prepublish(2_000);
  join_session(1'b1, '0, 1, 4'b0011);
  fork
    feed(100, 4, 300);
  join_none
  while (tcp.drops == 0 && cycle < 600_000) wait_cycles(16);
  check(tcp.logins_to[0] == 2 && tcp.logins_to[1] >= 1, $sformatf(
        "two logins refused by server 0, then a login to server 1 (%0d, %0d)",
        tcp.logins_to[0],
        tcp.logins_to[1]
        ));
  check(tcp.drops == 1, "connection to server 1 dropped inside a Data message");
  reopen = cycle;

  // The backoff after one failure is 600 cycles, and the engine connects in 300
  while (port_find(PORT_OPEN, reopen, 1) < 0 && cycle < reopen + 20_000) wait_cycles(64);
  check(port_find(PORT_OPEN, reopen, 1) >= 0, "connection to server 1 opened again");
  wait_feeds();
  expect_complete(800_000);
  check(tcp.opens_to[1] >= 2 && tcp.logins_to[1] >= 2, "reconnected to server 1 and logged in");
  check(tcp.opens_to[0] == 2 && requests_to(0) == 0, "server 0 not used again");
  check(refmodel.losses == 0, "no LOSS");
  check_resent_in_order(reopen);
  check_retry_exact(1);
  read(REG_IRQ_STATUS, status);
  check(status[IRQ_FAILOVER], "FAILOVER raised for the move to server 1");
  check_failure_rules("login refused, then a drop", 3);
endtask

// Server messages start at every lane of a stream beat, and beats end at every byte of a Data
// message's length, type and house header
task test_reply_split_offsets();
  int missing_start = 0, missing_end = 0, missing_split = 0;
  start(4'b0011);
  write(REG_PACE_RATE, 100);

  // The engine carries the answers of every request in one byte stream, at about three bytes a
  // cycle here, so the timeout must cover the answers of every request in flight
  write(REG_REQUEST_TIMEOUT, 60_000);
  publisher.min_length = 1;
  publisher.max_length = 120;

  // Requests of many datagrams, all due at once, so that Data messages follow one another
  // inside a beat
  farm.spacing = 0;
  tcp.rx_valid_percent = 80;
  tcp.heartbeat_per_mille = 20;
  tcp.tx_ready_percent = 60;
  prepublish(3_000);
  join_session(1'b1, '0, 1, 4'b0011);

  // Beats split at random bytes for the first half of the backlog, then full beats
  fork
    begin
      wait_next(1_500, 400_000);
      tcp.random_splits = 1'b0;
      $display("[%0d] engine sends full beats from here", cycle);
    end
  join_none
  feed(100, 4, 300);
  expect_complete(800_000);
  for (int lane = 0; lane < LINE_KEEP_WIDTH; lane++) begin
    if (data_start_lanes[lane] == 0) missing_start++;
    if (data_end_lanes[lane] == 0) missing_end++;
  end
  for (int k = 1; k < DATA_HEADER_SPLITS; k++) if (data_splits[k] == 0) missing_split++;
  $display("Data messages by first lane %p, by last lane %p, beat ends after header byte %p",
           data_start_lanes, data_end_lanes, data_splits);
  check(missing_start == 0, "Data messages start at every lane of a beat");
  check(missing_end == 0, "Data messages end at every lane of a beat");
  check(missing_split == 0, $sformatf(
        "a beat ends after each of the first %0d bytes of a Data message", DATA_HEADER_SPLITS - 1));
  check(tcp.opens == 1 && refmodel.losses == 0, "one connection and no LOSS");
endtask

// LEAVE during catch-up with requests in flight: the client logs out and closes, and nothing
// follows on the port or the output
task test_leave_mid_catchup();
  bit   reached;
  u64_t leave_cycle;
  int records_at_idle, close_index;
  start();
  prepublish(2_000);
  join_session(1'b1, '0, 1, 4'b0011);
  feed(40, 4, 300);
  check(tcp.accept_delivered && farm.log.size() != 0, "logged in and requesting before the leave");
  leave_cycle = cycle;
  write(REG_CMD, 32'h2);
  cancel_cycle = cycle;
  refmodel.leave();
  wait_state(STATE_IDLE, 200_000, reached);
  check(reached, "LEAVE returns to IDLE");
  refmodel.left();
  expect_irq_status(IRQ_IDLE, 1'b1, "IDLE");
  records_at_idle = records.size();
  feed(20, 4, 300);
  wait_cycles(5_000);
  check(records.size() == records_at_idle, "no record after IDLE");
  close_index = port_find(PORT_CLOSE, leave_cycle);
  check_logout_close(close_index, leave_cycle, "at the leave");
  check(port_find(PORT_OPEN, leave_cycle) < 0 && port_find(
        PORT_CLIENT, port_log[close_index].cycle + 1) < 0,
        "no open and no client message after the close");
  check(dram.read_q.size() == 0 && dram.writes_outstanding == 0, "DRAM idle after the leave");
endtask

// Server 0 goes silent after a few answers with its connection up. The client logs out and
// closes before it opens the connection to server 1.
task test_logout_at_failover();
  logic [31:0] status;
  int open_index;
  start(4'b0011);
  write(REG_ATTEMPTS, 1);
  farm.servers[0].answer_limit = 3;
  prepublish(1_500);
  join_session(1'b1, '0, 1, 4'b0011);
  fork
    feed(100, 4, 300);
  join_none
  open_index = -1;
  while (open_index < 0 && cycle < 600_000) begin
    wait_cycles(64);
    open_index = port_find(PORT_OPEN, 0, 1);
  end
  check(open_index >= 0, "the connection moved to server 1");
  check_logout_close(close_before(open_index), 0, "before the failover");
  read(REG_IRQ_STATUS, status);
  check(status[IRQ_FAILOVER], "FAILOVER raised");
  wait_feeds();
  expect_complete(800_000);
  check(refmodel.losses == 0, "no LOSS");
endtask

// End of session after a gap on both lines: the client logs out and closes, and the block
// returns to IDLE after END_OF_SESSION
task test_end_of_session();
  bit   reached;
  u64_t end_cycle;
  int   close_index;
  start();
  go_live();
  feed(10, 4, 200);
  void'(publisher.datagram(4));
  feed(5, 4, 200);
  end_cycle = cycle;
  send_both(publisher.end_of_session(), cycle);
  close_index = -1;
  while (close_index < 0 && cycle < end_cycle + 200_000) begin
    wait_cycles(64);
    close_index = port_find(PORT_CLOSE, end_cycle);
  end
  check_logout_close(close_index, end_cycle, "at the end of session");
  wait_state(STATE_IDLE, 200_000, reached);
  check(reached, "block returned to IDLE");
  wait_cycles(500);
  refmodel.finish(publisher.current.next_seq, 1'b1);
  check(refmodel.ends == 1, "END_OF_SESSION sent");
  expect_irq_status(IRQ_END_OF_SESSION, 1'b1, "END_OF_SESSION");
  expect_irq_status(IRQ_IDLE, 1'b1, "IDLE");
  check(port_find(PORT_OPEN, end_cycle) < 0, "no connection opened after the end of session");
endtask

// Connection failures. "At once" is read as within CLOSE_BOUND cycles of the byte or state that
// shows the failure, and the open after a backoff is allowed OPEN_BOUND cycles for the engine's
// open handshake.
localparam u64_t CLOSE_BOUND = 16;
localparam u64_t OPEN_BOUND = 32;

// Requests of the port log sent on the connection opened at one index, before a cycle
function void requests_on(int open_index, u64_t limit, ref port_event_t sent[$]);
  for (int i = open_index + 1; i < port_log.size() && port_log[i].kind != PORT_OPEN; i++)
  if (port_log[i].kind == PORT_CLIENT && port_log[i].message_type == MSG_REQUEST
        && port_log[i].cycle < limit)
    sent.push_back(port_log[i]);
endfunction

function bit first_in(const ref u64_t cycles[$], input u64_t from, input u64_t to,
                      output u64_t found);
  foreach (cycles[i])
  if (cycles[i] > from && cycles[i] < to) begin
    found = cycles[i];
    return 1'b1;
  end
  return 1'b0;
endfunction

function bit logout_between(int first, int last);
  for (int i = first + 1; i < last; i++)
  if (port_log[i].kind == PORT_CLIENT && port_log[i].message_type == MSG_LOGOUT) return 1'b1;
  return 1'b0;
endfunction

// Next usable server after one, in index order with wrap-around
function int next_usable(int server);
  for (int step = 1; step <= SERVERS; step++)
  if (usable_servers[(server+step)%SERVERS]) return (server + step) % SERVERS;
  return server;
endfunction

function int lowest_usable();
  for (int n = 0; n < SERVERS; n++) if (usable_servers[n]) return n;
  return -1;
endfunction

// Walk the connections since reset and check every failure on them: the close at once, no
// client message between the failure and the close, the backoff and the server of the next
// open, and the order of the parts sent again on it. A failed connection is never logged out,
// at the login or after it.
function void check_failure_rules(string when, int expected_failures);
  int opens[$];
  int failures_on[SERVERS];
  int failures = 0;
  u64_t worst_close = 0, worst_open = 0;
  foreach (failures_on[n]) failures_on[n] = 0;
  foreach (port_log[i])
  if (port_log[i].kind == PORT_OPEN && port_log[i].cycle >= reset_release_cycle) opens.push_back(i);
  foreach (opens[k]) begin
    port_event_t connection = port_log[opens[k]];
    u64_t ending = k + 1 < opens.size() ? port_log[opens[k+1]].cycle : '1;
    u64_t failure, accepted, close_cycle, delay, backoff;
    bit found, timed_out = 1'b0, login_stage;
    int close_index = -1, login_index = -1, server = connection.server, expected;
    port_event_t sent_before[$], sent_after[$];
    string name, stage;

    // The failure on this connection: a byte or state from the engine, or a login left
    // unanswered until the close
    found = first_in(tcp.failure_cycles, connection.cycle, ending, failure);
    for (int i = opens[k] + 1; i < port_log.size() && port_log[i].cycle < ending; i++) begin
      if (port_log[i].kind == PORT_CLOSE && close_index < 0) close_index = i;
      if (port_log[i].kind == PORT_CLIENT && port_log[i].message_type == MSG_LOGIN) login_index = i;
    end
    login_stage =
        !first_in(tcp.accept_cycles, connection.cycle, found ? failure : ending, accepted);
    if (!login_stage) foreach (failures_on[n]) failures_on[n] = 0;
    if (!found && login_stage && login_index >= 0 && close_index >= 0
        && port_log[close_index].cycle + 16 >= port_log[login_index].cycle + timeout_cycles) begin
      found = 1'b1;
      timed_out = 1'b1;
      failure = port_log[close_index].cycle;
    end
    if (!found) continue;
    failures++;
    failures_on[server]++;
    stage = "";
    if (timed_out) stage = " (login unanswered)";
    else if (login_stage) stage = " (at the login)";
    name = $sformatf("failure %0d at %0d on server %0d%s", failures, failure, server, stage);

    // Closed at once, with no client message in between
    close_index = -1;
    for (int i = opens[k] + 1; i < port_log.size() && port_log[i].cycle < ending; i++)
    if (port_log[i].kind == PORT_CLOSE && port_log[i].cycle >= failure) begin
      close_index = i;
      break;
    end
    check(close_index >= 0, $sformatf("%s: tcp_close_o pulsed", name));
    if (close_index < 0) continue;
    close_cycle = port_log[close_index].cycle;
    if (timed_out)
      check(close_cycle <= port_log[login_index].cycle + timeout_cycles + CLOSE_BOUND, $sformatf(
            "%s: given up %0d cycles after the Login, REQUEST_TIMEOUT %0d",
            name,
            close_cycle - port_log[login_index].cycle,
            timeout_cycles
            ));
    if (close_cycle - failure > worst_close) worst_close = close_cycle - failure;
    check(close_cycle - failure <= CLOSE_BOUND, $sformatf(
          "%s: closed %0d cycles after it, at most %0d", name, close_cycle - failure, CLOSE_BOUND));
    for (int i = opens[k] + 1; i < close_index; i++)
    if (port_log[i].kind == PORT_CLIENT && port_log[i].cycle > failure)
      check(1'b0, $sformatf(
            "%s: no client message of type %h after it", name, port_log[i].message_type));
    if (login_stage)
      check(!logout_between(opens[k], close_index), $sformatf(
            "%s: no Logout before the close of a failed login", name));
    if (k + 1 >= opens.size()) continue;

    // The next open: same server until ATTEMPTS failures there, then the next usable one, and
    // after every usable server has failed the lowest one again
    expected = server;
    backoff  = u64_t'(backoff_cycles) << (failures_on[server] - 1);
    if (failures_on[server] >= attempts) begin
      expected = next_usable(server);
      if (failures_on[expected] >= attempts) begin
        expected = lowest_usable();
        foreach (failures_on[n]) failures_on[n] = 0;
      end
    end
    check(port_log[opens[k+1]].server == expected, $sformatf(
          "%s: next open to server %0d (%0d)", name, expected, port_log[opens[k+1]].server));
    delay = port_log[opens[k+1]].cycle - failure;
    if (delay > backoff && delay - backoff > worst_open) worst_open = delay - backoff;
    check(delay + (timed_out ? CLOSE_BOUND : 0) >= backoff && delay <= backoff + OPEN_BOUND,
          $sformatf("%s: opened again %0d cycles after it, backoff %0d", name, delay, backoff));

    // Parts of the requests in flight sent again in sequence order
    requests_on(opens[k], failure, sent_before);
    requests_on(opens[k+1], '1, sent_after);
    begin
      u64_t previous = 0;
      int again = 0, disorder = 0;
      string order = "";
      foreach (sent_after[a]) begin
        port_event_t part = sent_after[a];
        bit overlaps = 1'b0;
        foreach (sent_before[b])
        if (part.session == sent_before[b].session
              && part.first < sent_before[b].first + sent_before[b].count
              && sent_before[b].first < part.first + part.count)
          overlaps = 1'b1;
        if (!overlaps) continue;
        again++;
        if (part.first < previous) disorder++;
        previous = part.first;
        order = {order, $sformatf(" %0d+%0d", part.first, part.count)};
      end
      if (again != 0) $display("%s: parts sent again:%s", name, order);
      check(disorder == 0, $sformatf(
            "%s: %0d parts sent again in sequence order (%0d not)", name, again, disorder));
    end
  end
  $display(
      "%s: %0d connection failures, closed at most %0d cycles after one, open at most %0d late",
      when, failures, worst_close, worst_open);
  check(failures == expected_failures, $sformatf(
        "%s: %0d connection failures seen, %0d expected", when, failures, expected_failures));
endfunction

// A server message whose length does not fit its type fails the connection: a Heartbeat of
// length 2 and a Data message of length 20, each in place of Login accepted, and later a Data
// message of length 1,474 in the middle of the replay. Server 0 fails twice, so the connection
// moves to server 1, which fails once and is connected again.
task test_server_length_misfit();
  logic [31:0] status;
  start(4'b0011, 3_000);
  write(REG_ATTEMPTS, 2);
  tcp.misfit_type = MSG_HEARTBEAT;
  tcp.misfit_length = 2;
  tcp.misfit_logins[0] = 2;
  tcp.misfit_after_data[1] = 5;
  prepublish(2_000);
  join_session(1'b1, '0, 1, 4'b0011);
  fork
    feed(100, 4, 300);
    begin
      while (tcp.misfits_sent < 1) wait_cycles(1);
      tcp.misfit_type   = MSG_DATA;
      tcp.misfit_length = 20;
      while (tcp.misfits_sent < 2) wait_cycles(1);
      tcp.misfit_length = 1_474;
    end
  join_none
  while (tcp.misfits_sent < 3 && cycle < 400_000) wait_cycles(16);
  check(tcp.misfits_sent == 3, "three messages of a misfit length sent");
  wait_feeds();
  expect_complete(800_000);
  check(open_servers() == "0,0,1,1", $sformatf(
        "connections to servers 0, 0, 1 and 1 (%s)", open_servers()));
  check(requests_to(0) == 0 && refmodel.losses == 0, "nothing requested from server 0, no LOSS");
  read(REG_IRQ_STATUS, status);
  check(status[IRQ_FAILOVER] && !status[IRQ_REPLAY_DOWN], $sformatf(
        "FAILOVER raised and REPLAY_DOWN not (%h)", status));
  check_failure_rules("misfit lengths", 3);
endtask

// Data messages that arrive between Login and Login accepted are dropped. Their messages are
// requested once the login is accepted and delivered from the answers.
task test_data_before_login();
  start(4'b0011);
  tcp.early_data[0] = 200;
  prepublish(600);
  join_session(1'b1, '0, 1, 4'b0011);
  feed(100, 4, 300);
  expect_complete(400_000);
  check(tcp.early_data_sent != 0, $sformatf(
        "%0d Data messages sent ahead of Login accepted", tcp.early_data_sent));
  check(tcp.opens == 1 && tcp.closes == 0 && tcp.failure_cycles.size() == 0,
        "the connection stayed up");
  check(farm.log.size() != 0 && farm.log[0].first == 1, $sformatf(
        "the first request asks for sequence 1 (%0d)", farm.log.size() != 0 ? farm.log[0].first : 0
        ));
  check(refmodel.losses == 0, "no LOSS");
endtask

task run();
  case (test_name)
    "reset_only": test_reset_only();
    "reset_first_cycle": test_reset_first_cycle();
    "reset_mid_traffic": test_reset_mid_traffic();
    "live_basic": test_live_basic();
    "join_backlog": test_join_backlog();
    "catchup": test_catchup();
    "gap_request": test_gap_request();
    "r7_stall_during_gap": test_r7_stall_during_gap();
    "server_dies": test_server_dies();
    "connection_drop": test_connection_drop(1'b0);
    "connection_closed": test_connection_drop(1'b1);
    "server_end_of_session": test_server_message_failure(1'b1);
    "server_unknown_type": test_server_message_failure(1'b0);
    "login_refused": test_login_refused();
    "login_wrong_session": test_login_wrong_session();
    "login_timeout": test_login_timeout();
    "login_refused_then_drop": test_login_refused_then_drop();
    "session_change_recovery": test_session_change_recovery();
    "reply_split_offsets": test_reply_split_offsets();
    "leave_mid_catchup": test_leave_mid_catchup();
    "logout_at_failover": test_logout_at_failover();
    "server_length_misfit": test_server_length_misfit();
    "data_before_login": test_data_before_login();
    "end_of_session": test_end_of_session();
    "random": test_random(0);
    "random_reset": test_random(2);
    "random_all": test_random(0, 1'b1);
    "reg_restart_status": test_reg_restart_status();
    "reg_counters_replay": test_reg_counters_replay();
    "reg_counters_connection": test_reg_counters_connection();
    "reg_counters_failover": test_reg_counters_failover();
    "latency_line_a": test_latency_line_a();
    "drain": test_drain();
    "cover_server_3": test_cover_server_3();
    "counter_replay_at_head": test_counter_replay_at_head();
    "counter_replay_never_fits": test_counter_replay_never_fits();
    "counter_first_copy_after_hold": test_counter_first_copy_after_hold();
    "first_copy_by_stamp": test_first_copy_by_stamp();
    "end_repeat_same_line": test_end_repeat(1'b0);
    "end_repeat_other_line": test_end_repeat(1'b1);
    "leave_register_states": test_leave_register_states();
    "session_change_mid_drain": test_session_change_mid_drain();
    "equal_stamp_framings": test_equal_stamp_framings();
    "session_late_first": test_session_late_first();
    "leave_wait_live": test_leave_in(STATE_WAIT_LIVE);
    "leave_live": test_leave_in(STATE_LIVE);
    "reset_ready_first_cycle": test_reset_ready_first_cycle();
    "random_first_answer_lost": test_random_first_answer_lost();
    "refusal_in_flight": test_refusal_in_flight();
    "end_repeat_first_time": test_end_repeat_first_time();
    "latency_two_lines": test_latency_two_lines();
    "late_stamp_winner": test_late_stamp_winner();
    "retract_both_lines_late": test_retract_both_lines_late();
    "decoder_overflow_run": test_decoder_overflow_run();
    "outstanding_lowered": test_outstanding_lowered();
    "refused_time_no_attempt": test_refused_time_no_attempt();
    "leave_clears_gaps": test_leave_clears_gaps();
    "dram_write_error_switchover": test_dram_error_switchover(1'b0);
    "dram_read_error_switchover": test_dram_error_switchover(1'b1);
    "counter_dram_errors": test_counter_dram_errors();
    "spill_loss_hold_in_run": test_spill_loss_hold_in_run();
    "zero_length_prefix": test_zero_length_prefix();
    "frame_cut_short": test_frame_cut_short();
    "blocked_parts_gap_at_next": test_blocked_parts_gap_at_next();
    "latency_lagging_copies": test_latency_lagging_copies();
    "late_stamp_short_burst": test_late_stamp_short_burst();
    "old_session_replay_drops": test_old_session_replay_drops();
    "relist_beside_flight_room": test_relist_beside_flight(1'b0);
    "relist_beside_flight_full": test_relist_beside_flight(1'b1);
    "latency_short_runs": test_latency_short_runs();
    "latency_close_lines": test_latency_close_lines();
    "dead_server_hold_full": test_dead_server_hold_full();
    "relist_in_retry": test_relist_in_retry();
    "refusal_inside_flight": test_refusal_inside_flight();
    "retract_behind_hold_record": test_retract_behind_hold_record();
    "next_part_first_outstanding_1": test_next_part_first_outstanding_1();
    "retry_next_level_first": test_retry_next_level_first();
    "reordered_answers_attempts": test_reordered_answers_attempts();
    "split_answers_full_table": test_split_answers_full_table();
    "retract_hold_record": test_retract_hold_record(1'b0);
    "retract_hold_cut": test_retract_hold_record(1'b1);
    "request_full_burst": test_request_full_burst();
    "line_skew_phases": test_line_skew_phases();
    "leave_during_answers": test_leave_during_answers();
    "line_skew_phases_random": test_line_skew_phases_random();
    "catchup_shuffled_answers": test_catchup_shuffled_answers();
    "next_level_two_owners": test_next_level_two_owners();
    "catchup_hold_full": test_catchup_hold_full();
    default: check(1'b0, $sformatf("test %s exists", test_name));
  endcase
  end_test();
endtask

// A gap is asked of servers with a round trip of 6,000 cycles, and the session changes on both
// lines before the answer of three messages comes. The engine holds its transmit side, so the
// Logout of the old connection waits and the answer arrives whole on that connection after the
// adoption. It is dropped for its session, once under replay OTHER_SESSION and each message
// under REPLAY_DROPS.
task test_old_session_replay_drops();
  u64_t first_gap, answer_cycle, other, drops;
  int unsigned data_before, closes_before;
  rx_counts_t counts_before[3], counts_after[3];
  recovery_counts_t recovery_before, recovery_after;
  gfh_datagram lost;
  start();
  use_counter_model();
  go_live();
  wait_lines_idle();
  wait_cycles(500);
  read_counters(counts_before, recovery_before);

  // Slow the servers once logged in, then lose three messages on both lines and wait for their
  // request
  foreach (farm.servers[i]) farm.servers[i].round_trip = 6_000;
  write(REG_REQUEST_TIMEOUT, 30_000);
  lost = publisher.datagram_of('{100, 100, 100});
  first_gap = lost.seq;
  feed(3, 3, 200);
  for (int waited = 0; farm.log.size() == 0 && waited < 20_000; waited += 16) wait_cycles(16);
  check(farm.log.size() == 1 && farm.log[0].first == first_gap && farm.log[0].count == 3,
        $sformatf("one request, for %0d+3 (%0d requests)", first_gap, farm.log.size()));
  answer_cycle = farm.log.size() != 0 ? farm.log[0].cycle + 6_000 : cycle;

  // Hold the Logout back and change the session before the answer arrives
  data_before = tcp.data_sent;
  closes_before = tcp.closes;
  tcp.tx_ready_percent = 0;
  publisher.start_session(gfh_publisher::session_name(seed * 100 + 70));
  feed(10, 4, 200);
  check(cycle < answer_cycle && refmodel.sessions == 2, $sformatf(
        "the new session was adopted before the answer (cycle %0d, answer at %0d)", cycle,
        answer_cycle));
  while (tcp.data_sent == data_before && cycle < answer_cycle + 2_000) wait_cycles(16);
  $display("[%0d] %0d Data messages taken since the session change, %0d closes", cycle,
           tcp.data_sent - data_before, tcp.closes - closes_before);
  check(tcp.data_sent == data_before + 1 && tcp.closes == closes_before,
        "the answer was taken whole on the old connection before its close");

  // Let the Logout go, and the block logs in again for the new session
  wait_cycles(200);
  foreach (farm.servers[i]) farm.servers[i].round_trip = 1_200;
  tcp.tx_ready_percent = 100;
  feed(5, 4, 200);
  expect_complete(200_000);
  for (int waited = 0; !tcp.accept_delivered && waited < 20_000; waited += 16) wait_cycles(16);
  check(tcp.closes > closes_before && tcp.accept_delivered && tcp.login_session ==
        publisher.current.id, "logged in again for the new session");

  // Counted once as a datagram and once for each of its messages
  read_counters(counts_after, recovery_after);
  other = counts_after[SRC_REPLAY][RX_OTHER_SESSION] - counts_before[SRC_REPLAY][RX_OTHER_SESSION];
  drops = recovery_after[RC_REPLAY_DROPS] - recovery_before[RC_REPLAY_DROPS];
  $display("[%0d] replay OTHER_SESSION up by %0d, REPLAY_DROPS up by %0d", cycle, other, drops);
  check(other == 1, $sformatf("replay OTHER_SESSION up by 1 (%0d)", other));
  check(drops == 3, $sformatf("REPLAY_DROPS up by 3 (%0d)", drops));
  check_replay_drop_counters("old-session answer");
endtask

`include "gfh_top_t_owner_tests.svh"
`include "gfh_top_owner_directed_tests.svh"
`include "gfh_top_rcv_tests.svh"
`include "gfh_top_retract_tests.svh"
`include "gfh_top_skew_tests.svh"
