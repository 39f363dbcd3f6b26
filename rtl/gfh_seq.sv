// Sequence tracker

module gfh_seq
  import gfh_pkg::*;
  import gfh_seq_pkg::*;
(
    input logic clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Classification ports: line A, line B, replay
    input  logic        [2:0] query_valid_i,
    input  seq_query_t  [2:0] query_i,
    output seq_result_t [2:0] result_o,

    // Join or session change
    input logic init_valid_i,
    input seq_t init_next_i,
    input seq_t init_head_i,

    // Leave, which discards the gap table
    input logic leave_i = 1'b0,

    // Output position and live head. The merge raises next_skip_i in the cycle before it steps
    // next over a sequence that nothing claims, and every port is then held while a message would
    // claim that sequence.
    input  seq_t next_i,
    input  logic next_skip_i = 1'b0,
    output seq_t head_o,
    output logic gaps_empty_o,

    // Ranges to list again
    input  logic       relist_valid_i,
    output logic       relist_ready_o,
    input  seq_range_t relist_i,
    input  logic       relist_immediate_i,

    // Offers
    input  logic                         mark_valid_i,
    input  gap_index_t                   mark_index_i,
    output logic                         mark_taken_o,
    output seq_range_t                   mark_range_o,
    output logic                         edit_o,
    output logic       [GAP_ENTRIES-1:0] moved_down_o,
    output logic       [GAP_ENTRIES-1:0] moved_up_o,
    output logic       [GAP_ENTRIES-1:0] renewed_o,
    output logic       [GAP_ENTRIES-1:0] joined_o,
    output logic       [GAP_ENTRIES-1:0] past_o,
    output logic       [GAP_ENTRIES-1:0] near_o,
    output stamp_t                       stamp_o,

    // Listed parts of a range
    input  logic       ask_valid_i,
    output logic       ask_ready_o,
    input  seq_range_t ask_i,
    output logic       answer_valid_o,
    input  logic       answer_ready_i,
    output logic       answer_part_o,
    output seq_range_t answer_o,
    output logic       answer_end_o,

    // Replay copies dropped as splits of a full table
    output logic split_refused_valid_o,
    output seq_t split_refused_seq_o,

    // Gap table
    output seq_gap_t    [GAP_ENTRIES-1:0] gaps_o,
    output seq_events_t                   events_o
);

  `include "gfh_assert.svh"

  localparam int unsigned Ports = SEQ_PORTS;
  localparam int unsigned Entries = GAP_ENTRIES;

  // State
  seq_t                                  head_q;
  logic                                  open_valid_q;
  logic                                  open_line_q;
  frame_id_t                             open_frame_q;
  seq_t                                  open_low_q;
  seq_t                                  open_head_q;
  logic                                  open_top_q;
  fill_run_t     [        FILL_RUNS-1:0] runs_q;
  run_count_t                            run_count_q;
  seq_t                                  run_next_q;
  logic          [            Ports-1:0] held_q;
  logic          [            Ports-1:0] kill_q;
  logic                                  last_port_valid_q;
  logic                                  last_opened_q;
  logic                                  last_raised_q;
  logic                                  last_run_q;
  logic                                  last_grew_q;
  logic                                  follow_head_q;
  logic                                  follow_beat_q;
  logic                                  follow_append_q;
  logic                                  follow_copy_q;
  logic                                  follow_remove_q;
  logic                                  follow_first_q;
  logic                                  follow_last_q;
  logic                                  follow_split_q;
  logic                                  barrier_q;
  stamp_t                                stamp_q;
  seq_state_t                            state;

  // Gap table
  seq_gap_t      [          Entries-1:0] table_gaps;
  logic          [    GAP_INDEX_WIDTH:0] table_count;
  logic                                  table_full;
  logic                                  table_busy;
  logic                                  table_grows;
  logic                                  table_changed;
  logic                                  table_edit;
  logic                                  table_mark_edited;
  logic                                  table_mark_kept;
  seq_range_t                            range_edited;
  seq_range_t                            range_kept;
  logic          [          Entries-1:0] down_edited;
  logic          [          Entries-1:0] up_edited;
  logic          [          Entries-1:0] renewed_edited;
  logic          [          Entries-1:0] down_kept;
  logic          [          Entries-1:0] up_kept;
  logic          [          Entries-1:0] renewed_kept;

  // Compare stage
  seq_query_t    [            Ports-1:0] query_q;
  seq_compare_t  [            Ports-1:0] compare;
  seq_t          [            Ports-1:0] plus;
  seq_t          [            Ports-1:0] minus;
  seq_order_t    [            Ports-1:0] older_last;
  logic          [            Ports-1:0] older_plus_last;
  logic          [                  1:0] last_port_d;
  gap_index_t                            last_index_d;
  logic          [            Ports-1:0] index_above_last;
  logic          [            Ports-1:0] index_at_last;
  gap_index_t    [            Ports-1:0] index_below;
  logic                                  top_listed;
  logic                                  next_stable;
  logic                                  next_step;

  // Decision stage
  seq_outcome_t                          outcome;
  logic                                  hold;
  seq_result_t   [            Ports-1:0] result;
  logic          [            Ports-1:0] stops;
  logic          [                  1:0] decide_port;
  // The results come from each port, the rest from the port that changed the state
  /* verilator lint_off UNUSEDSIGNAL */
  seq_decision_t                         chosen;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  changed;
  logic                                  commit;
  logic                                  fail;
  logic                                  undo;
  logic                                  relist;
  fill_run_t                             relist_run;
  logic          [$clog2(FILL_RUNS)-1:0] run_slot;

  gfh_seq_compare u_compare (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .query_i           (query_i),
      .next_i            (next_i),
      .head_i            (head_q),
      .open_low_i        (open_low_q),
      .open_head_i       (open_head_q),
      .run_next_i        (run_next_q),
      .last_port_i       (last_port_d),
      .last_index_i      (last_index_d),
      .gaps_i            (table_gaps),
      .count_i           (table_count),
      .query_o           (query_q),
      .compare_o         (compare),
      .plus_o            (plus),
      .minus_o           (minus),
      .older_last_o      (older_last),
      .older_plus_last_o (older_plus_last),
      .index_above_last_o(index_above_last),
      .index_at_last_o   (index_at_last),
      .index_below_o     (index_below),
      .top_listed_o      (top_listed),
      .next_stable_o     (next_stable),
      .next_step_o       (next_step),
      .near_o            (near_o)
  );

  always_comb begin
    state                 = '0;
    state.head            = head_q;
    state.open_valid      = open_valid_q;
    state.open_line       = open_line_q;
    state.open_top        = open_top_q;
    state.open_head       = open_head_q;
    state.run_count       = run_count_q;
    state.last_port_valid = last_port_valid_q;
    state.last_opened     = last_opened_q;
    state.last_raised     = last_raised_q;
    state.last_run        = last_run_q;
    state.last_grew       = last_grew_q;
    state.barrier         = barrier_q;
  end

  gfh_seq_decide u_decide (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .active_i          (held_q & ~kill_q),
      .query_i           (query_q),
      .compare_i         (compare),
      .plus_i            (plus),
      .minus_i           (minus),
      .older_last_i      (older_last),
      .older_plus_last_i (older_plus_last),
      .index_above_last_i(index_above_last),
      .index_at_last_i   (index_at_last),
      .index_below_i     (index_below),
      .follow_head_i     (follow_head_q),
      .follow_beat_i     (follow_beat_q),
      .follow_append_i   (follow_append_q),
      .follow_copy_i     (follow_copy_q),
      .follow_remove_i   (follow_remove_q),
      .follow_first_i    (follow_first_q),
      .follow_last_i     (follow_last_q),
      .follow_split_i    (follow_split_q),
      .top_listed_i      (top_listed),
      .state_i           (state),
      .table_full_i      (table_full),
      .table_busy_i      (table_busy),
      .table_grows_i     (table_grows),
      .outcome_o         (outcome)
  );

  // Hold every port when next moved by more than one, or moved past a message that claims the
  // old next, or is about to step over it. The late next only reaches the last gate of the hold,
  // which gates results and state writes, and the gap table takes it as a late cancel of its edit.
  assign hold = next_stable ? (next_skip_i && outcome.claims_next) :
      !(next_step && !outcome.claims_next);

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      result[port] = outcome.results[port];
      stops[port]  = outcome.stops[port];
      if (hold) begin
        result[port]       = '0;
        result[port].first = port == 0;
        result[port].retry = 1'b1;
        result[port].cls   = CLS_NONE;
        stops[port]        = held_q[port] && !kill_q[port];
      end
    end
  end

  assign decide_port      = outcome.port;
  assign last_port_d      = hold ? 2'd0 : decide_port;
  assign last_index_d     = hold ? '0 : chosen.index;
  assign chosen           = outcome.chosen;
  assign result_o         = result;
  assign changed          = chosen.accepted && !hold;
  assign commit           = chosen.commit && !hold;
  assign fail             = chosen.fail && !hold;

  // List a range again like a failed frame with one run
  assign relist_ready_o   = !table_busy && !fail && !init_valid_i;
  assign relist           = relist_valid_i && relist_ready_o;
  assign undo             = fail || relist;
  assign relist_run.first = relist_i.first;
  assign relist_run.last  = relist_i.last;
  assign run_slot         = chosen.opened ? '0 : run_count_q[$clog2(FILL_RUNS)-1:0];

  // Count cycles in step with the arrival stamps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_q <= '0;
    end else begin
      stamp_q <= stamp_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q            <= '0;
      kill_q            <= '0;
      head_q            <= '0;
      open_valid_q      <= 1'b0;
      open_line_q       <= 1'b0;
      open_frame_q      <= '0;
      open_low_q        <= '0;
      runs_q            <= '0;
      open_head_q       <= '0;
      open_top_q        <= 1'b0;
      run_count_q       <= '0;
      run_next_q        <= '0;
      last_port_valid_q <= 1'b0;
      follow_head_q     <= 1'b0;
      follow_beat_q     <= 1'b0;
      follow_append_q   <= 1'b0;
      follow_copy_q     <= 1'b0;
      follow_remove_q   <= 1'b0;
      follow_first_q    <= 1'b0;
      follow_last_q     <= 1'b0;
      follow_split_q    <= 1'b0;
      last_opened_q     <= 1'b0;
      last_raised_q     <= 1'b0;
      last_run_q        <= 1'b0;
      last_grew_q       <= 1'b0;
      barrier_q         <= 1'b0;
    end else begin
      held_q <= query_valid_i;
      for (int port = 0; port < Ports; port++) begin
        kill_q[port] <= held_q[port] && !kill_q[port] && stops[port];
      end
      if (!hold) head_q <= chosen.head;

      // Remember the change for the next cycle
      last_port_valid_q <= changed && (chosen.kind == CHANGE_NEW ||
                                       chosen.kind == CHANGE_AHEAD ||
                                       chosen.kind == CHANGE_BEAT ||
                                       chosen.kind == CHANGE_FILL);

      // Decode the change for the view of the next cycle
      follow_head_q <= changed && (chosen.kind == CHANGE_NEW || chosen.kind == CHANGE_AHEAD);
      follow_beat_q <= changed && chosen.kind == CHANGE_BEAT;
      follow_append_q <= changed && (chosen.kind == CHANGE_AHEAD || chosen.kind == CHANGE_BEAT);
      follow_copy_q <= changed && (chosen.kind == CHANGE_NEW || chosen.kind == CHANGE_AHEAD ||
                                   chosen.kind == CHANGE_FILL) &&
          chosen.change.op != TABLE_FILL_REFUSED;
      follow_remove_q <= changed && chosen.kind == CHANGE_FILL &&
          chosen.change.op == TABLE_FILL_REMOVE;
      follow_first_q <= changed && chosen.kind == CHANGE_FILL &&
          chosen.change.op == TABLE_FILL_FIRST;
      follow_last_q <= changed && chosen.kind == CHANGE_FILL && chosen.change.op == TABLE_FILL_LAST;
      follow_split_q <= changed && chosen.kind == CHANGE_FILL &&
          chosen.change.op == TABLE_FILL_SPLIT;

      last_opened_q <= changed && chosen.opened;
      last_raised_q <= changed && chosen.raised;
      last_run_q <= changed && (chosen.run_extend || chosen.run_start);
      last_grew_q <= changed && chosen.change.op == TABLE_APPEND && table_grows;
      barrier_q <= table_changed || init_valid_i || fail;

      // Track the open frame and its runs
      if (changed && chosen.opened) begin
        open_valid_q <= 1'b1;
        open_line_q  <= decide_port[0];
        open_frame_q <= query_q[decide_port].frame;
        open_low_q   <= query_q[decide_port].seq;
        open_head_q  <= head_q;
        open_top_q   <= chosen.kind != CHANGE_FILL;
        run_count_q  <= '0;
      end else if (changed && open_valid_q && query_q[decide_port].speculative &&
                   chosen.kind != CHANGE_FILL && chosen.kind != CHANGE_RESIZE) begin
        open_top_q <= 1'b1;
      end
      if (changed && chosen.raised) begin
        open_head_q <= plus[decide_port];
      end
      if (changed && (chosen.run_extend || chosen.run_start)) begin
        run_next_q <= plus[decide_port];
        if (chosen.run_start) begin
          runs_q[run_slot].first <= query_q[decide_port].seq;
          runs_q[run_slot].last  <= query_q[decide_port].seq;
          run_count_q            <= run_count_t'(run_slot) + 1'b1;
        end else begin
          runs_q[run_count_q-1'b1].last <= query_q[decide_port].seq;
        end
      end
      if (commit || fail) begin
        open_valid_q <= 1'b0;
        open_top_q   <= 1'b0;
        run_count_q  <= '0;
      end
      if (init_valid_i) begin
        head_q       <= init_head_i;
        open_valid_q <= 1'b0;
        open_top_q   <= 1'b0;
        run_count_q  <= '0;
      end
    end
  end

  gfh_seq_table u_table (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .change_i         (chosen.change),
      .change_from_i    (outcome.change_from),
      .cancel_i         (hold),
      .undo_i           (undo),
      .undo_clear_i     (fail),
      .undo_runs_i      (fail ? runs_q : {FILL_RUNS{relist_run}}),
      .undo_run_count_i (fail ? run_count_q : run_count_t'(1)),
      .undo_cut_i       (fail && open_top_q),
      .undo_immediate_i (!fail && relist_immediate_i),
      .undo_bound_i     (open_head_q),
      .undo_stamp_i     (fail ? query_q[decide_port].stamp : stamp_q),
      .init_i           (init_valid_i || leave_i),
      .leave_i          (leave_i),
      .init_next_i      (leave_i ? head_q : init_next_i),
      .init_head_i      (init_head_i),
      .next_i           (next_i),
      .head_i           (head_q),
      .head_moved_i     (chosen.head_moved && changed),
      .mark_valid_i     (mark_valid_i),
      .mark_index_i     (mark_index_i),
      .mark_taken_o     (table_mark_edited),
      .mark_range_o     (range_edited),
      .mark_kept_o      (table_mark_kept),
      .range_kept_o     (range_kept),
      .query_valid_i    (ask_valid_i),
      .query_ready_o    (ask_ready_o),
      .query_i          (ask_i),
      .answer_valid_o   (answer_valid_o),
      .answer_ready_i   (answer_ready_i),
      .answer_part_o    (answer_part_o),
      .answer_o         (answer_o),
      .answer_end_o     (answer_end_o),
      .gaps_o           (table_gaps),
      .count_o          (table_count),
      .full_o           (table_full),
      .edit_o           (table_edit),
      .moved_down_o     (down_edited),
      .moved_up_o       (up_edited),
      .renewed_o        (renewed_edited),
      .moved_down_kept_o(down_kept),
      .moved_up_kept_o  (up_kept),
      .renewed_kept_o   (renewed_kept),
      .joined_o         (joined_o),
      .grows_o          (table_grows),
      .busy_o           (table_busy),
      .changed_o        (table_changed),
      .events_o         (events_o)
  );

  // Name the open frame in its entries
  for (genvar slot = 0; slot < Entries; slot++) begin : g_gaps
    always_comb begin
      gaps_o[slot] = table_gaps[slot];
      if (table_gaps[slot].speculative) begin
        gaps_o[slot].source = open_line_q ? SRC_LINE_B : SRC_LINE_A;
        gaps_o[slot].frame  = open_frame_q;
      end
    end
  end

  // Pick the offer marks and moves by the hold, which the gap table takes as a late cancel
  assign mark_taken_o = hold ? table_mark_kept : table_mark_edited;
  assign mark_range_o = hold ? range_kept : range_edited;
  assign moved_down_o = hold ? down_kept : down_edited;
  assign moved_up_o   = hold ? up_kept : up_edited;
  assign renewed_o    = hold ? renewed_kept : renewed_edited;

  assign head_o       = head_q;
  assign gaps_empty_o = table_count == '0;
  assign edit_o       = table_edit;
  assign stamp_o      = stamp_q;

  // Report a replay copy dropped as a split a cycle later, from a register
  logic split_refused_q;
  seq_t split_refused_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_refused_q <= 1'b0;
    end else begin
      split_refused_q <= result[SEQ_REPLAY].cls == CLS_REFUSED;
    end
  end

  always_ff @(posedge clk_i) begin
    split_refused_seq_q <= query_q[SEQ_REPLAY].seq;
  end

  assign split_refused_valid_o = split_refused_q;
  assign split_refused_seq_o   = split_refused_seq_q;

  // Track the last sequence each line has shown
  seq_t       [1:0]              seen_q;
  seq_order_t [1:0][Entries-1:0] seen_order_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
    end else begin
      for (int line = 0; line < 2; line++) begin
        if (held_q[line] && !kill_q[line] && !result[line].retry &&
            result[line].cls != CLS_PENDING && (query_q[line].op == SEQ_OP_MESSAGE ||
                                                query_q[line].op == SEQ_OP_HEARTBEAT)) begin
          seen_q[line] <= query_q[line].seq;
        end
      end
      if (init_valid_i) seen_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int line = 0; line < 2; line++) begin
      for (int slot = 0; slot < Entries; slot++) begin
        seen_order_q[line][slot] <= order_of(table_gaps[slot].gap.last, seen_q[line]);
      end
    end
  end

  // Mark entries both lines are past
  for (genvar slot = 0; slot < Entries; slot++) begin : g_past
    assign past_o[slot] = less(seen_order_q[0][slot]) && less(seen_order_q[1][slot]);
  end

  // Checks
  // A retract may hold head below next for a few cycles
  logic [7:0] since_fail_q;
  logic       joined_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_fail_q <= '0;
      joined_q     <= 1'b0;
    end else begin
      joined_q <= joined_q || init_valid_i;
      if (fail || init_valid_i) begin
        since_fail_q <= '0;
      end else if (since_fail_q != '1) begin
        since_fail_q <= since_fail_q + 1'b1;
      end
    end
  end
  `GFH_ASSERT(head_not_below_next, joined_q && since_fail_q == '1 |-> head_q >= next_i)
  for (genvar slot = 0; slot + 1 < Entries; slot++) begin : g_order
    `GFH_ASSERT(gaps_ordered,
                table_gaps[slot+1].valid |-> table_gaps[slot].valid &&
                              table_gaps[slot].gap.last < table_gaps[slot+1].gap.first)
  end
  for (genvar slot = 0; slot < Entries; slot++) begin : g_within
    `GFH_ASSERT(gap_well_formed,
                table_gaps[slot].valid |-> table_gaps[slot].gap.first <= table_gaps[slot].gap.last)
    `GFH_ASSERT(gap_below_head,
                table_gaps[slot].valid && !table_busy |-> table_gaps[slot].gap.last < head_q)
  end
  `GFH_ASSERT(
      claims_above_low,
      changed && open_valid_q && query_q[decide_port].speculative && chosen.kind != CHANGE_RESIZE |-> query_q[decide_port].seq >= open_low_q)
  `GFH_ASSERT(runs_within_limit, run_count_q <= run_count_t'(FILL_RUNS))
  `GFH_ASSERT(relist_ordered, relist_valid_i |-> relist_i.first <= relist_i.last)
  `GFH_ASSERT_HANDSHAKE(relist_handshake, relist_valid_i, relist_ready_o, relist_i)
  `GFH_ASSERT_KNOWN(results_known, {held_q, kill_q})
  `GFH_ASSERT(split_refused_counted, split_refused_q |-> events_o.split_refused)

endmodule
