// Build U testbench harness

// Record one named check
function automatic void check(bit condition, string name);
  if (condition) begin
    passed++;
    $display("[%0d] check %s: pass", cycle, name);
  end else begin
    failed++;
    $display("[%0d] check %s: FAIL", cycle, name);

    // Carry on past a failed check only when asked, to see every finding of one run
    if (!$test$plusargs("keep_going")) stop_run(name);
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
  if (!rply_rx.idle())
    $display(
        "harness: %0d answer frames queued, %s",
        rply_rx.frames.size() + (rply_rx.current != null),
        rply_rx.current == null ? "none being sent" : $sformatf(
            "%s sent up to beat %0d of %0d, the last at %0d, tready %0d",
            rply_rx.current.describe(),
            rply_rx.current.beat_cycles.size(),
            rply_rx.current.beats(),
            rply_rx.current.beat_cycles.size() != 0 ? rply_rx.current.beat_cycles[$] : 0,
            rply_rx_tready
        )
    );
  farm.write_log($sformatf("%s/requests_%s_%0d.txt", pcap_dir, test_name, seed));
  $display("gfh_top_u: %0d passed, %0d failed", passed, failed);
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
  pcap = new();
  if (!$value$plusargs("pcap_dir=%s", pcap_dir)) pcap_dir = "build/test";
  if (!pcap.open($sformatf("%s/requests_%s_%0d.pcap", pcap_dir, test_name, seed)))
    $display("harness: cannot open the request capture in %s", pcap_dir);
  farm.pcap = pcap;
  refmodel = new(publisher, farm);
  rng = new(u64_t'(seed) * 7 + 5);
endfunction

// Pass stimulus and output to the reference model every cycle
always @(posedge clk) begin
  while (line_a.started.size() != 0) take_frame(line_a.started.pop_front());
  while (line_b.started.size() != 0) take_frame(line_b.started.pop_front());
  while (rply_rx.started.size() != 0) take_frame(rply_rx.started.pop_front());
  while (rply_tx.received.size() != 0) serve_request();
  while (out.records.size() != 0) begin
    gfh_record record;
    record = out.records.pop_front();
    records.push_back(record);
    last_progress_cycle = cycle;
    sample_record(record);
    refmodel.record(record);
  end
  if (rst_n) pace_tick();
end

function automatic void take_frame(gfh_frame frame);
  sample_frame(frame);
  refmodel.frame_received(frame);
endfunction

// Hand one request frame to the servers and queue their answers
function automatic void serve_request();
  gfh_frame answers[$];
  gfh_request_t entry;
  bytes_t frame;
  u64_t first_cycle;
  int beats;
  frame = rply_tx.received[0].bytes;
  first_cycle = rply_tx.received[0].first_cycle;
  beats = rply_tx.received[0].beats;
  void'(rply_tx.received.pop_front());
  if (frame.size() != 62 || beats != 8) begin
    pacing_errors++;
    $display("harness: ERROR request frame of %0d bytes in %0d beats", frame.size(), beats);
  end
  if (!forward_requests) begin
    if (pcap != null) pcap.write(frame, first_cycle);
    return;
  end
  farm.request(frame, first_cycle, answers);
  entry = farm.log[$];
  if (entry.valid) begin
    sample_request(entry);
    check_pacing(entry);
    check_in_flight(entry);
    check_asked_again(entry, farm.log.size() - 1);
  end
  foreach (answers[i]) rply_rx.schedule(answers[i]);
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


// A request ends before its deadline only once a copy of a sequence in its range has arrived,
// so a sequence with no copy yet is asked again only after the deadline of the request that
// covers it. The deadline starts a few cycles before the request's frame leaves.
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

function automatic logic [15:0] reset_low_outputs();
  return {
    line_a_tready,
    line_b_tready,
    rply_rx_tready,
    rply_tx_tvalid,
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
    if ({line_a_tready, line_b_tready, rply_rx_tready} !== 3'b111)
      reset_error("a receiver is not ready after reset");
    if ($isunknown(
            {
              rply_tx_tvalid,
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
  string finding = "";
  if (out.protocol_errors != 0) finding = "output stream protocol";
  else if (rply_tx.protocol_errors != 0) finding = "request stream protocol";
  else if (line_a.protocol_errors + line_b.protocol_errors + rply_rx.protocol_errors != 0)
    finding = "receiver ready";
  else if (csr.protocol_errors != 0) finding = "register port protocol";
  else if (dram.errors != 0) finding = "DRAM protocol and hazards";
  else if (farm.errors != 0) finding = "request datagrams";
  else if (pacing_errors != 0) finding = "request pacing and size";
  else if (reset_errors != 0) finding = "reset values of outputs";
  if (finding != "") begin
    failed++;
    stop_run(finding);
  end
end

// Round trips of the replay session before the first request, none over UDP
function automatic int unsigned session_round_trips();
  return 0;
endfunction

// Longest wait for a record, at least twice the request timeout in force
function automatic u64_t progress_limit();
  return stall_limit > 2 * u64_t'(timeout_cycles) ? stall_limit : 2 * u64_t'(timeout_cycles);
endfunction

// Stop a run whose output has stalled while published messages remain to be delivered
always @(posedge clk) begin
  if (stall_limit != 0 && refmodel.phase inside {PHASE_WAIT_SESSION, PHASE_ACTIVE}
      && !out.hold_off && publisher.current != null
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
