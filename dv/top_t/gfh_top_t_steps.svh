// Common steps of the build T tests

task wait_cycles(u64_t count);
  repeat (count) @(posedge clk);
endtask

// Assert reset at a random point in the clock period, from a random state of the models
task apply_reset(int cycles = 8);
  #(0.25 + 0.5 * real'(rng.below(3)));
  rst_n = 1'b0;
  repeat (cycles) @(posedge clk);
  line_a.flush();
  line_b.flush();
  tcp.block_reset();
  refmodel.reset();
  #0.5;
  rst_n = 1'b1;
  @(posedge clk);
endtask

// Register values that the failure checks follow
int unsigned backoff_cycles = 6_000;
int attempts = 3;
logic [SERVERS-1:0] usable_servers = '0;

// Register accesses
task csr_write(logic [11:0] address, logic [31:0] data, output logic [1:0] response,
               input logic [3:0] strobe = 4'hf);
  int unsigned ticket = csr.push(1'b1, address, data, strobe);
  while (csr.completed_count <= ticket) @(posedge clk);
  response = csr.done[ticket].response;
  case (address)
    REG_PACE_RATE: shadow_rate = data[15:0];
    REG_PACE_BURST: shadow_burst = data[15:0];
    REG_TICK_CYCLES: shadow_tick = data[15:0];
    REG_PACE_OUTSTANDING: shadow_outstanding = data[3:0] > 8 ? 8 : data[3:0];
    REG_REQUEST_TIMEOUT: timeout_cycles = data;
    REG_BACKOFF: backoff_cycles = data;
    REG_ATTEMPTS: attempts = data[3:0] == 0 ? 1 : int'(data[3:0]);
    default: ;
  endcase
endtask

task csr_read(logic [11:0] address, output logic [31:0] data, output logic [1:0] response);
  int unsigned ticket = csr.push(1'b0, address, '0, '0);
  while (csr.completed_count <= ticket) @(posedge clk);
  data = csr.done[ticket].data;
  response = csr.done[ticket].response;
endtask

task write(logic [11:0] address, logic [31:0] data);
  logic [1:0] response;
  csr_write(address, data, response);
  if (response != 2'b00) begin
    failed++;
    $display("[%0d] harness: ERROR write of %h to %h answered %0d", cycle, data, address, response);
    stop_run("register write");
  end
endtask

task read(logic [11:0] address, output logic [31:0] data);
  logic [1:0] response;
  csr_read(address, data, response);
  if (response != 2'b00) begin
    failed++;
    $display("[%0d] harness: ERROR read of %h answered %0d", cycle, address, response);
    stop_run("register read");
  end
endtask

task read_state(output int unsigned state);
  logic [31:0] status;
  read(REG_STATUS, status);
  state = status[1:0];
endtask

// Line filters, addresses, rings, pacing and timers
task configure(int unsigned servers = 4'b0011, int unsigned round_trip = 1_200);
  write(REG_LINE_A_GROUP, GROUP_A);
  write(REG_LINE_A_PORT, PORT_A);
  write(REG_LINE_B_GROUP, GROUP_B);
  write(REG_LINE_B_PORT, PORT_B);
  for (int n = 0; n < SERVERS; n++) begin
    logic [11:0] base = REG_SERVER_BASE + 12'(n * 32);
    farm.servers[n].enabled = servers[n];
    farm.servers[n].round_trip = round_trip;
    write(base + 12'h00, 32'(servers[n]));
    write(base + 12'h0c, farm.servers[n].ip);
    write(base + 12'h10, 32'(farm.servers[n].port));
  end
  write(REG_DATA_RING_BASE_LO, 32'h0010_0000);
  write(REG_DATA_RING_SIZE_LO, 32'h0100_0000);
  write(REG_INDEX_RING_BASE_LO, 32'h0400_0000);
  write(REG_INDEX_RING_SIZE_LO, 32'h0010_0000);
  write(REG_REQUEST_TIMEOUT, 5 * round_trip);
  write(REG_BACKOFF, round_trip / 2);
  write(REG_IRQ_ENABLE, 32'hfff);
endtask

task join_session(bit any, session_t id, u64_t first, logic [SERVERS-1:0] servers);
  write(REG_JOIN_CTRL, {20'd0, 4'(servers), 7'd0, any});
  write(REG_JOIN_SESSION_0, id[31:0]);
  write(REG_JOIN_SESSION_1, id[63:32]);
  write(REG_JOIN_SESSION_2, 32'(id[79:64]));
  write(REG_JOIN_FIRST_LO, first[31:0]);
  write(REG_JOIN_FIRST_HI, first[63:32]);
  refmodel.join_command(any, id, first, servers, cycle);
  foreach (usable_servers[n]) usable_servers[n] = servers[n] && farm.servers[n].enabled;
  write(REG_CMD, 32'h1);
  cancel_cycle = cycle;
  $display("[%0d] joined session %s from %0d", cycle, any ? "any" : $sformatf("%h", id), first);
endtask

// Each receiver drops the first frame that ends after reset, so send one of no interest
task prime_receivers();
  gfh_frame junk_a, junk_b;
  gfh_datagram dgram = new();
  dgram.session = '0;
  dgram.seq = 1;
  dgram.kind = DG_HEARTBEAT;
  junk_a = model_a.frame(dgram, cycle, 0, 0, 0, 0, 0, 1);
  junk_b = model_b.frame(dgram, cycle, 0, 0, 0, 0, 0, 1);
  line_a.schedule(junk_a);
  line_b.schedule(junk_b);
  while (!(line_a.idle() && line_b.idle())) @(posedge clk);
endtask

// Report the replay side to the shared register steps
function bit replay_idle();
  return tcp.items.size() == 0;
endfunction

function logic [1:0] expected_tcp_state();
  return tcp_state;
endfunction

// Put one datagram on the lines, each through its own model
task send_both(gfh_datagram dgram, u64_t at);
  gfh_frame frames[$];
  model_a.send(dgram, at, frames);
  foreach (frames[i]) line_a.schedule(frames[i]);
  frames.delete();
  model_b.send(dgram, at, frames);
  foreach (frames[i]) line_b.schedule(frames[i]);
endtask

task send_line(source_e line, gfh_frame frame);
  if (line == SRC_LINE_A) line_a.schedule(frame);
  else line_b.schedule(frame);
endtask

// Publish datagrams at a fixed interval, until done or told to stop
task feed(int datagrams, int messages_per_datagram, int interval);
  feeders++;
  for (int i = 0; i < datagrams && !stop_feed; i++) begin
    send_both(publisher.datagram(messages_per_datagram), cycle);
    wait_cycles(interval);
  end
  feeders--;
endtask

task stop_feeds();
  stop_feed = 1'b1;
  while (feeders != 0) @(posedge clk);
  stop_feed = 1'b0;
endtask

task wait_feeds();
  while (feeders != 0) @(posedge clk);
endtask

task feed_heartbeat();
  send_both(publisher.heartbeat(), cycle);
endtask

// Wait until the output reaches a sequence, or give up
task wait_next(u64_t target, u64_t limit);
  u64_t start = cycle;
  while (refmodel.next_seq < target && cycle - start < limit) wait_cycles(16);
endtask

task wait_lines_idle();
  while (!(line_a.idle() && line_b.idle())) wait_cycles(8);
endtask

task wait_state(int unsigned wanted, u64_t limit, output bit reached);
  u64_t start = cycle;
  int unsigned state;
  reached = 1'b0;
  while (cycle - start < limit) begin
    read_state(state);
    if (state == wanted) begin
      reached = 1'b1;
      return;
    end
    wait_cycles(64);
  end
endtask

// Gather the model and protocol findings, print the closing line and stop
task end_test();
  wait_cycles(4);
  check(refmodel.errors == 0, $sformatf("reference model (%0d findings)", refmodel.errors));
  check(out.protocol_errors == 0, "output stream protocol");
  check(tcp.protocol_errors == 0, "TCP engine port protocol");
  check(tcp.session_errors == 0, "session messages");
  check(line_a.protocol_errors + line_b.protocol_errors == 0, "receiver ready");
  check(csr.protocol_errors == 0, "register port protocol");
  check(dram.errors == 0, $sformatf("DRAM protocol and hazards (%0d findings)", dram.errors));
  check(farm.errors == 0, $sformatf("requests (%0d bad)", farm.errors));
  check(pacing_errors == 0, "request pacing and size");
  check(reset_errors == 0, "reset values of outputs");
  $display(
      "summary: %0d records, %0d messages (%0d speculative, %0d stored, %0d replayed), %0d commits, %0d retracts, %0d losses, %0d sessions, %0d requests",
      records.size(), refmodel.messages, refmodel.speculative_messages, refmodel.stored_messages,
      refmodel.replayed_messages, refmodel.commits, refmodel.retracts, refmodel.losses,
      refmodel.sessions, farm.log.size());
  $display(
      "tcp: %0d opens, %0d closes, %0d logouts, %0d drops, %0d Data messages, window closed %0d cycles (longest %0d)",
      tcp.opens, tcp.closes, tcp.logouts, tcp.drops, tcp.data_sent, tcp.window_closed_cycles,
      tcp.longest_window_closed);
  report_coverage();
  $display("gfh_top_t: %0d passed, %0d failed", passed, failed);
  if (failed != 0) $fatal(1, "test %s failed", test_name);
  $finish;
endtask
