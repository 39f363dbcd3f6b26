// One line of the arbiter

module gfh_arb_line
  import gfh_pkg::*;
#(
    parameter source_e     SOURCE       = SRC_LINE_A,
    parameter int unsigned HIGH_WATER   = LINE_BEATS * 3 / 4,
    parameter int unsigned MESSAGE_ROOM = 128,
    parameter int unsigned WAIT_WIDTH   = 4
) (
    input logic clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Datagram decoder
    input logic                           msg_valid_i,
    input msg_beat_t                      msg_i,
    input logic                           msg_late_i,
    input logic          [WAIT_WIDTH-1:0] msg_wait_i,
    input logic                           header_valid_i,
    input dgram_header_t                  header_i,
    input logic                           done_valid_i,
    // Only ok and the frame are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input frame_done_t                    done_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Block state
    input stamp_t                       stamp_i,
    // Orders are weighed on the low bits of the previous stamp
    /* verilator lint_off UNUSEDSIGNAL */
    input stamp_t                       stamp_previous_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                         enable_i,
    input logic                         hold_i,
    input epoch_t                       epoch_i,
    input logic                         session_known_i,
    input session_t                     session_i,
    input logic     [PAST_SESSIONS-1:0] past_valid_i,
    input session_t [PAST_SESSIONS-1:0] past_i,
    input logic                         report_drop_i,
    input session_t                     join_session_i,
    input logic     [             15:0] skew_window_i,

    // Other line
    input logic other_up_i,
    input seq_t other_progress_i,

    // Order and sequence of the oldest entry each line has still to present, from registers
    input  logic      other_wait_i,
    input  stamp_t    other_wait_stamp_i,
    input  seq_half_t other_wait_seq_i,
    output logic      wait_o,
    output stamp_t    wait_stamp_o,
    output seq_half_t wait_seq_o,
    output logic      open_o,

    // Whether each line's oldest entry belongs to its newest datagram and that datagram ends at or
    // below the other line's progress, with the datagram's last sequence
    input  logic      other_passed_i,
    input  seq_half_t other_last_i,
    output logic      passed_o,
    output seq_half_t last_o,

    // Lowest stamp that a first message still in the other line's decoder may carry, while that
    // decoder is behind its line, and the sequence of its last first message
    input logic      other_floor_i,
    // Only the low bits of the floor are weighed
    /* verilator lint_off UNUSEDSIGNAL */
    input stamp_t    other_floor_at_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input seq_half_t other_floor_seq_i,

    // First beat of the other line arriving now that may reach the tracker before this line, and
    // whether it carries the stamp of the previous cycle
    input logic      other_start_i,
    input logic      other_start_late_i,
    input seq_half_t other_start_seq_i,

    // First beat of the other line due next cycle with the stamp of this one
    input logic other_late_i,

    // Session report
    output logic   report_judged_o,
    output logic   report_valid_o,
    output learn_t report_o,
    output logic   report_join_o,

    // Classification port
    output logic        query_valid_o,
    output seq_query_t  query_o,
    // The order of same-cycle answers is used by the ticket counter outside
    /* verilator lint_off UNUSEDSIGNAL */
    input  seq_result_t result_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        claim_top_o,
    input  ticket_t     ticket_i,

    // Beats towards the merge, and whether the output queue is empty
    // A fill that the answer claims into the empty claim queue (through_o) is offered ahead of
    // the answer (beat_through_o), and leaves at once when the line is picked for it.
    output logic      beat_valid_o,
    output logic      beat_through_o,
    output logic      through_o,
    output msg_beat_t beat_o,
    output logic      beat_start_o,
    output logic      beat_top_o,
    output ticket_t   beat_ticket_o,
    output logic      beat_owner_o,
    input  logic      grant_i,
    input  logic      through_pick_i,
    input  logic      output_empty_i,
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
    output logic end_valid_o,
    output seq_t end_seq_o,
    output time_t end_time_o,
    output logic duplicate_o,
    output logic frame_skipped_o,
    output logic [SKIP_COUNT_WIDTH-1:0] skipped_o,
    output logic other_session_o,
    output logic overflow_o,
    output logic buffer_full_o,
    output logic frame_failed_o
);

  `include "gfh_assert.svh"

  localparam int unsigned BeatPtrWidth = LINE_ADDR_WIDTH + 1;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned ClaimDepth = 4;
  // Order stamps are weighed on their low bits, exact while they lie less than 2^17 cycles apart
  localparam int unsigned OrderWidth = STAMP_WIDTH < 18 ? STAMP_WIDTH : 18;
  localparam int unsigned OrderReach = 2 ** (OrderWidth - 1);

  typedef logic [BeatPtrWidth-1:0] beat_ptr_t;
  typedef logic [2:0] ring_t;
  typedef logic [OrderWidth-1:0] order_t;

  // Queued entry, its epoch and the stamp that orders it against the other line
  typedef struct packed {
    line_entry_t entry;
    epoch_t      epoch;
    logic        dead;
    stamp_t      order;
  } queued_t;

  // Classification port operation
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

  // Shared signals
  queued_t                       queue_head;
  ring_t                         queue_count;
  logic                          beat_read;
  beat_addr_t                    beat_raddr;
  line_beat_t                    beat_rdata;
  claim_t                        claim_head;
  logic        [            2:0] claim_count;
  beat_addr_t                    claim_oldest_start;
  logic                          skip_start;
  frame_slot_t                   skip_start_slot;
  logic                          slot_retire;
  logic                          spec_mark;
  logic                          spec_through;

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
  logic                          intake_held;
  // The held view carries only the kind, the low half of the sequence and the stamp
  /* verilator lint_off UNUSEDSIGNAL */
  line_entry_t                   held;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          intake_valid;
  logic                          intake_take;
  logic                          backlog;
  entry_id_t                     intake_next_id;
  logic                          written;
  beat_addr_t                    written_addr;
  line_beat_t                    written_beat;
  beat_addr_t                    write_addr;
  beat_ptr_t                     beats_used;
  logic                          high_water;
  logic                          header_take;
  logic                          newest_data;
  frame_slot_t                   newest_slot;
  seq_half_t                     newest_last;

  // Stamp of the first message of the datagram being pushed
  logic                          datagram_fresh_q;
  stamp_t                        datagram_stamp_q;
  stamp_t                        push_order;

  // Classification queue
  queued_t                       queue_q            [QueueDepth];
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
  assign queue_push_entry.order = push_order;

  gfh_arb_buffer #(
      .SOURCE      (SOURCE),
      .HIGH_WATER  (HIGH_WATER),
      .MESSAGE_ROOM(MESSAGE_ROOM),
      .WAIT_WIDTH  (WAIT_WIDTH)
  ) u_buffer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .msg_valid_i      (msg_valid_i),
      .msg_i            (msg_i),
      .msg_wait_i       (msg_wait_i),
      .header_valid_i   (header_valid_i),
      .header_i         (header_i),
      .done_valid_i     (done_valid_i),
      .done_i           (done_i),
      .stamp_i          (stamp_i),
      .enable_i         (enable_i),
      .session_known_i  (session_known_i),
      .session_i        (session_i),
      .past_valid_i     (past_valid_i),
      .past_i           (past_i),
      .report_drop_i    (report_drop_i),
      .join_session_i   (join_session_i),
      .report_judged_o  (report_judged_o),
      .report_valid_o   (report_valid_o),
      .report_o         (report_o),
      .report_join_o    (report_join_o),
      .queue_full_i     (queue_full),
      .queue_push_o     (queue_push),
      .intake_o         (intake),
      .intake_held_o    (intake_held),
      .held_o           (held),
      .intake_valid_o   (intake_valid),
      .intake_take_o    (intake_take),
      .backlog_o        (backlog),
      .intake_next_id_o (intake_next_id),
      .skip_start_i     (skip_start),
      .skip_slot_i      (skip_start_slot),
      .spec_mark_i      (spec_mark),
      .spec_through_i   (spec_through),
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
      .beat_raddr_i     (beat_raddr),
      .beat_rdata_o     (beat_rdata),
      .written_o        (written),
      .written_addr_o   (written_addr),
      .written_beat_o   (written_beat),
      .write_addr_o     (write_addr),
      .beats_used_o     (beats_used),
      .high_water_o     (high_water),
      .header_take_o    (header_take),
      .newest_data_o    (newest_data),
      .newest_slot_o    (newest_slot),
      .newest_last_o    (newest_last),
      .claim_held_i     (claim_count != '0),
      .claim_start_i    (claim_oldest_start),
      .queue_held_i     (queue_count != '0),
      .queue_start_i    (queue_head.entry.start),
      .good_frame_o     (good_frame_o),
      .other_session_o  (other_session_o),
      .end_valid_o      (end_valid_o),
      .end_seq_o        (end_seq_o),
      .end_time_o       (end_time_o),
      .overflow_o       (overflow_o)
  );

  // Report a good frame that lost its header or a message for want of room
  // The decoder sends a header, messages and a done one per cycle, so a header cycle carries no
  // message start and its overflow is the header's own.
  logic frame_short_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_short_q <= 1'b0;
      buffer_full_o <= 1'b0;
    end else begin
      if (header_valid_i || overflow_o) begin
        frame_short_q <= overflow_o;
      end
      buffer_full_o <= done_valid_i && done_i.ok && frame_short_q;
    end
  end

  // Order the messages of a datagram by the stamp of its first message
  // A frame that claims first holds the other line's later copies of its range until it
  // resolves, so the whole datagram goes to the line whose first message came first. Its later
  // messages keep that order even when they reach the tracker after the frame has resolved.
  assign push_order = intake.kind == ENTRY_MESSAGE && !datagram_fresh_q ? datagram_stamp_q :
      intake.stamp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      datagram_fresh_q <= 1'b1;
      datagram_stamp_q <= '0;
    end else if (intake_take && intake.kind == ENTRY_DATA) begin
      datagram_fresh_q <= 1'b1;
    end else if (queue_push && intake.kind == ENTRY_MESSAGE && datagram_fresh_q) begin
      datagram_fresh_q <= 1'b0;
      datagram_stamp_q <= intake.stamp;
    end
  end

  // Classification

  port_e             port_q;
  logic              port_ranged_q;
  logic              shadow_ranged_q;
  logic              port_ranged_d;
  queued_t           port_entry_q;
  seq_query_t        port_query_q;
  port_e             shadow_q;
  logic              shadow_void_q;
  // An answered entry is popped whatever its dead mark says
  /* verilator lint_off UNUSEDSIGNAL */
  queued_t           shadow_entry_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              shadow_speculative_q;
  port_e             port_d;
  queued_t           port_entry_d;
  seq_query_t        port_query_d;
  logic              rewind;
  logic              answer_entry;
  logic              answer_message;
  logic              answer_claim;
  logic              answer_drop;
  logic              answer_resolve;
  logic              open_valid_q;
  frame_slot_t       open_slot_q;
  logic              resolve_due;
  logic              open_drained_q;
  logic              read_claimed;
  logic              streaming;
  queued_t           present_entry;
  logic              present_valid;
  logic              present_droppable;
  logic              present_free;
  logic              present_ready;
  logic              yield_push;
  logic              candidate_live;
  logic              wait_d;
  logic              wait_q;
  stamp_t            wait_stamp_q;
  seq_half_t         wait_seq_q;
  logic              head_droppable;
  logic              skip_covered;
  logic              skip_seen_q;
  frame_slot_t       skip_slot_q;

  // Present queries from the port registers
  assign query_valid_o = port_q != PORT_IDLE;
  assign query_o = port_query_q;

  // Answers arrive for the operation presented in the cycle before
  assign answer_entry = shadow_q == PORT_ENTRY && !shadow_void_q;
  assign answer_resolve = shadow_q == PORT_RESOLVE && !shadow_void_q && !result_i.retry;

  // Decode a claim from the class alone, since no claim rewinds
  // The rewind and the drop are decoded where their outcomes are picked.
  assign answer_message = answer_entry && shadow_entry_q.entry.kind == ENTRY_MESSAGE;
  assign answer_claim = answer_message && !result_i.retry &&
      (result_i.cls == CLS_NEW || result_i.cls == CLS_AHEAD || result_i.cls == CLS_FILL);

  assign claim_top_o = answer_claim && result_i.cls != CLS_FILL;
  assign claim_valid_o = answer_claim;
  assign duplicate_o = answer_drop && !skip_covered;

  assign queue_count = queue_tail_q - queue_head_q;
  assign queue_head = queue_q[2'(queue_head_q)];
  assign queue_pop = (answer_entry && !rewind) || (head_droppable && !answer_entry);

  // A frame with open claims resolves before any later entry of the line is classified
  // A failed frame that sent a message resolves only once no message of the line is under way,
  // the output queue is empty and the frame holds no claim or queued entry, so that its frame
  // event follows at once and the merge retracts the frame right after the tracker reopens its
  // claims, before the gap table trims below next again.
  assign resolve_due = open_valid_q && slot_resolved[open_slot_q] && (slot_ok[open_slot_q] ||
      !slot_spec_sent[open_slot_q] || (!streaming && output_empty_i && open_drained_q &&
      !read_claimed));

  // Next entry to present, for the cursor as it stands and for a rewind to the head
  // Each option is worked out from registers, so the answer only picks one at the end of the
  // cycle.
  localparam int unsigned Kept = 0;
  localparam int unsigned Back = 1;

  ring_t   option_after    [2];
  logic    option_from_push[2];
  queued_t option_entry    [2];
  logic    option_valid    [2];

  assign option_after[Kept] = queue_next_q;
  assign option_after[Back] = queue_head_q;

  for (genvar option = 0; option < 2; option++) begin : g_option_entry
    assign option_from_push[option] = option_after[option] == queue_tail_q;
    assign option_entry[option] = option_from_push[option] ? queue_push_entry :
        queue_q[2'(option_after[option])];
    assign option_valid[option] = option_from_push[option] ? queue_push : 1'b1;
  end

  // Room for the claims in flight
  // A rewind leaves none in flight. Otherwise the presented entry may claim, and so may the
  // answered one unless it drops.
  logic [2:0] claims_presented;
  logic       room_back;
  logic       room_kept;
  logic       room_dropped;

  assign claims_presented = claim_count + 3'(port_q == PORT_ENTRY);
  assign room_back = claim_count < 3'(ClaimDepth);
  assign room_dropped = claims_presented < 3'(ClaimDepth);
  assign room_kept = claims_presented < 3'(ClaimDepth - 1) || (!answer_entry && room_dropped);

  // Only the fields that mark an entry dead are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic entry_dead(queued_t candidate);
    return candidate.dead || candidate.epoch != epoch_i ||
        (slot_resolved[candidate.entry.slot] && !slot_ok[candidate.entry.slot]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic frame_holds(frame_slot_t slot);
    return resolve_due || (open_valid_q && open_slot_q != slot);
  endfunction

  // An entry is later than a copy of the other line if its order is later, or equal on line B,
  // and its sequence is not below that copy. A lower sequence is a fill or a copy of what the
  // other line has already classified, so it passes, as the fills of a gap beneath a held
  // message must.
  // Orders are compared as a distance on their low bits, with the sign as the order. Every
  // stamp weighed here comes from a register, so the entry pushed now only picks among results.
  function automatic logic order_after(order_t own, order_t other);
    order_t distance;
    distance = own - other;
    return !distance[OrderWidth-1] && (distance != '0 || SOURCE == SRC_LINE_B);
  endfunction

  function automatic logic seq_not_below(seq_half_t own, seq_half_t other);
    seq_half_t distance;
    distance = own - other;
    return !distance[SEQ_HALF-1];
  endfunction

  function automatic logic after_wait(order_t order);
    return order_after(order, order_t'(other_wait_stamp_i));
  endfunction

  function automatic logic after_start(order_t order);
    return other_start_late_i ? order_after(order, order_t'(stamp_previous_i)) :
        order_after(order, order_t'(stamp_i));
  endfunction

  function automatic logic after_floor(order_t order);
    return order_after(order, order_t'(other_floor_at_i));
  endfunction

  // Yield to an earlier copy of the other line, unless the entry belongs to the open frame
  // The other line's copies at or above the open frame's lowest claim wait for it anyway, and
  // waiting here as well would hold both. A waiting copy whose datagram is the newest of its line
  // and ends below the entry's sequence, at or below what this line has passed, holds nothing
  // the entry could lose to, so the entry goes on.
  // A frame that has sent a speculative message never yields either, even once resolved. The
  // other line starts nothing before that frame's event, which waits for the frame's last entry,
  // so a yield there would hold both lines for good when the other line's claim queue is full.
  function automatic logic yields(frame_slot_t slot, logic wait_later, logic start_later,
                                  logic floor_later, seq_half_t seq);
    return !(open_valid_q && open_slot_q == slot) && !slot_spec_sent[slot] &&
        ((other_wait_i && wait_later && seq_not_below(seq, other_wait_seq_i) &&
          !(other_passed_i && !seq_not_below(other_last_i, seq))) ||
         (other_start_i && start_later && seq_not_below(seq, other_start_seq_i)) ||
         (other_floor_i && floor_later && seq_not_below(seq, other_floor_seq_i)));
  endfunction

  logic option_droppable[2];

  for (genvar option = 0; option < 2; option++) begin : g_option_dead
    assign option_droppable[option] = entry_dead(option_entry[option]);
  end

  // Judge every queued entry
  logic [QueueDepth-1:0] yield_queue;

  for (genvar index = 0; index < QueueDepth; index++) begin : g_yield_queue
    assign yield_queue[index] = yields(
        queue_q[index].entry.slot,
        after_wait(
            order_t'(queue_q[index].order)
        ),
        after_start(
            order_t'(queue_q[index].order)
        ),
        after_floor(
            order_t'(queue_q[index].order)
        ),
        queue_q[index].entry.seq[SEQ_HALF-1:0]
    );
  end

  // Judge the pushed entry for each place it may come from, then pick
  // A message that continues its datagram takes the datagram's stamp, and a fresh first message
  // the stamp of this cycle or, when it left its decoder late, of the cycle before. A first
  // message that waited longer is judged a little late here, so it may wait one cycle more,
  // and is judged by its own stamp once queued.
  order_t held_order;
  logic   held_wait_later;
  logic   held_start_later;
  logic   held_floor_later;
  logic   fresh_wait_later;
  logic   fresh_start_later;
  logic   fresh_floor_later;
  logic   yield_held;
  logic   yield_message;
  logic   yield_header;

  assign held_order = held.kind == ENTRY_MESSAGE && !datagram_fresh_q ?
      order_t'(datagram_stamp_q) : order_t'(held.stamp);
  assign held_wait_later = after_wait(held_order);
  assign held_start_later = after_start(held_order);
  assign held_floor_later = after_floor(held_order);
  assign fresh_wait_later = !datagram_fresh_q ? after_wait(
      order_t'(datagram_stamp_q)
  ) : (msg_late_i ? after_wait(
      order_t'(stamp_previous_i)
  ) : after_wait(
      order_t'(stamp_i)
  ));
  assign fresh_start_later = !datagram_fresh_q ? after_start(
      order_t'(datagram_stamp_q)
  ) : (msg_late_i ? after_start(
      order_t'(stamp_previous_i)
  ) : after_start(
      order_t'(stamp_i)
  ));
  assign fresh_floor_later = !datagram_fresh_q ? after_floor(
      order_t'(datagram_stamp_q)
  ) : (msg_late_i ? after_floor(
      order_t'(stamp_previous_i)
  ) : after_floor(
      order_t'(stamp_i)
  ));

  assign yield_held = yields(
      intake.slot, held_wait_later, held_start_later, held_floor_later, held.seq[SEQ_HALF-1:0]
  );
  assign yield_message = yields(
      intake.slot,
      fresh_wait_later,
      fresh_start_later,
      fresh_floor_later,
      msg_i.desc.seq[SEQ_HALF-1:0]
  );
  assign yield_header = yields(
      intake.slot,
      after_wait(
          order_t'(stamp_i)
      ),
      after_start(
          order_t'(stamp_i)
      ),
      after_floor(
          order_t'(stamp_i)
      ),
      header_i.seq[SEQ_HALF-1:0]
  );
  assign yield_push = intake_held ? yield_held : (msg_valid_i ? yield_message : yield_header);

  // An entry arriving now waits a cycle when the other line warns of a first beat stamped with
  // this cycle, so both reach the tracker together and line A goes first. After a rewind the
  // entry at the port is presented again, so it holds no other frame back.
  logic option_free [2];
  logic option_yield[2];
  logic ready_back;
  logic ready_kept;
  logic ready_dropped;

  for (genvar option = 0; option < 2; option++) begin : g_option_free
    assign option_yield[option] = option_from_push[option] ? yield_push :
        yield_queue[2'(option_after[option])];
    assign option_free[option] = option_valid[option] && !option_droppable[option] && !hold_i &&
        !resolve_due && !(other_late_i && option_from_push[option]) &&
        !(open_valid_q && open_slot_q != option_entry[option].entry.slot) &&
        !(option == Kept && port_q == PORT_ENTRY &&
          port_entry_q.entry.slot != option_entry[option].entry.slot) &&
        !(answer_entry && shadow_entry_q.entry.slot != option_entry[option].entry.slot);
  end

  assign ready_back = option_free[Back] && room_back && !option_yield[Back];
  assign ready_kept = option_free[Kept] && room_kept && !option_yield[Kept];
  assign ready_dropped = option_free[Kept] && room_dropped && !option_yield[Kept];

  // Show the other line the oldest unanswered entry, from a register
  // An entry stays shown while it is in flight, since the tracker may retry it and rewind the
  // line to it. A dead head is passed over, as it is never presented. Both lines then decide from
  // registers and from the raw first beats of their decoders, and no path runs from one line's
  // intake into the other's choice. A marker that waits for its session verdict is not shown,
  // since the other line may have to finish the old session first.
  typedef struct packed {
    stamp_t      order;
    seq_half_t   seq;
    frame_slot_t slot;
  } shown_t;

  logic        shown_from_queue;
  shown_t      option_shown[2];
  shown_t      shown_d;
  frame_slot_t wait_slot_q;
  logic        passed_q;
  seq_half_t   last_q;

  logic option_live  [2];
  logic option_passed[2];
  logic passed_d;

  assign shown_from_queue = queue_count != '0 && !entry_dead(queue_head);

  // Weigh the shown slot against the newest datagram for each option, then pick
  // The shown entry is worked out for each option too, so the answer picks the wait registers.
  for (genvar option = 0; option < 2; option++) begin : g_option_shown
    frame_slot_t slot;

    always_comb begin
      option_shown[option].order = wait_stamp_q;
      option_shown[option].seq   = wait_seq_q;
      option_shown[option].slot  = wait_slot_q;
      if (shown_from_queue) begin
        option_shown[option].order = queue_head.order;
        option_shown[option].seq   = queue_head.entry.seq[SEQ_HALF-1:0];
        option_shown[option].slot  = queue_head.entry.slot;
      end else if (option_live[option]) begin
        option_shown[option].order = option_entry[option].order;
        option_shown[option].seq   = option_entry[option].entry.seq[SEQ_HALF-1:0];
        option_shown[option].slot  = option_entry[option].entry.slot;
      end
    end

    assign option_live[option] = option_valid[option] && !option_droppable[option];
    assign slot = shown_from_queue ? queue_head.entry.slot : (option_live[option] ?
        option_entry[option].entry.slot : wait_slot_q);
    assign option_passed[option] = newest_data && !header_take && slot == newest_slot &&
        seq_not_below(other_progress_i[SEQ_HALF-1:0], newest_last);
  end

  assign wait_d = candidate_live || port_q == PORT_ENTRY ||
      (backlog && (!intake_valid || intake_take));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q       <= 1'b0;
      wait_stamp_q <= '0;
      wait_seq_q   <= '0;
      wait_slot_q  <= '0;
      passed_q     <= 1'b0;
      last_q       <= '0;
    end else begin
      wait_q       <= wait_d;
      wait_stamp_q <= shown_d.order;
      wait_seq_q   <= shown_d.seq;
      wait_slot_q  <= shown_d.slot;
      // Mark the shown entry passed while no later datagram has come in behind it
      passed_q <= passed_d;
      last_q <= newest_last;
    end
  end

  assign wait_o = wait_q;
  assign wait_stamp_o = wait_stamp_q;
  assign wait_seq_o = wait_seq_q;
  assign passed_o = passed_q;
  assign last_o = last_q;
  assign open_o = open_valid_q;

  // The queue head is dropped only while nothing of the line is in flight
  assign head_droppable = queue_count != '0 && queue_next_q == queue_head_q &&
      port_q == PORT_IDLE && entry_dead(
      queue_head
  );

  // Cursor after each option, with and without a presentation now
  // A dead head is never presented, so both choices pass over it alike. A rewind comes with an
  // answer, so it never drops the head here.
  ring_t      option_stay [2];
  ring_t      option_step [2];
  seq_query_t option_query[2];
  logic       option_ranged[2];
  ring_t      next_back;
  ring_t      next_kept;
  ring_t      next_dropped;
  seq_query_t resolve_query;
  logic       resolve_pick;

  for (genvar option = 0; option < 2; option++) begin : g_option_query
    // Only the fields of the query are read
    /* verilator lint_off UNUSEDSIGNAL */
    line_entry_t entry;
    /* verilator lint_on UNUSEDSIGNAL */

    assign entry = option_entry[option].entry;
    assign option_stay[option] = head_droppable && !answer_entry ? queue_head_q + 1'b1 :
        option_after[option];
    assign option_step[option] = head_droppable && !answer_entry ? queue_head_q + 1'b1 :
        option_after[option] + 1'b1;
    assign option_ranged[option] = entry.kind == ENTRY_MESSAGE && slot_resolved[entry.slot] &&
        slot_last_valid[entry.slot];

    always_comb begin
      option_query[option]             = '0;
      option_query[option].op          = entry.kind == ENTRY_MESSAGE ? SEQ_OP_MESSAGE :
          SEQ_OP_HEARTBEAT;
      option_query[option].seq         = entry.seq;
      option_query[option].last        = option_ranged[option] ? slot_last[entry.slot] : entry.seq;
      option_query[option].speculative = !slot_resolved[entry.slot];
      option_query[option].frame       = entry.frame;
      option_query[option].stamp       = entry.stamp;
    end
  end

  assign next_back = ready_back ? option_step[Back] : option_stay[Back];
  assign next_kept = ready_kept ? option_step[Kept] : option_stay[Kept];
  assign next_dropped = ready_dropped ? option_step[Kept] : option_stay[Kept];

  always_comb begin
    resolve_query       = '0;
    resolve_query.op    = slot_ok[open_slot_q] ? SEQ_OP_COMMIT : SEQ_OP_FAIL;
    resolve_query.frame = slot_frame[open_slot_q];
    resolve_query.stamp = stamp_i;
  end

  // Resolve only while no entry is answered, which also rules out a rewind
  assign resolve_pick = resolve_due && port_q == PORT_IDLE && !answer_entry &&
      shadow_q != PORT_RESOLVE;

  // Pick the outcomes of the answer
  // The query of the resolution or of the entry is loaded without waiting for the choice. A
  // query the port does not present is never read, so only the operation decides it.
  ring_t queue_next_d;

  gfh_arb_answer #(
      .entry_t  (queued_t),
      .query_t  (seq_query_t),
      .shown_t  (shown_t),
      .RingWidth($bits(ring_t))
  ) u_answer (
      .result_i        (result_i),
      .answer_entry_i  (answer_entry),
      .answer_message_i(answer_message),
      .entry_back_i    (option_entry[Back]),
      .entry_kept_i    (option_entry[Kept]),
      .valid_back_i    (option_valid[Back]),
      .valid_kept_i    (option_valid[Kept]),
      .droppable_back_i(option_droppable[Back]),
      .droppable_kept_i(option_droppable[Kept]),
      .live_back_i     (option_live[Back]),
      .live_kept_i     (option_live[Kept]),
      .passed_back_i   (option_passed[Back]),
      .passed_kept_i   (option_passed[Kept]),
      .ranged_back_i   (option_ranged[Back]),
      .ranged_kept_i   (option_ranged[Kept]),
      .query_back_i    (option_query[Back]),
      .query_kept_i    (option_query[Kept]),
      .resolve_due_i   (resolve_due),
      .resolve_query_i (resolve_query),
      .shown_back_i    (option_shown[Back]),
      .shown_kept_i    (option_shown[Kept]),
      .free_back_i     (option_free[Back] && room_back),
      .free_kept_i     (option_free[Kept] && room_kept),
      .free_dropped_i  (option_free[Kept] && room_dropped),
      .ready_back_i    (ready_back),
      .ready_kept_i    (ready_kept),
      .ready_dropped_i (ready_dropped),
      .next_back_i     (next_back),
      .next_kept_i     (next_kept),
      .next_dropped_i  (next_dropped),
      .rewind_o        (rewind),
      .drop_o          (answer_drop),
      .entry_o         (present_entry),
      .valid_o         (present_valid),
      .droppable_o     (present_droppable),
      .live_o          (candidate_live),
      .passed_o        (passed_d),
      .ranged_o        (port_ranged_d),
      .query_o         (port_query_d),
      .shown_o         (shown_d),
      .free_o          (present_free),
      .ready_o         (present_ready),
      .next_o          (queue_next_d)
  );

  assign port_entry_d = present_entry;

  // Open a frame on a speculative claim, or on an AHEAD answer to its marker
  logic open_set;

  assign open_set = shadow_speculative_q && (answer_claim || (answer_entry && !rewind &&
      shadow_entry_q.entry.kind != ENTRY_MESSAGE && result_i.cls == CLS_AHEAD));
  assign port_d = resolve_pick ? PORT_RESOLVE : (present_ready ? PORT_ENTRY : PORT_IDLE);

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
      shadow_q      <= port_q;
      shadow_void_q <= rewind;
      queue_tail_q  <= queue_tail_q + ring_t'(queue_push);
      queue_head_q  <= queue_head_q + ring_t'(queue_pop);
      queue_next_q  <= queue_next_d;
      // An open frame only answers its own entries, so the slot is taken while none is open
      if (!open_valid_q) begin
        open_slot_q <= shadow_entry_q.entry.slot;
      end
      if (open_set) begin
        open_valid_q <= 1'b1;
      end
      if (answer_resolve || hold_i) begin
        open_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    port_entry_q         <= port_entry_d;
    port_query_q         <= port_query_d;
    port_ranged_q        <= port_ranged_d;
    shadow_entry_q       <= port_entry_q;
    shadow_speculative_q <= port_query_q.speculative;
    shadow_ranged_q      <= port_ranged_q;
  end

  // Skip a frame whose rest is committed, or that failed
  assign skip_start = (answer_drop && result_i.committed && shadow_ranged_q) ||
      (head_droppable && !answer_entry && queue_head.epoch == epoch_i && !queue_head.dead);
  // Only an answer drop starts a skip while an entry is answered, so the slot needs no answer
  assign skip_start_slot = answer_entry ? shadow_entry_q.entry.slot : queue_head.entry.slot;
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

  // Claims and beats

  claim_t     claim_push_entry;
  logic       claim_pop;
  logic       claim_head_valid;
  logic       claim_through;
  beat_addr_t claim_next_start;
  logic       ahead_released;
  logic       start_taken;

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

  // Find a fill claimed into the empty queue straight from the answer
  // Only a fill class without a retry can claim it, so none of the other answer decodes is
  // waited for.
  logic through_take;
  logic through_gone;
  logic claim_keep;

  logic fill_answer;
  logic through_ready;

  assign fill_answer = !result_i.retry && result_i.cls == CLS_FILL;
  assign through_ready = answer_message && claim_count == '0 && through_pick_i;
  assign claim_through = answer_message && claim_count == '0 && fill_answer;
  assign through_take = through_ready && fill_answer;
  assign through_gone = through_take && beat_o.last;
  assign through_o = claim_through;

  // Keep every claim in the queue but a fill that leaves whole at once
  assign claim_keep = answer_claim && !through_gone;

  gfh_arb_claims #(
      .ClaimDepth(ClaimDepth)
  ) u_claims (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (claim_keep),
      .through_i     (through_gone),
      .push_entry_i  (claim_push_entry),
      .pop_i         (claim_pop),
      .head_o        (claim_head),
      .head_valid_o  (claim_head_valid),
      .count_o       (claim_count),
      .next_start_o  (claim_next_start),
      .oldest_start_o(claim_oldest_start),
      .top_valid_o   (top_valid_o),
      .top_ticket_o  (top_ticket_o),
      .fill_queued_o (fill_queued_o),
      .slot_read_i   (slot_read),
      .read_claimed_o(read_claimed)
  );

  gfh_arb_release u_release (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .skew_window_i   (skew_window_i),
      .stamp_i         (stamp_i),
      .high_water_i    (high_water),
      .other_up_i      (other_up_i),
      .other_progress_i(other_progress_i),
      .head_valid_i    (claim_head_valid),
      .head_id_i       (claim_head.id),
      .head_seq_i      (claim_head.seq),
      .head_stamp_i    (claim_head.stamp),
      .released_o      (ahead_released)
  );

  gfh_arb_beats #(
      .SOURCE(SOURCE)
  ) u_beats (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .epoch_i           (epoch_i),
      .slot_resolved_i   (slot_resolved),
      .slot_ok_i         (slot_ok),
      .slot_spec_sent_i  (slot_spec_sent),
      .claim_head_i      (claim_head),
      .claim_head_valid_i(claim_head_valid),
      .claim_count_i     (claim_count),
      .claim_next_start_i(claim_next_start),
      .claim_push_i      (claim_keep),
      .claim_push_start_i(claim_push_entry.start),
      .ahead_released_i  (ahead_released),
      .claim_pop_o       (claim_pop),
      .beat_read_o       (beat_read),
      .beat_raddr_o      (beat_raddr),
      .beat_rdata_i      (beat_rdata),
      .written_i         (written),
      .written_addr_i    (written_addr),
      .written_beat_i    (written_beat),
      .write_addr_i      (write_addr),
      .beats_used_i      (beats_used),
      .beat_valid_o      (beat_valid_o),
      .beat_through_o    (beat_through_o),
      .beat_o            (beat_o),
      .beat_start_o      (beat_start_o),
      .beat_top_o        (beat_top_o),
      .beat_ticket_o     (beat_ticket_o),
      .beat_owner_o      (beat_owner_o),
      .grant_i           (grant_i),
      .through_take_i    (through_take),
      .start_taken_o     (start_taken),
      .spec_mark_o       (spec_mark),
      .spec_through_o    (spec_through),
      .streaming_o       (streaming)
  );

  // Frame retirement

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

  // Note when every entry of the open frame has left the queue
  // The flag is taken from a register to keep the queue compare off the choice of the port. A
  // claim answered in the same cycle clears it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_drained_q <= 1'b0;
    end else begin
      open_drained_q <= open_valid_q && open_slot_q == slot_read && oldest_past_end &&
          !answer_claim;
    end
  end

  assign frame_valid_o = slot_any && head_resolved && oldest_past_end && !read_claimed &&
      head_spec_sent && !(open_valid_q && open_slot_q == slot_read);
  assign frame_o.source = SOURCE;
  assign frame_o.frame = head_frame;
  assign frame_o.commit = head_ok;

  assign slot_retire = slot_any && head_resolved && oldest_past_end && !read_claimed &&
      !(open_valid_q && open_slot_q == slot_read) &&
      (!head_spec_sent || frame_ready_i);
  assign frame_failed_o = slot_retire && head_spec_sent && !head_ok;

  // Progress of the line
  // A started message is taken a cycle late, since its start follows the output grant, which the
  // tracker's answer of the same cycle can reach through a claim that passes straight on.

  seq_t progress_q;
  logic started_q;
  seq_t started_seq_q;
  seq_t progress_dropped;
  seq_t progress_kept;
  seq_t progress_d;

  // Work out the progress for a drop and without one, then pick by the drop
  assign progress_dropped = result_i.committed && shadow_ranged_q &&
      slot_last_valid[shadow_entry_q.entry.slot] ? slot_last[shadow_entry_q.entry.slot] :
      shadow_entry_q.entry.seq;
  assign progress_kept = started_q ? started_seq_q : progress_q;
  assign progress_d = ({SEQ_WIDTH{answer_drop}} & progress_dropped) |
      ({SEQ_WIDTH{!answer_drop}} & progress_kept);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= start_taken;
    end
  end

  always_ff @(posedge clk_i) begin
    started_seq_q <= claim_head.seq;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      progress_q <= '0;
    end else begin
      progress_q <= progress_d;
    end
  end

  assign progress_o = progress_q;

  // Checks

  function automatic logic order_near(stamp_t own, stamp_t other);
    stamp_t distance;
    distance = own - other + stamp_t'(OrderReach - 1);
    return OrderWidth == STAMP_WIDTH || distance < stamp_t'(2 * OrderReach - 1);
  endfunction

  `GFH_ASSERT(queue_within_depth, queue_count <= 3'(QueueDepth))
  `GFH_ASSERT(open_frame_answers_own, open_valid_q && open_set |->
                                      shadow_entry_q.entry.slot == open_slot_q)
  `GFH_ASSERT(next_within_queue, 3'(queue_next_q - queue_head_q) <= queue_count)
  `GFH_ASSERT(answer_matches_head, answer_entry |-> queue_count != '0)
  `GFH_ASSERT(one_open_frame, open_valid_q |-> slot_any)
  `GFH_ASSERT_HANDSHAKE(frame_handshake, frame_valid_o, frame_ready_i, frame_o)
  `GFH_ASSERT_KNOWN(query_known, query_valid_o)
  `GFH_ASSERT(entry_when_ready, (port_d == PORT_ENTRY) == present_ready)
  `GFH_ASSERT(
      held_is_intake,
      intake_held |-> held.kind == intake.kind && held.stamp == intake.stamp && held.seq[SEQ_HALF-1:0] == intake.seq[SEQ_HALF-1:0])
  // The narrow order tests hold only while the stamps they weigh lie within their reach
  `GFH_ASSERT(order_within_reach_of_wait, present_free && other_wait_i |-> order_near(
                                          present_entry.order, other_wait_stamp_i))
  `GFH_ASSERT(order_within_reach_of_start, present_free && other_start_i |-> order_near(
                                           present_entry.order, stamp_i))
  `GFH_ASSERT(wait_shown_when_held, present_valid && !present_droppable && frame_holds(
                                    present_entry.entry.slot) |=> wait_q)

endmodule
