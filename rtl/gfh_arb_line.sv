// Classification feed and output of one line

module gfh_arb_line
  import gfh_pkg::*;
#(
    parameter int unsigned WaitStampWidth = 12,
    parameter source_e     SOURCE         = SRC_LINE_A,
    parameter int unsigned HIGH_WATER     = 896,
    parameter int unsigned MESSAGE_ROOM   = 128
) (
    input logic clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Datagram decoder
    input logic          msg_valid_i,
    input msg_beat_t     msg_i,
    input logic          msg_late_i,
    input logic          header_valid_i,
    input dgram_header_t header_i,
    input logic          done_valid_i,
    // The error causes are counted elsewhere; only ok and the frame are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input frame_done_t   done_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Block state
    input stamp_t          stamp_i,
    input stamp_t          stamp_previous_i,
    input logic            enable_i,
    input logic            hold_i,
    input epoch_t          epoch_i,
    input logic            session_known_i,
    input session_t        session_i,
    input logic            previous_valid_i,
    input session_t        previous_i,
    input logic            report_drop_i,
    input logic     [15:0] skew_window_i,

    // Other line
    input logic other_up_i,
    input seq_t other_progress_i,

    // Next entries held back by their own frame's resolution, low stamp bits
    input  logic                      other_wait_i,
    input  logic [WaitStampWidth-1:0] other_stamp_i,
    output logic                      wait_o,
    output logic [WaitStampWidth-1:0] wait_stamp_o,

    // Presentation of an arriving message in its own cycle, against the other line
    input  logic other_may_wait_i,
    input  logic other_slow_arrival_i,
    output logic may_wait_o,
    output logic direct_o,
    output logic fast_o,

    // Session report
    output logic   report_valid_o,
    output learn_t report_o,

    // Classification port
    output logic        query_valid_o,
    output seq_query_t  query_o,
    // The order of same-cycle answers is used by the ticket counter outside
    /* verilator lint_off UNUSEDSIGNAL */
    input  seq_result_t result_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        claim_top_o,
    input  ticket_t     ticket_i,

    // Beats towards the merge
    output logic      beat_valid_o,
    output msg_beat_t beat_o,
    output logic      beat_start_o,
    output logic      beat_top_o,
    output ticket_t   beat_ticket_o,
    output logic      beat_owner_o,
    input  logic      grant_i,
    output logic      top_valid_o,
    output ticket_t   top_ticket_o,
    output logic      fill_queued_o,

    // Frame resolution
    output logic         frame_valid_o,
    output frame_event_t frame_o,
    input  logic         frame_ready_i,

    // Status
    output logic good_frame_o,
    output seq_t progress_o,
    output logic claim_valid_o,
    output logic copy_valid_o,
    output seq_t sample_seq_o,
    output stamp_t sample_stamp_o,
    output logic end_valid_o,
    output seq_t end_seq_o,
    output time_t end_time_o,
    output logic duplicate_o,
    output logic frame_skipped_o,
    output logic [SKIP_COUNT_WIDTH-1:0] skipped_o,
    output logic other_session_o,
    output logic overflow_o,
    output logic frame_failed_o
);

  `include "gfh_assert.svh"

  localparam int unsigned BeatPtrWidth = LINE_ADDR_WIDTH + 1;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned ClaimDepth = 4;
  localparam int unsigned Half = SEQ_WIDTH / 2;

  typedef logic [BeatPtrWidth-1:0] beat_ptr_t;
  typedef logic [2:0] ring_t;

  // Entry waiting for classification, with the epoch it was accepted in
  typedef struct packed {
    line_entry_t entry;
    epoch_t      epoch;
    logic        dead;
  } queued_t;

  // Beat held near the output with its buffer address
  typedef struct packed {
    beat_addr_t addr;
    line_beat_t beat;
  } held_beat_t;

  // Operation on the classification port and what the line remembers of it
  typedef enum logic [1:0] {
    PORT_IDLE    = 2'd0,
    PORT_ENTRY   = 2'd1,
    PORT_RESOLVE = 2'd2
  } port_e;

  function automatic logic id_reached(entry_id_t position, entry_id_t limit);
    entry_id_t distance;
    distance = position - limit;
    return !distance[ENTRY_ID_WIDTH-1];
  endfunction

  // Used across sections
  queued_t                       queue_head;
  ring_t                         queue_count;
  logic                          beat_read;
  beat_addr_t                    fetch_addr_q;
  // Copy of the fetch address for the RAM pins alone, which load it heavily
  beat_addr_t                    fetch_raddr_q;
  line_beat_t                    beat_rdata;
  claim_t                        claim_head;
  logic        [            2:0] claim_count_q;
  logic                          claim_any_q;
  claim_t                        claim_q          [ClaimDepth];
  logic        [            2:0] claim_head_q;
  logic                          skip_start;
  frame_slot_t                   skip_start_slot;
  logic                          slot_retire;
  logic                          spec_mark;
  logic                          direct;
  line_entry_t                   direct_entry;

  // Frame slots and the line buffer
  logic        [LINE_FRAMES-1:0] slot_resolved;
  logic        [LINE_FRAMES-1:0] slot_ok;
  logic        [LINE_FRAMES-1:0] slot_last_valid;
  logic        [LINE_FRAMES-1:0] slot_spec_sent;
  frame_id_t   [LINE_FRAMES-1:0] slot_frame;
  seq_t        [LINE_FRAMES-1:0] slot_last;
  frame_slot_t                   slot_read;
  logic                          slot_any;
  logic                          head_resolved;
  logic                          head_ok;
  logic                          head_spec_sent;
  frame_id_t                     head_frame;
  entry_id_t                     head_end_id;
  line_entry_t                   intake;
  entry_id_t                     intake_next_id;
  logic                          written;
  beat_addr_t                    written_addr;
  line_beat_t                    written_beat;
  beat_addr_t                    write_addr;
  beat_ptr_t                     beats_used;
  logic                          high_water;

  // Queue of entries waiting for classification
  queued_t                       queue_q          [QueueDepth];
  ring_t                         queue_head_q;
  ring_t                         queue_next_q;
  ring_t                         queue_tail_q;
  logic                          queue_push;
  queued_t                       queue_push_entry;
  logic                          queue_pop;
  logic                          queue_full;
  logic        [ QueueDepth-1:0] queue_kill;

  assign queue_full = (queue_tail_q - queue_head_q) == 3'(QueueDepth);
  assign queue_push_entry.entry = intake;
  assign queue_push_entry.epoch = epoch_i;
  assign queue_push_entry.dead = 1'b0;

  gfh_arb_buffer #(
      .SOURCE      (SOURCE),
      .HIGH_WATER  (HIGH_WATER),
      .MESSAGE_ROOM(MESSAGE_ROOM)
  ) u_buffer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .msg_valid_i      (msg_valid_i),
      .msg_i            (msg_i),
      .msg_late_i       (msg_late_i),
      .header_valid_i   (header_valid_i),
      .header_i         (header_i),
      .done_valid_i     (done_valid_i),
      .done_i           (done_i),
      .stamp_i          (stamp_i),
      .stamp_previous_i (stamp_previous_i),
      .enable_i         (enable_i),
      .session_known_i  (session_known_i),
      .session_i        (session_i),
      .previous_valid_i (previous_valid_i),
      .previous_i       (previous_i),
      .report_drop_i    (report_drop_i),
      .report_valid_o   (report_valid_o),
      .report_o         (report_o),
      .queue_full_i     (queue_full),
      .queue_push_o     (queue_push),
      .intake_o         (intake),
      .intake_next_id_o (intake_next_id),
      .direct_o         (direct),
      .direct_entry_o   (direct_entry),
      .skip_start_i     (skip_start),
      .skip_slot_i      (skip_start_slot),
      .spec_mark_i      (spec_mark),
      .spec_slot_i      (claim_head.slot),
      .slot_retire_i    (slot_retire),
      .slot_resolved_o  (slot_resolved),
      .slot_ok_o        (slot_ok),
      .slot_last_valid_o(slot_last_valid),
      .slot_spec_sent_o (slot_spec_sent),
      .slot_frame_o     (slot_frame),
      .slot_last_o      (slot_last),
      .slot_read_o      (slot_read),
      .slot_any_o       (slot_any),
      .head_resolved_o  (head_resolved),
      .head_ok_o        (head_ok),
      .head_spec_sent_o (head_spec_sent),
      .head_frame_o     (head_frame),
      .head_end_id_o    (head_end_id),
      .beat_read_i      (beat_read),
      .beat_raddr_i     (fetch_raddr_q),
      .beat_rdata_o     (beat_rdata),
      .written_o        (written),
      .written_addr_o   (written_addr),
      .written_beat_o   (written_beat),
      .write_addr_o     (write_addr),
      .beats_used_o     (beats_used),
      .high_water_o     (high_water),
      .claim_held_i     (claim_count_q != '0),
      .claim_start_i    (claim_q[2'(claim_head_q)].start),
      .queue_held_i     (queue_count != '0),
      .queue_start_i    (queue_head.entry.start),
      .good_frame_o     (good_frame_o),
      .other_session_o  (other_session_o),
      .end_valid_o      (end_valid_o),
      .end_seq_o        (end_seq_o),
      .end_time_o       (end_time_o),
      .overflow_o       (overflow_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Classification

  port_e                            port_q;
  logic                             port_ranged_q;
  logic                             shadow_ranged_q;
  logic                             port_ranged_d;
  queued_t                          port_entry_q;
  seq_query_t                       port_query_q;
  port_e                            shadow_q;
  logic                             shadow_void_q;
  // An answered entry is popped whatever its dead mark says
  /* verilator lint_off UNUSEDSIGNAL */
  queued_t                          shadow_entry_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             shadow_speculative_q;
  port_e                            port_d;
  queued_t                          port_entry_d;
  seq_query_t                       port_query_d;
  logic                             rewind;
  logic                             answer_entry;
  logic                             answer_claim;
  logic                             answer_drop;
  logic                             answer_resolve;
  logic                             open_valid_q;
  frame_slot_t                      open_slot_q;
  logic                             resolve_due;
  queued_t                          present_entry;
  logic                             present_from_push;
  logic                             present_valid;
  logic                             present_droppable;
  logic                             present_ready;
  logic                             held_back;
  logic                             yield_turn;
  logic        [WaitStampWidth-1:0] stamp_gap;
  logic                             head_droppable;
  ring_t                            queue_next_after;
  logic        [               1:0] in_flight;
  logic        [               2:0] claims_pending;
  logic                             fast_ok;
  logic                             skip_covered;
  logic                             skip_seen_q;
  frame_slot_t                      skip_slot_q;
  logic                             fast_go;
  seq_query_t                       fast_query;

  assign query_valid_o = port_q != PORT_IDLE || fast_go;
  assign query_o = fast_go ? fast_query : port_query_q;

  // Answers arrive for the operation presented in the cycle before
  assign answer_entry = shadow_q == PORT_ENTRY && !shadow_void_q;
  assign answer_resolve = shadow_q == PORT_RESOLVE && !shadow_void_q && !result_i.retry;
  assign rewind = answer_entry && (result_i.retry || result_i.cls == CLS_PENDING ||
      result_i.cls == CLS_NONE && shadow_entry_q.entry.kind == ENTRY_MESSAGE);
  assign answer_claim = answer_entry && !rewind &&
      shadow_entry_q.entry.kind == ENTRY_MESSAGE &&
      (result_i.cls == CLS_NEW || result_i.cls == CLS_AHEAD || result_i.cls == CLS_FILL);
  assign answer_drop = answer_entry && !rewind &&
      shadow_entry_q.entry.kind == ENTRY_MESSAGE && result_i.cls == CLS_DUPLICATE;

  assign claim_top_o = answer_claim && result_i.cls != CLS_FILL;
  assign claim_valid_o = answer_claim;
  assign copy_valid_o = answer_entry && shadow_entry_q.entry.kind == ENTRY_MESSAGE &&
      !result_i.retry && (result_i.cls == CLS_DUPLICATE || result_i.cls == CLS_PENDING);
  assign sample_seq_o = shadow_entry_q.entry.seq;
  assign sample_stamp_o = shadow_entry_q.entry.stamp;
  assign duplicate_o = answer_drop && !skip_covered;

  assign queue_count = queue_tail_q - queue_head_q;
  assign queue_head = queue_q[2'(queue_head_q)];
  assign queue_pop = (answer_entry && !rewind) || (head_droppable && !answer_entry);

  // A frame with open claims resolves before any later entry of the line is classified
  assign resolve_due = open_valid_q && slot_resolved[open_slot_q];

  // Entry to present next: the queue entry after those in flight, or the one entering now
  assign queue_next_after = rewind ? queue_head_q : queue_next_q;
  assign present_from_push = queue_next_after == queue_tail_q;
  assign present_entry = present_from_push ? queue_push_entry : queue_q[2'(queue_next_after)];
  assign present_valid = present_from_push ? queue_push : 1'b1;

  // Claims that may still come back
  assign in_flight = 2'(answer_entry && !rewind && !answer_drop) +
      2'(port_q == PORT_ENTRY && !rewind);
  assign claims_pending = claim_count_q + 3'(in_flight);

  // Present an arriving message in its own cycle
  // This wins back the cycle that registered claims cost on the live path. The conditions are
  // those under which the entry would be presented from the push, taken from registers only, and
  // a rewind in the same cycle voids the answer as for any entry in flight.
  assign fast_ok = !hold_i && !resolve_due && port_q == PORT_IDLE &&
      queue_next_q == queue_tail_q &&
      !(open_valid_q && open_slot_q != direct_entry.slot) &&
      !(answer_entry && shadow_entry_q.entry.slot != direct_entry.slot) &&
      !(slot_resolved[direct_entry.slot] && !slot_ok[direct_entry.slot]) &&
      claim_count_q + 3'(answer_entry) < 3'(ClaimDepth) &&
      !other_may_wait_i && !other_slow_arrival_i;
  assign fast_go = direct && fast_ok;

  always_comb begin
    fast_query             = '0;
    fast_query.op          = SEQ_OP_MESSAGE;
    fast_query.seq         = direct_entry.seq;
    fast_query.last        = direct_entry.seq;
    fast_query.speculative = !slot_resolved[direct_entry.slot];
    fast_query.frame       = direct_entry.frame;
    fast_query.stamp       = direct_entry.stamp;
  end

  assign may_wait_o = resolve_due || open_valid_q;
  assign direct_o = direct;
  assign fast_o = fast_go;

  function automatic logic entry_dead(queued_t candidate);
    return candidate.dead || candidate.epoch != epoch_i ||
        (slot_resolved[candidate.entry.slot] && !slot_ok[candidate.entry.slot]);
  endfunction

  assign present_droppable = entry_dead(present_entry);
  // A copy never overtakes an earlier one of the other line that waits only for its own frame
  // to resolve; equal stamps go to line A
  assign held_back = present_valid && !present_droppable &&
      (resolve_due || (open_valid_q && open_slot_q != present_entry.entry.slot));
  assign wait_o = held_back;
  assign wait_stamp_o = present_entry.entry.stamp[WaitStampWidth-1:0];
  assign stamp_gap = present_entry.entry.stamp[WaitStampWidth-1:0] - other_stamp_i;
  assign yield_turn = other_wait_i && (stamp_gap == '0 ? SOURCE == SRC_LINE_B :
      !stamp_gap[WaitStampWidth-1]);

  assign present_ready = present_valid && !present_droppable && !hold_i && !resolve_due &&
      !yield_turn &&
      !(open_valid_q && open_slot_q != present_entry.entry.slot) &&
      !(port_q == PORT_ENTRY && !rewind && port_entry_q.entry.slot != present_entry.entry.slot) &&
      !(answer_entry && shadow_entry_q.entry.slot != present_entry.entry.slot) &&
      claims_pending < 3'(ClaimDepth);

  // The queue head is dropped only while nothing of the line is in flight
  assign head_droppable = queue_count != '0 && queue_next_q == queue_head_q &&
      port_q == PORT_IDLE && entry_dead(
      queue_head
  );

  always_comb begin
    port_d        = PORT_IDLE;
    port_entry_d  = present_entry;
    port_query_d  = '0;
    port_ranged_d = 1'b0;
    if (resolve_due && (port_q == PORT_IDLE || rewind) && !answer_entry &&
        shadow_q != PORT_RESOLVE) begin
      port_d             = PORT_RESOLVE;
      port_query_d.op    = slot_ok[open_slot_q] ? SEQ_OP_COMMIT : SEQ_OP_FAIL;
      port_query_d.frame = slot_frame[open_slot_q];
      port_query_d.stamp = stamp_i;
    end else if (present_ready) begin
      port_d = PORT_ENTRY;
      port_ranged_d            = present_entry.entry.kind == ENTRY_MESSAGE &&
          slot_resolved[present_entry.entry.slot] &&
          slot_last_valid[present_entry.entry.slot];
      port_query_d.op          = present_entry.entry.kind == ENTRY_MESSAGE ? SEQ_OP_MESSAGE :
          SEQ_OP_HEARTBEAT;
      port_query_d.seq = present_entry.entry.seq;
      port_query_d.last        = present_entry.entry.kind == ENTRY_MESSAGE &&
          slot_resolved[present_entry.entry.slot] &&
          slot_last_valid[present_entry.entry.slot] ?
          slot_last[present_entry.entry.slot] : present_entry.entry.seq;
      port_query_d.speculative = !slot_resolved[present_entry.entry.slot];
      port_query_d.frame = present_entry.entry.frame;
      port_query_d.stamp = present_entry.entry.stamp;
    end
    if (fast_go && !rewind) begin
      port_d = PORT_IDLE;
    end
  end

  // Present, remember and rewind
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_q        <= PORT_IDLE;
      shadow_q      <= PORT_IDLE;
      shadow_void_q <= 1'b0;
      queue_head_q  <= '0;
      queue_next_q  <= '0;
      queue_tail_q  <= '0;
      open_valid_q  <= 1'b0;
      open_slot_q   <= '0;
    end else begin
      port_q        <= port_d;
      shadow_q      <= fast_go ? PORT_ENTRY : port_q;
      shadow_void_q <= rewind;
      queue_tail_q  <= queue_tail_q + ring_t'(queue_push);
      queue_head_q  <= queue_head_q + ring_t'(queue_pop);
      if (head_droppable && !answer_entry) begin
        queue_next_q <= queue_head_q + 1'b1;
      end else begin
        queue_next_q <= queue_next_after + ring_t'(port_d == PORT_ENTRY) +
            ring_t'(fast_go && !rewind);
      end
      if (answer_claim && shadow_speculative_q) begin
        open_valid_q <= 1'b1;
        open_slot_q  <= shadow_entry_q.entry.slot;
      end
      if (answer_entry && !rewind && shadow_entry_q.entry.kind != ENTRY_MESSAGE &&
          result_i.cls == CLS_AHEAD && shadow_speculative_q) begin
        open_valid_q <= 1'b1;
        open_slot_q  <= shadow_entry_q.entry.slot;
      end
      if (answer_resolve || hold_i) begin
        open_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    port_entry_q  <= port_entry_d;
    port_query_q  <= port_query_d;
    port_ranged_q <= port_ranged_d;
    if (fast_go) begin
      shadow_entry_q.entry <= direct_entry;
      shadow_entry_q.epoch <= epoch_i;
      shadow_entry_q.dead  <= 1'b0;
      shadow_speculative_q <= fast_query.speculative;
      shadow_ranged_q      <= 1'b0;
    end else begin
      shadow_entry_q       <= port_entry_q;
      shadow_speculative_q <= port_query_q.speculative;
      shadow_ranged_q      <= port_ranged_q;
    end
  end

  // Skip a frame whose rest is committed, or that failed
  assign skip_start = (answer_drop && result_i.committed && shadow_ranged_q) ||
      (head_droppable && !answer_entry && queue_head.epoch == epoch_i && !queue_head.dead);
  assign skip_start_slot = answer_drop ? shadow_entry_q.entry.slot : queue_head.entry.slot;
  assign frame_skipped_o = answer_drop && result_i.committed && shadow_ranged_q;

  // Count the copies that the skip drops after this one, for DUPLICATES. An entry of the
  // skipped frame that was already in flight is answered after the skip and is not counted again.
  assign skip_covered = skip_seen_q && shadow_entry_q.entry.slot == skip_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_seen_q <= 1'b0;
      skip_slot_q <= '0;
      skipped_o   <= '0;
    end else begin
      skipped_o <= '0;
      if (frame_skipped_o && !skip_covered) begin
        skip_seen_q <= 1'b1;
        skip_slot_q <= shadow_entry_q.entry.slot;
        skipped_o   <= slot_last[shadow_entry_q.entry.slot][SKIP_COUNT_WIDTH-1:0] -
            shadow_entry_q.entry.seq[SKIP_COUNT_WIDTH-1:0];
      end else if ((answer_entry && !skip_covered) ||
                   (slot_retire && slot_read == skip_slot_q)) begin
        skip_seen_q <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int index = 0; index < QueueDepth; index++) begin
      queue_kill[index] = skip_start && queue_q[index].entry.slot == skip_start_slot;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int index = 0; index < QueueDepth; index++) begin
      if (queue_kill[index]) begin
        queue_q[index].dead <= 1'b1;
      end
    end
    if (queue_push) begin
      queue_q[2'(queue_tail_q)] <= queue_push_entry;
      if (skip_start && intake.slot == skip_start_slot) begin
        queue_q[2'(queue_tail_q)].dead <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Claims waiting to leave

  claim_t claim_push_entry;
  logic   claim_push;
  logic   claim_pop;
  logic   claim_head_valid;
  logic   claim_through;
  logic   claim_head_dead;
  logic   claim_drop;

  assign claim_push = answer_claim;

  always_comb begin
    claim_push_entry              = '0;
    claim_push_entry.id           = shadow_entry_q.entry.id;
    claim_push_entry.slot         = shadow_entry_q.entry.slot;
    claim_push_entry.seq          = shadow_entry_q.entry.seq;
    claim_push_entry.ingress_time = shadow_entry_q.entry.ingress_time;
    claim_push_entry.len          = shadow_entry_q.entry.len;
    claim_push_entry.frame        = shadow_entry_q.entry.frame;
    claim_push_entry.epoch        = shadow_entry_q.epoch;
    claim_push_entry.cls          = result_i.cls;
    claim_push_entry.ticket       = ticket_i;
    claim_push_entry.stamp        = shadow_entry_q.entry.stamp;
    claim_push_entry.start        = shadow_entry_q.entry.start;
  end

  // Beats leave from registered claims, except a fill claimed into an empty queue
  // Such a fill starts in its answer cycle, because the merge sees a claim only on the live stream
  // and would otherwise step over a lost sequence the fill has just taken. The answer only gates
  // the start, so it stays out of the fetch and of the order between the lines.
  assign claim_head_valid = claim_count_q != '0;
  assign claim_through = claim_push && !claim_head_valid && result_i.cls == CLS_FILL;

  always_comb begin
    claim_head = claim_q[2'(claim_head_q)];
    if (!claim_head_valid) begin
      claim_head        = claim_push_entry;
      claim_head.cls    = CLS_FILL;
      claim_head.ticket = '0;
    end
  end

  // Keep a copy of the non-empty claim queue for the frame event alone
  // The count fans out to every claim mux, and its buffer tree would sit on the path into the merge.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_head_q  <= '0;
      claim_count_q <= '0;
      claim_any_q   <= 1'b0;
    end else begin
      claim_head_q  <= claim_head_q + 3'(claim_pop);
      claim_count_q <= claim_count_q + 3'(claim_push) - 3'(claim_pop);
      claim_any_q   <= (claim_count_q + 3'(claim_push) - 3'(claim_pop)) != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (claim_push) begin
      claim_q[2'(claim_head_q+claim_count_q)] <= claim_push_entry;
    end
  end

  // Oldest claim that continues the head, for the order between the lines
  always_comb begin
    top_valid_o  = 1'b0;
    top_ticket_o = '0;
    for (int index = ClaimDepth - 1; index >= 0; index--) begin
      if (3'(index) < claim_count_q && claim_q[2'(claim_head_q+3'(index))].cls != CLS_FILL) begin
        top_valid_o  = 1'b1;
        top_ticket_o = claim_q[2'(claim_head_q+3'(index))].ticket;
      end
    end
  end

  // Any fill among the claims, whatever its place in the queue
  always_comb begin
    fill_queued_o = 1'b0;
    for (int index = 0; index < ClaimDepth; index++) begin
      if (3'(index) < claim_count_q && claim_q[2'(claim_head_q+3'(index))].cls == CLS_FILL) begin
        fill_queued_o = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Beats out

  logic             streaming_q;
  beat_addr_t       want_q;
  beat_addr_t       want;
  beat_addr_t       want_next;
  logic             want_valid;
  logic             current_speculative_q;
  held_beat_t       recent_q;
  logic             recent_valid_q;
  held_beat_t       middle_q;
  logic             middle_valid_q;
  held_beat_t       older_q;
  logic             older_valid_q;
  held_beat_t       fetched_q             [2];
  logic       [1:0] fetched_count_q;
  logic             fetch_inflight_q;
  beat_addr_t       fetch_inflight_addr_q;
  beat_ptr_t        fetch_distance;
  logic             fetch_in_sync;
  logic             from_fetched;
  logic             from_landing;
  logic             from_middle;
  logic             from_older;
  logic             from_recent;
  logic             candidate_valid;
  line_beat_t       candidate;
  logic             start_ready;
  logic             ahead_wait;
  logic             beat_take;
  logic             speculative_now;

  assign want = streaming_q ? want_q : claim_head.start;
  assign want_valid = streaming_q || claim_head_valid;

  // Head claims that will never leave are dropped before they start
  assign claim_head_dead = claim_head.epoch != epoch_i ||
      (slot_resolved[claim_head.slot] && !slot_ok[claim_head.slot]);
  assign claim_drop = !streaming_q && claim_head_valid && claim_head_dead;

  // Find the wanted beat among fetched, landing and just-written beats
  assign fetch_in_sync = fetched_count_q != '0 ? fetched_q[0].addr == want :
      (fetch_inflight_q ? fetch_inflight_addr_q == want :
      (fetch_addr_q == want || (middle_valid_q && middle_q.addr == want) ||
      (older_valid_q && older_q.addr == want) || (recent_valid_q && recent_q.addr == want)));
  assign from_fetched = fetched_count_q != '0 && fetched_q[0].addr == want;
  assign from_landing = fetched_count_q == '0 && fetch_inflight_q && fetch_inflight_addr_q == want;
  assign from_middle = !from_fetched && !from_landing && middle_valid_q && middle_q.addr == want;
  assign from_older = !from_fetched && !from_landing && !from_middle && older_valid_q &&
      older_q.addr == want;
  assign from_recent = !from_fetched && !from_landing && !from_middle && !from_older &&
      recent_valid_q && recent_q.addr == want;
  assign candidate_valid = (want_valid || claim_through) &&
      (from_fetched || from_landing || from_middle || from_older || from_recent);
  assign candidate = from_fetched ? fetched_q[0].beat : (from_landing ? beat_rdata :
      (from_middle ? middle_q.beat : (from_older ? older_q.beat : recent_q.beat)));

  // A message beyond a gap waits for the other line, the skew window or the high-water mark
  logic ahead_released;
  assign ahead_wait = claim_head.cls == CLS_AHEAD && !ahead_released;

  assign start_ready = !streaming_q && (claim_head_valid || claim_through) && !claim_head_dead &&
      !ahead_wait;
  assign speculative_now = !slot_resolved[claim_head.slot] || slot_spec_sent[claim_head.slot];

  assign beat_valid_o = candidate_valid && (streaming_q || start_ready);
  assign beat_start_o = !streaming_q;
  assign beat_top_o = claim_head.cls != CLS_FILL;
  assign beat_ticket_o = claim_head.ticket;
  assign beat_owner_o = slot_spec_sent[claim_head.slot];
  assign beat_take = beat_valid_o && grant_i;
  assign spec_mark = beat_take && beat_start_o && speculative_now;

  always_comb begin
    beat_o                        = '0;
    beat_o.first                  = candidate.first;
    beat_o.last                   = candidate.last;
    beat_o.data                   = candidate.data;
    beat_o.desc.seq               = claim_head.seq;
    beat_o.desc.ingress_time      = claim_head.ingress_time;
    beat_o.desc.source            = SOURCE;
    beat_o.desc.len               = claim_head.len;
    beat_o.desc.frame             = claim_head.frame;
    beat_o.desc.epoch             = claim_head.epoch;
    beat_o.desc.cls               = claim_head.cls;
    beat_o.desc.flags.speculative = streaming_q ? current_speculative_q : speculative_now;
    beat_o.desc.flags.aborted     = candidate.aborted;
  end

  assign claim_pop = (beat_take && candidate.last) || claim_drop;

  // Next wanted beat once this cycle is over
  always_comb begin
    want_next = want;
    if (beat_take) begin
      want_next = want + 1'b1;
      if (candidate.last) begin
        want_next = claim_count_q >= 3'd2 ? claim_q[2'(claim_head_q+3'd1)].start :
            (claim_count_q == 3'd1 && claim_push ? claim_push_entry.start : want + 1'b1);
      end
    end else if (claim_drop) begin
      want_next = claim_count_q >= 3'd2 ? claim_q[2'(claim_head_q+3'd1)].start :
          claim_push_entry.start;
    end
  end

  // Fetch ahead from the beat buffer, skipping the beat that the just-written path will offer
  assign fetch_distance = {1'b0, write_addr - fetch_addr_q};
  assign beat_read = want_valid && fetch_in_sync && !from_middle && !from_older && !from_recent &&
      (32'(fetched_count_q) + 32'(fetch_inflight_q)) < 2 &&
      fetch_distance != '0 && fetch_distance <= beats_used &&
      !(recent_valid_q && recent_q.addr == fetch_addr_q) &&
      !(middle_valid_q && middle_q.addr == fetch_addr_q) &&
      !(older_valid_q && older_q.addr == fetch_addr_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      streaming_q           <= 1'b0;
      want_q                <= '0;
      current_speculative_q <= 1'b0;
      recent_valid_q        <= 1'b0;
      middle_valid_q        <= 1'b0;
      older_valid_q         <= 1'b0;
      fetched_count_q       <= '0;
      fetch_inflight_q      <= 1'b0;
      fetch_inflight_addr_q <= '0;
      fetch_addr_q          <= '0;
      fetch_raddr_q         <= '0;
    end else begin
      if (beat_take) begin
        streaming_q <= !candidate.last;
        if (beat_start_o) begin
          current_speculative_q <= speculative_now;
        end
      end
      want_q <= want_next;

      // Keep the three newest written beats next to the output
      recent_valid_q <= written;
      middle_valid_q <= recent_valid_q;
      older_valid_q <= middle_valid_q;

      if (!fetch_in_sync || !want_valid) begin
        fetched_count_q  <= '0;
        fetch_inflight_q <= 1'b0;
        fetch_addr_q     <= want_next;
        fetch_raddr_q    <= want_next;
      end else begin
        fetch_inflight_q <= beat_read;
        fetch_inflight_addr_q <= fetch_addr_q;
        if (beat_read) begin
          fetch_addr_q  <= fetch_addr_q + 1'b1;
          fetch_raddr_q <= fetch_raddr_q + 1'b1;
        end else if ((from_middle || from_older || from_recent) && beat_take) begin
          fetch_addr_q  <= want_next;
          fetch_raddr_q <= want_next;
        end
        fetched_count_q <= fetched_count_q + 2'(fetch_inflight_q && !(from_landing && beat_take)) -
            2'(from_fetched && beat_take);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    recent_q.addr <= written_addr;
    recent_q.beat <= written_beat;
    middle_q      <= recent_q;
    older_q       <= middle_q;
    if (fetch_in_sync && want_valid) begin
      if (from_fetched && beat_take) begin
        fetched_q[0] <= fetched_q[1];
        if (fetch_inflight_q) begin
          fetched_q[fetched_count_q[1]].addr <= fetch_inflight_addr_q;
          fetched_q[fetched_count_q[1]].beat <= beat_rdata;
        end
      end else if (fetch_inflight_q && !(from_landing && beat_take)) begin
        fetched_q[fetched_count_q[0]].addr <= fetch_inflight_addr_q;
        fetched_q[fetched_count_q[0]].beat <= beat_rdata;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Release of a message beyond a gap

  entry_id_t            release_id_q;
  logic                 window_over_q;
  logic      [Half-1:0] minus_low_q;
  logic                 minus_borrow_q;
  seq_t                 minus_q;
  logic      [     2:0] minus_stage_q;
  logic                 passed_high_greater_q;
  logic                 passed_high_equal_q;
  logic                 passed_low_q;
  stamp_t               elapsed;

  assign elapsed = stamp_i - claim_head.stamp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_id_q  <= '0;
      window_over_q <= 1'b0;
      minus_stage_q <= '0;
    end else begin
      release_id_q  <= claim_head.id;
      window_over_q <= claim_head_valid && elapsed >= stamp_t'(skew_window_i);
      if (!claim_head_valid || claim_head.id != release_id_q) begin
        minus_stage_q <= '0;
      end else if (minus_stage_q != 3'd4) begin
        minus_stage_q <= minus_stage_q + 1'b1;
      end
    end
  end

  // Work out the sequence below the head and compare it with the other line in two stages each
  always_ff @(posedge clk_i) begin
    {minus_borrow_q, minus_low_q} <= {1'b0, claim_head.seq[Half-1:0]} - 1'b1;
    minus_q <= {claim_head.seq[SEQ_WIDTH-1:Half] - Half'(minus_borrow_q), minus_low_q};
    passed_high_greater_q <= other_progress_i[SEQ_WIDTH-1:Half] > minus_q[SEQ_WIDTH-1:Half];
    passed_high_equal_q <= other_progress_i[SEQ_WIDTH-1:Half] == minus_q[SEQ_WIDTH-1:Half];
    passed_low_q <= other_progress_i[Half-1:0] >= minus_q[Half-1:0];
  end

  assign ahead_released = (claim_head.id == release_id_q && (window_over_q || high_water)) ||
      !other_up_i || (claim_head.id == release_id_q && minus_stage_q == 3'd4 &&
      (passed_high_greater_q || (passed_high_equal_q && passed_low_q)));

  // ---------------------------------------------------------------------------------------------
  // Frame retirement and resolution events

  logic [QueueDepth-1:0] queued_past_end;
  logic                  intake_past_end;
  logic                  oldest_past_end;

  // Compare every queue entry and the intake with the end of the oldest slot, then pick
  // This keeps the queue mux ahead of the compare off the path of the frame event.
  for (genvar index = 0; index < QueueDepth; index++) begin : g_past_end
    assign queued_past_end[index] = id_reached(queue_q[index].entry.id, head_end_id);
  end
  assign intake_past_end = id_reached(intake_next_id, head_end_id);
  assign oldest_past_end = queue_tail_q != queue_head_q ? queued_past_end[2'(queue_head_q)] :
      intake_past_end;

  // Find a claim on the oldest slot in the same way
  logic [ClaimDepth-1:0] claim_on_read;
  logic                  read_claimed;

  for (genvar index = 0; index < ClaimDepth; index++) begin : g_claim_on_read
    assign claim_on_read[index] = claim_q[index].slot == slot_read;
  end
  assign read_claimed = claim_any_q && claim_on_read[2'(claim_head_q)];

  assign frame_valid_o = slot_any && head_resolved && oldest_past_end && !read_claimed &&
      head_spec_sent && !(open_valid_q && open_slot_q == slot_read);
  assign frame_o.source = SOURCE;
  assign frame_o.frame = head_frame;
  assign frame_o.commit = head_ok;

  assign slot_retire = slot_any && head_resolved && oldest_past_end && !read_claimed &&
      !(open_valid_q && open_slot_q == slot_read) &&
      (!head_spec_sent || frame_ready_i);
  assign frame_failed_o = slot_retire && head_spec_sent && !head_ok;

  // ---------------------------------------------------------------------------------------------
  // Progress and the free point of the beat buffer

  seq_t progress_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      progress_q <= '0;
    end else if (frame_skipped_o && slot_last_valid[shadow_entry_q.entry.slot]) begin
      progress_q <= slot_last[shadow_entry_q.entry.slot];
    end else if (answer_drop) begin
      progress_q <= shadow_entry_q.entry.seq;
    end else if (beat_take && beat_start_o) begin
      progress_q <= claim_head.seq;
    end
  end

  assign progress_o = progress_q;

  // ---------------------------------------------------------------------------------------------
  // Checks

  `GFH_ASSERT(queue_within_depth, queue_count <= 3'(QueueDepth))
  `GFH_ASSERT(claims_within_depth, claim_count_q <= 3'(ClaimDepth))
  `GFH_ASSERT(claim_copy_matches, claim_any_q == (claim_count_q != '0))
  `GFH_ASSERT(claim_push_has_room, claim_push |-> claim_count_q != 3'(ClaimDepth) || claim_pop)
  `GFH_ASSERT(next_within_queue, 3'(queue_next_q - queue_head_q) <= queue_count)
  `GFH_ASSERT(answer_matches_head, answer_entry |-> queue_count != '0)
  `GFH_ASSERT(grant_only_when_offered, grant_i |-> beat_valid_o)
  `GFH_ASSERT(message_beats_in_order, beat_take && streaming_q |-> !candidate.first)
  `GFH_ASSERT(message_starts_first, beat_take && !streaming_q |-> candidate.first)
  `GFH_ASSERT(one_open_frame, open_valid_q |-> slot_any)
  `GFH_ASSERT(fetch_copy_matches, fetch_raddr_q == fetch_addr_q)
  `GFH_ASSERT(fast_is_pushed, fast_go |-> queue_push && (present_from_push || rewind))
  `GFH_ASSERT(fast_port_free, fast_go |-> port_q == PORT_IDLE && port_d != PORT_ENTRY || rewind)
  `GFH_ASSERT_HANDSHAKE(frame_handshake, frame_valid_o, frame_ready_i, frame_o)
  `GFH_ASSERT_KNOWN(query_known, query_valid_o)
  `GFH_ASSERT_KNOWN(beat_valid_known, beat_valid_o)

endmodule
