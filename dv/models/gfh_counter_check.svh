// Counter checks shared by builds U and T

localparam logic [11:0] REG_RX_BASE = 12'h400;
localparam logic [11:0] REG_RECOVERY_COUNTERS = 12'h500;

string rx_names[RX_COUNTERS] = '{
    "FRAMES",
    "DROP_RUNT",
    "DROP_PROTOCOL",
    "DROP_VLAN",
    "DROP_HEADER_CHECKSUM",
    "DROP_FRAGMENT",
    "DROP_LENGTH",
    "DROP_ADDRESS",
    "FAIL_FCS",
    "FAIL_CHECKSUM",
    "FAIL_FRAMING",
    "DATAGRAMS",
    "HEARTBEATS",
    "DUPLICATES",
    "OTHER_SESSION",
    "DROP_BUFFER_FULL"
};

string recovery_names[RECOVERY_COUNTERS] = '{
    "GAPS_OPENED",
    "GAP_MERGES",
    "GAP_SPLITS_REFUSED",
    "REQUESTS",
    "RETRIES",
    "TIMEOUTS",
    "FAILOVERS",
    "LOSSES",
    "LOST_MESSAGES",
    "SPILL_DROPS",
    "RETRACTS",
    "FRAMES_FAILED",
    "REPLAY_DROPS",
    "REPLAY_REFUSALS",
    "DRAM_ERRORS",
    "SESSION_CHANGES"
};

string receiver_names[3] = '{"line A", "line B", "replay"};

gfh_counter_model counters;

