// Gap table

module gfh_seq_table
  import gfh_pkg::*;
(
    input logic clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Classified change, and its late cancel
    input table_change_t                   change_i,
    input logic          [GAP_ENTRIES-1:0] change_from_i,
    input logic                            cancel_i,

    // Failed frame or relisted range
    input logic                                undo_i,
    input logic                                undo_clear_i,
    input fill_run_t [          FILL_RUNS-1:0] undo_runs_i,
    input logic      [$clog2(FILL_RUNS+1)-1:0] undo_run_count_i,
    input logic                                undo_cut_i,
    input logic                                undo_immediate_i,
    input seq_t                                undo_bound_i,
    input stamp_t                              undo_stamp_i,

    // Join
    input logic init_i,
    input logic leave_i,
    input seq_t init_next_i,
    input seq_t init_head_i,

    // Output position and live head
    input seq_t next_i,
    input seq_t head_i,
    input logic head_moved_i,

    // Offer marks, and below the moves, given once as the edit of the cycle leaves the table
    // and once as a cancelled classified change leaves it. The caller picks by its late cancel.
    input  logic       mark_valid_i,
    input  gap_index_t mark_index_i,
    output logic       mark_taken_o,
    output seq_range_t mark_range_o,
    output logic       mark_kept_o,
    output seq_range_t range_kept_o,

    // Listed parts of a range
    input  logic       query_valid_i,
    output logic       query_ready_o,
    input  seq_range_t query_i,
    output logic       answer_valid_o,
    input  logic       answer_ready_i,
    output logic       answer_part_o,
    output seq_range_t answer_o,
    output logic       answer_end_o,

    output seq_gap_t    [  GAP_ENTRIES-1:0] gaps_o,
    output logic        [GAP_INDEX_WIDTH:0] count_o,
    output logic                            full_o,
    output logic                            edit_o,
    output logic        [  GAP_ENTRIES-1:0] moved_down_o,
    output logic        [  GAP_ENTRIES-1:0] moved_up_o,
    output logic        [  GAP_ENTRIES-1:0] renewed_o,
    output logic        [  GAP_ENTRIES-1:0] moved_down_kept_o,
    output logic        [  GAP_ENTRIES-1:0] moved_up_kept_o,
    output logic        [  GAP_ENTRIES-1:0] renewed_kept_o,
    output logic        [  GAP_ENTRIES-1:0] joined_o,
    output logic                            grows_o,
    output logic                            busy_o,
    output logic                            changed_o,
    output seq_events_t                     events_o
);

  `include "gfh_assert.svh"

  localparam int unsigned Entries = GAP_ENTRIES;

  typedef logic [GAP_INDEX_WIDTH:0] count_t;

  gap_t        [Entries-1:0] entry;
  logic        [Entries-1:0] speculative;
  logic        [Entries-1:0] immediate;
  count_t                    count;
  logic                      full;
  logic                      touch_q;
  logic                      touch_d;
  logic                      edit_prev_q;
  logic                      core_change;
  logic                      core_cancel;
  table_edit_t               core_edit;
  logic                      core_touch;
  seq_events_t               core_events;
  table_edit_t               step_edit;
  // The marks read only the places and bounds of the step edit
  /* verilator lint_off UNUSEDSIGNAL */
  table_edit_t               step_view;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      step_cut;
  logic        [Entries-1:0] cut_keep;
  logic        [Entries-1:0] cut_take;
  seq_t                      cut_last;
  logic                      cut_keeps_mark;
  logic                      cut_takes_mark;
  logic                      step_edits;
  logic                      core_edits;
  logic                      edits;
  logic                      step_change;
  logic                      step_touch_valid;
  logic                      step_touch;
  logic                      step_opened;
  logic                      step_merged;
  logic                      step_joins;
  table_edit_t               edit;
  logic                      mark;
  logic                      top_extends;
  logic                      core_extend;
  logic                      core_fold;
  logic                      core_insert;
  logic                      core_remove;
  logic                      core_first;
  logic                      core_last;
  logic                      core_split;
  gap_index_t                split_index;
  logic                      mark_at_index;
  logic                      mark_above_index;
  logic                      mark_above_split;
  logic                      mark_below_index;
  logic                      mark_at_top;
  logic                      mark_at_end;
  logic                      mark_above_count;
  gap_index_t                core_place;
  gap_index_t                step_place;
  gap_index_t                mark_minus;
  gap_index_t                mark_plus;
  logic                      step_lowers;
  logic                      step_raises;
  logic                      step_at_modify;
  logic                      step_past_count;
  gap_index_t                mark_place;
  logic                      core_rewrites;
  logic                      core_drops;
  logic                      step_rewrites;
  logic                      step_drops;
  logic                      core_takes_first;
  logic                      core_takes_last;
  logic                      step_takes;
  seq_range_t                listed_range;
  seq_range_t                step_range;
  seq_range_t                core_range;
  logic                      joins;
  logic                      mark_edited;
  logic                      mark_kept;
  gap_index_t                place_edited;
  gap_index_t                place_kept;
  seq_t                      operand_a;
  seq_t                      operand_b;
  seq_t                      operand_c;
  seq_t                      operand_d;
  seq_t                      pair_value;
  seq_t                      pair_bound;
  logic        [Entries-1:0] first_a_less;
  logic        [Entries-1:0] first_b_at_most;
  logic        [Entries-1:0] last_c_less;
  logic        [Entries-1:0] last_c_same;
  logic        [Entries-1:0] last_d_more;
  logic                      pair_less;
  logic                      pair_same;
  logic                      ask_search;
  seq_range_t                ask_range;
  seq_t                      cursor;
  logic                      query_apply;
  seq_events_t               events;
  seq_events_t               events_q;

  assign core_change = change_i.op != TABLE_NONE;
  assign core_cancel = core_change && cancel_i;

  // Decode the classified change
  always_comb begin
    core_edit   = '0;
    core_touch  = touch_q;
    core_events = '0;

    unique case (change_i.op)
      TABLE_APPEND: begin
        core_events.opened = 1'b1;
        core_touch = change_i.touch;
        if (top_extends) begin
          // Extend the touching top entry
          core_edit.modify             = 1'b1;
          core_edit.modify_index       = gap_index_t'(count - 1'b1);
          core_edit.modify_local       = 1'b1;
          core_edit.modify_last        = 1'b1;
          core_edit.modify_entry.last  = change_i.last;
          core_edit.modify_speculative = change_i.speculative;
        end else if (full) begin
          // Merge into the top entry when full
          core_events.merged           = 1'b1;
          core_edit.modify             = 1'b1;
          core_edit.modify_index       = gap_index_t'(Entries - 1);
          core_edit.modify_local       = 1'b1;
          core_edit.modify_last        = 1'b1;
          core_edit.modify_unrequest   = 1'b1;
          core_edit.modify_entry.last  = change_i.last;
          core_edit.modify_speculative = change_i.speculative;
        end else begin
          core_edit.insert                = 1'b1;
          core_edit.insert_index          = gap_index_t'(count);
          core_edit.insert_entry.first    = change_i.first;
          core_edit.insert_entry.last     = change_i.last;
          core_edit.insert_entry.detected = change_i.stamp;
          core_edit.insert_speculative    = change_i.speculative;
        end
      end
      TABLE_FILL_REMOVE: begin
        core_edit.remove       = 1'b1;
        core_edit.remove_index = change_i.index;
        core_touch             = touch_q && count_t'(change_i.index) != count - 1'b1;
      end
      TABLE_FILL_FIRST: begin
        core_edit.modify             = 1'b1;
        core_edit.modify_index       = change_i.index;
        core_edit.modify_local       = 1'b1;
        core_edit.modify_first       = 1'b1;
        core_edit.modify_entry.first = change_i.first;
      end
      TABLE_FILL_LAST: begin
        core_edit.modify            = 1'b1;
        core_edit.modify_index      = change_i.index;
        core_edit.modify_local      = 1'b1;
        core_edit.modify_last       = 1'b1;
        core_edit.modify_entry.last = change_i.last;
        core_touch                  = touch_q && count_t'(change_i.index) != count - 1'b1;
      end
      TABLE_FILL_SPLIT: begin
        if (full) begin
          core_events.split_refused = 1'b1;
        end else begin
          core_edit.modify             = 1'b1;
          core_edit.modify_index       = change_i.index;
          core_edit.modify_local       = 1'b1;
          core_edit.modify_last        = 1'b1;
          core_edit.modify_entry.last  = change_i.last;
          core_edit.insert             = 1'b1;
          core_edit.insert_index       = change_i.index + 1'b1;
          core_edit.insert_local       = 1'b1;
          core_edit.insert_entry.first = change_i.first;
        end
      end
      TABLE_FILL_REFUSED: begin
        core_events.split_refused = 1'b1;
      end
      TABLE_CLEAR_TAGS: begin
        core_edit.clear_tags = 1'b1;
      end
      default: begin
        if (head_moved_i) core_touch = 1'b0;
      end
    endcase
  end

  // Pick the edit of the cycle
  always_comb begin
    edit = core_change ? core_edit : step_edit;
    // Clear the tags of a resolved frame
    if (undo_i && undo_clear_i) edit.clear_tags = 1'b1;
  end

  assign touch_d = step_touch_valid ? step_touch : core_touch;

  // Whether the cycle edits, from the operation alone so that it settles early
  always_comb begin
    unique case (change_i.op)
      TABLE_APPEND, TABLE_FILL_REMOVE, TABLE_FILL_FIRST, TABLE_FILL_LAST: core_edits = 1'b1;
      TABLE_FILL_SPLIT: core_edits = !full;
      default: core_edits = 1'b0;
    endcase
  end

  assign edits = core_change ? core_edits : step_edits;

  // A merge of two entries widens the lower one and removes the upper one
  assign joins = !core_change && step_joins;

  // Find where the asked entry stands after the edit of the cycle. The classified change and
  // its cancel settle late, so the place, the loss of the mark and the moves are worked out for
  // the classified change and for the steps apart, and picked by the source of the edit last.
  // The steps never edit in a cycle with a classified change. An entry merged into the one
  // below is marked there, so that the merge never costs the offer a cycle.
  assign top_extends = touch_q && count != '0 && !entry[gap_index_t'(count-1'b1)].requested;
  assign core_extend = change_i.op == TABLE_APPEND && top_extends;
  assign core_fold = change_i.op == TABLE_APPEND && !top_extends && full;
  assign core_insert = change_i.op == TABLE_APPEND && !top_extends && !full;
  assign core_remove = change_i.op == TABLE_FILL_REMOVE;
  assign core_first = change_i.op == TABLE_FILL_FIRST;
  assign core_last = change_i.op == TABLE_FILL_LAST;
  assign core_split = change_i.op == TABLE_FILL_SPLIT && !full;
  assign split_index = change_i.index + 1'b1;

  // Compare the asked entry with the places a classified change can edit
  assign mark_at_index = mark_index_i == change_i.index;
  assign mark_above_index = mark_index_i > change_i.index;
  assign mark_above_split = mark_index_i >= split_index;
  assign mark_below_index = gap_index_t'(mark_index_i + 1'b1) == change_i.index;
  assign mark_at_top = mark_index_i == gap_index_t'(count - 1'b1);
  assign mark_at_end = mark_index_i == gap_index_t'(Entries - 1);
  assign mark_above_count = mark_index_i >= gap_index_t'(count);

  // Compare each place the asked entry can take under a step edit with the entry it modifies,
  // beside the choice of the place rather than after it
  assign mark_minus = mark_index_i - 1'b1;
  assign mark_plus = mark_index_i + 1'b1;
  assign step_lowers = step_view.remove && (mark_index_i > step_view.remove_index ||
                                            (step_joins && mark_index_i == step_view.remove_index));
  assign step_raises = step_view.insert && mark_index_i >= step_view.insert_index;
  assign step_at_modify = step_raises ? mark_plus == step_view.modify_index :
      (step_lowers ? mark_minus == step_view.modify_index :
       mark_index_i == step_view.modify_index);
  assign step_past_count = step_raises ? count_t'(mark_plus) >= step_view.new_count :
      (step_lowers ? count_t'(mark_minus) >= step_view.new_count :
       count_t'(mark_index_i) >= step_view.new_count);

  always_comb begin
    core_place = mark_index_i;
    if (core_remove && mark_above_index) core_place = mark_index_i - 1'b1;
    if ((core_split && mark_above_split) || (core_insert && mark_above_count)) begin
      core_place = mark_index_i + 1'b1;
    end
    step_place = mark_index_i;
    if (step_lowers) step_place = mark_minus;
    if (step_raises) step_place = mark_plus;
  end

  assign place_edited = core_change ? core_place : step_place;
  assign place_kept = core_change ? mark_index_i : step_place;
  assign mark_place = cancel_i ? place_kept : place_edited;

  // Mark the asked entry whatever else the cycle edits, unless the edit drops it, ages it afresh
  // or tags it speculative. New bounds alone are taken into the offer, also from a merge, which
  // keeps the age of the entries it joins.
  assign core_rewrites = change_i.speculative && (core_extend || core_fold);
  assign core_drops = (core_remove && mark_at_index) ||
      (core_rewrites && (core_extend ? mark_at_top : mark_at_end));
  assign step_rewrites = step_view.modify &&
      (step_view.modify_detected || step_view.modify_speculative);
  assign step_drops = step_view.clear_all ||
      (step_view.remove && !step_joins && mark_index_i == step_view.remove_index) ||
      (step_rewrites && step_at_modify) || (step_view.set_count && step_past_count) ||
      (step_cut && !cut_keeps_mark);
  assign mark_edited = mark_valid_i && !init_i && !(core_change ? core_drops : step_drops);
  assign mark_kept = mark_valid_i && !init_i && !(!core_change && step_drops);
  assign mark = cancel_i ? mark_kept : mark_edited;

  // Take the new bounds of the asked entry
  assign core_takes_first = core_first && mark_at_index;
  assign core_takes_last = (core_last && mark_at_index) || (core_extend && mark_at_top) ||
      (core_fold && mark_at_end) ||
      (core_split && (mark_above_split ? mark_below_index : mark_at_index));
  assign step_takes = step_view.modify && step_at_modify;

  assign cut_keeps_mark = cut_keep[mark_index_i];
  assign cut_takes_mark = cut_take[mark_index_i];

  assign listed_range.first = entry[mark_index_i].first;
  assign listed_range.last = entry[mark_index_i].last;

  always_comb begin
    step_range = listed_range;
    if (step_takes && (step_view.modify_first || !step_view.modify_local)) begin
      step_range.first = step_view.modify_entry.first;
    end
    if (step_takes && (step_view.modify_last || !step_view.modify_local)) begin
      step_range.last = step_view.modify_entry.last;
    end
    if (step_cut && cut_takes_mark) step_range.last = cut_last;
    core_range.first = core_takes_first ? change_i.first : listed_range.first;
    core_range.last = core_takes_last ? change_i.last : listed_range.last;
    mark_range_o = core_change ? core_range : step_range;
    range_kept_o = core_change ? listed_range : step_range;
  end

  // Tell the offer unit how the entries move, and which ones it must judge again. The upper
  // part of a split keeps the age and tags of the entry below, so it takes that entry's verdict.
  // An entry that takes in the one above it keeps the older age, so it is due when either was.
  always_comb begin
    for (int slot = 0; slot < Entries; slot++) begin
      logic core_down;
      logic core_up;
      logic core_renewed;
      logic step_down;
      logic step_up;
      logic step_renewed;
      core_down = core_remove && change_from_i[slot];
      core_up = (core_insert && slot > int'(gap_index_t'(count))) ||
          (core_split && slot > 0 && change_from_i[(slot+Entries-1)%Entries]);
      core_renewed = (core_insert && slot == int'(gap_index_t'(count))) ||
          (core_rewrites && slot == (core_extend ? int'(gap_index_t'(count - 1'b1)) :
                                     Entries - 1));
      step_down = step_view.remove && slot >= int'(step_view.remove_index);
      step_up = step_view.insert && (slot > int'(step_view.insert_index) ||
                                     (step_view.insert_local && slot == int'(step_view.insert_index)));
      step_renewed = step_view.clear_all || (step_cut && !cut_keep[slot]) ||
          (step_view.set_count && count_t'(slot) >= step_view.new_count) ||
          (step_view.insert && !step_view.insert_local && slot == int'(step_view.insert_index)) ||
          (step_rewrites && slot == int'(step_view.modify_index));
      joined_o[slot] = !core_change && step_joins && slot == int'(step_view.modify_index);
      moved_down_o[slot] = core_change ? core_down : step_down;
      moved_up_o[slot] = core_change ? core_up : step_up;
      renewed_o[slot] = init_i || (core_change ? core_renewed : step_renewed) ||
          (mark_edited && slot == int'(place_edited));
      moved_down_kept_o[slot] = !core_change && step_down;
      moved_up_kept_o[slot] = !core_change && step_up;
      renewed_kept_o[slot] = init_i || (!core_change && step_renewed) ||
          (mark_kept && slot == int'(place_kept));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      touch_q     <= 1'b0;
      edit_prev_q <= 1'b0;
    end else begin
      if (!core_cancel) touch_q <= touch_d;
      edit_prev_q <= edits || mark;
    end
  end

  gfh_seq_table_entries u_entries (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .edit_i       (edit),
      .cancel_i     (core_cancel),
      .mark_i       (mark),
      .mark_index_i (mark_place),
      .entry_o      (entry),
      .speculative_o(speculative),
      .immediate_o  (immediate),
      .count_o      (count),
      .full_o       (full)
  );

  gfh_seq_table_compare u_compare (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .entry_i          (entry),
      .operand_a_i      (operand_a),
      .operand_b_i      (operand_b),
      .operand_c_i      (operand_c),
      .operand_d_i      (operand_d),
      .pair_value_i     (pair_value),
      .pair_bound_i     (pair_bound),
      .first_a_less_o   (first_a_less),
      .first_b_at_most_o(first_b_at_most),
      .last_c_less_o    (last_c_less),
      .last_c_same_o    (last_c_same),
      .last_d_more_o    (last_d_more),
      .pair_less_o      (pair_less),
      .pair_same_o      (pair_same)
  );

  gfh_seq_table_steps u_steps (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .undo_i           (undo_i),
      .undo_runs_i      (undo_runs_i),
      .undo_run_count_i (undo_run_count_i),
      .undo_cut_i       (undo_cut_i),
      .undo_immediate_i (undo_immediate_i),
      .undo_bound_i     (undo_bound_i),
      .undo_stamp_i     (undo_stamp_i),
      .init_i           (init_i),
      .leave_i          (leave_i),
      .init_next_i      (init_next_i),
      .init_head_i      (init_head_i),
      .next_i           (next_i),
      .head_i           (head_i),
      .core_change_i    (core_change),
      .touch_i          (touch_q),
      .entry_i          (entry),
      .speculative_i    (speculative),
      .immediate_i      (immediate),
      .count_i          (count),
      .ask_search_i     (ask_search),
      .ask_range_i      (ask_range),
      .cursor_i         (cursor),
      .edit_prev_i      (edit_prev_q),
      .operand_a_o      (operand_a),
      .operand_b_o      (operand_b),
      .operand_c_o      (operand_c),
      .operand_d_o      (operand_d),
      .pair_value_o     (pair_value),
      .pair_bound_o     (pair_bound),
      .first_a_less_i   (first_a_less),
      .first_b_at_most_i(first_b_at_most),
      .last_c_less_i    (last_c_less),
      .last_c_same_i    (last_c_same),
      .last_d_more_i    (last_d_more),
      .pair_less_i      (pair_less),
      .pair_same_i      (pair_same),
      .edit_o           (step_edit),
      .offer_edit_o     (step_view),
      .cut_o            (step_cut),
      .cut_keep_o       (cut_keep),
      .cut_take_o       (cut_take),
      .cut_last_o       (cut_last),
      .edits_o          (step_edits),
      .change_o         (step_change),
      .touch_valid_o    (step_touch_valid),
      .touch_o          (step_touch),
      .opened_o         (step_opened),
      .merged_o         (step_merged),
      .joins_o          (step_joins),
      .busy_o           (busy_o),
      .query_apply_o    (query_apply)
  );

  gfh_seq_table_query u_query (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .query_valid_i    (query_valid_i),
      .query_ready_o    (query_ready_o),
      .query_i          (query_i),
      .answer_valid_o   (answer_valid_o),
      .answer_ready_i   (answer_ready_i),
      .answer_part_o    (answer_part_o),
      .answer_o         (answer_o),
      .answer_end_o     (answer_end_o),
      .search_o         (ask_search),
      .range_o          (ask_range),
      .cursor_o         (cursor),
      .apply_i          (query_apply),
      .edit_prev_i      (edit_prev_q),
      .init_i           (init_i),
      .undo_i           (undo_i),
      .entry_i          (entry),
      .count_i          (count),
      .first_a_less_i   (first_a_less),
      .first_b_at_most_i(first_b_at_most),
      .last_c_less_i    (last_c_less),
      .last_c_same_i    (last_c_same),
      .last_d_more_i    (last_d_more)
  );

  // Outputs
  for (genvar slot = 0; slot < Entries; slot++) begin : g_out
    assign gaps_o[slot].valid       = count_t'(slot) < count;
    assign gaps_o[slot].speculative = speculative[slot];
    assign gaps_o[slot].immediate   = immediate[slot];
    assign gaps_o[slot].source      = SRC_LINE_A;
    assign gaps_o[slot].frame       = '0;
    assign gaps_o[slot].gap         = entry[slot];
  end

  assign count_o = count;
  assign full_o = full;
  assign edit_o = edits;
  assign mark_taken_o = mark_edited;
  assign mark_kept_o = mark_kept;
  assign grows_o = (touch_q && count != '0) || full;
  assign changed_o = step_change;

  // Count the events a cycle late, off the late cancel
  always_comb begin
    events = cancel_i ? '0 : core_events;
    events.opened = events.opened || step_opened;
    events.merged = events.merged || step_merged;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q <= events;
    end
  end

  assign events_o = events_q;

  // Checks
  `GFH_ASSERT(one_edit_source, !(core_change && step_change))
  `GFH_ASSERT(
      edits_match,
      edits == (edit.modify || edit.insert || edit.remove || edit.set_count || edit.clear_all))
  `GFH_ASSERT(no_core_change_while_busy, busy_o |-> !core_change)
  `GFH_ASSERT(mark_only_listed, mark_valid_i |-> count_t'(mark_index_i) < count)
  `GFH_ASSERT(mark_not_speculative, mark |-> !speculative[mark_index_i])
  `GFH_ASSERT(cut_keep_exact, step_cut |-> cut_keep == ~({Entries{1'b1}} << step_edit.new_count))
  `GFH_ASSERT(
      cut_take_exact,
      step_cut |-> cut_take == (step_edit.modify ? Entries'(1) << step_edit.modify_index : '0))
  `GFH_ASSERT(cut_last_exact,
              step_cut && step_edit.modify |-> cut_last == step_edit.modify_entry.last)
  `GFH_ASSERT(change_from_exact,
              core_remove || core_split |-> change_from_i == {Entries{1'b1}} << change_i.index)
  `GFH_ASSERT(joins_two_entries,
              joins |-> edit.modify && edit.remove && edit.remove_index == edit.modify_index + 1'b1)

endmodule
