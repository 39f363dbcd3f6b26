// Datagram header and length-prefix parser

module gfh_dgram_parse
  import gfh_pkg::*;
#(
    parameter int unsigned RECORD_WIDTH = 5
) (
    input logic clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Payload beats and the buffer beat they are written to
    input logic                            beat_valid_i,
    input rx_beat_t                        beat_i,
    input logic     [DGRAM_ADDR_WIDTH-4:0] beat_number_i,
    input logic     [                 2:0] queue_room_i,

    // Datagram record allocation
    input  logic                             record_free_i,
    input  logic          [RECORD_WIDTH-1:0] record_slot_i,
    output logic                             open_valid_o,
    output dgram_header_t                    open_o,

    // Messages found in this beat, in order, and the record they belong to
    output logic        [             2:0] push_count_o,
    output dgram_addr_t                    push_start_o      [4],
    output dgram_addr_t                    push_limit_o      [4],
    output dgram_addr_t                    push_first_limit_o[4],
    output msg_len_t                       push_len_o        [4],
    output logic        [             3:0] push_aborted_o,
    output logic        [RECORD_WIDTH-1:0] push_tag_o,

    // First message pushed, with its first 16 bytes inside this beat
    output logic push_early_o,

    // Datagram end
    output logic                           close_valid_o,
    output logic                           close_record_o,
    output logic        [RECORD_WIDTH-1:0] close_slot_o,
    output dgram_addr_t                    close_end_o,
    output logic                           close_framing_o,
    output logic                           close_overflow_o
);

  `include "gfh_assert.svh"

  localparam int unsigned Lanes = LINE_KEEP_WIDTH;
  localparam int unsigned Chain = 4;
  localparam int unsigned SkipWidth = 12;
  localparam logic [15:0] MaxLength = 16'((1 << MSG_LEN_WIDTH) - 1);

  typedef logic [SkipWidth-1:0] skip_t;
  typedef logic [Lanes:0] positions_t;
  typedef logic [Lanes-1:0] lanes_t;
  typedef logic [Chain-1:0] links_t;

  // Datagram state
  logic                           open_q;
  logic        [             2:0] first_lane_q;
  logic        [             1:0] header_beat_q;
  logic        [             7:0] header_q             [DGRAM_HEADER_BYTES];
  logic                           header_done_q;
  logic                           record_q;
  logic                           discard_q;
  logic        [RECORD_WIDTH-1:0] tag_q;
  skip_t                          skip_q;
  logic                           pending_q;
  logic        [             7:0] pending_byte_q;
  count_t                         remaining_q;
  logic                           overflow_q;
  dgram_addr_t                    end_q;

  // Beat view
  logic        [             7:0] lane_byte            [             Lanes];
  logic        [             2:0] low_lane;
  logic        [             3:0] end_lane;
  logic        [             2:0] first_lane;
  logic        [             1:0] header_beat;
  dgram_addr_t                    beat_base;
  dgram_addr_t                    payload_end;

  // Header
  logic        [             7:0] header_now           [DGRAM_HEADER_BYTES];
  logic        [             4:0] header_last_position;
  logic                           header_complete;
  logic                           create;
  logic                           record_now;
  count_t                         count_now;
  count_t                         expected;
  count_t                         remaining_now;

  // Prefix ending in lane q, begun in lane q-1 or in the held byte
  logic        [            15:0] length_at            [             Lanes];
  lanes_t                         long_at;
  msg_len_t                       clamped_at           [             Lanes];
  lanes_t                         near;
  positions_t                     step_at              [             Lanes];
  positions_t                     jump_at              [             Lanes];
  skip_t                          skip_at              [             Lanes];
  dgram_addr_t                    start_at             [             Lanes];
  dgram_addr_t                    limit_at             [             Lanes];
  dgram_addr_t                    first_limit_at       [             Lanes];
  logic        [             4:0] first_span_at        [             Lanes];
  dgram_addr_t                    room_at              [             Lanes];
  lanes_t                         over_at;
  msg_len_t                       cut_at               [             Lanes];
  lanes_t                         early_at;

  // Chain through the beat
  logic                           chain_start;
  positions_t                     below_end;
  positions_t                     walk                 [           Chain+1];
  positions_t                     visit                [           Chain+1];
  links_t                         taken;
  positions_t                     found_set;
  positions_t                     stop_set;
  lanes_t                         far_set;
  logic        [             2:0] found;
  logic                           exit_far;
  skip_t                          exit_skip;
  logic                           count_reached;
  logic                           at_end;
  logic                           overflow_now;
  logic        [             2:0] allowed;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    assign lane_byte[lane] = beat_i.data[8*lane+:8];
  end

  // Mark the positions below the last kept lane straight from tkeep, which is shorter than
  // comparing with end_lane
  always_comb begin
    below_end = '0;
    for (int p = Lanes - 1; p >= 0; p--) begin
      below_end[p] = below_end[p+1] || beat_i.keep[p];
    end
  end

  // Locate the kept lanes
  always_comb begin
    low_lane = '0;
    end_lane = '0;
    for (int lane = Lanes - 1; lane >= 0; lane--) begin
      if (beat_i.keep[lane]) begin
        low_lane = 3'(lane);
      end
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      if (beat_i.keep[lane]) begin
        end_lane = 4'(lane + 1);
      end
    end
  end

  assign first_lane  = beat_i.first ? low_lane : first_lane_q;
  assign header_beat = beat_i.first ? 2'd0 : header_beat_q;
  assign beat_base   = {beat_number_i, 3'b000};

  // Capture header bytes as they pass
  always_comb begin
    for (int h = 0; h < DGRAM_HEADER_BYTES; h++) begin
      logic [4:0] position;
      position = 5'(first_lane) + 5'(h);
      header_now[h] = (header_beat == position[4:3]) ? lane_byte[position[2:0]] : header_q[h];
    end
  end

  assign header_last_position = 5'(first_lane) + 5'(DGRAM_HEADER_BYTES - 1);
  assign header_complete = beat_valid_i && (beat_i.first || !header_done_q) &&
      (header_beat == header_last_position[4:3]) && below_end[{1'b0, header_last_position[2:0]}];
  assign create = header_complete && record_free_i;
  assign record_now = create || (record_q && !beat_i.first);

  assign count_now = {header_now[DGRAM_HEADER_BYTES-2], header_now[DGRAM_HEADER_BYTES-1]};
  assign expected = (count_now == COUNT_END_OF_SESSION) ? '0 : count_now;
  assign remaining_now = create ? expected : remaining_q;

  // Decode the header for the record
  always_comb begin
    logic [63:0] sequence_bytes;
    open_o = '0;
    for (int h = 0; h < 10; h++) begin
      open_o.session[SESSION_WIDTH-1-8*h-:8] = header_now[h];
    end
    for (int h = 0; h < 8; h++) begin
      sequence_bytes[63-8*h-:8] = header_now[10+h];
    end
    open_o.seq   = seq_t'(sequence_bytes);
    open_o.count = count_now;
    if (count_now == COUNT_HEARTBEAT) begin
      open_o.kind = DG_HEARTBEAT;
    end else if (count_now == COUNT_END_OF_SESSION) begin
      open_o.kind = DG_END;
    end else begin
      open_o.kind = DG_DATA;
    end
    open_o.ingress_time = beat_i.ingress_time;
  end

  assign open_valid_o = create;

  // Evaluate a prefix at every position of the beat
  for (genvar q = 0; q < Lanes; q++) begin : g_position
    logic [7:0] high_byte;
    if (q == 0) begin : g_pending
      assign high_byte = pending_byte_q;
    end else begin : g_lane
      assign high_byte = lane_byte[q-1];
    end
    assign length_at[q]  = {high_byte, lane_byte[q]};
    assign long_at[q]    = length_at[q][15:MSG_LEN_WIDTH] != '0;
    assign clamped_at[q] = long_at[q] ? '1 : msg_len_t'(length_at[q]);
    for (genvar r = 0; r <= Lanes; r++) begin : g_step
      if (r >= q + 2) begin : g_reach
        assign step_at[q][r] = length_at[q] == 16'(r - q - 2);
      end else begin : g_behind
        assign step_at[q][r] = 1'b0;
      end
    end
    assign near[q] = |step_at[q];
    assign skip_at[q] = SkipWidth'(q) + SkipWidth'(clamped_at[q]) - SkipWidth'(7);
    assign start_at[q] = beat_base + DGRAM_ADDR_WIDTH'(q + 1);

    // Cut a message that runs past the UDP length to the bytes the datagram holds
    // The room to the datagram end depends only on registers, so the compare runs beside the
    // length-byte compares of the prefix walk rather than after them.
    // The clamp of a long prefix only selects between results formed from the low length bits
    // and from the largest length, which keeps the test of the high byte off the compare and add.
    assign room_at[q] = end_q - start_at[q];
    assign over_at[q] = long_at[q] ? DGRAM_ADDR_WIDTH'(MaxLength) > room_at[q] :
        DGRAM_ADDR_WIDTH'(length_at[q][MSG_LEN_WIDTH-1:0]) > room_at[q];
    assign cut_at[q] = over_at[q] ? msg_len_t'(room_at[q]) : clamped_at[q];
    assign limit_at[q] = over_at[q] ? end_q : long_at[q] ?
        start_at[q] + DGRAM_ADDR_WIDTH'(MaxLength) :
        start_at[q] + DGRAM_ADDR_WIDTH'(length_at[q][MSG_LEN_WIDTH-1:0]);

    // Form the first limit from the shortest of the length, the room and 16 bytes
    // The room compare with 16 uses registers only, and below 16 bytes only the low four bits of
    // the length and room are compared, which keeps the full-width length compares off the path.
    always_comb begin
      logic length_short;
      logic room_short;
      length_short = length_at[q] < 16'(16);
      room_short   = room_at[q] < DGRAM_ADDR_WIDTH'(16);
      if (room_short && (!length_short || (room_at[q][3:0] < length_at[q][3:0]))) begin
        first_span_at[q] = {1'b0, room_at[q][3:0]};
      end else if (length_short) begin
        first_span_at[q] = {1'b0, length_at[q][3:0]};
      end else begin
        first_span_at[q] = 5'd16;
      end
    end
    assign first_limit_at[q] = start_at[q] + DGRAM_ADDR_WIDTH'(first_span_at[q]);

    // Check that the first 16 bytes end inside the beat
    // The message is cut to the shorter of its length and the room, and it ends in lane q plus
    // that many bytes. Testing the lane against tkeep avoids the address adds and compares on the
    // path from the length bytes.
    always_comb begin
      early_at[q] = 1'b0;
      for (int p = q; p < Lanes; p++) begin
        if (((length_at[q] == 16'(p - q)) || (room_at[q] == DGRAM_ADDR_WIDTH'(p - q))) &&
            (!beat_i.last || below_end[p])) begin
          early_at[q] = 1'b1;
        end
      end
    end
  end

  // Follow the prefixes through the beat, at most four
  assign chain_start = beat_valid_i && record_now && !beat_i.first &&
      (pending_q || (skip_q < SkipWidth'(Lanes)));

  // Pair the single steps
  always_comb begin
    for (int q = 0; q < Lanes; q++) begin
      jump_at[q] = '0;
      for (int m = 0; m < Lanes; m++) begin
        if (step_at[q][m]) begin
          jump_at[q] = jump_at[q] | step_at[m];
        end
      end
    end
  end

  // Walk the prefix positions from the cursor
  // Positions are one-hot sets, and position Lanes is the first lane of the next beat. Walking
  // the paired steps keeps the fourth prefix two lookups deep rather than four, which is what
  // lets the parse and the queue write fit one cycle.
  always_comb begin
    walk[0] = pending_q ? positions_t'(1) : positions_t'(2) << skip_q[2:0];
    for (int k = 1; k <= Chain; k++) begin
      walk[k] = '0;
      for (int q = 0; q < Lanes; q++) begin
        if (k == 1) begin
          if (walk[0][q]) walk[k] = walk[k] | step_at[q];
        end else begin
          if (walk[k-2][q]) walk[k] = walk[k] | jump_at[q];
        end
      end
    end
  end

  // Visit the walked positions once the chain has started
  always_comb begin
    for (int k = 0; k <= Chain; k++) begin
      visit[k] = chain_start ? walk[k] : '0;
    end
  end

  // Take the prefixes inside the beat and the datagram count
  always_comb begin
    for (int k = 0; k < Chain; k++) begin
      taken[k] = |(visit[k] & below_end) && (remaining_now > count_t'(k));
    end
  end

  always_comb begin
    found = '0;
    found_set = '0;
    stop_set = visit[0];
    for (int k = 0; k < Chain; k++) begin
      if (taken[k]) begin
        found = 3'(k + 1);
        found_set = found_set | visit[k];
        stop_set = visit[k+1];
      end
    end
  end

  // Leave the beat through the one prefix whose message runs past it
  // The walk stops at the first prefix that is not near, so at most one visited position is far.
  // Its skip is picked without waiting for the count and tkeep checks, which only decide whether
  // the exit is taken.
  always_comb begin
    far_set = '0;
    for (int k = 0; k < Chain; k++) begin
      far_set = far_set | (visit[k][Lanes-1:0] & ~near);
    end
  end

  assign exit_far = |(found_set[Lanes-1:0] & ~near);

  always_comb begin
    exit_skip = '0;
    for (int q = 0; q < Lanes; q++) begin
      if (far_set[q]) exit_skip = exit_skip | skip_at[q];
    end
  end

  // Check the message count and that the cursor lands on the datagram end, which also catches
  // bytes after the last counted message
  assign count_reached = remaining_now == count_t'(found);
  always_comb begin
    if (!chain_start) begin
      at_end = beat_i.first ? 1'b0 : (skip_q == SkipWidth'(end_lane));
    end else if (exit_far) begin
      at_end = (exit_skip == '0) && (end_lane == 4'(Lanes));
    end else begin
      at_end = 1'b0;
      for (int p = 1; p <= Lanes; p++) begin
        if (stop_set[p] && (4'(p) == end_lane + 4'd1)) at_end = 1'b1;
      end
    end
  end

  // Push only what the queue can take. A datagram that overflows pushes nothing more.
  assign allowed = (found > queue_room_i) ? queue_room_i : found;
  assign overflow_now = (overflow_q && !beat_i.first) || (allowed != found);
  assign push_count_o = (overflow_q && !beat_i.first) ? '0 : allowed;

  // Flag a first message that can leave with this beat
  // A push of at least one message needs only the first prefix and a free queue slot, so this
  // skips the walk and the push count.
  assign push_early_o = taken[0] && !(overflow_q && !beat_i.first) && (queue_room_i != '0) &&
      |(visit[0][Lanes-1:0] & early_at);

  // Pick the pushed fields from the walk alone
  // The chain start waits for tkeep through the header check, so it is left to the push count,
  // and the fields of a slot past the count are written but never taken.
  always_comb begin
    for (int k = 0; k < Chain; k++) begin
      push_start_o[k] = '0;
      push_limit_o[k] = '0;
      push_first_limit_o[k] = '0;
      push_len_o[k] = '0;
      push_aborted_o[k] = 1'b0;
      for (int q = 0; q < Lanes; q++) begin
        if (walk[k][q]) begin
          push_start_o[k]       = push_start_o[k] | start_at[q];
          push_limit_o[k]       = push_limit_o[k] | limit_at[q];
          push_first_limit_o[k] = push_first_limit_o[k] | first_limit_at[q];
          push_len_o[k]         = push_len_o[k] | cut_at[q];
          push_aborted_o[k]     = push_aborted_o[k] | over_at[q];
        end
      end
    end
  end

  assign push_tag_o = create ? record_slot_i : tag_q;

  // Report the datagram end
  assign close_valid_o = beat_valid_i && beat_i.last;
  assign close_record_o = record_now;
  assign close_slot_o = create ? record_slot_i : tag_q;
  assign close_end_o = beat_base + DGRAM_ADDR_WIDTH'(end_lane);
  assign close_framing_o = !(count_reached && at_end);
  assign close_overflow_o = overflow_now || (discard_q && !beat_i.first) ||
      (header_complete && !record_free_i);

  // Place the datagram end from the UDP length on its first beat
  assign payload_end = beat_base + DGRAM_ADDR_WIDTH'(low_lane) +
      DGRAM_ADDR_WIDTH'(beat_i.payload_length);

  // Advance the parser state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q         <= 1'b0;
      first_lane_q   <= '0;
      header_beat_q  <= '0;
      header_done_q  <= 1'b0;
      record_q       <= 1'b0;
      discard_q      <= 1'b0;
      tag_q          <= '0;
      skip_q         <= '0;
      pending_q      <= 1'b0;
      pending_byte_q <= '0;
      remaining_q    <= '0;
      overflow_q     <= 1'b0;
      end_q          <= '0;
    end else if (beat_valid_i) begin
      open_q <= !beat_i.last;
      first_lane_q <= first_lane;
      if (header_beat != 2'd3) begin
        header_beat_q <= header_beat + 2'd1;
      end
      if (beat_i.first) begin
        end_q         <= payload_end;
        header_done_q <= header_complete;
        discard_q     <= header_complete && !record_free_i;
        overflow_q    <= 1'b0;
      end else begin
        header_done_q <= header_done_q || header_complete;
        discard_q     <= discard_q || (header_complete && !record_free_i);
        overflow_q    <= overflow_now;
      end
      record_q <= record_now;
      if (create) begin
        tag_q <= record_slot_i;
      end
      remaining_q <= remaining_now - count_t'(found);

      // Move the prefix cursor to the next beat
      pending_q   <= 1'b0;
      if (beat_i.first) begin
        skip_q <= SkipWidth'(first_lane) + SkipWidth'(DGRAM_HEADER_BYTES - Lanes);
      end else if (!chain_start) begin
        skip_q <= skip_q - SkipWidth'(Lanes);
      end else if (exit_far) begin
        skip_q <= exit_skip;
      end else if (stop_set[Lanes] && !count_reached && !beat_i.last) begin
        pending_q      <= 1'b1;
        pending_byte_q <= lane_byte[Lanes-1];
      end else begin
        skip_q <= '0;
      end
    end
  end

  // Hold header bytes
  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      for (int h = 0; h < DGRAM_HEADER_BYTES; h++) begin
        header_q[h] <= header_now[h];
      end
    end
  end

  // Checks
  `GFH_ASSERT(first_starts_datagram, beat_valid_i && beat_i.first |-> !open_q)
  `GFH_ASSERT(beat_inside_datagram, beat_valid_i && !beat_i.first |-> open_q)
  `GFH_ASSERT(keep_contiguous, beat_valid_i |-> $onehot0(beat_i.keep & ~(beat_i.keep << 1)))
  `GFH_ASSERT(middle_beats_full,
              beat_valid_i && !beat_i.first && !beat_i.last |-> beat_i.keep == '1)
  `GFH_ASSERT(first_beat_reaches_lane7,
              beat_valid_i && beat_i.first && !beat_i.last |-> beat_i.keep[Lanes-1])
  `GFH_ASSERT(pending_only_inside, pending_q |-> open_q)
  `GFH_ASSERT(record_available, header_complete |-> record_free_i)

endmodule