task automatic counter_read(logic [11:0] address, output logic [31:0] data);
  int unsigned ticket = csr.push(1'b0, address, '0, '0);
  while (csr.completed_count <= ticket) @(posedge clk);
  data = csr.done[ticket].data;
  if (csr.done[ticket].response != 2'b00)
    check(1'b0, $sformatf("read of counter %h answered %0d", address, csr.done[ticket].response));
endtask

// Read every counter of the three receivers and of recovery
task automatic read_counters(output rx_counts_t rx[3], output recovery_counts_t recovery);
  logic [31:0] value;
  for (int r = 0; r < 3; r++)
    for (int c = 0; c < RX_COUNTERS; c++) begin
      counter_read(REG_RX_BASE + 12'(64 * r + 4 * c), value);
      rx[r][c] = u64_t'(value);
    end
  for (int c = 0; c < RECOVERY_COUNTERS; c++) begin
    counter_read(REG_RECOVERY_COUNTERS + 12'(4 * c), value);
    recovery[c] = u64_t'(value);
  end
endtask

// Read until two passes 1,000 cycles apart agree, so that late replay has been counted
task automatic read_settled_counters(output rx_counts_t rx[3], output recovery_counts_t recovery);
  rx_counts_t again_rx[3];
  recovery_counts_t again;
  read_counters(rx, recovery);
  for (int pass = 0; pass < 40; pass++) begin
    repeat (1_000) @(posedge clk);
    read_counters(again_rx, again);
    if (again_rx == rx && again == recovery) return;
    rx = again_rx;
    recovery = again;
  end
  check(1'b0, "counters settle once the stimulus has ended");
endtask

// Compare counters read from the block with the model. Each recovery counter is checked against
// low and high, and one whose reason is not empty is bounded rather than predicted exactly.
task automatic compare_counters(const ref rx_counts_t rx[3], const ref recovery_counts_t recovery,
                                const ref recovery_counts_t low,
                                const ref recovery_counts_t high, const ref string reason
                                [RECOVERY_COUNTERS], input logic [RECOVERY_COUNTERS-1:0] skip,
                                input bit bound_failed_duplicates = 1'b0);
  rx_counts_t expected_rx[3];
  u64_t duplicates_low[3];
  u64_t duplicates_high[3];
  u64_t split_low[3];
  u64_t splits = recovery[RC_GAP_SPLITS_REFUSED];
  u64_t short_of_low = 0;
  u64_t buffer_low[3];
  u64_t buffer_high[3];
  bit buffer_loss = counters.model.allow_buffer_loss;

  // Print the whole table first, so that one run shows every mismatch
  for (int r = 0; r < 3; r++) begin
    counters.predict_receiver(source_e'(r), expected_rx[r]);
    for (int c = 0; c < RX_COUNTERS; c++)
    $display(
        "counter %s %s: %0d, model %0d",
        receiver_names[r],
        rx_names[c],
        rx[r][c],
        expected_rx[r][c]
    );
  end
  for (int c = 0; c < RECOVERY_COUNTERS; c++)
  if (skip[c]) $display("counter %s: %0d (checked by the test)", recovery_names[c], recovery[c]);
  else if (reason[c] != "")
    $display(
        "counter %s: %0d, model %0d to %0d, %s",
        recovery_names[c],
        recovery[c],
        low[c],
        high[c],
        reason[c]
    );
  else $display("counter %s: %0d, model %0d", recovery_names[c], recovery[c], low[c]);

  // A duplicate in a failed line frame counts only if it was classified before the frame ended
  for (int r = 0; r < 3; r++) begin
    duplicates_low[r]  = expected_rx[r][RX_DUPLICATES];
    duplicates_high[r] = expected_rx[r][RX_DUPLICATES];
    if (bound_failed_duplicates) begin
      duplicates_low[r] -= counters.failed_duplicates(source_e'(r)) +
          counters.refused_duplicates(source_e'(r));
      $display("counter %s DUPLICATES: %0d, model %0d to %0d, a message of a failed line frame counts only if it was classified before its frame ended, a replay answer that found the release buffer full counts none, and a copy after one that a full gap table refused counts none",
               receiver_names[r], rx[r][RX_DUPLICATES], duplicates_low[r],
               expected_rx[r][RX_DUPLICATES]);
    end
  end

  // A held line copy whose sequence the other line's copy claimed and the merge then dropped
  if (bound_failed_duplicates || buffer_loss)
    for (int r = 0; r < 2; r++) begin
      u64_t passed = counters.passed_then_dropped(source_e'(r));
      duplicates_high[r] += passed;
      $display("counter %s DUPLICATES: %0d, model up to %0d, since %0d held copies were passed by the other line's copy, which replay replaced after the merge dropped it",
               receiver_names[r], rx[r][RX_DUPLICATES], duplicates_high[r], passed);
    end

  // Where the test lets the line buffers fill, a line's frames lost that way are bounded by the
  // frames whose first copy lost to a later one, less those that replay alone replaced, and by
  // the frames that passed, and each of them takes its duplicates away
  for (int r = 0; r < 3; r++) begin
    buffer_low[r]  = expected_rx[r][RX_DROP_BUFFER_FULL];
    buffer_high[r] = expected_rx[r][RX_DROP_BUFFER_FULL];
  end
  if (buffer_loss) begin
    for (int r = 0; r < 2; r++) begin
      u64_t taken = counters.buffer_lost_duplicates(source_e'(r), rx[r][RX_DROP_BUFFER_FULL]);
      buffer_low[r]  = counters.buffer_full_low(source_e'(r));
      buffer_high[r] = counters.passed_frames(source_e'(r));
      duplicates_low[r] = duplicates_low[r] > taken ? duplicates_low[r] - taken : 0;
      $display("counter %s DROP_BUFFER_FULL: %0d, model %0d to %0d, the frames whose first copy lost to a later one (%0d of them only to replay, which the buffer may have kept) and the frames that passed, and DUPLICATES from %0d for the duplicates of the frames lost",
               receiver_names[r], rx[r][RX_DROP_BUFFER_FULL], buffer_low[r], buffer_high[r],
               counters.kept_frames(source_e'(r)), duplicates_low[r]);
    end

    // A frame that its buffer lost delivers nothing, and one that the merge cut short lost the
    // rest only to replay
    foreach (counters.model.replaced[frame]) begin
      int delivered = counters.replaced_delivered(frame);
      check(delivered == 0 || counters.kept_by_buffer(frame), $sformatf(
            "%s, whose first copy lost to a later one, delivered none or lost the rest only to replay (delivered %0d)",
            frame.describe(), delivered));
    end
  end

  // Allow for copies refused as splits of a merged range
  for (int r = 0; r < 3; r++) begin
    split_low[r] = duplicates_low[r];
    if (!bound_failed_duplicates) continue;
    split_low[r] = duplicates_low[r] > splits ? duplicates_low[r] - splits : 0;
    if (rx[r][RX_DUPLICATES] < duplicates_low[r])
      short_of_low += duplicates_low[r] - rx[r][RX_DUPLICATES];
    $display("counter %s DUPLICATES: %0d, model %0d to %0d, since a merge of a full gap table lists accepted sequences again and a copy of one that would split the entry counts under GAP_SPLITS_REFUSED (%0d) instead",
             receiver_names[r], rx[r][RX_DUPLICATES], split_low[r], duplicates_high[r], splits);
  end

  // Every duplicate missing below the bounds above was refused as a split, and each split
  // counts once over the three receivers
  if (bound_failed_duplicates)
    check(short_of_low <= splits, $sformatf(
          "DUPLICATES of the three receivers fall %0d short of their bounds before splits, within GAP_SPLITS_REFUSED %0d",
          short_of_low, splits));

  for (int r = 0; r < 3; r++)
    for (int c = 0; c < RX_COUNTERS; c++)
      if (c == RX_DROP_BUFFER_FULL && buffer_loss && r < 2)
        check(counters.buffer_full_fits(source_e'(r), rx[r][c]), $sformatf(
              "%s DROP_BUFFER_FULL reads %0d, within %0d to %0d",
              receiver_names[r],
              rx[r][c],
              buffer_low[r],
              buffer_high[r]
              ));
      else if (c == RX_DUPLICATES && (bound_failed_duplicates || buffer_loss))
        check(rx[r][c] >= split_low[r] && rx[r][c] <= duplicates_high[r], $sformatf(
              "%s DUPLICATES reads %0d, within %0d to %0d",
              receiver_names[r],
              rx[r][c],
              split_low[r],
              duplicates_high[r]
              ));
      else
      check(rx[r][c] == expected_rx[r][c], $sformatf(
            "%s %s reads %0d, expected %0d",
            receiver_names[r],
            rx_names[c],
            rx[r][c],
            expected_rx[r][c]
            ));
  for (int c = 0; c < RECOVERY_COUNTERS; c++)
    if (!skip[c] && reason[c] == "")
      check(recovery[c] == low[c], $sformatf(
            "%s reads %0d, expected %0d", recovery_names[c], recovery[c], low[c]));
    else if (!skip[c])
      check(recovery[c] >= low[c] && recovery[c] <= high[c], $sformatf(
            "%s reads %0d, within %0d to %0d", recovery_names[c], recovery[c], low[c], high[c]));
endtask

// Every counter at the end of a random test, once the lines have gone quiet. The counters
// restart at the last reset, and so does the model. Each build gives its own counter model
// through new_counter_model.
task automatic check_random_counters(bit tcp_replay);
  rx_counts_t rx[3];
  recovery_counts_t recovery, low, high;
  string reason[RECOVERY_COUNTERS];
  $display("[%0d] counters at the end of the test", cycle);
  while (!(line_a.idle() && line_b.idle())) repeat (8) @(posedge clk);
  read_settled_counters(rx, recovery);
  counters = new_counter_model();
  counters.line_group = '{GROUP_A, GROUP_B};
  counters.line_port = '{PORT_A, PORT_B};
  counters.tcp_replay = tcp_replay;
  counters.predict_recovery(dram.write_errors_sent + dram.read_errors_sent, low);
  high = low;
  counters.bound_random(u64_t'(timeout_cycles), low, high, reason);

  // A frame that a full line buffer lost may have released messages before it failed
  if (refmodel.allow_buffer_loss) begin
    high[RC_FRAMES_FAILED] += rx[SRC_LINE_A][RX_DROP_BUFFER_FULL] +
        rx[SRC_LINE_B][RX_DROP_BUFFER_FULL];
    reason[RC_FRAMES_FAILED] = {
      reason[RC_FRAMES_FAILED], ", and a frame that a full line buffer lost may have released"
    };
  end
  compare_counters(rx, recovery, low, high, reason, '0, 1'b1);
endtask

// Trace one counter for diagnosis: each change, with the frames that ended just before it and,
// with +counter_trace_also, a second register read right after it
logic [11:0] trace_address, trace_also_address;
initial
  if ($value$plusargs("counter_trace=%h", trace_address)) begin
    logic [31:0] value, previous, also;
    bit with_also = $value$plusargs("counter_trace_also=%h", trace_also_address);
    previous = 0;
    wait (reset_count != 0 && !in_reset);

    // Start once a session is adopted, because reads ahead of the join would delay its writes
    // and so move the whole run
    while (refmodel.phase != PHASE_ACTIVE) @(posedge clk);
    forever begin
      counter_read(trace_address, value);
      if (value != previous) begin
        $display("[%0d] trace: counter %h from %0d to %0d, output at %0d", cycle, trace_address,
                 previous, value, refmodel.next_seq);
        if (with_also) begin
          counter_read(trace_also_address, also);
          $display("[%0d] trace:   register %h reads %h", cycle, trace_also_address, also);
        end
        foreach (refmodel.frames[i])
        if (refmodel.frames[i].ended() && refmodel.frames[i].last_cycle + 40 > cycle)
          $display("[%0d] trace:   %s ended at %0d, time %0d", cycle,
                   refmodel.frames[i].describe(), refmodel.frames[i].last_cycle,
                   refmodel.frames[i].ingress_time - TIME_BASE);
        previous = value;
      end
    end
  end
