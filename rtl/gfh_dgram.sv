// Datagram decoder

module gfh_dgram
  import gfh_pkg::*;
#(
    parameter source_e     SOURCE         = SRC_LINE_A,
    parameter int unsigned WAIT_WIDTH     = 4,
    // Recent line beats and front queue entries held in flops
    parameter int unsigned RECENT_BEATS   = 16,
    parameter int unsigned QUEUE_FRONT    = DGRAM_QUEUE_DEPTH,
    // The receiver counts a frame that ends before its UDP length under DROP_LENGTH
    parameter bit          RX_LENGTH_DROP = 1'b0
) (
    input logic clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Payload beats and frame result from gfh_rx
    input logic     beat_valid_i,
    input rx_beat_t beat_i,
    input logic     done_valid_i,
    input rx_done_t done_i,

    // Message-aligned beats, no ready
    output logic      msg_valid_o,
    output msg_beat_t msg_o,

    // First beat a cycle after the line beat that completed its first 16 bytes, and such a beat
    // leaving in the next cycle
    output logic msg_late_o,
    output logic late_next_o,

    // Cycles a first beat left after the line beat that completed its first 16 bytes, saturating
    output logic [WAIT_WIDTH-1:0] msg_wait_o,

    // Datagram header and result
    output logic          header_valid_o,
    output dgram_header_t header_o,
    output logic          done_valid_o,
    output frame_done_t   done_o,

    // Counter events
    output dgram_count_t events_o
);

  `include "gfh_assert.svh"

  localparam int unsigned Pushes = 4;
  localparam int unsigned QueueBack = 512;
  localparam int unsigned BufferBeats = 512;
  localparam int unsigned Records = 32;
  localparam int unsigned RecordWidth = $clog2(Records);
  localparam int unsigned BeatNumberWidth = DGRAM_ADDR_WIDTH - 3;
  localparam int unsigned SeqLow = SEQ_WIDTH / 2;
  localparam int unsigned SeqHigh = SEQ_WIDTH - SeqLow;
  localparam int unsigned WaitLimit = (1 << WAIT_WIDTH) - 1;
  localparam int unsigned Ages = 1 << WAIT_WIDTH;
  localparam int unsigned AgeIndexWidth = $clog2(Ages);

  typedef logic [BeatNumberWidth-1:0] beat_number_t;
  typedef logic [RecordWidth-1:0] record_t;

  // Queued message, bytes from start up to limit (exclusive)
  typedef struct packed {
    dgram_addr_t start;
    dgram_addr_t limit;
    dgram_addr_t first_limit;
    msg_len_t    len;
    record_t     tag;
    logic        aborted;
  } entry_t;

  // Beat buffer
  beat_number_t                       write_beat_q;
  logic          [               3:0] in_end_lane;
  dgram_addr_t                        avail;
  dgram_addr_t                        avail_q;
  beat_number_t                       fetch              [      3];
  logic          [               2:0] fetch_pick;
  logic          [    LINE_WIDTH-1:0] window_word        [      3];
  logic                               window_ready;
  logic                               buffer_overrun;
  logic                               overrun_q;

  // Parser results
  logic                               open_valid;
  dgram_header_t                      open;
  logic          [               2:0] push_count;
  dgram_addr_t                        push_start         [ Pushes];
  dgram_addr_t                        push_limit         [ Pushes];
  dgram_addr_t                        push_first_limit   [ Pushes];
  msg_len_t                           push_len           [ Pushes];
  logic          [        Pushes-1:0] push_aborted;
  record_t                            push_tag;
  logic                               push_early;
  logic                               close_valid;
  logic                               close_record;
  record_t                            close_slot;
  dgram_addr_t                        close_end;
  logic                               close_framing;
  logic                               close_overflow;

  // Message queue
  logic          [$bits(entry_t)-1:0] push_entry         [ Pushes];
  logic          [               2:0] queue_room;
  logic          [$bits(entry_t)-1:0] head_bits;
  logic          [$bits(entry_t)-1:0] next_bits;
  logic          [$bits(entry_t)-1:0] head_coming_bits;
  logic                               head_valid;
  logic                               next_valid;
  logic                               queue_empty;
  logic                               queue_single;
  entry_t                             head;
  // Only the start of the next message is read, to fetch its beats a cycle ahead, and only the
  // start of the head of the next cycle
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t                             next_entry;
  entry_t                             head_coming;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               head_here;

  // Datagram records, the header of each in RAM
  logic          [       Records-1:0] record_valid_q;
  logic          [       Records-1:0] record_sent_q;
  logic          [       Records-1:0] record_ended_q;
  logic          [       Records-1:0] record_seen_q;
  logic          [       Records-1:0] record_framing_q;
  logic          [       Records-1:0] record_overflow_q;
  logic          [       Records-1:0] record_fcs_q;
  logic          [       Records-1:0] record_checksum_q;
  logic          [       Records-1:0] record_length_q;
  dgram_addr_t                        record_end_q       [Records];
  record_t                            record_write_q;
  record_t                            record_read_q;
  record_t                            next_record;
  frame_id_t                          frame_q;
  logic                               await_q;
  record_t                            await_slot_q;
  logic                               header_fetch;
  logic                               header_bypass;
  logic                               header_forward;
  logic                               header_write_q;
  record_t                            header_address_q;
  dgram_header_t                      header_stage_q;
  logic                               header_load_q;
  dgram_header_t                      header_data;
  dgram_header_t                      current_header_q;
  logic                               swallow_q;
  logic                               swallow_overflow_q;
  logic                               short_pending_q;
  dgram_count_t                       short_events_q;

  // Output stage
  record_t                            current;
  logic                               live;
  logic                               send_header;
  logic                               send_open;
  dgram_header_t                      open_header;
  dgram_header_t                      out_header;
  logic                               open_slot;
  logic                               try_beat;
  logic                               ready_held;
  logic                               emit_held;
  logic                               send_done;
  logic                               first_q;
  dgram_addr_t                        start_q;
  dgram_addr_t                        limit_q;
  dgram_addr_t                        start;
  dgram_addr_t                        limit;
  dgram_addr_t                        end_address;
  dgram_addr_t                        data_end;
  dgram_addr_t                        byte_span;
  dgram_addr_t                        rest;
  logic                               ended;
  logic                               ready;
  logic                               closing;
  logic                               cut;
  logic                               discard;
  logic                               emit_ready;
  logic                               pop_ready;
  logic                               drop_rest_q;
  msg_len_t                           cut_length;
  logic                               beat_last;
  logic                               aborted;
  logic                               emit;
  logic                               pop;
  logic          [               4:0] byte_count;
  logic          [  3*LINE_WIDTH-1:0] window;
  logic          [     MSG_WIDTH-1:0] shifted;
  logic          [     MSG_WIDTH-1:0] masked;
  logic          [        SeqLow-1:0] seq_low_q;
  logic          [       SeqHigh-1:0] seq_high_q;
  logic                               seq_low_full_q;
  logic                               frame_failed;
  logic                               length_dropped;
  logic                               swallow_dropped;
  dgram_header_t                      current_header;
  logic                               late;
  logic                               late_next;

  // Cycles since each recent line beat arrived
  logic          [    WAIT_WIDTH-1:0] age_q              [   Ages];
  beat_number_t                       completed_beat;
  beat_number_t                       completed_distance;
  logic          [    WAIT_WIDTH-1:0] wait_cycles;

  // Step limit against each end of the arriving beat
  dgram_addr_t                        limit_offset;
  logic          [ LINE_KEEP_WIDTH:0] reached;
  logic          [ LINE_KEEP_WIDTH:0] at_end;
  logic                               final_step;

  // Compare buffer addresses that may have wrapped
  function automatic logic later(input dgram_addr_t a, input dgram_addr_t b);
    dgram_addr_t difference;
    difference = a - b;
    return (difference != '0) && !difference[DGRAM_ADDR_WIDTH-1];
  endfunction

  gfh_dgram_parse #(
      .RECORD_WIDTH(RecordWidth)
  ) u_parse (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .beat_valid_i      (beat_valid_i),
      .beat_i            (beat_i),
      .beat_number_i     (write_beat_q),
      .queue_room_i      (overrun_q ? 3'd0 : queue_room),
      .record_free_i     (!record_valid_q[record_write_q]),
      .record_slot_i     (record_write_q),
      .open_valid_o      (open_valid),
      .open_o            (open),
      .push_count_o      (push_count),
      .push_start_o      (push_start),
      .push_limit_o      (push_limit),
      .push_first_limit_o(push_first_limit),
      .push_len_o        (push_len),
      .push_aborted_o    (push_aborted),
      .push_tag_o        (push_tag),
      .push_early_o      (push_early),
      .close_valid_o     (close_valid),
      .close_record_o    (close_record),
      .close_slot_o      (close_slot),
      .close_end_o       (close_end),
      .close_framing_o   (close_framing),
      .close_overflow_o  (close_overflow)
  );

  // Queue the parsed messages
  always_comb begin
    for (int k = 0; k < Pushes; k++) begin
      entry_t entry;
      entry.start       = push_start[k];
      entry.limit       = push_limit[k];
      entry.first_limit = push_first_limit[k];
      entry.len         = push_len[k];
      entry.tag         = push_tag;
      entry.aborted     = push_aborted[k];
      push_entry[k]     = entry;
    end
  end

  gfh_dgram_queue #(
      .WIDTH ($bits(entry_t)),
      .FRONT (QUEUE_FRONT),
      .BACK  (QueueBack),
      .PUSHES(Pushes)
  ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (beat_valid_i),
      .push_count_i (push_count),
      .push_i       (push_entry),
      .room_o       (queue_room),
      .pop_i        (pop),
      .head_valid_o (head_valid),
      .head_o       (head_bits),
      .next_valid_o (next_valid),
      .next_o       (next_bits),
      .head_coming_o(head_coming_bits),
      .empty_o      (queue_empty),
      .single_o     (queue_single)
  );

  assign head        = entry_t'(head_bits);
  assign head_coming = entry_t'(head_coming_bits);
  assign next_entry  = entry_t'(next_bits);

  // Find the end of the arriving beat
  always_comb begin
    in_end_lane = '0;
    for (int lane = 0; lane < LINE_KEEP_WIDTH; lane++) begin
      if (beat_i.keep[lane]) begin
        in_end_lane = 4'(lane + 1);
      end
    end
  end

  assign avail = !beat_valid_i ? avail_q :
      (beat_i.last ? {write_beat_q, 3'b000} + DGRAM_ADDR_WIDTH'(in_end_lane) :
                     {write_beat_q + 1'b1, 3'b000});

  // Number the beats as they are stored
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_beat_q <= '0;
      avail_q      <= '0;
    end else if (beat_valid_i) begin
      write_beat_q <= write_beat_q + 1'b1;
      avail_q      <= avail;
    end
  end

  gfh_dgram_buffer #(
      .BEATS (BufferBeats),
      .RECENT(RECENT_BEATS)
  ) u_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_valid_i(beat_valid_i),
      .beat_data_i (beat_i.data),
      .write_beat_i(write_beat_q),
      .fetch_beat_i(fetch),
      .fetch_pick_i(fetch_pick),
      .read_beat_i (start[DGRAM_ADDR_WIDTH-1:3]),
      .window_o    (window_word),
      .ready_o     (window_ready),
      .overrun_o   (buffer_overrun)
  );

  // Choose the next output step for the datagram being sent
  assign current = record_read_q;
  assign live = record_valid_q[current];
  assign head_here = head_valid && (head.tag == current);
  assign send_header = live && !record_sent_q[current];
  assign try_beat = live && record_sent_q[current] && head_here;
  assign send_done = live && record_sent_q[current] && !head_here && record_ended_q[current] &&
      record_seen_q[current];

  // Send a header straight from the parser when no earlier datagram is still being sent
  // Sent from its record a cycle later, the header would take the first message's output slot
  // when the line beats arrive back to back but not when they have gaps, so equal arrival stamps
  // on the two lines would come out unequal.
  assign send_open = open_valid && (record_write_q == record_read_q);

  always_comb begin
    open_header = open;
    open_header.frame = frame_q;
  end

  // Pick the header to send from registers only, since the open from the parser comes late
  // A header opened while nothing is live is sent at once, and one sent from its record always
  // belongs to the live datagram.
  assign open_slot = (record_write_q == record_read_q) && !live;
  assign out_header = open_slot ? open_header : current_header;

  // Decide whether the next beat of the head message can go
  assign start = start_q;
  assign limit = first_q ? head.first_limit : limit_q;
  assign ended = record_ended_q[current];
  assign end_address = record_end_q[current];

  // Compare the limit with every lane the arriving beat can end in
  // The compares take registers only and tkeep selects one, which keeps the address add and
  // compare off the paths from the beat to pop, the queue count and the late warning.
  assign limit_offset = limit - {write_beat_q, 3'b000};

  // A step that is not the message's last and ends exactly where the frame ends waits a cycle,
  // so that it leaves as the closing beat of the cut record rather than before an empty one
  assign final_step = limit == head.limit;

  always_comb begin
    for (int lane = 0; lane <= LINE_KEEP_WIDTH; lane++) begin
      reached[lane] = !later(limit_offset, DGRAM_ADDR_WIDTH'(lane));
      at_end[lane]  = final_step ? reached[lane] : later(DGRAM_ADDR_WIDTH'(lane), limit_offset);
    end
  end

  always_comb begin
    if (ended) begin
      ready = 1'b1;
    end else if (!beat_valid_i) begin
      ready = !later(limit, avail_q);
    end else if (beat_i.last) begin
      ready = at_end[in_end_lane];
    end else begin
      ready = reached[LINE_KEEP_WIDTH];
    end
  end

  assign closing = ended && !later(end_address, limit);
  assign beat_last = closing || final_step;
  assign cut = ended && later(head.limit, end_address);
  assign aborted = head.aborted || cut || overrun_q;

  // Drop a message none of which has left once its frame has ended before it, and one of no
  // bytes, since a record holds at least one byte. A message of no bytes fails its datagram, and
  // the messages after it are dropped as well.
  assign discard = try_beat && first_q && (cut || (head.len == '0) || drop_rest_q);

  // Let ready, which the arriving beat decides, enter last
  assign emit_ready = try_beat && window_ready && !discard;
  assign pop_ready = emit_ready && beat_last;
  assign emit = ready && emit_ready;
  assign pop = (ready && pop_ready) || discard;

  // Drop the rest of a datagram after a message of no bytes, and fail the datagram
  // The flag is set before the datagram's result is sent, since the result waits for every
  // message of the datagram to leave the queue.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_rest_q <= 1'b0;
    end else if (send_done) begin
      drop_rest_q <= 1'b0;
    end else if (discard && (head.len == '0)) begin
      drop_rest_q <= 1'b1;
    end
  end

  // Fetch the beats of the step that follows, judged without the arriving beat
  // A step that the arriving beat makes ready reads recent beats, which the banks never serve.
  assign ready_held = ended || !later(limit, avail_q);
  assign emit_held = try_beat && ready_held && window_ready;

  assign fetch[0] = start[DGRAM_ADDR_WIDTH-1:3];
  assign fetch[1] = start[DGRAM_ADDR_WIDTH-1:3] + beat_number_t'(MSG_KEEP_WIDTH / 8);
  assign fetch[2] = next_valid ? next_entry.start[DGRAM_ADDR_WIDTH-1:3] :
      start[DGRAM_ADDR_WIDTH-1:3];
  assign fetch_pick = {
    (emit_held && beat_last) || discard, emit_held && !beat_last && !discard, !emit_held && !discard
  };

  // Fail everything queued once the line is about to write over a waiting beat
  // The flag holds until the queue is empty, and no message is queued meanwhile.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overrun_q <= 1'b0;
    end else if (head_valid && buffer_overrun) begin
      overrun_q <= 1'b1;
    end else if (queue_empty) begin
      overrun_q <= 1'b0;
    end
  end

  // A message found in the beat that completes its first 16 bytes enters the queue a cycle too
  // late to leave with that beat. Mark its first beat so the arbiter stamps it with the line beat.
  assign late = first_q && !later(head.first_limit, avail_q);
  assign late_next = push_early && (queue_empty || (queue_single && pop));

  // Age the recent line beats, each starting at one in the cycle after it arrives
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Ages; i++) begin
        age_q[i] <= WAIT_WIDTH'(WaitLimit);
      end
    end else begin
      for (int i = 0; i < Ages; i++) begin
        if (beat_valid_i && (write_beat_q[AgeIndexWidth-1:0] == AgeIndexWidth'(i))) begin
          age_q[i] <= WAIT_WIDTH'(1);
        end else if (age_q[i] != WAIT_WIDTH'(WaitLimit)) begin
          age_q[i] <= age_q[i] + 1'b1;
        end
      end
    end
  end

  // Count the wait of a late first beat from the line beat that holds its last first byte
  // A beat whose age a later beat has taken arrived more cycles ago than the limit, so the wait
  // saturates.
  assign completed_beat = beat_number_t'((limit - 1'b1) >> 3);
  assign completed_distance = write_beat_q - completed_beat;

  always_comb begin
    if (!late) begin
      wait_cycles = '0;
    end else if (completed_distance > beat_number_t'(Ages)) begin
      wait_cycles = WAIT_WIDTH'(WaitLimit);
    end else begin
      wait_cycles = age_q[completed_beat[AgeIndexWidth-1:0]];
    end
  end

  assign data_end = closing ? end_address : limit;
  assign byte_span = data_end - start;
  assign byte_count = byte_span[DGRAM_ADDR_WIDTH-1] ? '0 :
      ((byte_span > DGRAM_ADDR_WIDTH'(MSG_KEEP_WIDTH)) ? 5'(MSG_KEEP_WIDTH) : 5'(byte_span));
  assign rest = head.limit - start;
  assign cut_length = msg_len_t'(end_address - head.start);

  // Shift the bytes of the three beats under the message to lane 0
  assign window = {window_word[2], window_word[1], window_word[0]};
  assign shifted = MSG_WIDTH'(window >> {start[2:0], 3'b000});

  always_comb begin
    for (int lane = 0; lane < MSG_KEEP_WIDTH; lane++) begin
      masked[8*lane+:8] = (5'(lane) < byte_count) ? shifted[8*lane+:8] : 8'h00;
    end
  end

  // Step through the head message
  // The start of a first step is loaded from the head of the next cycle, so the start comes
  // straight from flops and the late emit only selects what it loads. The limit of a first step
  // is taken from the head, which keeps the late message entries of the parser off its flops.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
      start_q <= '0;
      limit_q <= '0;
    end else if (emit && !beat_last) begin
      first_q <= 1'b0;
      start_q <= start + DGRAM_ADDR_WIDTH'(MSG_KEEP_WIDTH);
      limit_q <= (rest >= DGRAM_ADDR_WIDTH'(2 * MSG_KEEP_WIDTH)) ?
          start + DGRAM_ADDR_WIDTH'(2 * MSG_KEEP_WIDTH) : head.limit;
    end else if (emit || first_q) begin
      first_q <= 1'b1;
      start_q <= head_coming.start;
    end
  end

  // Count message sequences with the carry into the high half registered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_low_q      <= '0;
      seq_high_q     <= '0;
      seq_low_full_q <= 1'b0;
    end else if (send_header || send_open) begin
      seq_low_q      <= out_header.seq[SeqLow-1:0];
      seq_high_q     <= out_header.seq[SEQ_WIDTH-1:SeqLow];
      seq_low_full_q <= out_header.seq[SeqLow-1:0] == '1;
    end else if (pop) begin
      seq_low_q      <= seq_low_q + 1'b1;
      seq_high_q     <= seq_high_q + SeqHigh'(seq_low_full_q);
      seq_low_full_q <= seq_low_q == {{(SeqLow - 1) {1'b1}}, 1'b0};
    end
  end

  // Open, close and resolve datagram records
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q     <= '0;
      record_sent_q      <= '0;
      record_ended_q     <= '0;
      record_seen_q      <= '0;
      record_framing_q   <= '0;
      record_overflow_q  <= '0;
      record_fcs_q       <= '0;
      record_checksum_q  <= '0;
      record_length_q    <= '0;
      record_write_q     <= '0;
      record_read_q      <= '0;
      frame_q            <= '0;
      await_q            <= 1'b0;
      await_slot_q       <= '0;
      swallow_q          <= 1'b0;
      swallow_overflow_q <= 1'b0;
    end else begin
      if (open_valid) begin
        record_valid_q[record_write_q]    <= 1'b1;
        record_sent_q[record_write_q]     <= send_open;
        record_ended_q[record_write_q]    <= 1'b0;
        record_seen_q[record_write_q]     <= 1'b0;
        record_overflow_q[record_write_q] <= 1'b0;
        record_write_q                    <= record_write_q + 1'b1;
        frame_q                           <= frame_q + 1'b1;
      end

      if (close_valid && close_record) begin
        record_ended_q[close_slot]   <= 1'b1;
        record_framing_q[close_slot] <= close_framing;
        if (close_overflow) begin
          record_overflow_q[close_slot] <= 1'b1;
        end
        await_q      <= 1'b1;
        await_slot_q <= close_slot;
      end else if (close_valid) begin
        swallow_q          <= 1'b1;
        swallow_overflow_q <= close_overflow;
      end

      if (done_valid_i && swallow_q) begin
        swallow_q <= 1'b0;
      end else if (done_valid_i && await_q) begin
        record_seen_q[await_slot_q]     <= 1'b1;
        record_fcs_q[await_slot_q]      <= done_i.fcs_error;
        record_checksum_q[await_slot_q] <= done_i.checksum_error;
        record_length_q[await_slot_q]   <= done_i.length_error;
        await_q                         <= 1'b0;
      end

      if (emit && overrun_q) begin
        record_overflow_q[current] <= 1'b1;
      end
      if (send_header) begin
        record_sent_q[current] <= 1'b1;
      end
      if (send_done) begin
        record_valid_q[current] <= 1'b0;
        record_read_q           <= next_record;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (close_valid && close_record) begin
      record_end_q[close_slot] <= close_end;
    end
  end

  // Keep the headers in RAM and the header being sent in flops
  // The next header is read as the current datagram ends. One opened in that same cycle is
  // taken from the parser, since the RAM would return it only a cycle later.
  assign next_record = record_read_q + 1'b1;
  assign header_fetch = send_done && record_valid_q[next_record] && !header_forward;
  assign header_bypass = send_done && !record_valid_q[next_record] && open_valid &&
      (record_write_q == next_record);

  // Stage the header writes
  // The macros take their write data from registers, because the header is parsed from the
  // arriving beat and the macro clock arrives after the flop clock while the macro adds its own
  // setup time. A header still in the stage when its datagram comes next is taken from the stage.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_write_q <= 1'b0;
    end else begin
      header_write_q <= open_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    header_address_q <= record_write_q;
    header_stage_q   <= open_header;
  end

  assign header_forward = send_done && record_valid_q[next_record] && header_write_q &&
      (header_address_q == next_record);

  gfh_ram_1r1w #(
      .WIDTH($bits(dgram_header_t)),
      .DEPTH(Records)
  ) u_headers (
      .clk_i  (clk_i),
      .we_i   (header_write_q),
      .waddr_i(header_address_q),
      .wdata_i(header_stage_q),
      .re_i   (header_fetch),
      .raddr_i(next_record),
      .rdata_o(header_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_load_q <= 1'b0;
    end else begin
      header_load_q <= header_fetch;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send_open || header_bypass) begin
      current_header_q <= open_header;
    end else if (header_forward) begin
      current_header_q <= header_stage_q;
    end else if (header_load_q) begin
      current_header_q <= header_data;
    end
  end

  assign current_header = header_load_q ? header_data : current_header_q;

  // Register the outputs
  assign frame_failed = record_framing_q[current] || record_overflow_q[current] ||
      record_length_q[current] || drop_rest_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_valid_o    <= 1'b0;
      msg_o          <= '0;
      msg_late_o     <= 1'b0;
      msg_wait_o     <= '0;
      late_next_o    <= 1'b0;
      header_valid_o <= 1'b0;
      header_o       <= '0;
      done_valid_o   <= 1'b0;
      done_o         <= '0;
    end else begin
      msg_valid_o    <= emit;
      late_next_o    <= late_next;
      header_valid_o <= send_header || send_open;
      done_valid_o   <= send_done;
      if (emit) begin
        msg_late_o <= late;
        msg_wait_o <= wait_cycles;
        msg_o.first <= first_q;
        msg_o.last <= beat_last;
        msg_o.data <= masked;
        msg_o.desc.seq <= {seq_high_q, seq_low_q};
        msg_o.desc.ingress_time <= current_header.ingress_time;
        msg_o.desc.source <= SOURCE;
        msg_o.desc.len <= closing ? cut_length : head.len;
        msg_o.desc.frame <= current_header.frame;
        msg_o.desc.epoch <= '0;
        msg_o.desc.cls <= CLS_NONE;
        msg_o.desc.flags <= '{
            speculative: 1'b0,
            aborted: aborted,
            replayed: 1'b0,
            stored: 1'b0
        };
      end
      header_o <= out_header;
      if (send_done) begin
        done_o.frame <= current_header.frame;
        done_o.fcs_error <= record_fcs_q[current];
        done_o.checksum_error <= record_checksum_q[current];
        done_o.framing_error <= frame_failed;
        done_o.ok <= !record_fcs_q[current] && !record_checksum_q[current] && !frame_failed;
      end
    end
  end

  // Count each frame once, under its first failure
  // A frame that its receiver counts under DROP_LENGTH counts no failure and no datagram here
  assign length_dropped = RX_LENGTH_DROP && record_length_q[current];
  assign swallow_dropped = RX_LENGTH_DROP && done_i.length_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_o        <= '0;
      short_pending_q <= 1'b0;
      short_events_q  <= '0;
    end else begin
      events_o <= '0;
      if (send_done) begin
        events_o.fail_fcs <= !length_dropped && record_fcs_q[current];
        events_o.fail_checksum <= !length_dropped && !record_fcs_q[current] &&
            record_checksum_q[current];
        events_o.fail_framing <= !length_dropped && !record_fcs_q[current] &&
            !record_checksum_q[current] && frame_failed;
        events_o.datagram <= !record_fcs_q[current] && !record_checksum_q[current] && !frame_failed;
        events_o.heartbeat <= !record_fcs_q[current] && !record_checksum_q[current] &&
            !frame_failed && (current_header.kind == DG_HEARTBEAT);
        events_o.overflow <= record_overflow_q[current];
      end else if (short_pending_q) begin
        events_o <= short_events_q;
      end
      if (done_valid_i && swallow_q) begin
        short_pending_q              <= 1'b1;
        short_events_q               <= '0;
        short_events_q.fail_fcs      <= !swallow_dropped && done_i.fcs_error;
        short_events_q.fail_checksum <= !swallow_dropped && !done_i.fcs_error &&
            done_i.checksum_error;
        short_events_q.fail_framing  <= !swallow_dropped && !done_i.fcs_error &&
            !done_i.checksum_error;
        short_events_q.overflow      <= swallow_overflow_q;
      end else if (!send_done) begin
        short_pending_q <= 1'b0;
      end
    end
  end

  // Checks
`ifndef SYNTHESIS
  logic      in_message_q;
  logic      frame_open_q;
  frame_id_t frame_open_id_q;
  logic      record_open;
  logic      ready_direct;
  logic      late_next_direct;

  assign record_open = record_valid_q[close_slot] || (open_valid && (record_write_q == close_slot));

  // Form ready and the late warning from the beat end address
  assign ready_direct = ended || ((beat_valid_i && beat_i.last && !final_step) ?
      later(avail, limit) : !later(limit, avail));
  assign late_next_direct = beat_valid_i && (push_count != '0) && !later(
      push_first_limit[0], avail
  ) && (queue_empty || (queue_single && pop));

  // Follow the output stream
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_message_q    <= 1'b0;
      frame_open_q    <= 1'b0;
      frame_open_id_q <= '0;
    end else begin
      if (msg_valid_o) begin
        in_message_q <= !msg_o.last;
      end
      if (header_valid_o) begin
        frame_open_q    <= 1'b1;
        frame_open_id_q <= header_o.frame;
      end else if (done_valid_o) begin
        frame_open_q <= 1'b0;
      end
    end
  end
