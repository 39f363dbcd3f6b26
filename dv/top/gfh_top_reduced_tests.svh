// Reduced random cases

// Faults of the random test that a reduced case keeps. Every draw of the random test is still
// made, so the stream of each model stays that of the random run while a fault is left out.
typedef struct {
  int  datagrams;
  int  prepublished;
  bit  line_faults;
  bit  output_stalls;
  bit  dram_stalls;
  bit  answer_faults;
  bit  shuffle;
  bit  paths;
  bit  engine_stalls;
} reduced_knobs_t;

function automatic reduced_knobs_t random_knobs();
  reduced_knobs_t knobs;
  knobs.datagrams = 400;
  knobs.prepublished = -1;
  knobs.line_faults = 1'b1;
  knobs.output_stalls = 1'b1;
  knobs.dram_stalls = 1'b1;
  knobs.answer_faults = 1'b1;
  knobs.shuffle = 1'b1;
  knobs.paths = 1'b1;
  knobs.engine_stalls = 1'b1;
  return knobs;
endfunction

// Take the knobs from the command line, to search for the smallest case
function automatic reduced_knobs_t command_knobs();
  reduced_knobs_t knobs = random_knobs();
  int value;
  if ($value$plusargs("datagrams=%d", value)) knobs.datagrams = value;
  if ($value$plusargs("prepublished=%d", value)) knobs.prepublished = value;
  if ($test$plusargs("no_line_faults")) knobs.line_faults = 1'b0;
  if ($test$plusargs("no_output_stalls")) knobs.output_stalls = 1'b0;
  if ($test$plusargs("no_dram_stalls")) knobs.dram_stalls = 1'b0;
  if ($test$plusargs("no_answer_faults")) knobs.answer_faults = 1'b0;
  if ($test$plusargs("no_shuffle")) knobs.shuffle = 1'b0;
  if ($test$plusargs("no_paths")) knobs.paths = 1'b0;
  if ($test$plusargs("no_engine_stalls")) knobs.engine_stalls = 1'b0;
  return knobs;
endfunction

// The random test of every build with the faults that the knobs leave in
task reduced_random(reduced_knobs_t knobs, bit all_faults, output int both_lost);
  int prepublished;
  gfh_impairments_t faults;
  both_lost = 0;
  start(all_faults ? 4'b0111 : 4'b0011);
  publisher.min_length = 1;
  publisher.max_length = rng.chance(50) ? 64 : 600;
  faults = '{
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
  model_b.skew = rng.range(0, 800);
  out.ready_percent = rng.range(50, 100);
  out.stall_per_mille = 2;
  out.stall_max = 3_000;
  dram.set_backpressure(rng.range(60, 100), rng.range(70, 100), 1, 200);
  foreach (farm.servers[i]) begin
    farm.servers[i].drop_per_mille = 50;
    farm.servers[i].duplicate_per_mille = 50;
    farm.servers[i].shuffle = 1'b1;
    farm.servers[i].jitter = 400;
  end
  reduced_engine(knobs);
  line_a.duty_percent = rng.range(50, 90);
  line_b.duty_percent = rng.range(50, 90);
  model_a.path.vlan = rng.chance(50) ? rng.range(0, 4095) : -1;
  model_b.path.vlan = rng.chance(50) ? rng.range(0, 4095) : -1;
  model_a.path.option_words = rng.chance(50) ? rng.range(0, 10) : 0;
  model_b.path.option_words = rng.chance(50) ? rng.range(0, 10) : 0;
  reduced_answers(knobs);
  if (all_faults) begin
    int dying = rng.range(0, 2);
    faults.loss = 30;
    faults.reorder = 40;
    faults.duplicate = 40;
    model_b.skew = rng.range(400, 1_100);
    out.ready_percent = rng.range(40, 90);
    out.stall_per_mille = 3;
    farm.servers[dying].answer_limit = rng.range(3, 40);
    farm.servers[(dying+1)%3].silent = 1'b1;
    reduced_dying(dying);
  end

  // Leave out what the knobs drop
  if (!knobs.line_faults) faults = '{default: 0};
  model_a.per_mille = faults;
  model_b.per_mille = faults;
  if (!knobs.output_stalls) begin
    out.ready_percent = 100;
    out.stall_per_mille = 0;
  end
  if (!knobs.dram_stalls) dram.set_backpressure(100, 100, 0, 0);

  // Let the output and DRAM stalls fill the line buffers
  refmodel.allow_buffer_loss = knobs.output_stalls || knobs.dram_stalls;
  if (!knobs.answer_faults)
    foreach (farm.servers[i]) begin
      farm.servers[i].drop_per_mille = 0;
      farm.servers[i].duplicate_per_mille = 0;
      farm.servers[i].fcs_per_mille = 0;
      farm.servers[i].checksum_next = 0;
      farm.servers[i].overrun_next = 0;
    end
  if (!knobs.shuffle)
    foreach (farm.servers[i]) begin
      farm.servers[i].shuffle = 1'b0;
      farm.servers[i].jitter = 0;
    end
  if (!knobs.paths) begin
    model_a.path.vlan = -1;
    model_b.path.vlan = -1;
    model_a.path.option_words = 0;
    model_b.path.option_words = 0;
  end
  publisher.option_words = model_a.path.option_words > model_b.path.option_words ?
      model_a.path.option_words : model_b.path.option_words;

  prepublished = rng.range(0, 2_000);
  if (knobs.prepublished >= 0) prepublished = knobs.prepublished;
  prepublish(prepublished);
  join_session(1'b1, '0, 1, all_faults ? 4'b0111 : 4'b0011);
  for (int i = 0; i < knobs.datagrams; i++) begin
    gfh_datagram dgram = publisher.datagram(rng.range(1, 12));
    if (all_faults && rng.chance_per_mille(15)) both_lost++;
    else send_both(dgram, cycle);
    wait_cycles(rng.range(20, 400));
  end
  model_a.per_mille = '{default: 0};
  model_b.per_mille = '{default: 0};
  $display("[%0d] traffic done, %0d datagrams lost on both lines", cycle, both_lost);
