// Status, counter and interrupt tests of build U, driven as software would

localparam int unsigned MODE_CUT_THROUGH = 0;
localparam int unsigned MODE_SPILLING = 2;
localparam logic [31:0] IRQ_ALL = 32'hfff;

logic [31:0] first_frames[3];

// Register access with the cycles it was issued and answered
task read_timed(logic [11:0] address, output logic [31:0] data, output u64_t issued,
                output u64_t returned);
  int unsigned ticket = csr.push(1'b0, address, '0, '0);
  while (csr.completed_count <= ticket) @(posedge clk);
  data = csr.done[ticket].data;
  issued = csr.done[ticket].issued;
  returned = csr.done[ticket].completed;
  if (csr.done[ticket].response != 2'b00)
    check(1'b0, $sformatf("read of %h answered %0d", address, csr.done[ticket].response));
endtask

// A 64-bit value is latched by its low half, so the low read gives the cycles
task read64_timed(logic [11:0] address, output u64_t value, output u64_t issued,
                  output u64_t returned);
  logic [31:0] low, high;
  read_timed(address, low, issued, returned);
  read(address + 12'h4, high);
  value = {high, low};
endtask

function void check_within(string name, u64_t value, u64_t low, u64_t high);
  check(value >= low && value <= high, $sformatf(
        "%s reads %0d, within %0d to %0d", name, value, low, high));
endfunction

// Restart configuration of the specification's example
task configure_restart();
  write(REG_TICK_CYCLES, 600);
  write(REG_PACE_RATE, 6);
  write(REG_PACE_BURST, 512);
  write(REG_PACE_OUTSTANDING, 8);
  write(REG_GAP_WAIT, 1_200);
endtask

// Check STATUS, NEXT, HEAD, SPILLED, REQUESTS, RETRIES, RECOVERY and SESSION against the model
task check_status(string when, int unsigned state, int unsigned server);
  logic [31:0] status, requests, retries, recovery, session_0, session_1, session_2;
  u64_t value, low, high, issued, returned, spilled_low, unused;
  int unsigned tokens;
  string why;

  read_timed(REG_STATUS, status, issued, returned);
  check(status[1:0] == state, $sformatf(
        "%s: STATE reads %0d, expected %0d", when, status[1:0], state));
  check(status[5:4] == 2'b11, $sformatf("%s: both lines up (%b)", when, status[5:4]));
  check(status[7:6] == 2'(refmodel.epoch), $sformatf(
        "%s: EPOCH reads %0d, expected %0d", when, status[7:6], refmodel.epoch));
  check(status[9:8] == 2'b00, $sformatf("%s: neither LEAVING nor DRAINING", when));
  check(status[13:12] == 2'(server), $sformatf(
        "%s: SERVER reads %0d, expected %0d", when, status[13:12], server));
  check(status[17:16] == expected_tcp_state(), $sformatf(
        "%s: TCP_STATE reads %0d, expected %0d", when, status[17:16], expected_tcp_state()));
  if (state == STATE_LIVE)
    check(status[3:2] == MODE_CUT_THROUGH, $sformatf(
          "%s: MODE is CUT_THROUGH (%0d)", when, status[3:2]));

  read64_timed(REG_NEXT_LO, value, issued, returned);
  refmodel.next_bounds(issued, returned, low, high);
  check_within($sformatf("%s: NEXT", when), value, low, high);

  read64_timed(REG_HEAD_LO, value, issued, returned);
  refmodel.head_bounds(issued, returned, low, high);
  check_within($sformatf("%s: HEAD", when), value, low, high);

  // Spilled messages while the backlog is still replayed, and the merge mode with them
  if (state == STATE_CATCHUP) begin
    read_timed(REG_SPILLED, status, issued, returned);
    check(refmodel.spilled_bounds(issued, returned, low, high, why), $sformatf(
          "%s: SPILLED can be bounded (%s)", when, why));
    check_within($sformatf("%s: SPILLED", when), u64_t'(status), low, high);
    spilled_low = low;
    read(REG_STATUS, status);
    if (spilled_low >= 256)
      check(status[3:2] == MODE_SPILLING, $sformatf(
            "%s: MODE is SPILLING with at least %0d messages spilled (%0d)",
            when,
            spilled_low,
            status[3:2]
            ));
  end

  read_timed(REG_REQUESTS, requests, issued, returned);
  refmodel.request_bounds(issued, returned, 1'b0, low, high);
  check_within($sformatf("%s: REQUESTS", when), u64_t'(requests), low, high);
  read_timed(REG_RETRIES, retries, issued, returned);
  refmodel.request_bounds(issued, returned, 1'b1, low, high);
  check_within($sformatf("%s: RETRIES", when), u64_t'(retries), low, high);

  // Gap table, requests in flight and tokens
  read_timed(REG_RECOVERY, recovery, issued, returned);
  refmodel.in_flight_bounds(issued, returned, u64_t'(timeout_cycles), low, high);
  check_within($sformatf("%s: RECOVERY.IN_FLIGHT", when), u64_t'(recovery[11:8]), low, high);
  tokens = recovery[31:16];
  refmodel.token_bounds(issued, returned, reset_release_cycle, shadow_tick, shadow_rate,
                        shadow_burst, low, high);
  check_within($sformatf("%s: RECOVERY.TOKENS", when), u64_t'(tokens), low, high);
  if (state == STATE_CATCHUP)
    check(recovery[5:0] >= 1 && recovery[5:0] <= 32, $sformatf(
          "%s: RECOVERY.GAPS lists the backlog (%0d)", when, recovery[5:0]));
  else check(recovery[5:0] == 0, $sformatf("%s: RECOVERY.GAPS is 0 (%0d)", when, recovery[5:0]));

  read(REG_SESSION_0, session_0);
  read(REG_SESSION_0 + 4, session_1);
  read(REG_SESSION_0 + 8, session_2);
  check({session_2[15:0], session_1, session_0} == refmodel.session, $sformatf(
        "%s: SESSION reads %h, expected %h",
        when,
        {
          session_2[15:0], session_1, session_0
        },
        refmodel.session
        ));
  $display("[%0d] status %s: next %0d, %0d requests, %0d retries, recovery %h", cycle, when,
           refmodel.next_seq, requests, retries, recovery);
endtask

// The restart example: join any session from 1 on servers A and B, pace 6 per microsecond with
// burst 512 and outstanding 8, gap wait 2 us. One response is lost, so one request is retried.
task test_reg_restart_status();
  u64_t join_start, join_end, value, issued, returned, low, high;
  logic [31:0] status;
  bit reached;
  start(4'b0011, 1_200);
  configure_restart();
  publisher.min_length = 32;
  publisher.max_length = 64;
  farm.servers[0].skip_next = 1;
  prepublish(1_200);
  join_start = cycle;
  join_session(1'b1, '0, 1, 4'b0011);
  join_end = cycle;
  fork
    feed(2_000, 4, 600);
  join_none

  // Catch-up, read while the backlog is replayed
  wait_cycles(48_000);
  check(refmodel.phase == PHASE_ACTIVE, "the session was adopted");
  check_status("catch-up", STATE_CATCHUP, 0);
  wait_cycles(40_000);
  check_status("late catch-up", STATE_CATCHUP, 0);
  read64_timed(REG_JOIN_TIME_LO, value, issued, returned);
  check_within("JOIN_TIME", value, TIME_BASE + join_start, TIME_BASE + join_end);

  // Switchover, then read once the bucket has had time to fill
  wait_state(STATE_LIVE, 600_000, reached);
  check(reached, "block reached LIVE");
  wait_cycles(2_000);
  check_status("after the switchover", STATE_LIVE, 0);
  read64_timed(REG_LIVE_SINCE_LO, value, issued, returned);
  check(refmodel.live_since_bounds(low, high), "the output has a run of cut-through messages");
  check_within("LIVE_SINCE", value, TIME_BASE + low, TIME_BASE + high);
  wait_cycles(60_000);
  check_status("live, bucket full", STATE_LIVE, 0);
  read(REG_RECOVERY, status);
  check(status[31:16] == 512, $sformatf("TOKENS reaches PACE_BURST (%0d)", status[31:16]));
  stop_feeds();
  expect_complete(200_000);
endtask

// Compare every counter with the model. Recovery counters in skip are checked by the test.
task check_counters(logic [RECOVERY_COUNTERS-1:0] skip = '0, bit after_reset = 1'b0);
  rx_counts_t rx[3];
  recovery_counts_t recovery, expected;
  string exact[RECOVERY_COUNTERS];
  wait_lines_idle();
  while (!replay_idle()) wait_cycles(8);
  wait_cycles(200);
  read_counters(rx, recovery);
  counters.predict_recovery(dram.write_errors_sent + dram.read_errors_sent, expected);

  // FRAMES read once the first frame after reset had ended
  if (after_reset)
    foreach (first_frames[r])
      check(first_frames[r] == 0, $sformatf(
            "%s FRAMES read %0d after the first frame, which it discards",
            receiver_names[r],
            first_frames[r]
            ));
  compare_counters(rx, recovery, expected, expected, exact, skip);
endtask

// Counters are read-only: a write is answered OKAY and changes nothing, and only reset clears
task check_no_clear();
  logic [31:0] value_before, value_after;
  logic [ 1:0] response;
  logic [11:0] addresses[$] = '{12'h400, 12'h42c, 12'h474, 12'h50c, 12'h528};
  foreach (addresses[i]) begin
    read(addresses[i], value_before);
    csr_write(addresses[i], 32'h0, response);
    read(addresses[i], value_after);
    check(response == 2'b00 && value_after >= value_before, $sformatf(
          "counter %h ignores a write of zero (%0d, then %0d)",
          addresses[i],
          value_before,
          value_after
          ));
  end
endtask

// Interrupt bit: set by its event, held while masked, on irq_o only while enabled, kept by a
// write of zero and cleared by a write of one
task irq_cycle(int unsigned index, string name);
  logic [31:0] status;
  read(REG_IRQ_STATUS, status);
  check(status[index], $sformatf("IRQ_STATUS.%s set by its event", name));
  write(REG_IRQ_ENABLE, 32'h0);
  wait_cycles(2);
  check(irq == 1'b0, $sformatf("irq_o low while %s is masked", name));
  write(REG_IRQ_ENABLE, 32'h1 << index);
  wait_cycles(2);
  check(irq == 1'b1, $sformatf("irq_o high once %s is enabled", name));
  write(REG_IRQ_STATUS, IRQ_ALL & ~(32'h1 << index) & ~status);
  write(REG_IRQ_STATUS, 32'h0);
  read(REG_IRQ_STATUS, status);
  check(status[index] && irq == 1'b1, $sformatf("%s kept by writes of zero to it", name));
  write(REG_IRQ_STATUS, 32'h1 << index);
  wait_cycles(2);
  read(REG_IRQ_STATUS, status);
  check(!status[index] && irq == 1'b0, $sformatf("%s cleared by W1C, irq_o low", name));
  write(REG_IRQ_ENABLE, 32'h0);
endtask

// Recompute the IPv4 header checksum after a field was changed
function void fix_header_checksum(gfh_frame frame);
  int l3 = frame.path.vlan >= 0 ? 18 : 14;
  int header_bytes = 4 * int'(frame.bytes[l3][3:0]);
  set_bytes(frame.bytes, l3 + 10, 0, 2);
  set_bytes(frame.bytes, l3 + 10, u64_t'(~fold_sum(ones_sum(frame.bytes, l3, header_bytes, 0))), 2);
endfunction

// Frames that each receiver must drop before any message passes, one per cause
function gfh_frame drop_frame(gfh_line_model line, rx_counter_e cause);
  gfh_frame frame;
  gfh_path_t saved = line.path;
  int l3;
  if (cause == RX_DROP_VLAN) line.path.vlan = -1;
  frame = line.frame(
      publisher.heartbeat(),
      cycle,
      0,
      0,
      0,
      0,
      cause == RX_DROP_HEADER_CHECKSUM,
      cause == RX_DROP_ADDRESS
  );
  line.path = saved;
  l3 = frame.path.vlan >= 0 ? 18 : 14;
  case (cause)
    RX_DROP_RUNT: while (frame.bytes.size() > l3 + 20 + 4) void'(frame.bytes.pop_back());
    RX_DROP_PROTOCOL: set_bytes(frame.bytes, l3 - 2, 64'h86dd, 2);
    RX_DROP_FRAGMENT: begin
      set_bytes(frame.bytes, l3 + 6, 64'h2000, 2);
      fix_header_checksum(frame);
    end
    RX_DROP_LENGTH: begin
      int udp = l3 + 4 * int'(frame.bytes[l3][3:0]);
      set_bytes(frame.bytes, udp + 4, get_bytes(frame.bytes, l3 + 2, 2) - (udp - l3) + 8, 2);
    end
    default: ;
  endcase
  frame.dropped = 1'b1;
  frame.note = rx_names[cause];
  return frame;
endfunction

// Receiver counters of both lines, with the retract of a failed frame
task test_reg_counters_lines();
  session_t wanted, other;
  bit reached;
  start();
  counters = new(refmodel);
  counters.line_group = '{GROUP_A, GROUP_B};
  counters.line_port = '{PORT_A, PORT_B};
  counters.vlan_check = 1'b1;
  counters.vlan_id = 100;
  model_a.path.vlan = 100;
  model_b.path.vlan = 100;
  write(REG_VLAN, 32'h0001_0064);
  model_b.skew = 30;

  // The frame each receiver discarded after reset is not counted
  for (int r = 0; r < 3; r++) read(REG_RX_BASE + 12'(64 * r), first_frames[r]);

  // Join a fixed session at its head
  wanted = publisher.current.id;
  join_session(1'b0, wanted, publisher.current.next_seq, 4'b0011);
  wait_cycles(32);
  feed_heartbeat();
  feed(10, 4, 200);
  wait_state(STATE_LIVE, 100_000, reached);
  check(reached, "block reached LIVE");

  // One frame for each drop cause on each line, between clean datagrams
  for (int cause = RX_DROP_RUNT; cause <= RX_DROP_ADDRESS; cause++) begin
    line_a.schedule(drop_frame(model_a, rx_counter_e'(cause)));
    feed(1, 3, 200);
    line_b.schedule(drop_frame(model_b, rx_counter_e'(cause)));
    feed(1, 3, 200);
  end

  // Failures at frame end: the failing line's copy comes first, the other line's refills
  for (int fault = 0; fault < 3; fault++) begin
    gfh_datagram dgram = publisher.datagram(4);
    gfh_line_model first_line = fault == 1 ? model_b : model_a;
    gfh_line_model second_line = fault == 1 ? model_a : model_b;
    gfh_frame failing = first_line.frame(dgram, cycle, fault == 0, fault == 1, fault == 2 ? 5 : 0);
    send_line(first_line.source, failing);
    send_line(second_line.source, second_line.frame(dgram, cycle + 600));
    wait_lines_idle();
    feed(2, 3, 200);
  end

  feed(20, 5, 150);
  wait_next(publisher.current.next_seq, 50_000);
  check(refmodel.retracts == 3, $sformatf("each failed frame was retracted (%0d)", refmodel.retracts
        ));
  check_counters('0, 1'b1);
  check_no_clear();

  // Datagrams of another session are dropped on both lines
  other = gfh_publisher::session_name(seed * 100 + 90);
  publisher.start_session(other);
  feed(3, 2, 200);
  publisher.current = publisher.find(wanted);
  feed_heartbeat();
  feed(10, 5, 150);
  expect_complete(100_000);
  check_counters();
endtask

// Lose one datagram on both lines and keep the feed going past it
task lose_on_both(int messages, ref u64_t first);
  gfh_datagram lost = publisher.datagram(messages);
  first = lost.seq;
  feed(3, 3, 200);
endtask

// Requests, retries, timeouts, failovers and losses. Server 0 is silent, so the first gap fails
// over to server 1, which answers every datagram twice. The second gap finds both servers silent
// and is declared lost.
task test_reg_counters_recovery();
  logic [31:0] server_status;
  u64_t first_gap, second_gap;
  start(4'b0011, 1_200);
  counters = new(refmodel);
  counters.line_group = '{GROUP_A, GROUP_B};
  counters.line_port = '{PORT_A, PORT_B};
  write(REG_ATTEMPTS, 2);
  write(REG_IRQ_ENABLE, 32'h0);
  farm.servers[0].silent = 1'b1;
  farm.servers[1].duplicate_per_mille = 1000;
  go_live();

  // First gap: two timeouts on server 0, then server 1
  lose_on_both(3, first_gap);
  wait_next(first_gap + 3, 100_000);
  check(refmodel.next_seq > first_gap + 2, $sformatf("gap at %0d filled by server 1", first_gap));
  read(REG_STATUS, server_status);
  irq_cycle(IRQ_FAILOVER, "FAILOVER");

  // Second gap: every server silent, so it is lost after two attempts on each
  farm.servers[1].silent = 1'b1;
  refmodel.allow_spill_loss = 1'b0;
  lose_on_both(2, second_gap);
  wait_next(second_gap + 2, 150_000);
  check(refmodel.losses == 1 && refmodel.lost_messages == 2, $sformatf(
        "one LOSS of 2 at %0d (%0d losses, %0d lost)",
        second_gap,
        refmodel.losses,
        refmodel.lost_messages
        ));
  irq_cycle(IRQ_LOSS, "LOSS");
  feed(5, 3, 200);
  expect_complete(100_000);
  check_counters();
  check(server_status[13:12] == 1, $sformatf(
        "STATUS.SERVER read 1 after the first failover (%0d)", server_status[13:12]));
endtask

// Spill drops with the first dropped sequence, and DRAM write errors. Only line A carries the
// feed, so each dropped message has one copy.
task test_reg_counters_spill();
  logic [31:0] loss_low, loss_high;
  start();
  counters = new(refmodel);
  counters.line_group = '{GROUP_A, GROUP_B};
  counters.line_port = '{PORT_A, PORT_B};
  model_b.down = 1'b1;
  write(REG_DATA_RING_SIZE_LO, 32'h0000_4000);
  write(REG_INDEX_RING_SIZE_LO, 32'h0000_1000);
  write(REG_PACE_RATE, 1);
  write(REG_IRQ_ENABLE, 32'h0);
  refmodel.allow_spill_loss = 1'b1;
  prepublish(2_000);
  join_session(1'b1, '0, 1, 4'b0011);
  fork
    feed(300, 8, 100);
  join_none
  wait_cycles(2_000);
  dram.fail_next_writes(2);
  wait_feeds();
  write(REG_PACE_RATE, 100);
  feed(200, 8, 100);
  expect_complete(2_000_000);

  read(REG_SPILL_LOSS_SEQ_LO, loss_low);
  read(REG_SPILL_LOSS_SEQ_HI, loss_high);
  check(refmodel.first_spill_loss != 0 && {loss_high, loss_low} == refmodel.first_spill_loss,
        $sformatf(
        "SPILL_LOSS_SEQ reads %0d, the first spill loss is %0d",
        {
          loss_high, loss_low
        },
        refmodel.first_spill_loss
        ));
  check(dram.write_errors_sent == 2, $sformatf(
        "two write errors given (%0d)", dram.write_errors_sent));
  irq_cycle(IRQ_SPILL_LOSS, "SPILL_LOSS");
  irq_cycle(IRQ_DRAM_ERROR, "DRAM_ERROR");

  // A write error reopens its block as a gap, which the model does not count
  check_counters(RECOVERY_COUNTERS'(1) << RC_GAPS_OPENED);
endtask

// A full gap table: the 33rd gap merges, and a fill inside an entry of the full table is
// refused. The servers stay silent until then.
task test_reg_counters_gap_table();
  logic [31:0] value;
  gfh_datagram wide, middle;
  int losses = 1;
  start(4'b0011);
  counters = new(refmodel);
  counters.line_group = '{GROUP_A, GROUP_B};
  counters.line_port = '{PORT_A, PORT_B};
  foreach (farm.servers[i]) farm.servers[i].silent = 1'b1;
  write(REG_REQUEST_TIMEOUT, 20_000);
  write(REG_BACKOFF, 1_000);
  go_live();

  // A three-message gap, then 32 single ones
  wide = publisher.datagram_of('{40, 40, 40});
  for (int i = 0; i < 330; i++) begin
    gfh_datagram dgram = publisher.datagram(1);
    if (i % 10 == 5 && losses < 33) losses++;
    else send_both(dgram, cycle);
    wait_cycles(60);
  end
  wait_lines_idle();
  wait_cycles(500);
  read(REG_RECOVERY, value);
  check(value[5:0] == 32, $sformatf("RECOVERY.GAPS reads 32 with the table full (%0d)", value[5:0]
        ));

  // Line A alone brings the middle of the wide gap
  middle = new();
  middle.session = wide.session;
  middle.seq = wide.seq + 1;
  middle.kind = DG_DATA;
  middle.messages.push_back(wide.messages[1]);
  line_a.schedule(model_a.frame(middle, cycle));
  wait_lines_idle();
  wait_cycles(500);
  read(12'h500, value);
  check(value == 33, $sformatf("GAPS_OPENED reads %0d, 33 gaps were listed", value));
  read(12'h504, value);
  check(value == 1, $sformatf("GAP_MERGES reads %0d, one insert found the table full", value));
  read(12'h508, value);
  check(value == 1, $sformatf("GAP_SPLITS_REFUSED reads %0d, one fill fell inside an entry", value
        ));

  // Let the servers answer the retries
  foreach (farm.servers[i]) farm.servers[i].silent = 1'b0;
  feed(10, 2, 200);
  expect_complete(600_000);
  check_counters(RECOVERY_COUNTERS'(7) << RC_GAPS_OPENED);
endtask

// Cycles in which irq_o rose and fell from one cycle to a later one
task watch_irq(u64_t end_cycle, ref u64_t rises[$], ref u64_t falls[$]);
  logic previous = irq;
  rises.delete();
  falls.delete();
  while (cycle < end_cycle) begin
    @(posedge clk);
    if (irq && !previous) rises.push_back(cycle);
    if (!irq && previous) falls.push_back(cycle);
    previous = irq;
  end
endtask

// One heartbeat on line A, so the line is up and its down timer restarts
function gfh_frame heartbeat_a();
  gfh_frame frame = model_a.frame(publisher.heartbeat(), cycle);
  line_a.schedule(frame);
  return frame;
endfunction

// A W1C of LINE_A_DOWN in the cycle the line goes down. irq_o shows when the block set the bit
// and when a write cleared it, so the test first measures both from irq_o and then places the
// clear one cycle before, in, and after the set.
task same_cycle_clear();
  u64_t rises[$], falls[$];
  gfh_frame frame;
  u64_t set_delay, clear_delay, set_cycle, push_cycle;
  logic [31:0] status;
  int unsigned timeout = 2_000;
  // A line idle for longer than the new timeout goes down at once, so let its event pass
  // before the clear
  write(REG_LINE_DOWN_TIMEOUT, timeout);
  wait_cycles(16);
  write(REG_IRQ_STATUS, IRQ_ALL);
  write(REG_IRQ_ENABLE, 32'h1 << IRQ_LINE_A_DOWN);

  // Delay from the heartbeat's last beat to the set, seen as the rise of irq_o a cycle later
  frame = heartbeat_a();
  while (!frame.ended()) @(posedge clk);
  watch_irq(frame.last_cycle + timeout + 200, rises, falls);
  check(rises.size() == 1, $sformatf("LINE_A_DOWN raised irq_o once (%0d)", rises.size()));
  if (rises.size() != 1) return;
  set_delay  = rises[0] - 1 - frame.last_cycle;

  // Delay from pushing the W1C to the clear, seen as the fall of irq_o a cycle later
  push_cycle = cycle;
  void'(csr.push(1'b1, REG_IRQ_STATUS, 32'h1 << IRQ_LINE_A_DOWN, 4'hf));
  watch_irq(cycle + 100, rises, falls);
  check(falls.size() == 1, "the W1C dropped irq_o once");
  if (falls.size() != 1) return;
  clear_delay = falls[0] - 1 - push_cycle;
  $display(
      "[%0d] LINE_A_DOWN set %0d cycles after the last beat, cleared %0d cycles after the push",
      cycle, set_delay, clear_delay);

  // Clear one cycle before the set, in the same cycle, and one and two cycles after
  for (int offset = -1; offset <= 2; offset++) begin
    bit expected_set = offset <= 0;
    write(REG_IRQ_STATUS, IRQ_ALL);
    frame = heartbeat_a();
    while (!frame.ended()) @(posedge clk);
    set_cycle = frame.last_cycle + set_delay;
    while (cycle + clear_delay < set_cycle + u64_t'(offset)) @(posedge clk);
    push_cycle = cycle;
    void'(csr.push(1'b1, REG_IRQ_STATUS, 32'h1 << IRQ_LINE_A_DOWN, 4'hf));
    watch_irq(set_cycle + 40, rises, falls);
    read(REG_IRQ_STATUS, status);
    $display("[%0d] clear at %0d, set at %0d: irq_o rose at %p, fell at %p", cycle,
             push_cycle + clear_delay, set_cycle, rises, falls);
    check(rises.size() == 1 && rises[0] == set_cycle + 1, $sformatf(
          "clear %0d cycles after the set: irq_o rose the cycle after the set", offset));
    check(
        falls.size() == (offset > 0 ? 1 : 0) && (offset <= 0 || falls[0] == set_cycle + offset + 1),
        $sformatf("clear %0d cycles after the set: irq_o fell only for a later clear", offset));
    check(status[IRQ_LINE_A_DOWN] == expected_set, $sformatf(
          "clear %0d cycles after the set leaves LINE_A_DOWN %0d", offset, expected_set));
  end
endtask

// Interrupts of the join, the lines, a refused command and a leave, driven as software would
task test_reg_irq();
  logic [31:0] status;
  logic [1:0] response;
  bit reached;
  start();
  write(REG_IRQ_ENABLE, 32'h0);
  read(REG_IRQ_STATUS, status);
  check(status == 0 && irq == 1'b0, "no interrupt after reset");

  // Refused command
  csr_write(REG_CMD, 32'h3, response);
  irq_cycle(IRQ_CMD_ERROR, "CMD_ERROR");

  // Session and switchover, with every interrupt masked
  join_session(1'b1, '0, publisher.current.next_seq, 4'b0011);
  write(REG_IRQ_ENABLE, 32'h0);
  wait_cycles(32);
  feed_heartbeat();
  feed(8, 4, 200);
  wait_state(STATE_LIVE, 200_000, reached);
  check(reached, "block reached LIVE");
  check(irq == 1'b0, "irq_o low while every interrupt is masked");
  irq_cycle(IRQ_SESSION, "SESSION");
  irq_cycle(IRQ_LIVE, "LIVE");
  csr_write(REG_CMD, 32'h1, response);
  irq_cycle(IRQ_CMD_ERROR, "CMD_ERROR after a JOIN while joined");

  // Line B goes down while line A carries the feed, then comes back up
  write(REG_LINE_DOWN_TIMEOUT, 6_000);
  model_b.down = 1'b1;
  feed(50, 4, 200);
  read(REG_STATUS, status);
  check(status[5:4] == 2'b01, $sformatf("line B down, line A up (%b)", status[5:4]));
  irq_cycle(IRQ_LINE_B_DOWN, "LINE_B_DOWN");
  model_b.down = 1'b0;
  feed(5, 4, 200);
  read(REG_STATUS, status);
  check(status[5:4] == 2'b11, $sformatf("line B up again (%b)", status[5:4]));
  read(REG_IRQ_STATUS, status);
  check(!status[IRQ_LINE_B_DOWN] && !status[IRQ_LINE_A_DOWN],
        "no line interrupt when a line comes up");

  // Line A goes down while line B carries the feed, then the same-cycle clear
  model_a.down = 1'b1;
  feed(50, 4, 200);
  read(REG_STATUS, status);
  check(status[5:4] == 2'b10, $sformatf("line A down, line B up (%b)", status[5:4]));
  irq_cycle(IRQ_LINE_A_DOWN, "LINE_A_DOWN");
  model_a.down = 1'b0;
  feed(5, 4, 200);
  expect_complete(100_000);
  model_b.down = 1'b1;
  same_cycle_clear();
  model_b.down = 1'b0;
  write(REG_LINE_DOWN_TIMEOUT, 600_000);

  // Leave returns to IDLE
  write(REG_CMD, 32'h2);
  cancel_cycle = cycle;
  refmodel.leave();
  wait_state(STATE_IDLE, 50_000, reached);
  refmodel.left();
  check(reached, "LEAVE returns to IDLE");
  irq_cycle(IRQ_IDLE, "IDLE");
  read(REG_IRQ_STATUS, status);
  check(status[IRQ_END_OF_SESSION] == 1'b0, "no END_OF_SESSION after a leave");
endtask

// End of session: END_OF_SESSION and IDLE raised once the last record is out
task test_reg_irq_end_of_session();
  bit reached;
  start();
  go_live();
  write(REG_IRQ_ENABLE, 32'h0);
  feed(10, 4, 200);
  send_both(publisher.end_of_session(), cycle);
  wait_lines_idle();
  wait_cycles(2_000);
  refmodel.finish(publisher.current.next_seq, 1'b1);
  irq_cycle(IRQ_END_OF_SESSION, "END_OF_SESSION");
  wait_state(STATE_IDLE, 20_000, reached);
  check(reached, "block returned to IDLE");
  irq_cycle(IRQ_IDLE, "IDLE");
endtask

// A session change raises SESSION again, moves EPOCH on and counts in SESSION_CHANGES
task test_reg_session_change();
  logic [31:0] status;
  start();
  counters = new(refmodel);
  counters.line_group = '{GROUP_A, GROUP_B};
  counters.line_port = '{PORT_A, PORT_B};
  go_live();
  write(REG_IRQ_ENABLE, 32'h0);
  write(REG_IRQ_STATUS, IRQ_ALL);
  feed(10, 4, 200);
  publisher.start_session(gfh_publisher::session_name(seed * 100 + 60));
  feed(20, 4, 200);
  expect_complete(200_000);
  check(refmodel.sessions == 2, "a second SESSION record");
  irq_cycle(IRQ_SESSION, "SESSION at the session change");
  read(REG_STATUS, status);
  check(status[7:6] == 2'(refmodel.epoch) && status[9] == 1'b0, $sformatf(
        "EPOCH reads %0d, expected %0d, and DRAINING is clear", status[7:6], refmodel.epoch));
  check_counters();
endtask
