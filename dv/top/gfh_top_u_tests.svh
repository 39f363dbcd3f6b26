// Tests of the build U testbench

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
  rply_rx.flush();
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
  check(csr.done[id_ticket].data == 32'h4746_4855 && csr.done[id_ticket].response == 0, $sformatf(
        "ID read in the first cycle after the reset %s", when));
  check(csr.done[write_ticket].response == 0, $sformatf(
        "write in the first cycle after the reset %s answered OKAY", when));
  check(csr.done[back_ticket].data == enable && csr.done[back_ticket].response == 0, $sformatf(
        "write after the reset %s took effect (%h)", when, csr.done[back_ticket].data));
  wait_lines_idle();
  check(line_a.frames_sent > frames_a && line_b.frames_sent > frames_b, $sformatf(
        "line frames taken right after the reset %s", when));
endtask

// Reset alone: outputs low in reset, ready after, nothing moves
task test_reset_only();
  logic [31:0] value;
  apply_reset(20);
  wait_cycles(200);
  read(REG_ID, value);
  check(value == 32'h4746_4855, $sformatf("ID reads GFHU (%h)", value));
  read(REG_STATUS, value);
  check(value == 0, "STATUS is zero after reset");
  check(records.size() == 0, "no output record");
  check(rply_tx.frames_received == 0, "no request");
  check(dram.reads_accepted + dram.writes_accepted == 0, "no DRAM access");
  check(irq == 1'b0, "irq low");
  reset_with_access(3, "alone");
  wait_cycles(50);
  check(records.size() == 0 && rply_tx.frames_received == 0, "second reset leaves the block quiet");
  check(dram.reads_accepted + dram.writes_accepted == 0, "no DRAM access after the second reset");
endtask

// Accesses in the first cycle after reset, then the block works
task test_reset_first_cycle();
  apply_reset();
  publisher.start_session(gfh_publisher::session_name(seed));
  reset_with_access(4, "from idle");
  rply_rx.schedule(farm.response(farm.servers[0], publisher.heartbeat(), cycle));
  while (!rply_rx.idle()) wait_cycles(1);
  configure();
  go_live();
  feed(40, 4, 150);
  expect_complete(200_000);
endtask

// Reset during catch-up with back-pressure on the output and the DRAM, then a clean restart.
// The restart joins at the live head, so the test does not depend on recovery.
task test_reset_mid_traffic();
  u64_t dram_before;
  int unsigned requests_before;
  start();
  prepublish(300);
  out.ready_percent = 60;
  dram.set_backpressure(70, 70, 1, 200);
  join_session(1'b1, '0, 1, 4'b0011);
  fork
    feed(400, 5, 120);
  join_none
  wait_cycles(20_000 + rng.below(4000));

  // Stop publishing and reset while the last frames are still on the lines
  stop_feeds();
  wait_cycles(rng.below(40));
  $display("[%0d] reset in mid-traffic: %0d records, %0d DRAM writes and %0d reads so far", cycle,
           records.size(), dram.writes_accepted, dram.reads_accepted);
  records.delete();
  requests_before = rply_tx.frames_received;
  reset_with_access(5, "in mid-traffic");
  dram_before = dram.writes_accepted + dram.reads_accepted;

  // Nothing that was in flight before the reset comes out after it
  wait_cycles(2_000);
  check(records.size() == 0 && rply_tx.frames_received == requests_before,
        "no record or request after the reset");
  check(dram.writes_accepted + dram.reads_accepted == dram_before,
        "no DRAM access after the reset");
  configure();
  publisher.start_session(gfh_publisher::session_name(seed + 7000));
  go_live();
  feed(100, 4, 150);
  expect_complete(200_000);
endtask

// Register reset values, read from the register tables
typedef struct {
  logic [11:0] address;
  logic [31:0] reset;
} register_reset_t;

task test_reg_reset_values();
  register_reset_t table_values[$];
  logic [11:0] unlisted[$];
  logic [31:0] value;
  logic [1:0] response;
  table_values = '{
      '{12'h000, 32'h4746_4855},
      '{12'h004, 32'h0001_0000},
      '{12'h010, 0},
      '{12'h014, 0},
      '{12'h018, 0},
      '{12'h01c, 0},
      '{12'h020, 0},
      '{12'h028, 1},
      '{12'h02c, 0},
      '{12'h040, 0},
      '{12'h048, 0},
      '{12'h04c, 0},
      '{12'h050, 0},
      '{12'h054, 0},
      '{12'h058, 0},
      '{12'h05c, 0},
      '{12'h060, 0},
      '{12'h064, 0},
      '{12'h068, 0},
      '{12'h06c, 0},
      '{12'h070, 0},
      '{12'h078, 0},
      '{12'h07c, 0},
      '{12'h080, 0},
      '{12'h084, 0},
      '{12'h088, 0},
      '{12'h08c, 0},
      '{12'h0a0, 0},
      '{12'h0a4, 0},
      '{12'h100, 0},
      '{12'h104, 0},
      '{12'h108, 0},
      '{12'h10c, 0},
      '{12'h110, 0},
      '{12'h120, 0},
      '{12'h124, 0},
      '{12'h128, 0},
      '{12'h12c, 0},
      '{12'h140, 600},
      '{12'h144, 6},
      '{12'h148, 512},
      '{12'h14c, 8},
      '{12'h160, 1200},
      '{12'h164, 1200},
      '{12'h168, 600_000},
      '{12'h16c, 60_000},
      '{12'h170, 6000},
      '{12'h174, 3},
      '{12'h180, 0},
      '{12'h184, 0},
      '{12'h188, 0},
      '{12'h18c, 0},
      '{12'h190, 0},
      '{12'h194, 0},
      '{12'h198, 0},
      '{12'h19c, 0},
      '{12'h1a0, 256}
  };
  for (int n = 0; n < SERVERS; n++)
    for (int r = 0; r < 5; r++) table_values.push_back('{12'h200 + 12'(n * 32 + r * 4), 0});
  apply_reset();
  foreach (table_values[i]) begin
    csr_read(table_values[i].address, value, response);
    if (value != table_values[i].reset || response != 0)
      $display(
          "register %h reads %h (%0d), expected %h",
          table_values[i].address,
          value,
          response,
          table_values[i].reset
      );
    check(value == table_values[i].reset && response == 0, $sformatf(
          "reset value of register %h", table_values[i].address));
  end

  // Offsets not in the map answer SLVERR and read zero
  unlisted = '{12'h008, 12'h044, 12'h0fc, 12'h1fc, 12'h3fc, 12'hffc};
  foreach (unlisted[i]) begin
    logic [11:0] address = unlisted[i];
    csr_read(address, value, response);
    check(value == 0 && response == 2'b10, $sformatf("unlisted offset %h answers SLVERR", address));
  end
endtask

// Counter block reset values
task test_reg_counters();
  logic [31:0] value;
  logic [1:0] response;
  logic [11:0] blocks[$] = '{12'h400, 12'h440, 12'h480};
  apply_reset();
  foreach (blocks[b])
    for (int c = 0; c < RX_COUNTERS; c++) begin
      logic [11:0] address = blocks[b] + 12'(4 * c);
      csr_read(address, value, response);
      check(value == 0 && response == 0, $sformatf("counter %h is zero after reset", address));
    end
  for (int c = 0; c < 16; c++) begin
    csr_read(12'h500 + 12'(4 * c), value, response);
    check(value == 0 && response == 0, $sformatf(
          "counter %h is zero after reset", 12'h500 + 12'(4 * c)));
  end
endtask

// Access rules: strobes, read-only, idle-only, W1C, refused commands
task test_reg_access();
  logic [31:0] value;
  logic [1:0] response;
  bit reached;
  apply_reset();

  csr_write(REG_GAP_WAIT, 32'h1234_5678, response);
  csr_write(REG_GAP_WAIT, 32'haaaa_aaaa, response, 4'b0101);
  csr_read(REG_GAP_WAIT, value, response);
  check(value == 32'h12aa_56aa, $sformatf("strobes select bytes (%h)", value));
  csr_write(REG_PACE_OUTSTANDING, 32'hffff_fff5, response);
  csr_read(REG_PACE_OUTSTANDING, value, response);
  check(value == 32'h5, "reserved bits read zero");
  csr_write(REG_ID, 32'h0, response);
  csr_read(REG_ID, value, response);
  check(response == 0 && value == 32'h4746_4855, "read-only write ignored");
  csr_write(REG_DATA_RING_BASE_LO, 32'h1234_5fff, response);
  csr_read(REG_DATA_RING_BASE_LO, value, response);
  check(value == 32'h1234_5000, "ring base is 4 KiB aligned");
  csr_read(REG_CMD, value, response);
  check(value == 0 && response == 0, "write-only register reads zero");

  // Refused commands raise CMD_ERROR
  csr_write(REG_CMD, 32'h3, response);
  expect_irq_status(IRQ_CMD_ERROR, 1'b1, "CMD_ERROR after JOIN with LEAVE");
  csr_write(REG_IRQ_STATUS, 32'h1 << IRQ_CMD_ERROR, response);
  expect_irq_status(IRQ_CMD_ERROR, 1'b0, "CMD_ERROR cleared by W1C");
  csr_write(REG_CMD, 32'h1, response);
  expect_irq_status(IRQ_CMD_ERROR, 1'b1, "CMD_ERROR after JOIN with empty rings");
  csr_write(REG_IRQ_STATUS, 32'hfff, response);
  csr_write(REG_IRQ_ENABLE, 32'h1 << IRQ_CMD_ERROR, response);
  csr_write(REG_CMD, 32'h3, response);
  wait_cycles(4);
  check(irq == 1'b1, "irq follows an enabled status bit");
  csr_write(REG_IRQ_STATUS, 32'h1 << IRQ_CMD_ERROR, response);
  wait_cycles(4);
  check(irq == 1'b0, "irq falls when the bit is cleared");

  // Idle-only registers refuse writes once joined
  prime_receivers();
  configure();
  publisher.start_session(gfh_publisher::session_name(seed));
  join_session(1'b1, '0, 1, 4'b0011);
  csr_write(REG_LINE_A_PORT, 32'd99, response);
  check(response == 2'b10, "RW idle write refused while joined");
  csr_read(REG_LINE_A_PORT, value, response);
  check(value == PORT_A, "refused write left the value");
  csr_write(REG_CMD, 32'h1, response);
  expect_irq_status(IRQ_CMD_ERROR, 1'b1, "CMD_ERROR after JOIN while joined");
  csr_read(REG_STATUS, value, response);
  check(value[1:0] == STATE_WAIT_LIVE, $sformatf(
        "STATE is WAIT_LIVE before any datagram (%0d)", value[1:0]));

  // Leave returns to IDLE
  csr_write(REG_CMD, 32'h2, response);
  cancel_cycle = cycle;
  refmodel.leave();
  wait_state(STATE_IDLE, 20_000, reached);
  refmodel.left();
  check(reached, "LEAVE returns to IDLE");
  expect_irq_status(IRQ_IDLE, 1'b1, "IDLE raised after leave");
  csr_write(REG_LINE_A_PORT, 32'd99, response);
  check(response == 0, "RW idle write taken when idle");
endtask

// Late join with a backlog, everything clean
task test_join_backlog();
  start();
  prepublish(400);
  join_session(1'b1, '0, 1, 4'b0011);
  feed(150, 4, 300);
  expect_complete(600_000);
  check(refmodel.replayed_messages > 0, "backlog came from replay");
endtask

// Join at the head and stay live
task test_live_basic();
  start();
  refmodel.strict_source = 1'b1;
  go_live();
  feed(300, 6, 120);
  expect_complete(200_000);
  check(farm.log.size() == 0, "no request while both lines are clean");
endtask

// Join with a fixed session while the lines still carry another
task test_fixed_session();
  session_t wanted;
  start();
  feed(30, 3, 200);
  wanted = gfh_publisher::session_name(seed * 100 + 77);
  publisher.start_session(wanted);
  join_session(1'b0, wanted, 1, 4'b0011);
  publisher.start_session(gfh_publisher::session_name(seed * 100 + 78));
  feed(20, 3, 200);
  publisher.current = publisher.find(wanted);
  feed(100, 4, 200);
  expect_complete(300_000);
  check(refmodel.sessions == 1, "one SESSION record, for the joined session");
endtask

// The first datagram after the join is a heartbeat
task test_first_heartbeat();
  start();
  prepublish(500);
  join_session(1'b1, '0, 1, 4'b0011);
  wait_cycles(100);
  feed_heartbeat();
  wait_cycles(2_000);
  feed(100, 4, 300);
  expect_complete(600_000);
endtask

// A replay answer that runs past the live head is left to the lines there
task test_replay_overlaps_head();
  start();
  farm.servers[0].overshoot = 400;
  farm.servers[1].overshoot = 400;
  model_a.skew = 3_000;
  model_b.skew = 3_000;
  prepublish(300);
  join_session(1'b1, '0, 1, 4'b0011);
  feed(200, 4, 200);
  expect_complete(600_000);
  check_replay_below_head();
endtask

// No message may be delivered from replay errors_before the lines could have made it the head
function void check_replay_below_head();
  int late = 0;
  foreach (records[i]) begin
    gfh_copy line_copy;
    if (records[i].user.kind != REC_MESSAGE || records[i].user.source != SRC_REPLAY) continue;
    line_copy = refmodel.first_line_copy(refmodel.session, records[i].user.seq);
    if (line_copy != null && line_copy.frame.first_cycle > records[i].valid_cycles[0]) late++;
  end
  check(late == 0, $sformatf("no replay message at or above the live head (%0d found)", late));
endfunction

// The session changes while the backlog is being recovered
task test_session_change_recovery();
  start();
  write(REG_PACE_RATE, 2);
  prepublish(2_000);
  join_session(1'b1, '0, 1, 4'b0011);
  feed(80, 4, 300);
  publisher.start_session(gfh_publisher::session_name(seed * 100 + 50));
  feed(150, 4, 300);
  expect_complete(800_000);
  check(refmodel.sessions == 2, "two SESSION records");
endtask

// A frame fails for a range the other line already delivered
task test_retract_other_delivered();
  gfh_datagram first_half, second_half, whole;
  gfh_frame failing;
  start();
  go_live();

  // Line B carries 5 then 5 messages, line A all 10 in one failing frame between them
  first_half = publisher.datagram_of('{40, 40, 40, 40, 40});
  second_half = publisher.datagram_of('{40, 40, 40, 40, 40});
  whole = new();
  whole.session = first_half.session;
  whole.seq = first_half.seq;
  whole.kind = DG_DATA;
  foreach (first_half.messages[i]) whole.messages.push_back(first_half.messages[i]);
  foreach (second_half.messages[i]) whole.messages.push_back(second_half.messages[i]);
  line_b.schedule(model_b.frame(first_half, cycle));
  wait_cycles(150);
  failing = model_a.frame(whole, cycle, 1);
  line_a.schedule(failing);
  line_b.schedule(model_b.frame(second_half, cycle + 400));
  wait_cycles(1_000);
  feed(20, 4, 150);
  expect_complete(200_000);
  check(farm.log.size() == 0, "no request");
  check(refmodel.retracts <= 1, "at most one RETRACT, for the sequences the frame sent itself");
endtask

// A server dies in the middle of a request; the range fails over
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
  check(refmodel.losses == 0, "no LOSS");
  read(REG_IRQ_STATUS, status);
  check(status[IRQ_FAILOVER], "FAILOVER raised");
  check_retry_exact(1);
endtask

// Requests to a server ask only for what had not arrived a while errors_before
function void check_retry_exact(int server);
  int overlap = 0;
  foreach (farm.log[i]) begin
    gfh_request_t entry = farm.log[i];
    if (!entry.valid || entry.server != server) continue;
    for (u64_t seq = entry.first; seq < entry.first + entry.count; seq++)
    if (refmodel.stored_before(entry.session, seq, entry.cycle - 2_000)) begin
      overlap++;
      break;
    end
  end
  check(overlap == 0, $sformatf("retries ask only for the unfilled range (%0d overlap)", overlap));
endfunction

// R1: output stall, then steady full-size frames
task test_r1_stall_full_frames();
  int tail_start;
  start();
  go_live();
  publisher.min_length = 470;
  publisher.max_length = 470;
  out.hold_off = 1'b1;
  fork
    feed(60, 3, 0);
  join_none
  wait_cycles(3_000);
  out.hold_off = 1'b0;
  wait_feeds();
  wait_lines_idle();
  wait_cycles(2_000);
  refmodel.measure_latency = 1'b1;
  feed(40, 3, 0);
  wait_lines_idle();
  wait_cycles(500);
  refmodel.measure_latency = 1'b0;
  $display("R1 latency after the stall: max %0d over %0d messages", refmodel.latency_max,
           refmodel.latency_count);
  check(refmodel.latency_count > 0 && refmodel.latency_over == 0,
        "latency back within 10 cycles after the hold drained");
  expect_complete(200_000);
endtask

// R2: both lines present one sequence in the same or nearly the same cycle, the winner fails
task test_r2_same_cycle_fcs();
  start();
  line_a.duty_percent = 100;
  line_b.duty_percent = 100;
  go_live();
  wait_lines_idle();
  for (int skew = 0; skew <= 2; skew++) begin
    gfh_datagram dgram = publisher.datagram(6);
    u64_t at = cycle + 20;
    line_a.schedule(model_a.frame(dgram, at, 1));
    line_b.schedule(model_b.frame(dgram, at + u64_t'(skew)));
    wait_cycles(600);
    feed(5, 4, 150);
  end
  wait_cycles(3_000);
  feed(5, 4, 150);
  expect_complete(100_000);
  check(farm.log.size() == 0, "no request: the other line refilled the range");
endtask

// R3: late join at a low live rate through the switchover
task test_r3_low_rate_switchover();
  bit reached;
  start();
  prepublish(1_500);
  join_session(1'b1, '0, 1, 4'b0011);
  fork
    feed(500, 1, 600);
  join_none
  wait_state(STATE_LIVE, 1_500_000, reached);
  check(reached, "block reached LIVE");
  wait_feeds();
  expect_complete(200_000);
  check_no_stall(2_000);
endtask

// The output never idles longer than a bound while a message that has arrived waits
function void check_no_stall(u64_t bound);
  int stalls = 0;
  gfh_record previous = null;
  foreach (records[i]) begin
    gfh_copy copy;
    if (records[i].user.kind != REC_MESSAGE) continue;
    if (previous != null && records[i].valid_cycles[0] > previous.taken_cycle + bound) begin
      copy = refmodel.first_line_copy(refmodel.session, records[i].user.seq);
      if (copy != null && copy.last_cycle() + bound < records[i].valid_cycles[0]
          && copy.last_cycle() < previous.taken_cycle) begin
        stalls++;
        if (stalls <= 3)
          $display(
              "stall of %0d cycles before %s",
              records[i].valid_cycles[0] - previous.taken_cycle,
              records[i].describe()
          );
      end
    end
    previous = records[i];
  end
  check(stalls == 0, $sformatf("no output stall over %0d cycles with a message waiting", bound));
endfunction

// R4: a loss on both lines during a deep catch-up
task test_r4_double_loss_catchup();
  u64_t lost_seq;
  start();
  prepublish(4_000);
  join_session(1'b1, '0, 1, 4'b0011);
  feed(20, 4, 300);
  lost_seq = publisher.current.next_seq;
  void'(publisher.datagram(4));
  feed(200, 4, 300);
  expect_complete(1_500_000);
  check(refmodel.losses == 0, "no LOSS");
  check_requested(lost_seq, "the double loss was requested");
endtask

function void check_requested(u64_t seq, string name);
  bit found = 1'b0;
  foreach (farm.log[i])
  if (farm.log[i].valid && farm.log[i].first <= seq && seq < farm.log[i].first + farm.log[i].count)
    found = 1'b1;
  check(found, name);
endfunction

// R5 and second review case 2: the first response datagram of 512-byte messages is lost. The
// request stream can be shifted by starting the live lines some cycles after the join, or by
// holding the first beat of each request back, and the answers by a longer server latency.
task test_lost_first_response(bit expect_no_failover, int line_delay = 0, int server_delay = 0,
                              int request_delay = 0);
  logic [31:0] status;
  start(4'b0011, 3_000);
  publisher.min_length = 512;
  publisher.max_length = 512;
  write(REG_PACE_RATE, 60);
  farm.servers[0].skip_next = 1;
  foreach (farm.servers[i]) farm.servers[i].round_trip += server_delay;
  rply_tx.first_beat_delay = request_delay;
  prepublish(1_024);
  join_session(1'b1, '0, 1, 4'b0011);
  wait_cycles(line_delay);
  feed(150, 1, 600);
  expect_complete(2_000_000);
  check(refmodel.losses == 0, "no LOSS");
  if (expect_no_failover) begin
    read(REG_IRQ_STATUS, status);
    check(!status[IRQ_FAILOVER] && requests_to(1) == 0, "no failover");
  end
endtask

// R6: session change with a lagging line in mid-recovery
task test_r6_session_change_skew();
  start();
  model_b.skew = 600;
  write(REG_PACE_RATE, 3);
  prepublish(1_000);
  join_session(1'b1, '0, 1, 4'b0011);
  feed(60, 4, 300);
  publisher.start_session(gfh_publisher::session_name(seed * 100 + 60));
  feed(150, 4, 300);
  expect_complete(800_000);
  check(refmodel.sessions == 2, "exactly one SESSION record for the new session");
  check_lagging_tail(SRC_LINE_B);
endtask

// Old-session messages that the lagging line delivered before it showed the new session are not lost
function void check_lagging_tail(source_e line);
  u64_t switch_cycle = '1;
  session_t old_session = publisher.sessions[0].id;
  int lost = 0;
  foreach (refmodel.frames[i])
  if (refmodel.frames[i].source == line && refmodel.frames[i].good()
        && refmodel.frames[i].dgram != null && refmodel.frames[i].dgram.session != old_session
        && refmodel.frames[i].last_cycle < switch_cycle)
    switch_cycle = refmodel.frames[i].last_cycle;
  foreach (records[i])
  if (records[i].user.kind == REC_LOSS)
    for (
        u64_t seq = records[i].user.seq;
        seq <= records[i].word() && seq < records[i].user.seq + 5_000;
        seq++
    ) begin
      gfh_copy copy = refmodel.first_line_copy(old_session, seq);
      if (copy != null && copy.frame.source == line && copy.frame.last_cycle < switch_cycle) lost++;
    end
  check(lost == 0, $sformatf("old tail from the lagging line delivered (%0d reported lost)", lost));
endfunction

// R7: long output stall during a gap recovery
task test_r7_stall_during_gap();
  logic [31:0] status;
  start();
  go_live();
  feed(10, 4, 200);
  void'(publisher.datagram(4));
  feed(30, 4, 200);
  out.hold_off = 1'b1;
  feed(100, 4, 200);
  wait_cycles(8 * timeout_cycles);
  out.hold_off = 1'b0;
  expect_complete(400_000);
  check(refmodel.losses == 0, "no LOSS");
  read(REG_IRQ_STATUS, status);
  check(!status[IRQ_FAILOVER], "no failover");
endtask

// R8: a late line's fill frame fails while holding
task test_r8_late_fill_fcs();
  gfh_datagram lost;
  start();
  go_live();
  model_b.skew = 2_500;
  feed(10, 4, 200);
  lost = publisher.datagram(4);
  line_b.schedule(model_b.frame(lost, cycle, 1));
  feed(40, 4, 200);
  expect_complete(400_000);
  check(refmodel.losses == 0, "no LOSS");
endtask

// R8: a replay datagram with an overrunning length prefix
task test_r8_replay_overrun();
  start();
  farm.servers[0].overrun_next  = 2;
  farm.servers[0].checksum_next = 0;
  prepublish(600);
  join_session(1'b1, '0, 1, 4'b0011);
  feed(100, 4, 300);
  expect_complete(600_000);
  check(refmodel.losses == 0, "no LOSS");
endtask

// R9: out-of-order partial answers, then a dead server, two requests in flight at most
task test_r9_partial_then_dead();
  start(4'b0011);
  write(REG_PACE_OUTSTANDING, 2);
  write(REG_ATTEMPTS, 2);
  farm.servers[0].shuffle = 1'b1;
  farm.servers[0].drop_per_mille = 300;
  farm.servers[0].answer_limit = 12;
  prepublish(1_200);
  join_session(1'b1, '0, 1, 4'b0011);
  feed(100, 4, 300);
  expect_complete(1_500_000);
  check(refmodel.losses == 0, "no LOSS");
  check(requests_to(1) > 0, "failed over to server 1");
endtask

// R10: 8-byte messages, line B 10 cycles behind, line A loses a frame
task test_r10_skew_loss_latency();
  start();
  go_live();
  publisher.min_length = 8;
  publisher.max_length = 8;
  model_b.skew = 10;
  wait_lines_idle();
  refmodel.measure_latency = 1'b1;
  for (int i = 0; i < 40; i++) begin
    gfh_datagram dgram = publisher.datagram(140);
    if (i != 20) line_a.schedule(model_a.frame(dgram, cycle));
    line_b.schedule(model_b.frame(dgram, cycle));
    wait_cycles(300);
  end
  wait_lines_idle();
  wait_cycles(200);
  refmodel.measure_latency = 1'b0;
  $display("R10 latency: max %0d, mean %0d over %0d messages", refmodel.latency_max,
           refmodel.latency_count == 0 ? 0 : refmodel.latency_sum / refmodel.latency_count,
           refmodel.latency_count);
  check(refmodel.latency_count > 0 && refmodel.latency_over == 0,
        "latency within 10 cycles with a frame lost on the leading line");
  expect_complete(100_000);
endtask

// R12: skew near the window with 8 and 17-byte messages at full line rate. Each datagram has its
// own slot of 300 cycles, a little more than a frame takes, so a frame lost on line A leaves
// line B exactly 1,000 cycles behind rather than a frame further behind each time.
task test_r12_skew_small_messages();
  u64_t slot_start;
  start();
  go_live();
  wait_lines_idle();
  model_b.skew = 1_000;
  slot_start   = cycle;
  for (int i = 0; i < 60; i++) begin
    int lengths[$];
    gfh_datagram dgram;
    u64_t at = slot_start + u64_t'(i * 300);
    for (int m = 0; m < 100; m++) lengths.push_back(m % 2 == 0 ? 8 : 17);
    dgram = publisher.datagram_of(lengths);
    if (i % 15 != 7) line_a.schedule(model_a.frame(dgram, at));
    line_b.schedule(model_b.frame(dgram, at));
  end

  // Let the scheduled frames go out first, since the closing heartbeats carry the next
  // sequence of the publisher and would otherwise announce it ahead of its data
  wait_lines_idle();
  expect_complete(300_000);
  check(refmodel.losses == 0, "no LOSS");
  if (farm.log.size() != 0) describe_copies(farm.log[0].first);
  check(farm.log.size() == 0, "no request: line B filled every gap in the window");
endtask

// Print every copy that reached the block of one sequence of the current session
function void describe_copies(u64_t seq);
  session_t id = publisher.current.id;
  if (!refmodel.copies.exists(id) || !refmodel.copies[id].exists(seq)) begin
    $display("sequence %0d: no copy arrived", seq);
    return;
  end
  foreach (refmodel.copies[id][seq][i])
  $display(
      "sequence %0d: %s, frame from %0d to %0d, stamp %0d",
      seq,
      refmodel.copies[id][seq][i].frame.describe(),
      refmodel.copies[id][seq][i].frame.first_cycle,
      refmodel.copies[id][seq][i].frame.last_cycle,
      refmodel.copies[id][seq][i].stamp()
  );
endfunction

// R14: request sizes follow the tokens held
task test_r14_request_sizes();
  int   counts[$];
  u64_t cycles[$];
  start();
  write(REG_PACE_RATE, 100);
  write(REG_PACE_BURST, 100);
  go_live();
  wait_cycles(2_000);
  for (int i = 0; i < 29; i++)
    void'(publisher.datagram_of('{20, 20, 20, 20, 20, 20, 20, 20, 20, 20}));
  feed(20, 4, 200);
  expect_complete(300_000);
  foreach (farm.log[i])
    if (farm.log[i].valid) begin
      counts.push_back(farm.log[i].count);
      cycles.push_back(farm.log[i].cycle);
    end
  $display("R14 request counts: %p", counts);
  check(counts.size() >= 3, "the 290-message gap took several requests");
  if (counts.size() >= 3) begin
    check(counts[0] == 100, "first request takes the 100 tokens held");
    check(cycles[1] - cycles[0] <= 2 * 600 + 32, "second request follows the next tick");
  end
endtask

// Second review case 1: a sequence bit flipped under a bad FCS leaves no trace
task test_rv2_corrupt_seq();
  gfh_datagram dgram;
  start();
  go_live();
  feed(10, 4, 200);
  dgram = publisher.datagram(4);
  line_a.schedule(model_a.frame(dgram, cycle, 0, 0, 0, 1));
  line_b.schedule(model_b.frame(dgram, cycle + 300));
  wait_cycles(400);
  feed(60, 4, 200);
  wait_cycles(20_000);
  expect_complete(100_000);
  check(farm.log.size() == 0, "no request after the corrupted frame");
  check(refmodel.losses == 0, "no LOSS");
endtask

// Second review case 3: a speculative fill at N, stored messages behind it, the fill fails
task test_rv2_spec_fill_hold();
  gfh_datagram missing;
  int lengths[$];
  start(4'b0011, 20_000);
  go_live();
  feed(5, 4, 200);
  for (int m = 0; m < 5; m++) lengths.push_back(280);
  missing = publisher.datagram_of(lengths);
  feed(12, 4, 150);
  line_b.schedule(model_b.frame(missing, cycle, 1));
  wait_cycles(200);
  feed(20, 4, 200);
  expect_complete(300_000);
  check(refmodel.losses == 0, "no LOSS");
endtask

// Second review case 4: a corrupted session field under a bad FCS ends nothing
task test_rv2_corrupt_session();
  gfh_datagram dgram;
  start();
  model_b.down = 1'b1;
  prepublish(100);
  join_session(1'b1, '0, 1, 4'b0011);
  dgram = publisher.datagram(4);
  line_a.schedule(model_a.frame(dgram, cycle, 0, 0, 0, 0, 0, 0, 1));
  wait_cycles(500);
  feed(20, 4, 300);
  dgram = publisher.datagram(4);
  line_a.schedule(model_a.frame(dgram, cycle, 0, 0, 0, 0, 0, 0, 1));
  wait_cycles(500);
  feed(40, 4, 300);
  expect_complete(600_000);
  check(refmodel.sessions == 1, "one SESSION record, the session never changed");
endtask

// Second review case 5: a new session arrives while the old one drains from the spill
task test_rv2_session_change_drain();
  start();
  write(REG_PACE_RATE, 60);
  prepublish(3_000);
  join_session(1'b1, '0, 1, 4'b0011);
  feed(400, 8, 100);
  publisher.start_session(gfh_publisher::session_name(seed * 100 + 90));
  prepublish(40);
  feed(200, 4, 200);
  expect_complete(1_500_000);
  check(refmodel.sessions == 2, "two SESSION records");
endtask

// Second review case 6: a merged gap declared lost keeps the messages held inside it
task test_rv2_full_table_loss();
  u64_t lost[$];
  start(4'b0011);
  foreach (farm.servers[i]) farm.servers[i].silent = 1'b1;
  write(REG_ATTEMPTS, 1);
  write(REG_REQUEST_TIMEOUT, 20_000);
  write(REG_BACKOFF, 1_000);
  go_live();
  for (int i = 0; i < 340; i++) begin
    gfh_datagram dgram = publisher.datagram(1);
    if (i % 10 == 5 && lost.size() < 33) lost.push_back(dgram.seq);
    else send_both(dgram, cycle);
    wait_cycles(60);
  end
  expect_complete(2_000_000);
  check(refmodel.lost_messages == u64_t'(lost.size()), $sformatf(
        "LOSS covers exactly the %0d sequences stored nowhere (%0d)",
        lost.size(),
        refmodel.lost_messages
        ));
endtask

// End of session after a gap on both lines
task test_end_of_session();
  bit reached;
  start();
  go_live();
  feed(10, 4, 200);
  void'(publisher.datagram(4));
  feed(5, 4, 200);
  send_both(publisher.end_of_session(), cycle);
  wait_state(STATE_IDLE, 200_000, reached);
  check(reached, "block returned to IDLE");
  wait_cycles(500);
  refmodel.finish(publisher.current.next_seq, 1'b1);
  check(refmodel.ends == 1, "END_OF_SESSION sent");
  expect_irq_status(IRQ_END_OF_SESSION, 1'b1, "END_OF_SESSION");
  expect_irq_status(IRQ_IDLE, 1'b1, "IDLE");
endtask

// A silent line goes down and stops every wait
task test_line_down();
  logic [31:0] status;
  start();
  write(REG_LINE_DOWN_TIMEOUT, 6_000);
  go_live();
  model_b.down = 1'b1;
  feed(60, 4, 200);
  read(REG_STATUS, status);
  check(status[5] == 1'b0 && status[4] == 1'b1, "line B down, line A up");
  expect_irq_status(IRQ_LINE_B_DOWN, 1'b1, "LINE_B_DOWN");
  void'(publisher.datagram(4));
  feed(20, 4, 200);
  expect_complete(200_000);
endtask

// LEAVE during catch-up, then join again
task test_leave_mid_catchup();
  bit   reached;
  u64_t idle_records;
  start();
  prepublish(2_000);
  join_session(1'b1, '0, 1, 4'b0011);
  feed(40, 4, 300);
  write(REG_CMD, 32'h2);
  cancel_cycle = cycle;
  refmodel.leave();
  wait_state(STATE_IDLE, 200_000, reached);
  check(reached, "LEAVE returns to IDLE");
  refmodel.left();
  idle_records = records.size();
  wait_cycles(5_000);
  check(records.size() == idle_records, "no record after IDLE");
  check(dram.read_q.size() == 0 && dram.writes_outstanding == 0, "DRAM idle after the leave");
  join_session(1'b1, '0, 1, 4'b0011);
  feed(60, 4, 300);
  expect_complete(800_000);
endtask

// Heartbeats reveal a loss just errors_before a quiet spell
task test_heartbeat_gap();
  start();
  go_live();
  feed(10, 4, 200);
  void'(publisher.datagram(4));
  wait_cycles(3_000);
  for (int i = 0; i < 5; i++) begin
    feed_heartbeat();
    wait_cycles(1_000);
  end
  expect_complete(100_000);
  check(refmodel.losses == 0, "no LOSS");
endtask

// Spill ring too small: live messages lost, reported from the captured sequence. With a large
// index ring only the message ring can fill, so the model bounds the first drop by bytes.
task test_spill_full(bit large_index = 1'b0);
  logic [31:0] status, loss_low, loss_high;
  u64_t loss_seq;
  start();
  write(REG_DATA_RING_SIZE_LO, 32'h0000_4000);
  write(REG_INDEX_RING_SIZE_LO, large_index ? 32'h0002_0000 : 32'h0000_1000);
  write(REG_PACE_RATE, 1);
  refmodel.allow_spill_loss = 1'b1;
  prepublish(2_000);
  join_session(1'b1, '0, 1, 4'b0011);
  feed(300, 8, 100);
  write(REG_PACE_RATE, 100);

  // Keep the feed going while the backlog drains, so live messages are stored again
  feed(200, 8, 100);
  expect_complete(2_000_000);
  read(REG_IRQ_STATUS, status);
  check(status[IRQ_SPILL_LOSS], "SPILL_LOSS raised");
  read(REG_SPILL_LOSS_SEQ_LO, loss_low);
  read(REG_SPILL_LOSS_SEQ_HI, loss_high);
  loss_seq = {loss_high, loss_low};
  foreach (records[i])
    if (records[i].user.kind == REC_LOSS && records[i].user.seq < loss_seq) begin
      check(1'b0, $sformatf(
            "LOSS from %0d below the first spill drop %0d", records[i].user.seq, loss_seq));
      break;
    end
  check(refmodel.losses > 0, "LOSS records sent");
  check(refmodel.first_spill_loss == loss_seq, $sformatf(
        "first spill loss run starts at SPILL_LOSS_SEQ %0d (at %0d)", loss_seq,
        refmodel.first_spill_loss));

  // Dropped sequences are never requested
  foreach (farm.log[i]) begin
    bit asked = 1'b0;
    for (u64_t seq = farm.log[i].first; seq < farm.log[i].first + farm.log[i].count; seq++)
      if (refmodel.spill_lost.exists(seq)) asked = 1'b1;
    if (asked) begin
      check(1'b0, $sformatf("request for %0d to %0d covers a spill drop", farm.log[i].first,
            farm.log[i].first + farm.log[i].count - 1));
      break;
    end
  end
  $display("[%0d] spill drops from %0d, %0d sequences reported lost for a full ring", cycle,
           loss_seq, refmodel.spill_lost.size());
endtask

// DRAM error responses reopen blocks as gaps
task test_dram_errors();
  logic [31:0] status;
  start();
  prepublish(2_000);
  join_session(1'b1, '0, 1, 4'b0011);
  fork
    feed(300, 6, 150);
  join_none
  wait_cycles(30_000);
  dram.fail_next_writes(2);
  wait_cycles(40_000);
  dram.fail_next_reads(3);
  wait_feeds();
  expect_complete(1_500_000);
  read(REG_IRQ_STATUS, status);
  check(status[IRQ_DRAM_ERROR], "DRAM_ERROR raised");
  check(dram.read_errors_sent + dram.write_errors_sent > 0, "error responses were given");
endtask

// Random traffic with every fault, back-pressure and a late join. With every fault on together,
// datagrams are also lost on both lines at once, the lines are further apart and one server
// dies after a few answers while another stays silent.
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
  line_a.duty_percent = rng.range(50, 90);
  line_b.duty_percent = rng.range(50, 90);
  model_a.path.vlan = rng.chance(50) ? rng.range(0, 4095) : -1;
  model_b.path.vlan = rng.chance(50) ? rng.range(0, 4095) : -1;
  model_a.path.option_words = rng.chance(50) ? rng.range(0, 10) : 0;
  model_b.path.option_words = rng.chance(50) ? rng.range(0, 10) : 0;
  publisher.option_words = model_a.path.option_words > model_b.path.option_words ?
      model_a.path.option_words : model_b.path.option_words;
  foreach (farm.servers[i]) begin
    farm.servers[i].fcs_per_mille = 20;
    farm.servers[i].checksum_next = 2;
  end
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
  check_random_counters(1'b0);
  if (all_faults)
    check(refmodel.answered_losses == 0, "no LOSS of a range that a reliable server answered");
endtask

// Live latency over message sizes, payload offsets and message end positions
task test_latency(source_e leader);
  int worst = 0;
  start();
  refmodel.strict_source = 1'b1;
  line_a.duty_percent = 67;
  line_b.duty_percent = 67;
  if (leader == SRC_LINE_A) model_b.skew = 40;
  else model_a.skew = 40;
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
  $display("live latency on line %s: max %0d cycles, mean %0d over %0d messages (bound 10)",
           leader == SRC_LINE_A ? "A" : "B", refmodel.latency_max,
           refmodel.latency_count == 0 ? 0 : refmodel.latency_sum / refmodel.latency_count,
           refmodel.latency_count);
  check(refmodel.latency_count > 500, "latency measured over every offset and size");
  check(refmodel.latency_over == 0, $sformatf("live latency within 10 cycles (max %0d)", worst));
  expect_complete(100_000);
endtask

// Gap request within the gap wait plus 16 cycles
task test_gap_request(int lag);
  gfh_datagram beyond;
  gfh_frame frame_a, frame_b;
  u64_t start_cycle, request_cycle;
  int figure;
  start();
  write(REG_GAP_WAIT, 1_200);
  go_live();
  model_b.skew = lag;
  wait_cycles(3_000);
  feed(5, 4, 200);
  wait_lines_idle();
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
  if (farm.log.size() != 0) begin
    request_cycle = farm.log[0].cycle;
    figure = int'(request_cycle - start_cycle);
    $display("gap request (line B %0d cycles behind): %0d cycles, bound %0d", lag, figure,
             1_200 + 16);
    check(figure <= 1_200 + 16, $sformatf("gap request within GAP_WAIT + 16 (%0d)", figure));
  end
  feed(10, 4, 200);
  expect_complete(200_000);
endtask

// Catch-up of a 10,000-message backlog, live 2/us, pace 6/us, 20 us round trip
task test_catchup();
  bit reached;
  u64_t join_accepted;
  start(4'b0011, 12_000);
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


// Spill drain of 64-byte messages at 120-cycle DRAM latency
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

  // The window runs over live messages stored while more than SPILL_LOW_WATER waited behind them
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
    $display("drain: %0d beats in %0d cycles, %0d.%01d%% (bound 90%%)", beats, window,
             beats * 100 / window, (beats * 1000 / window) % 10);
    check(beats * 10 >= window * 9, "drain keeps 90% of output beats busy");
  end
endtask

// Reference model on hand-made records
task test_refmodel_selftest();
  gfh_datagram dgram;
  gfh_frame frame;
  gfh_record record;
  int errors_before;
  publisher.start_session(gfh_publisher::session_name(1));
  refmodel.quiet = 1'b1;
  refmodel.stop_on_error = 1'b0;
  refmodel.join_command(1'b1, '0, 1, 4'b0011, 0);
  dgram = publisher.datagram_of('{20, 5});
  frame = model_a.frame(dgram, 0);
  frame.sent = 1'b1;
  frame.ingress_time = 64'd500;
  for (int b = 0; b < frame.beats(); b++) frame.beat_cycles.push_back(100 + b);
  frame.last_cycle = frame.beat_cycles[$];
  refmodel.frame_received(frame);

  // A correct stream: SESSION, two messages, commit riding on the last
  record = make_record(REC_SESSION, 1, 1, SRC_LINE_A, 64'd500, '0, 1'b0, 200);
  for (int b = 0; b < 10; b++) record.data[0][8*b+:8] = dgram.session[79-8*b-:8];
  record.keep[0] = 16'h03ff;
  refmodel.record(record);
  check(refmodel.errors == 0, "refmodel accepts the SESSION record");
  record = make_message(dgram.messages[0], SRC_LINE_A, 64'd500, 4'b1000, 1'b0, 201);
  refmodel.record(record);
  record = make_message(dgram.messages[1], SRC_LINE_A, 64'd500, 4'b1000, 1'b1, 202);
  refmodel.record(record);
  check(refmodel.errors == 0 && refmodel.commits == 1, "refmodel accepts a committed run");

  // Wrong sequence, wrong bytes, wrong time are each found
  errors_before = refmodel.errors;
  dgram = publisher.datagram_of('{30});
  frame = model_b.frame(dgram, 0);
  frame.sent = 1'b1;
  frame.ingress_time = 64'd900;
  for (int b = 0; b < frame.beats(); b++) frame.beat_cycles.push_back(300 + b);
  frame.last_cycle = frame.beat_cycles[$];
  refmodel.frame_received(frame);
  record = make_message(dgram.messages[0], SRC_LINE_B, 64'd901, 4'b0000, 1'b0, 400);
  refmodel.record(record);
  check(refmodel.errors == errors_before + 1, "refmodel finds a wrong ingress time");
  errors_before = refmodel.errors;
  refmodel.next_seq = dgram.seq;
  record = make_message(dgram.messages[0], SRC_LINE_B, 64'd900, 4'b0000, 1'b0, 401);
  record.data[0][7:0] ^= 8'h01;
  refmodel.record(record);
  check(refmodel.errors == errors_before + 1, "refmodel finds a wrong byte");
  errors_before = refmodel.errors;
  record = make_message(dgram.messages[0], SRC_LINE_B, 64'd900, 4'b0000, 1'b0, 402);
  refmodel.record(record);
  check(refmodel.errors == errors_before + 1, "refmodel finds a repeated sequence");

  // A LOSS of a sequence that arrived is refused, and so is a RETRACT of a good frame
  errors_before = refmodel.errors;
  void'(publisher.datagram_of('{10}));
  record = make_record(REC_LOSS, refmodel.next_seq, 1, SRC_LINE_A, 0, refmodel.next_seq, 1'b0, 500);
  refmodel.record(record);
  check(refmodel.errors == errors_before + 1,
        "refmodel refuses a LOSS while a server can still supply");
  refmodel.errors = 0;
  refmodel.error_text.delete();
  refmodel.stop_on_error = 1'b1;
endtask

function gfh_record make_record(record_e kind, u64_t seq, int epoch, source_e source,
                                time_t ingress_time, u64_t word, bit commit, u64_t at);
  gfh_record record = new();
  record.user = '0;
  record.user.kind = kind;
  record.user.seq = seq;
  record.user.epoch = 2'(epoch);
  record.user.source = kind == REC_LOSS ? SRC_LINE_A : source;
  record.user.ingress_time = ingress_time;
  record.user.commit = commit;
  record.data.push_back(128'(word));
  record.keep.push_back(16'h00ff);
  record.valid_cycles.push_back(at);
  record.taken_cycle = at;
  return record;
endfunction

function gfh_record make_message(gfh_message message, source_e source, time_t ingress_time,
                                 msg_flags_t flags, bit commit, u64_t at);
  gfh_record record = new();
  int length = message.data.size();
  record.user = '0;
  record.user.kind = REC_MESSAGE;
  record.user.seq = message.seq;
  record.user.epoch = 2'd1;
  record.user.source = source;
  record.user.ingress_time = ingress_time;
  record.user.flags = flags;
  record.user.commit = commit;
  for (int b = 0; b < (length + 15) / 16; b++) begin
    logic [127:0] data = '0;
    logic [ 15:0] keep = '0;
    for (int k = 0; k < 16 && b * 16 + k < length; k++) begin
      data[8*k+:8] = message.data[b*16+k];
      keep[k] = 1'b1;
    end
    record.data.push_back(data);
    record.keep.push_back(keep);
    record.valid_cycles.push_back(at + u64_t'(b));
  end
  record.taken_cycle = at + u64_t'(record.data.size());
  return record;
endfunction

// Frame codec against vectors computed outside the testbench
task test_codec_selftest();
  int fd, count;
  string line;
  fd = $fopen("dv/tests/cases/codec_vectors.txt", "r");
  check(fd != 0, "codec vectors found");
  if (fd == 0) return;
  count = 0;
  frame_identification = 0;
  while ($fgets(
      line, fd
  )) begin
    string kind;
    int vlan, options, payload_length;
    int unsigned expected_ip, expected_udp;
    gfh_path_t path;
    bytes_t payload, frame;
    int offset;
    gfh_parsed parsed;
    if (line.len() < 4 || line[0] == "#") continue;
    if ($sscanf(
            line,
            "%s %d %d %d %h %h",
            kind,
            vlan,
            options,
            payload_length,
            expected_ip,
            expected_udp
        ) != 6)
      continue;
    path.dst_mac = group_mac(GROUP_A);
    path.src_mac = 48'h02_00_00_00_a0_01;
    path.vlan = vlan;
    path.src_ip = 32'h0a01_0001;
    path.dst_ip = GROUP_A;
    path.src_port = 16'd4000;
    path.dst_port = PORT_A;
    path.option_words = options;
    for (int i = 0; i < payload_length; i++) payload.push_back(8'(i * 7 + 3));
    frame = build_udp_frame(path, payload, 1'b0, 1'b0, offset);
    begin
      int ip = 14 + (vlan >= 0 ? 4 : 0);
      int udp = ip + 20 + 4 * options;
      check(get_bytes(frame, ip + 10, 2) == u64_t'(expected_ip) && get_bytes(frame, udp + 6, 2
            ) == u64_t'(expected_udp), $sformatf("checksums of %s", kind));
    end
    parsed = parse_udp_frame(frame);
    check(
        parsed.ok && parsed.header_checksum_ok && parsed.udp_checksum_ok
          && parsed.payload.size() == payload_length && parsed.vlan == vlan,
        $sformatf("parser reads back %s", kind));
    count++;
  end
  $fclose(fd);
  check(count >= 4, "codec vectors read");

  // House datagram round trip, and the overrun the decoder must refuse
  begin
    gfh_datagram dgram;
    gfh_decoded decoded;
    bytes_t payload;
    publisher.start_session(gfh_publisher::session_name(3));
    dgram   = publisher.datagram_of('{1, 17, 300});
    payload = dgram.encode();
    decoded = decode_datagram(payload);
    check(
        decoded.ok && decoded.seq == dgram.seq && decoded.messages.size() == 3
          && decoded.messages[2].data == dgram.messages[2].data,
        "datagram round trip");
    dgram.overrun = 5;
    payload = dgram.encode();
    decoded = decode_datagram(payload);
    check(!decoded.ok, "overrunning length prefix refused");
  end
endtask

// Request frames built to the request layout go through the server decoder into the capture
task test_pcap_selftest();
  gfh_frame answers[$];
  bytes_t   frame;
  publisher.start_session(gfh_publisher::session_name(seed));
  prepublish(2_000);
  for (int i = 0; i < 8; i++) begin
    int server = i % SERVERS;
    u64_t first = 1 + u64_t'(rng.below(1_500));
    int unsigned count = 1 + rng.below(512);
    frame = farm.request_frame(server, publisher.current.id, first, count);
    check(frame.size() == 62, "request frame is 62 bytes");
    farm.request(frame, cycle + u64_t'(i * 100), answers);
    check(
        farm.log[$].valid && farm.log[$].server == server && farm.log[$].first == first
          && farm.log[$].count == count,
        $sformatf("server decodes request %0d", i));
  end
  check(farm.errors == 0, "request checksums and addresses verify");
  check(answers.size() > 0, "servers answer with datagrams");
  foreach (answers[i]) begin
    gfh_parsed  parsed = parse_udp_frame(answers[i].bytes);
    gfh_decoded decoded = decode_datagram(parsed.payload);
    if (!(parsed.ok && parsed.udp_checksum_ok && decoded.ok)) begin
      check(1'b0, $sformatf("answer %0d decodes", i));
      break;
    end
    foreach (decoded.messages[m])
    if (decoded.messages[m].data != publisher.lookup(
            decoded.session, decoded.messages[m].seq
        ).data) begin
      check(1'b0, $sformatf("answer %0d carries the published bytes", i));
      break;
    end
  end
endtask

// Test selection
task run();
  case (test_name)
    "refmodel_selftest": test_refmodel_selftest();
    "codec_selftest": test_codec_selftest();
    "pcap_selftest": test_pcap_selftest();
    "reset_only": test_reset_only();
    "reset_first_cycle": test_reset_first_cycle();
    "reset_mid_traffic": test_reset_mid_traffic();
    "reg_reset_values": test_reg_reset_values();
    "reg_counters": test_reg_counters();
    "reg_access": test_reg_access();
    "join_backlog": test_join_backlog();
    "live_basic": test_live_basic();
    "fixed_session": test_fixed_session();
    "first_heartbeat": test_first_heartbeat();
    "replay_overlaps_head": test_replay_overlaps_head();
    "session_change_recovery": test_session_change_recovery();
    "retract_other_delivered": test_retract_other_delivered();
    "server_dies": test_server_dies();
    "r1_stall_full_frames": test_r1_stall_full_frames();
    "r2_same_cycle_fcs": test_r2_same_cycle_fcs();
    "r3_low_rate_switchover": test_r3_low_rate_switchover();
    "r4_double_loss_catchup": test_r4_double_loss_catchup();
    "r5_first_response_lost": test_lost_first_response(1'b1);
    "r5_first_response_lost_lines_1": test_lost_first_response(1'b1, 1);
    "r5_first_response_lost_lines_2": test_lost_first_response(1'b1, 2);
    "r5_first_response_lost_server_1": test_lost_first_response(1'b1, 0, 1);
    "r5_first_response_lost_server_2": test_lost_first_response(1'b1, 0, 2);
    "r5_first_response_lost_request_1": test_lost_first_response(1'b1, 0, 0, 1);
    "r5_first_response_lost_request_2": test_lost_first_response(1'b1, 0, 0, 2);
    "random_first_answer_lost": test_random_first_answer_lost();
    "refusal_in_flight": test_refusal_in_flight();
    "full_table_spilled_copies": test_full_table_spilled_copies();
    "spill_full_session_change": test_spill_full_session_change();
    "late_first_message_stamp": test_late_first_message_stamp();
    "r6_session_change_skew": test_r6_session_change_skew();
    "r7_stall_during_gap": test_r7_stall_during_gap();
    "r8_late_fill_fcs": test_r8_late_fill_fcs();
    "r8_replay_overrun": test_r8_replay_overrun();
    "r9_partial_then_dead": test_r9_partial_then_dead();
    "r10_skew_loss_latency": test_r10_skew_loss_latency();
    "r12_skew_small_messages": test_r12_skew_small_messages();
    "r14_request_sizes": test_r14_request_sizes();
    "rv2_corrupt_seq": test_rv2_corrupt_seq();
    "rv2_lost_replay_512": test_lost_first_response(1'b0);
    "rv2_spec_fill_hold": test_rv2_spec_fill_hold();
    "rv2_corrupt_session": test_rv2_corrupt_session();
    "rv2_session_change_drain": test_rv2_session_change_drain();
    "rv2_full_table_loss": test_rv2_full_table_loss();
    "end_of_session": test_end_of_session();
    "line_down": test_line_down();
    "leave_mid_catchup": test_leave_mid_catchup();
    "heartbeat_gap": test_heartbeat_gap();
    "spill_full": test_spill_full();
    "spill_full_message_ring": test_spill_full(1'b1);
    "dram_errors": test_dram_errors();
    "random": test_random(0);
    "random_reset": test_random(2);
    "random_all": test_random(0, 1'b1);
    "latency_line_a": test_latency(SRC_LINE_A);
    "latency_line_b": test_latency(SRC_LINE_B);
    "gap_request": test_gap_request(0);
    "gap_request_lagging": test_gap_request(3_000);
    "catchup": test_catchup();
    "drain": test_drain();
    "m1_corrupt_ahead_undo": test_m1_corrupt_ahead_undo();
    "m2_fill_under_failed_ahead": test_m2_fill_under_failed_ahead();
    "m3_no_request_while_open": test_m3_no_request_while_open();
    "m4_join_on_failed_frame": test_m4_join_on_failed_frame();
    "m5_timeout_with_hold_full": test_m5_timeout_with_hold_full();
    "m6_store_waits_for_run": test_m6_store_waits_for_run();
    "m7_undo_in_full_table": test_m7_undo_in_full_table();
    "m8_wait_before_other_line": test_m8_wait_before_other_line();
    "p1_copy_at_loss": test_p1_copy_at_loss();
    "p2_copy_at_undo": test_p2_copy_at_undo();
    "p3_message_at_commit": test_p3_message_at_commit();
    "p4_fill_at_loss": test_p4_fill_at_loss();
    "p5_same_cycle_pending": test_p5_same_cycle_pending();
    "p6_back_to_back_new": test_p6_back_to_back_new();
    "p7_same_cycle_copies": test_p7_same_cycle_copies();
    "seq_window": test_seq_window();
    "lagging_fill_at_loss": test_lagging_fill_at_loss();
    "end_after_spill_loss": test_end_after_spill_loss();
    "spill_loss_at_head": test_spill_loss_at_head();
    "spill_loss_session_change": test_spill_loss_session_change();
    "reg_restart_status": test_reg_restart_status();
    "reg_counters_lines": test_reg_counters_lines();
    "reg_counters_recovery": test_reg_counters_recovery();
    "reg_counters_spill": test_reg_counters_spill();
    "reg_counters_gap_table": test_reg_counters_gap_table();
    "reg_irq": test_reg_irq();
    "reg_irq_end_of_session": test_reg_irq_end_of_session();
    "reg_session_change": test_reg_session_change();
    "end_repeat_same_line": test_end_repeat(1'b0);
    "end_repeat_other_line": test_end_repeat(1'b1);
    "leave_register_states": test_leave_register_states();
    "session_change_mid_drain": test_session_change_mid_drain();
    "equal_stamp_framings": test_equal_stamp_framings();
    "cover_replay_fcs_checksum": test_cover_replay_fcs_checksum();
    "cover_server_3": test_cover_server_3();
    "random_live": test_random_live();
    "counter_replay_at_head": test_counter_replay_at_head();
    "counter_replay_never_fits": test_counter_replay_never_fits();
    "counter_first_copy_after_hold": test_counter_first_copy_after_hold();
    "first_copy_by_stamp": test_first_copy_by_stamp();
    "short_300_live": test_short_300_live();
    "short_20_live": test_short_20_live();
    "short_300_replay": test_short_300_replay();
    "session_late_first": test_session_late_first();
    "leave_wait_live": test_leave_in(STATE_WAIT_LIVE);
    "leave_live": test_leave_in(STATE_LIVE);
    "reset_ready_first_cycle": test_reset_ready_first_cycle();
    "end_repeat_first_time": test_end_repeat_first_time();
    "latency_two_lines": test_latency_two_lines();
    "late_stamp_winner": test_late_stamp_winner();
    "retract_both_lines_late": test_retract_both_lines_late();
    "decoder_overflow_run": test_decoder_overflow_run();
    "outstanding_lowered": test_outstanding_lowered();
    "many_lost_ranges": test_many_lost_ranges();
    "refused_time_no_attempt": test_refused_time_no_attempt();
    "leave_clears_gaps": test_leave_clears_gaps();
    "dram_write_error_switchover": test_dram_error_switchover(1'b0);
    "dram_read_error_switchover": test_dram_error_switchover(1'b1);
    "counter_dram_errors": test_counter_dram_errors();
    "spill_loss_hold_in_run": test_spill_loss_hold_in_run();
    "fill_below_spilled": test_fill_below_spilled();
    "zero_length_prefix": test_zero_length_prefix();
    "frame_cut_short": test_frame_cut_short();
    "replay_outside_join_set": test_replay_outside_join_set();
    "old_session_replay_drops": test_old_session_replay_drops();
    "replay_cut_short": test_replay_cut_short();
    "blocked_parts_gap_at_next": test_blocked_parts_gap_at_next();
    "latency_lagging_copies": test_latency_lagging_copies();
    "late_stamp_short_burst": test_late_stamp_short_burst();
    "retract_both_checksum": test_retract_both_checksum();
    "relist_beside_flight_room": test_relist_beside_flight(1'b0);
    "relist_beside_flight_full": test_relist_beside_flight(1'b1);
    "latency_short_runs": test_latency_short_runs();
    "latency_close_lines": test_latency_close_lines();
    "dead_server_hold_full": test_dead_server_hold_full();
    "spared_timeout_hold_full": test_spared_timeout_hold_full();
    "relist_in_retry": test_relist_in_retry();
    "refusal_inside_flight": test_refusal_inside_flight();
    "reordered_answers_attempts": test_reordered_answers_attempts();
    "split_answers_full_table": test_split_answers_full_table();
    "next_part_first": test_next_part_first();
    "retry_next_level_first": test_retry_next_level_first();
    "next_level_part_attempts": test_next_level_part_attempts();
    "retract_hold_record": test_retract_hold_record(1'b0);
    "retract_hold_cut": test_retract_hold_record(1'b1);
    "request_full_burst": test_request_full_burst();
    "line_skew_phases": test_line_skew_phases();
    "leave_during_answers": test_leave_during_answers();
    "line_skew_phases_random": test_line_skew_phases_random();
    "next_level_own_retry": test_next_level_own_retry();
    "full_table_shuffled_answers": test_full_table_shuffled_answers();
    "shuffled_answers_pace": test_answers_pace(1'b1);
    "ordered_answers_pace": test_answers_pace(1'b0);
    "refmodel_answered_loss": test_refmodel_answered_loss();
    "retries_timeouts_at_next": test_retries_timeouts_at_next();
    "retries_fresh_parts": test_retries_fresh_parts();
    "next_deadline_hold_full": test_next_deadline_hold_full();
    "catchup_shuffled_answers": test_catchup_shuffled_answers();
    "random_all_output_ready": test_random_all_output_ready();
    "run_rest_after_resolve": test_run_rest_after_resolve();
    "silent_server_part_at_next": test_silent_server_part_at_next();
    "next_level_two_owners": test_next_level_two_owners();
    "ordered_answers_large": test_ordered_answers_large();
    "catchup_hold_full": test_catchup_hold_full();
    default: check(1'b0, $sformatf("test %s exists", test_name));
  endcase
  end_test();
endtask

`include "gfh_top_u_reg_tests.svh"
`include "gfh_top_u_core_tests.svh"
`include "gfh_top_u_seq_tests.svh"
`include "gfh_top_u_merge_tests.svh"
`include "gfh_top_u_cover_tests.svh"
`include "gfh_top_u_dgram_tests.svh"
`include "gfh_top_session_tests.svh"
`include "gfh_top_replay_tests.svh"
`include "gfh_top_u_store_tests.svh"
`include "gfh_top_port_tests.svh"
`include "gfh_top_latency_tests.svh"
`include "gfh_top_spill_tests.svh"
`include "gfh_top_owner_tests.svh"
`include "gfh_top_owner_directed_tests.svh"
`include "gfh_top_rcv_tests.svh"
`include "gfh_top_retract_tests.svh"
`include "gfh_top_skew_tests.svh"
`include "gfh_top_recovery_checks.svh"
`include "gfh_top_traced_tests.svh"
`include "gfh_top_pace_tests.svh"