`endif

  `GFH_ASSERT(one_output_per_cycle, $onehot0({header_valid_o, msg_valid_o, done_valid_o}))
  `GFH_ASSERT(message_has_bytes, emit && first_q |-> head.len != '0)
  `GFH_ASSERT(fetch_one_pick, $onehot(fetch_pick))
  `GFH_ASSERT(message_starts_with_first, msg_valid_o |-> (msg_o.first == !in_message_q))
  `GFH_ASSERT(header_between_messages, header_valid_o |-> !in_message_q && !frame_open_q)
  `GFH_ASSERT(done_after_last_beat, done_valid_o |-> !in_message_q && frame_open_q)
  `GFH_ASSERT(message_inside_frame,
              msg_valid_o |-> frame_open_q && (msg_o.desc.frame == frame_open_id_q))
  `GFH_ASSERT(done_matches_frame, done_valid_o |-> done_o.frame == frame_open_id_q)
  `GFH_ASSERT(ready_by_lane, ready == ready_direct)
  `GFH_ASSERT(first_step_from_head,
              head_valid && first_q |-> start == head.start && limit == head.first_limit)
  `GFH_ASSERT(late_next_by_lane, late_next == late_next_direct)
  `GFH_ASSERT(wait_when_late, msg_valid_o |-> (msg_wait_o != '0) == msg_late_o)
  `GFH_ASSERT(open_header_alone, send_open |-> !live && !record_valid_q[record_write_q])
  `GFH_ASSERT(header_from_slot, (send_header || send_open) |-> (open_slot == send_open))
  `GFH_ASSERT(header_one_source, !(header_load_q && (send_open || header_bypass)))
  `GFH_ASSERT(header_forward_alone, header_forward |-> !header_load_q && !send_open)
  `GFH_ASSERT(header_fetch_staged,
              header_fetch |-> !(header_write_q && header_address_q == next_record))
  `GFH_ASSERT(header_fetch_written, header_fetch |-> !(open_valid && record_write_q == next_record))
  `GFH_ASSERT(result_expected, done_valid_i |-> swallow_q || await_q)
  `GFH_ASSERT(result_after_close, done_valid_i |-> !close_valid)
  `GFH_ASSERT(close_has_record, close_valid && close_record |-> record_open)
  `GFH_ASSERT(one_short_event, short_pending_q |-> !(done_valid_i && swallow_q))
  `GFH_ASSERT(events_one_cause, $onehot0({events_o.fail_fcs, events_o.fail_checksum,
                                          events_o.fail_framing, events_o.datagram}))
  `GFH_ASSERT_KNOWN(outputs_known, {msg_valid_o, header_valid_o, done_valid_o, events_o})

endmodule
