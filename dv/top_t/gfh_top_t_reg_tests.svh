// Counter, interrupt and performance tests of build T

gfh_counter_model_t counters_t;

// Predict the counters with the rules of build T
function void use_build_t_counters();
  counters_t = new(refmodel);
  counters_t.line_group = '{GROUP_A, GROUP_B};
  counters_t.line_port = '{PORT_A, PORT_B};
  counters = counters_t;
endfunction

// Read REQUESTS, RETRIES and TIMEOUTS and check them against the bounds of the model. A request
// cut short by a close may count as sent, as timed out and, when sent again, as a retry.
task check_request_counters();
  logic [31:0] requests, retries, timeouts;
  recovery_counts_t expected;
  u64_t low, high, cut;
  read(REG_RECOVERY_COUNTERS + 12'(4 * RC_REQUESTS), requests);
  read(REG_RECOVERY_COUNTERS + 12'(4 * RC_RETRIES), retries);
  read(REG_RECOVERY_COUNTERS + 12'(4 * RC_TIMEOUTS), timeouts);
  counters_t.predict_recovery(dram.write_errors_sent + dram.read_errors_sent, expected);
  counters_t.timeout_bounds(tcp.failure_cycles, u64_t'(timeout_cycles), low, high);
  cut = counters_t.cut_requests(reset_release_cycle);
  foreach (tcp.failure_cycles[f])
    $display(
        "connection failure at %0d: %0d to %0d requests in flight on it",
        tcp.failure_cycles[f],
        counters_t.failure_low[f],
        counters_t.failure_high[f]
    );
  $display("REQUESTS %0d, RETRIES %0d, TIMEOUTS %0d; model %0d, %0d, %0d to %0d, %0d requests cut",
           requests, retries, timeouts, expected[RC_REQUESTS], expected[RC_RETRIES], low, high,
           cut);
  check(
      u64_t'(requests) >= expected[RC_REQUESTS] && u64_t'(requests) <= expected[RC_REQUESTS] + cut,
      $sformatf("REQUESTS reads %0d, model %0d with %0d cut", requests, expected[RC_REQUESTS], cut
      ));
  check(u64_t'(retries) >= expected[RC_RETRIES] && u64_t'(retries) <= expected[RC_RETRIES] + cut,
        $sformatf("RETRIES reads %0d, model %0d with %0d cut", retries, expected[RC_RETRIES], cut));
  check(u64_t'(timeouts) >= low && u64_t'(timeouts) <= high + cut, $sformatf(
        "TIMEOUTS reads %0d, model %0d to %0d with %0d cut", timeouts, low, high, cut));
endtask

// Servers of the opens since reset, in order
function string open_servers();
  string text = "";
  foreach (port_log[i])
  if (port_log[i].kind == PORT_OPEN && port_log[i].cycle >= reset_release_cycle)
    text = {text, text == "" ? "" : ",", $sformatf("%0d", port_log[i].server)};
  return text;
endfunction

// Replay block counters: every Data message is one frame. Server 0 sends one Data message with
// an overrunning length prefix and answers a fifth of the datagrams twice.
task test_reg_counters_replay();
  logic [31:0] value;
  start(4'b0011);
  use_build_t_counters();
  model_b.down = 1'b1;
  write(REG_IRQ_ENABLE, 32'h0);
  farm.servers[0].duplicate_per_mille = 200;
  farm.servers[0].overrun_next = 1;
  prepublish(600);
  join_session(1'b1, '0, 1, 4'b0011);
  feed(100, 4, 300);
  expect_complete(400_000);
  check(tcp.data_sent > 100, $sformatf("%0d Data messages sent", tcp.data_sent));
  wait_cycles(200);
  check_replay_counters();
  read(REG_RX_BASE + 12'(128 + 4 * RX_FAIL_FRAMING), value);
  check(value == 1, $sformatf("replay FAIL_FRAMING counts the overrunning Data message (%0d)", value
        ));
  read(REG_RX_BASE + 12'(128 + 4 * RX_DUPLICATES), value);
  check(value != 0, $sformatf("replay DUPLICATES counts the second copies (%0d)", value));
  check_request_counters();
  check_counters();
endtask

// Compare the replay block with the model ahead of the whole table
task check_replay_counters();
  rx_counts_t expected;
  logic [31:0] value;
  counters_t.predict_receiver(SRC_REPLAY, expected);
  for (int c = 0; c < RX_COUNTERS; c++) begin
    read(REG_RX_BASE + 12'(128 + 4 * c), value);
    check(u64_t'(value) == expected[c], $sformatf(
          "replay %s reads %0d, expected %0d", rx_names[c], value, expected[c]));
  end
endtask

// A failed connection times out every request in flight on it at once. The round trip is long,
// so several requests are in flight when the connection fails, first as FAILED and then as
// CLOSED. Each failure is the first on the server since a login, so nothing fails over.
task test_reg_counters_connection();
  logic [31:0] status;
  start(4'b0011, 3_000);
  use_build_t_counters();
  model_b.down = 1'b1;
  write(REG_ATTEMPTS, 3);
  write(REG_IRQ_ENABLE, 32'h0);
  tcp.drop_after_data[0] = 5;
  tcp.drop_to_closed = 1'b0;
  prepublish(2_000);
  join_session(1'b1, '0, 1, 4'b0011);
  fork
    feed(100, 4, 300);
  join_none
  while (tcp.drops == 0 && cycle < 400_000) wait_cycles(16);
  check(tcp.drops == 1, "connection failed inside a Data message");
  tcp.drop_after_data[0] = 5;
  tcp.drop_to_closed = 1'b1;
  while (tcp.drops == 1 && cycle < 800_000) wait_cycles(16);
  check(tcp.drops == 2, "connection closed by the engine inside a Data message");
  wait_feeds();
  expect_complete(800_000);
  check(refmodel.losses == 0, "no LOSS");
  check(open_servers() == "0,0,0", $sformatf("connections to server 0 only (%s)", open_servers()));
  wait_cycles(200);
  check_request_counters();
  check(
      counters_t.failure_low.size() == 2 && counters_t.failure_low[0] > 1
        && counters_t.failure_low[1] > 1,
      "several requests were in flight at each failure");
  read(REG_IRQ_STATUS, status);
  check(!status[IRQ_FAILOVER] && !status[IRQ_REPLAY_DOWN], $sformatf(
        "neither FAILOVER nor REPLAY_DOWN (%h)", status));
  check_counters(RECOVERY_COUNTERS'(7) << RC_REQUESTS);
endtask

// FAILOVERS and FAILOVER follow the connection. Servers 0 and 1 each refuse two logins, so
// REPLAY_DOWN is raised and the block starts again at server 0, which takes the login and goes
// silent after 30 datagrams. The range then fails over to server 1. The connection opens to
// servers 0, 0, 1, 1, 0 and 1, which makes three moves.
task test_reg_counters_failover();
  logic [31:0] status, value;
  start(4'b0011);
  use_build_t_counters();
  model_b.down = 1'b1;
  write(REG_ATTEMPTS, 2);
  write(REG_IRQ_ENABLE, 32'h0);
  tcp.reject_logins[0] = 2;
  tcp.reject_logins[1] = 2;
  farm.servers[0].answer_limit = 30;
  prepublish(1_000);
  join_session(1'b1, '0, 1, 4'b0011);
  feed(150, 4, 300);
  expect_complete(800_000);
  check(refmodel.losses == 0, "no LOSS");
  check(open_servers() == "0,0,1,1,0,1", $sformatf(
        "connections to servers 0, 0, 1, 1, 0 and 1 (%s)", open_servers()));
  check(counters_t.connection_moves(reset_release_cycle) == 3, $sformatf(
        "three moves of the connection (%0d)", counters_t.connection_moves(reset_release_cycle)));
  wait_cycles(200);
  read(REG_RECOVERY_COUNTERS + 12'(4 * RC_FAILOVERS), value);
  check(value == 3, $sformatf("FAILOVERS reads %0d, the connection moved 3 times", value));
  check_request_counters();
  irq_cycle(IRQ_REPLAY_DOWN, "REPLAY_DOWN");
  irq_cycle(IRQ_FAILOVER, "FAILOVER");
  read(REG_STATUS, status);
  check(status[13:12] == 2'd1, $sformatf("STATUS.SERVER reads 1 (%0d)", status[13:12]));

  // The gap of the join backlog is checked by reg_counters_connection
  check_counters(
      (RECOVERY_COUNTERS'(1) << RC_GAPS_OPENED) | (RECOVERY_COUNTERS'(7) << RC_REQUESTS));
endtask

// Live latency on line A over every payload offset, 8 to 512-byte messages
task test_latency_line_a();
  int worst = 0;
  start();
  refmodel.strict_source = 1'b1;
  line_a.duty_percent = 67;
  line_b.duty_percent = 67;
  model_b.skew = 40;
  go_live();
  for (int with_tag = 0; with_tag < 2; with_tag++)
    for (int options = 0; options <= 10; options++) begin
      model_a.path.vlan = with_tag ? 100 : -1;
      model_b.path.vlan = with_tag ? 100 : -1;
      model_a.path.option_words = options;
      model_b.path.option_words = options;
      publisher.option_words = options;
      wait_lines_idle();
      wait_cycles(200);
      refmodel.measure_latency = 1'b1;
      for (int i = 0; i < 12; i++) begin
        int lengths[$];
        int total = 0;
        for (int m = 0; m < 8; m++) begin
          int length = 8 + ((i * 8 + m) * 37 + options * 5) % 505;
          if (total + length + 2 > publisher.payload_limit() - DGRAM_HEADER_BYTES) break;
          total += length + 2;
          lengths.push_back(length);
        end
        send_both(publisher.datagram_of(lengths), cycle);

        // Let both lines finish, so the lagging line never overtakes the leading one
        wait_lines_idle();
        wait_cycles(rng.range(1, 24));
      end
      wait_lines_idle();
      wait_cycles(100);
      refmodel.measure_latency = 1'b0;
      if (refmodel.latency_max > worst) worst = refmodel.latency_max;
    end
  $display("live latency on line A: max %0d cycles, mean %0d over %0d messages (bound 10)",
           refmodel.latency_max,
           refmodel.latency_count == 0 ? 0 : refmodel.latency_sum / refmodel.latency_count,
           refmodel.latency_count);
  check(refmodel.latency_count > 500, "latency measured over every offset and size");
  check(refmodel.latency_over == 0, $sformatf("live latency within 10 cycles (max %0d)", worst));
  check(tcp.opens == 1 && farm.log.size() == 0, "one connection and no request while live");
  expect_complete(100_000);
endtask

// Spill drain of 64-byte messages at 120-cycle DRAM latency, with the backlog replayed over
// the session
task test_drain();
  int first_index, last_index;
  u64_t beats, window;
  u64_t live_first;
  start(4'b0011, 1_200);
  dram.set_backpressure(100, 100, 0, 0);
  write(REG_PACE_RATE, 60);
  publisher.min_length = 64;
  publisher.max_length = 64;
  prepublish(3_000);
  live_first = publisher.current.next_seq;
  join_session(1'b1, '0, 1, 4'b0011);
  feed(500, 10, 180);
  expect_complete(1_500_000);

  // Measure over live messages stored while more than SPILL_LOW_WATER waited behind them
  first_index = -1;
  last_index  = -1;
  foreach (records[i]) begin
    int waiting = 0;
    if (records[i].user.kind != REC_MESSAGE || records[i].user.seq < live_first
        || !records[i].user.flags.stored)
      continue;
    for (u64_t seq = records[i].user.seq + 1; seq < records[i].user.seq + 400; seq++) begin
      gfh_copy copy = refmodel.first_line_copy(refmodel.session, seq);
      if (copy != null && copy.frame.ended() && copy.last_cycle() < records[i].valid_cycles[0])
        waiting++;
    end
    if (waiting < 300) break;
    if (first_index < 0) first_index = i;
    last_index = i;
  end
  check(first_index >= 0 && last_index > first_index + 100, "a spill drain window was found");
  if (first_index >= 0 && last_index > first_index) begin
    beats = 0;
    for (int i = first_index; i <= last_index; i++) beats += u64_t'(records[i].beats());
    window = records[last_index].taken_cycle - records[first_index].valid_cycles[0] + 1;
    $display("drain: %0d beats in %0d cycles over %0d messages, %0d.%01d%% (bound 90%%)", beats,
             window, last_index - first_index + 1, beats * 100 / window,
             (beats * 1000 / window) % 10);
    check(beats * 10 >= window * 9, "drain keeps 90% of output beats busy");
  end
endtask
