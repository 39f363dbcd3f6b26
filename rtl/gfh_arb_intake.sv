// Entry buffer and intake of a line

module gfh_arb_intake
  import gfh_pkg::*;
#(
    parameter source_e SOURCE = SRC_LINE_A
) (
    input logic clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Block state
    input logic                         enable_i,
    input logic                         session_known_i,
    input session_t                     session_i,
    input logic     [PAST_SESSIONS-1:0] past_valid_i,
    input session_t [PAST_SESSIONS-1:0] past_i,
    input logic                         report_drop_i,
    input session_t                     join_session_i,

    // Staging queue and the entries arriving now
    input  logic        stage_valid_i,
    input  line_entry_t stage_head_i,
    input  logic        stage_any_i,
    input  line_entry_t stage_oldest_i,
    input  logic        stage_joined_i,
    input  line_entry_t header_entry_i,
    input  logic        header_take_i,
    input  logic        message_new_i,
    input  logic        message_valid_i,
    input  logic        header_valid_i,
    input  line_entry_t message_entry_i,
    output logic        stage_pop_o,

    // Frame slots
    input  logic        [   LINE_FRAMES-1:0] slot_resolved_i,
    input  logic        [   LINE_FRAMES-1:0] slot_ok_i,
    input  logic        [ENTRY_ADDR_WIDTH:0] skip_end_index_i,
    input  entry_id_t                        skip_end_id_i,
    output logic        [ENTRY_ADDR_WIDTH:0] end_index_o,
    output logic                             last_start_o,
    output line_entry_t                      marker_o,

    // Classification queue
    input  logic        queue_full_i,
    output logic        queue_push_o,
    output logic        intake_valid_o,
    output logic        intake_stored_o,
    output logic        intake_take_o,
    output line_entry_t intake_o,
    output logic        intake_held_o,
    output line_entry_t held_o,
    output entry_id_t   intake_next_id_o,
    input  logic        skip_start_i,
    input  frame_slot_t skip_slot_i,

    // Entries held in the buffer
    output logic [ENTRY_ADDR_WIDTH:0] entries_used_o,

    // Session report and events
    output logic   report_judged_o,
    output logic   report_valid_o,
    output learn_t report_o,
    output logic   report_join_o,
    output logic   other_session_o,
    output logic   end_valid_o,
    output seq_t   end_seq_o,
    output time_t  end_time_o
);

  `include "gfh_assert.svh"

  localparam int unsigned EntryPtrWidth = ENTRY_ADDR_WIDTH + 1;

  // Copies of the read data valid, one for each group of wide field selects
  // A single valid picking every field of the views sits behind a long buffer chain on the way
  // into the intake's decisions. The valid keeps the kind and slot that the decisions read.
  localparam int unsigned SelectIntake = 0;
  localparam int unsigned SelectStored = 1;
  localparam int unsigned SelectMarker = 2;
  localparam int unsigned SelectHeldSeq = 3;
  localparam int unsigned SelectHeldStamp = 4;
  localparam int unsigned Selects = 5;

  typedef logic [EntryPtrWidth-1:0] entry_ptr_t;

  typedef enum logic [1:0] {
    VERDICT_ACCEPT = 2'd0,
    VERDICT_DROP   = 2'd1,
    VERDICT_WAIT   = 2'd2
  } verdict_e;

  // Entry buffer
  entry_ptr_t                         entry_write_q;
  entry_ptr_t                         entry_after_q;
  entry_ptr_t                         entry_read_q;
  entry_ptr_t                         entries_used;
  entry_ptr_t                         entries_used_q;
  logic                               entry_ram_write;
  logic                               entry_store;
  logic                               entry_ram_read;
  line_entry_t                        entry_rdata;
  logic                               entry_rdata_valid_q;
  logic        [         Selects-1:0] select_q;
  // RAM addresses on their own counters, since the macro pins load them heavily
  logic        [ENTRY_ADDR_WIDTH-1:0] entry_waddr_q;
  logic        [ENTRY_ADDR_WIDTH-1:0] entry_raddr_q;

  // Intake
  logic                               queue_push;
  logic                               intake_valid;
  line_entry_t                        intake;
  line_entry_t                        fresh;
  logic                               intake_take;
  logic                               intake_bypass;
  logic                               intake_marker;
  verdict_e                           verdict;
  logic                               verdict_other;
  logic                               frame_accept_q;
  frame_slot_t                        frame_accept_slot_q;
  logic                               skip_valid_q;
  frame_slot_t                        skip_slot_q;
  logic                               intake_skipped;
  entry_id_t                          intake_next_id_q;
  // Only some fields of the views are read
  /* verilator lint_off UNUSEDSIGNAL */
  line_entry_t                        marker;
  line_entry_t                        stored;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               marker_here;
  logic                               last_start;

  // Skip over a frame
  logic                               jump_q;
  logic                               jump_ahead;
  entry_ptr_t                         jump_distance;
  logic                               store_taken;
  logic                               store_kept;
  logic                               read_taken;
  logic                               read_kept;
  entry_ptr_t                         used_taken;
  entry_ptr_t                         used_kept;

  assign entries_used = entries_used_q;

  gfh_ram_1r1w #(
      .WIDTH($bits(line_entry_t)),
      .DEPTH(LINE_ENTRIES)
  ) u_entries (
      .clk_i  (clk_i),
      .we_i   (entry_ram_write),
      .waddr_i(entry_waddr_q),
      .wdata_i(stage_head_i),
      .re_i   (entry_ram_read),
      .raddr_i(entry_raddr_q),
      .rdata_o(entry_rdata)
  );

  // Oldest entry
  assign intake_bypass = !entry_rdata_valid_q && entries_used == '0 && stage_valid_i;
  assign intake_valid  = entry_rdata_valid_q || intake_bypass;
  // Choose the staged head here again rather than take the copy that feeds the RAM write data,
  // whose load of eight macro pins would sit on the path into the classification port. Only the
  // kind and slot, which the intake's decisions read, are picked by the valid itself.
  always_comb begin
    intake = select_q[SelectIntake] ? entry_rdata : (stage_any_i ? stage_oldest_i : fresh);
    intake.kind = entry_rdata_valid_q ? entry_rdata.kind :
        (stage_any_i ? stage_oldest_i.kind : fresh.kind);
    intake.slot = entry_rdata_valid_q ? entry_rdata.slot :
        (stage_any_i ? stage_oldest_i.slot : fresh.slot);
  end

  // Take the decoder's entry of this cycle by the kind of its step, since the decoder sends one
  // step a cycle. The kind and slot follow the message valid and every other field the header
  // valid, so that the wide choice of fields does not load the select of the intake's control.
  always_comb begin
    fresh      = header_valid_i ? header_entry_i : message_entry_i;
    fresh.kind = message_valid_i ? ENTRY_MESSAGE : header_entry_i.kind;
    fresh.slot = message_valid_i ? message_entry_i.slot : header_entry_i.slot;
  end
  assign intake_marker  = intake.kind != ENTRY_MESSAGE;
  assign intake_skipped = skip_valid_q && intake.slot == skip_slot_q;

  // Judge datagrams on a view of the intake that a message arriving now cannot be, so that the
  // session compares do not wait for the message inputs
  always_comb begin
    marker = select_q[SelectStored] ? entry_rdata : (stage_any_i ? stage_oldest_i : header_entry_i);
    marker.kind = select_q[SelectMarker] ? entry_rdata.kind :
        (stage_any_i ? stage_oldest_i.kind : header_entry_i.kind);
    marker.slot = select_q[SelectMarker] ? entry_rdata.slot :
        (stage_any_i ? stage_oldest_i.slot : header_entry_i.slot);
  end
  assign marker_here = entry_rdata_valid_q ? entry_rdata.kind != ENTRY_MESSAGE :
      entries_used == '0 && (stage_any_i ? stage_oldest_i.kind != ENTRY_MESSAGE :
      header_take_i && !message_new_i);

  // Compare each place a view may come from with a session, then pick, since the choice of the
  // view fans out to every field of the view. The pick is written in gates, because synthesis
  // moves a compare behind a choice between two compares and loads the select with the session.
  function automatic logic stored_session_is(session_t session);
    return (entry_rdata_valid_q && entry_rdata.session == session) ||
        (!entry_rdata_valid_q && stage_oldest_i.session == session);
  endfunction

  function automatic logic marker_session_is(session_t session);
    return (entry_rdata_valid_q && entry_rdata.session == session) ||
        (!entry_rdata_valid_q && stage_any_i && stage_oldest_i.session == session) ||
        (!entry_rdata_valid_q && !stage_any_i && header_entry_i.session == session);
  endfunction

  // Match the sessions adopted earlier in the join
  logic [PAST_SESSIONS-1:0] marker_past;
  logic [PAST_SESSIONS-1:0] stored_past;
  logic                     stored_current;

  for (genvar entry = 0; entry < PAST_SESSIONS; entry++) begin : g_past
    assign marker_past[entry] = past_valid_i[entry] && marker_session_is(past_i[entry]);
    assign stored_past[entry] = past_valid_i[entry] && stored_session_is(past_i[entry]);
  end

  // Judge the session of a datagram
  always_comb begin
    verdict       = VERDICT_ACCEPT;
    verdict_other = 1'b0;
    if (!enable_i) begin
      verdict = VERDICT_DROP;
    end else if (session_known_i && marker_session_is(session_i)) begin
      verdict = VERDICT_ACCEPT;
    end else if (session_known_i && |marker_past) begin
      verdict       = VERDICT_DROP;
      verdict_other = 1'b1;
    end else if (!slot_resolved_i[marker.slot]) begin
      verdict = VERDICT_WAIT;
    end else if (!slot_ok_i[marker.slot]) begin
      verdict = VERDICT_DROP;
    end else if (report_drop_i) begin
      verdict       = VERDICT_DROP;
      verdict_other = 1'b1;
    end else begin
      verdict = VERDICT_WAIT;
    end
  end

  function automatic logic slot_passed(frame_slot_t slot);
    return !(skip_valid_q && slot == skip_slot_q) && slot_resolved_i[slot] && slot_ok_i[slot];
  endfunction

  logic rdata_passed;
  logic stage_passed;

  assign rdata_passed = slot_passed(entry_rdata.slot);
  assign stage_passed = slot_passed(stage_oldest_i.slot);

  // Report a datagram of an unknown session once it has passed its checks
  // A header taken in this cycle waits a cycle, since its slot's flags still belong to the slot's
  // previous frame. The report reads only stored entries, so that no decoder input reaches it.
  assign stored = select_q[SelectStored] ? entry_rdata : stage_oldest_i;
  assign report_judged_o = (entry_rdata_valid_q ? entry_rdata.kind != ENTRY_MESSAGE :
      entries_used == '0 && stage_any_i && stage_oldest_i.kind != ENTRY_MESSAGE) &&
      (entry_rdata_valid_q ? rdata_passed : stage_passed);
  assign report_valid_o = report_judged_o && enable_i &&
      !(session_known_i && stored_current) &&
      !(session_known_i && |stored_past);

  // Match the current and the joined session, the latter kept off the learn path into gfh_rcv
  assign stored_current = stored_session_is(session_i);
  assign report_join_o = (entry_rdata_valid_q && entry_rdata.session == join_session_i) ||
      (!entry_rdata_valid_q && stage_joined_i);

  assign report_o.session = stored.session;
  assign report_o.seq = stored.seq;
  assign report_o.ingress_time = stored.ingress_time;
  assign report_o.source = SOURCE;

  // Take or push the intake
  always_comb begin
    intake_take = 1'b0;
    queue_push  = 1'b0;
    if (intake_valid) begin
      if (intake_skipped) begin
        intake_take = 1'b1;
      end else if (intake_marker) begin
        if (verdict == VERDICT_DROP) begin
          intake_take = 1'b1;
        end else if (verdict == VERDICT_ACCEPT) begin
          intake_take = intake.kind == ENTRY_DATA || !queue_full_i;
          queue_push  = intake.kind != ENTRY_DATA && !queue_full_i;
        end
      end else if (!frame_accept_q || intake.slot != frame_accept_slot_q) begin
        intake_take = 1'b1;
      end else begin
        intake_take = !queue_full_i;
        queue_push  = !queue_full_i;
      end
    end
  end

  assign queue_push_o = queue_push;
  assign intake_valid_o = intake_valid;
  assign intake_stored_o = entry_rdata_valid_q;
  assign intake_take_o = intake_take;
  assign intake_o = intake;
  assign intake_next_id_o = intake_next_id_q;

  // Show the intake as held in a register or the entry RAM, for order tests made ahead of the
  // choice between it and the decoder's entries of this cycle
  assign intake_held_o = entry_rdata_valid_q || stage_any_i;

  // Carry only the fields that the order tests read in the held view, each group on its own
  // select, to keep the load of each select low
  always_comb begin
    held_o = '0;
    held_o.kind = entry_rdata_valid_q ? entry_rdata.kind : stage_oldest_i.kind;
    held_o.seq[SEQ_HALF-1:0] = select_q[SelectHeldSeq] ? entry_rdata.seq[SEQ_HALF-1:0] :
        stage_oldest_i.seq[SEQ_HALF-1:0];
    held_o.stamp = select_q[SelectHeldStamp] ? entry_rdata.stamp : stage_oldest_i.stamp;
  end

  // Events
  assign other_session_o = marker_here && !(skip_valid_q && marker.slot == skip_slot_q) &&
      verdict == VERDICT_DROP && verdict_other;
  assign end_valid_o = queue_push && intake.kind == ENTRY_END;
  assign end_seq_o = marker.seq;
  assign end_time_o = marker.ingress_time;

  // Last sequence of an accepted datagram
  assign last_start = marker_here && marker.kind == ENTRY_DATA &&
      !(skip_valid_q && marker.slot == skip_slot_q) && verdict == VERDICT_ACCEPT;
  assign last_start_o = last_start;
  assign marker_o = marker;

  // Store the staged head unless the intake takes it now
  // Both outcomes of the intake's take are worked out ahead and picked last, since the take waits
  // for the session verdict and the queue.
  assign store_taken = stage_valid_i && !intake_bypass &&
      entries_used != entry_ptr_t'(LINE_ENTRIES);
  assign store_kept = stage_valid_i && entries_used != entry_ptr_t'(LINE_ENTRIES);
  assign entry_store = intake_take ? store_taken : store_kept;
  assign stage_pop_o = (intake_bypass && intake_take) || entry_store;
  // Write the staged head into the free word on every cycle with room, and advance only on a
  // store. This keeps the decoder inputs and the intake choice off the RAM write enable.
  assign entry_ram_write = entries_used != entry_ptr_t'(LINE_ENTRIES);

  // Read one entry ahead
  assign entry_ram_read = entries_used != '0 && (!entry_rdata_valid_q || intake_take) &&
      !jump_ahead;
  // Choose between the write pointer and its successor, kept ready, to keep an add off the intake
  assign end_index_o = entry_store ? entry_after_q : entry_write_q;
  assign entries_used_o = entries_used;

  // Pass over a skipped frame still in the entry buffer
  // The jump is taken a cycle after the skip so that the classification answer does not reach
  // the RAM read port. Entries of the frame read in between are taken as skipped at the intake.
  assign jump_distance = skip_end_index_i - entry_read_q;
  assign jump_ahead = jump_q && jump_distance != '0 && jump_distance <= entries_used;

  // Count the entries held for either outcome of the take
  assign read_taken = entries_used != '0 && !jump_ahead;
  assign read_kept = entries_used != '0 && !entry_rdata_valid_q && !jump_ahead;
  assign used_taken = entries_used_q + entry_ptr_t'(store_taken) -
      (jump_ahead ? jump_distance : entry_ptr_t'(read_taken));
  assign used_kept = entries_used_q + entry_ptr_t'(store_kept) -
      (jump_ahead ? jump_distance : entry_ptr_t'(read_kept));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_write_q       <= '0;
      entry_after_q       <= entry_ptr_t'(1);
      entry_read_q        <= '0;
      entry_waddr_q       <= '0;
      entry_raddr_q       <= '0;
      entries_used_q      <= '0;
      jump_q              <= 1'b0;
      entry_rdata_valid_q <= 1'b0;
      select_q            <= '0;
      frame_accept_q      <= 1'b0;
      frame_accept_slot_q <= '0;
      skip_valid_q        <= 1'b0;
      skip_slot_q         <= '0;
      intake_next_id_q    <= '0;
    end else begin
      if (entry_store) begin
        entry_write_q <= entry_after_q;
        entry_after_q <= entry_after_q + 1'b1;
        entry_waddr_q <= entry_waddr_q + 1'b1;
      end
      entries_used_q <= intake_take ? used_taken : used_kept;
      jump_q         <= skip_start_i && slot_resolved_i[skip_slot_i];
      if (jump_ahead) begin
        entry_read_q        <= skip_end_index_i;
        entry_raddr_q       <= skip_end_index_i[ENTRY_ADDR_WIDTH-1:0];
        entry_rdata_valid_q <= 1'b0;
        select_q            <= '0;
      end else begin
        if (entry_ram_read) begin
          entry_read_q  <= entry_read_q + 1'b1;
          entry_raddr_q <= entry_raddr_q + 1'b1;
        end
        entry_rdata_valid_q <= entry_ram_read || (entry_rdata_valid_q && !intake_take);
        // Follow each copy from its own register, so that synthesis does not merge the copies
        for (int copy = 0; copy < Selects; copy++) begin
          select_q[copy] <= entry_ram_read || (select_q[copy] && !intake_take);
        end
      end
      if (intake_take) begin
        intake_next_id_q <= intake.id + 1'b1;
      end
      if (jump_ahead) begin
        intake_next_id_q <= skip_end_id_i;
      end

      // Follow the datagram at the intake
      if (intake_take && intake.kind == ENTRY_DATA && !intake_skipped) begin
        frame_accept_q      <= verdict == VERDICT_ACCEPT;
        frame_accept_slot_q <= intake.slot;
      end
      if (skip_start_i) begin
        skip_valid_q <= 1'b1;
        skip_slot_q  <= skip_slot_i;
      end else if (intake_take && intake_marker && intake.slot != skip_slot_q) begin
        skip_valid_q <= 1'b0;
      end
    end
  end

  // Checks
  `GFH_ASSERT(select_copies_match, select_q == {Selects{entry_rdata_valid_q}})
  `GFH_ASSERT(entries_never_overrun, entries_used <= entry_ptr_t'(LINE_ENTRIES))
  `GFH_ASSERT(entry_count_matches, entries_used_q == entry_ptr_t'(entry_write_q - entry_read_q))
  `GFH_ASSERT(entry_successor_matches, entry_after_q == entry_ptr_t'(entry_write_q + 1'b1))
  `GFH_ASSERT(
      entry_address_copies_match,
      entry_waddr_q == entry_write_q[ENTRY_ADDR_WIDTH-1:0] && entry_raddr_q == entry_read_q[ENTRY_ADDR_WIDTH-1:0])
  `GFH_ASSERT(queue_push_has_room, queue_push |-> !queue_full_i)
  `GFH_ASSERT(one_decoder_step, !(message_valid_i && header_valid_i))
  `GFH_ASSERT(intake_is_staged_head,
              !entry_rdata_valid_q && intake_valid |-> intake == stage_head_i)
  `GFH_ASSERT(last_from_taken_datagram,
              last_start |-> intake_take && intake == marker && intake.kind == ENTRY_DATA)
  `GFH_ASSERT(report_from_marker, report_valid_o |-> stored == marker)
  `GFH_ASSERT(join_match_of_stored,
              report_judged_o |-> report_join_o == (stored.session == join_session_i))

endmodule