endtask

// Search run: the random test with the knobs of the command line
task test_reduce_search(bit all_faults);
  int both_lost;
  if ($test$plusargs("strict_source")) refmodel.strict_source = 1'b1;
  reduced_random(command_knobs(), all_faults, both_lost);
  expect_complete(1_200_000);
  check_random_counters(new_counter_model().tcp_replay);
  if (all_faults) check(refmodel.losses == 0, "no LOSS while a server stays reliable");
endtask

// Late join with line A 900 cycles behind line B and nothing else impaired but the DRAM, which
// is ready on 80 percent of cycles outside stalls of the given length that start with a chance
// of 1 percent a cycle. Line B's copy of each message comes first, so it wins unless line B's
// buffer lost its frame. Returns the cycles on which the DRAM held back a write beat.
task first_copy_slow_dram(int unsigned stall_cycles, output int unsigned write_waits);
  int unsigned waits = 0;
  logic [31:0] lost_b;
  u64_t low, high, passed;
  start();
  refmodel.strict_source = 1'b1;
  refmodel.allow_buffer_loss = 1'b1;
  publisher.min_length = 1;
  publisher.max_length = 600;
  model_a.skew = 900;
  dram.set_backpressure(80, 80, 1, stall_cycles);
  fork
    forever begin
      @(posedge clk);
      if (dram_wvalid && !dram_wready) waits++;
    end
  join_none
  prepublish(600);
  join_session(1'b1, '0, 1, 4'b0011);
  for (int i = 0; i < 200; i++) begin
    send_both(publisher.datagram(rng.range(1, 12)), cycle);
    wait_cycles(rng.range(20, 400));
  end
  $display("[%0d] 200 datagrams on both lines, line A 900 cycles behind, DRAM stalls of %0d cycles",
           cycle, stall_cycles);
  expect_complete(1_200_000);
  check_random_counters(new_counter_model().tcp_replay);
  write_waits = waits;
  $display("[%0d] the DRAM held back a write beat on %0d cycles", cycle, write_waits);

  // Account for every first copy that lost. Line A's copies come 900 cycles later, so every
  // frame that line B's buffer lost shows as a first copy that a later one replaced, and line
  // A's own losses do not show at the ports. A frame that lost only to replay may instead have
  // been kept whole while line A's fills above it were spilled, and then dropped at the merge.
  // One that delivered a message of its own was kept.
  counter_read(REG_RX_BASE + 12'(64 + 4 * RX_DROP_BUFFER_FULL), lost_b);
  low  = counters.buffer_full_low(SRC_LINE_B);
  high = counters.replaced_frames(SRC_LINE_B);
  foreach (counters.model.replaced[frame])
    if (frame.source == SRC_LINE_B && counters.replaced_delivered(frame) != 0) high--;
  $display("[%0d] line B DROP_BUFFER_FULL %0d, line B frames whose first copy lost %0d, %0d of them only to replay and %0d of these with messages of their own delivered",
           cycle, lost_b, counters.replaced_frames(SRC_LINE_B), counters.kept_frames(SRC_LINE_B),
           counters.replaced_frames(SRC_LINE_B) - high);
  check(u64_t'(lost_b) >= low && u64_t'(lost_b) <= high, $sformatf(
        "line B DROP_BUFFER_FULL reads %0d, within %0d to %0d", lost_b, low, high));
  check(counters.replaced_frames(SRC_LINE_A) == 0, $sformatf(
        "no first copy of line A lost (%0d frames)", counters.replaced_frames(SRC_LINE_A)));

  // Confirm that the shared bound still refuses a count just outside it
  passed = counters.passed_frames(SRC_LINE_B);
  if (low != 0)
    check(!counters.buffer_full_fits(SRC_LINE_B, low - 1)
          && !counters.buffer_full_fits(SRC_LINE_B, passed + 1), $sformatf(
          "the counter model refuses line B counts of %0d and %0d", low - 1, passed + 1));
endtask

// Stalls of 200 cycles leave the write channel ready on about a quarter of the cycles, which is
// slower than the feed, so the line buffers fill
task test_first_copy_slow_dram();
  int unsigned write_waits;
  first_copy_slow_dram(200, write_waits);
endtask

// Stalls of 150 cycles back the spill up into the line buffers for thousands of cycles without
// filling them
task test_first_copy_spill_backpressure();
  int unsigned write_waits;
  first_copy_slow_dram(150, write_waits);
  check(write_waits >= 15_000,
        $sformatf("the DRAM held back write beats on %0d cycles, at least 15,000", write_waits));
endtask

// Late join with line A down, so that line B alone carries the feed, and the DRAM's write
// channel held while line B sends about 50 KiB. The spill writer's buffer and then line B's
// buffer fill, line B loses frames, and the servers supply their sequences. A frame of line B
// that passed its checks delivers all of its messages or, once its buffer lost it, none, so
// DROP_BUFFER_FULL of line B reads exactly the frames that delivered none.
task test_line_buffer_full();
  logic [31:0] lost[3];
  int lost_frames = 0;
  u64_t hold_start;
  start();
  refmodel.strict_source = 1'b1;
  refmodel.allow_buffer_loss = 1'b1;
  model_a.down = 1'b1;
  publisher.min_length = 100;
  publisher.max_length = 400;
  prepublish(600);
  join_session(1'b1, '0, 1, 4'b0011);
  for (int i = 0; i < 20; i++) begin
    send_both(publisher.datagram(rng.range(1, 4)), cycle);
    wait_cycles(rng.range(100, 300));
  end

  // Hold the write channel while line B sends
  hold_start = cycle;
  dram.set_backpressure(0, 100, 0, 0);
  $display("[%0d] DRAM write channel held", cycle);
  for (int i = 0; i < 60; i++) begin
    send_both(publisher.datagram(4), cycle);
    wait_cycles(rng.range(100, 200));
  end
  wait_lines_idle();
  wait_cycles(2_000);
  dram.set_backpressure(100, 100, 0, 0);
  $display("[%0d] DRAM write channel released after %0d cycles", cycle, cycle - hold_start);
  for (int i = 0; i < 20; i++) begin
    send_both(publisher.datagram(rng.range(1, 4)), cycle);
    wait_cycles(rng.range(100, 300));
  end
  expect_complete(1_200_000);
  check(refmodel.losses == 0, "no LOSS");
  check_random_counters(new_counter_model().tcp_replay);

  // Count the frames of line B that delivered none of their messages
  foreach (refmodel.frames[i]) begin
    gfh_frame frame = refmodel.frames[i];
    int delivered;
    if (frame.source != SRC_LINE_B || !frame.ended() || frame.dgram == null
        || frame.dgram.kind != DG_DATA || counters.classify(frame) != RX_PASSED)
      continue;
    delivered = counters.replaced_delivered(frame);
    check(delivered == 0 || delivered == frame.dgram.messages.size(), $sformatf(
          "%s delivered %0d of its %0d messages", frame.describe(), delivered,
          frame.dgram.messages.size()));
    if (delivered == 0) lost_frames++;
  end
  for (int r = 0; r < 3; r++) counter_read(REG_RX_BASE + 12'(64 * r + 4 * RX_DROP_BUFFER_FULL), lost[r]);
  $display("[%0d] DROP_BUFFER_FULL reads %0d, %0d and %0d, %0d frames of line B delivered nothing",
           cycle, lost[0], lost[1], lost[2], lost_frames);
  check(lost_frames != 0, "line B's buffer lost frames");
  check(lost[SRC_LINE_B] == 32'(lost_frames), $sformatf(
        "line B DROP_BUFFER_FULL reads %0d, expected %0d", lost[SRC_LINE_B], lost_frames));
  check(lost[SRC_LINE_A] == 0, $sformatf("line A DROP_BUFFER_FULL reads %0d", lost[SRC_LINE_A]));
  check(lost[SRC_REPLAY] == 0, $sformatf("replay DROP_BUFFER_FULL reads %0d", lost[SRC_REPLAY]));
endtask

// Line A loses a datagram while the block is live, so its next message is AHEAD and held, and
// line A then sends datagrams back to back until its buffer passes the release level of 768
// beats (and, with messages of one beat, of 768 entries). Line B runs 8,000 cycles behind and
// SKEW_WINDOW and GAP_WAIT are 20,000, so nothing else can release the message first, and line
// B fills the gap later. HEAD stays at or below the top of the held datagram until the release,
// which must come between the start of the message that takes the buffer to 768 beats and 64
// cycles after its last byte. HEAD passes the top only once the rest of the held datagram has
// been classified, so the window also allows a cycle for each of its messages. Line A sends at
// most 850 beats, below the drop level of 896.
task ahead_held_line_buffer(int message_length, int messages_per_datagram, int datagrams);
  localparam int RELEASE_BEATS = 768;
  localparam u64_t RELEASE_SLACK = 64;
  gfh_datagram lost;
  gfh_frame frames_a[$];
  u64_t reads_issued[$], reads_done[$];
  logic [31:0] heads[$];
  u64_t at, held_top, earliest, latest, first_moved = 0, last_still = 0;
  logic [31:0] still_head = 0, moved_head = 0;
  int sent_beats = 0, release_frame = -1, release_message = -1, moved = 0, back = 0;
  int lengths[$];
  start();
  refmodel.strict_source = 1'b1;
  write(REG_SKEW_WINDOW, 20_000);
  write(REG_GAP_WAIT, 20_000);
  line_a.duty_percent = 100;
  go_live();
  wait_lines_idle();
  wait_cycles(300);

  // Lose one datagram on line A and queue the rest on both lines
  repeat (messages_per_datagram) lengths.push_back(message_length);
  model_b.skew = 8_000;
  at = cycle;
  lost = publisher.datagram_of(lengths);
  line_b.schedule(model_b.frame(lost, at));
  for (int i = 0; i < datagrams; i++) begin
    gfh_datagram dgram = publisher.datagram_of(lengths);
    frames_a.push_back(model_a.frame(dgram, at));
    line_a.schedule(frames_a[$]);
    line_b.schedule(model_b.frame(dgram, at));
  end
  held_top = frames_a[0].wire_seq + u64_t'(messages_per_datagram);
  $display("[%0d] line A lost %0d+%0d and holds %0d as AHEAD, %0d datagrams of %0d messages of %0d bytes behind it",
           cycle, lost.seq, messages_per_datagram, frames_a[0].wire_seq, datagrams,
           messages_per_datagram, message_length);

  // Read HEAD while line A sends and for a while after
  while (!line_a.idle() || cycle < frames_a[$].last_cycle + 400) begin
    logic [31:0] head;
    reads_issued.push_back(cycle);
    read(REG_HEAD_LO, head);
    reads_done.push_back(cycle);
    heads.push_back(head);
  end

  // Find the message that takes line A's buffer to the release level
  foreach (frames_a[f])
    foreach (frames_a[f].dgram.messages[m]) begin
      sent_beats += (message_length + 15) / 16;
      if (release_frame < 0 && sent_beats >= RELEASE_BEATS) begin
        release_frame = f;
        release_message = m;
      end
    end
  check(release_frame >= 0 && sent_beats <= 850, $sformatf(
        "line A sends %0d beats from the held message on, %0d to 850", sent_beats, RELEASE_BEATS));
  earliest = release_message == 0 ? frames_a[release_frame].beat_cycles[0] :
      frames_a[release_frame].message_last_cycle(release_message - 1);
  latest = frames_a[release_frame].message_last_cycle(release_message) + RELEASE_SLACK
      + u64_t'(messages_per_datagram);

  // HEAD moves past the held datagram once, inside the window
  foreach (heads[i])
    if (heads[i] > 32'(held_top)) begin
      if (moved == 0) begin
        first_moved = reads_done[i];
        moved_head  = heads[i];
      end
      moved++;
    end else if (moved == 0) begin
      last_still = reads_issued[i];
      still_head = heads[i];
    end else back++;
  $display("[%0d] %0d HEAD reads: %0d in the read issued at %0d, %0d in the next, done at %0d, release window %0d to %0d",
           cycle, heads.size(), still_head, last_still, moved_head, first_moved, earliest, latest);
  check(moved != 0 && first_moved >= earliest, $sformatf(
        "the held message is released no earlier than the message that takes line A's buffer to %0d beats (%0d)",
        RELEASE_BEATS, earliest));
  check(last_still < latest, $sformatf(
        "the held message is released within %0d cycles of that message's last byte, and the rest of its datagram classified (%0d)",
        RELEASE_SLACK, latest));
  check(back == 0, $sformatf("HEAD stays past the held datagram once there (%0d reads not)", back));

  expect_complete(400_000);
  check(refmodel.losses == 0, "no LOSS");
  check(farm.log.size() == 0, "no request: line B filled the gap");
  check_random_counters(new_counter_model().tcp_replay);
endtask

// Messages of 200 bytes, 13 beats each, so that 15 datagrams reach the level
task test_ahead_held_line_buffer();
  ahead_held_line_buffer(200, 4, 16);
endtask

// Messages of 8 bytes, one beat and one entry each
task test_ahead_held_line_buffer_short();
  ahead_held_line_buffer(8, 50, 17);
endtask

// The random test of 200 datagrams with only the faults of the servers' answers and, in build
// T, the pace and stalls of the TCP engine
task test_random_answer_faults();
  reduced_knobs_t knobs = random_knobs();
  int both_lost;
  knobs.datagrams = 200;
  knobs.line_faults = 1'b0;
  knobs.output_stalls = 1'b0;
  knobs.dram_stalls = 1'b0;
  knobs.paths = 1'b0;
  reduced_random(knobs, 1'b0, both_lost);
  expect_complete(1_200_000);
  check_random_counters(new_counter_model().tcp_replay);
endtask

// The random test with every fault, cut to its first 125 datagrams and with the DRAM always
// ready. On seed 41 in build T the connection to server 2 drops inside a Data message.
task test_random_all_short();
  reduced_knobs_t knobs = random_knobs();
  int both_lost;
  knobs.datagrams = 125;
  knobs.dram_stalls = 1'b0;
  reduced_random(knobs, 1'b1, both_lost);
  expect_complete(1_200_000);
  check_random_counters(new_counter_model().tcp_replay);
endtask

// Dispatch of the reduced cases, ahead of the test table of the build
function automatic bit reduced_case(string name);
  return name inside {
    "reduce_search",
    "reduce_search_all",
    "first_copy_slow_dram",
    "first_copy_spill_backpressure",
    "line_buffer_full",
    "ahead_held_line_buffer",
    "ahead_held_line_buffer_short",
    "random_answer_faults",
    "random_all_short"
  };
endfunction

task run_reduced();
  case (test_name)
    "reduce_search": test_reduce_search(1'b0);
    "reduce_search_all": test_reduce_search(1'b1);
    "first_copy_slow_dram": test_first_copy_slow_dram();
    "first_copy_spill_backpressure": test_first_copy_spill_backpressure();
    "line_buffer_full": test_line_buffer_full();
    "ahead_held_line_buffer": test_ahead_held_line_buffer();
    "ahead_held_line_buffer_short": test_ahead_held_line_buffer_short();
    "random_answer_faults": test_random_answer_faults();
    "random_all_short": test_random_all_short();
    default: ;
  endcase
  end_test();
endtask
