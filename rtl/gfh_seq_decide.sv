// Sequencer decision stage

module gfh_seq_decide
  import gfh_pkg::*;
  import gfh_seq_pkg::*;
(
    input logic clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Messages deciding, from the compare stage
    input logic         [SEQ_PORTS-1:0] active_i,
    input seq_query_t   [SEQ_PORTS-1:0] query_i,
    input seq_compare_t [SEQ_PORTS-1:0] compare_i,
    input seq_t         [SEQ_PORTS-1:0] plus_i,
    input seq_t         [SEQ_PORTS-1:0] minus_i,
    input seq_order_t   [SEQ_PORTS-1:0] older_last_i,
    input logic         [SEQ_PORTS-1:0] older_plus_last_i,
    input logic         [SEQ_PORTS-1:0] index_above_last_i,
    input logic         [SEQ_PORTS-1:0] index_at_last_i,
    input gap_index_t   [SEQ_PORTS-1:0] index_below_i,
    input logic                         top_listed_i,

    // Change of the previous cycle, decoded as it was registered
    input logic follow_head_i,
    input logic follow_beat_i,
    input logic follow_append_i,
    input logic follow_copy_i,
    input logic follow_remove_i,
    input logic follow_first_i,
    input logic follow_last_i,
    input logic follow_split_i,

    // State and gap table. The kind, operation, port and entry of the last change reach the
    // view decoded and through the compare stage instead, so those fields are left unread.
    /* verilator lint_off UNUSEDSIGNAL */
    input seq_state_t                     state_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           table_full_i,
    input logic                           table_busy_i,
    input logic                           table_grows_i,

    // Outcome against next as the compare stage held it
    output seq_outcome_t outcome_o
);

  `include "gfh_assert.svh"

  localparam int unsigned Ports = SEQ_PORTS;
  localparam int unsigned Replay = SEQ_REPLAY;

  seq_view_t [Ports-1:0] views;

  // Read the state for each port
  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      // The view reads some of the compares, the decision the rest
      /* verilator lint_off UNUSEDSIGNAL */
      seq_compare_t compare;
      /* verilator lint_on UNUSEDSIGNAL */
      logic         after_older;
      logic         older_less;
      logic         older_same;
      logic         older_more;
      logic         head_less;
      logic         head_same;
      logic         head_more;
      logic         copy;
      logic         pending;
      logic         low_reached;
      logic         below_next;
      logic         hit;
      logic         in_new;
      logic         unsure;
      gap_index_t   moved_index;
      logic         at_first;
      logic         at_last;
      logic         top_past;

      // Every local starts afresh for each port
      compare     = compare_i[port];
      after_older = 1'b0;
      older_less  = 1'b0;
      older_same  = 1'b0;
      older_more  = 1'b0;
      head_less   = 1'b0;
      head_same   = 1'b0;
      head_more   = 1'b0;
      copy        = 1'b0;
      pending     = 1'b0;
      low_reached = 1'b0;
      below_next  = 1'b0;
      hit         = 1'b0;
      in_new      = 1'b0;
      unsure      = 1'b0;
      moved_index = '0;
      at_first    = 1'b0;
      at_last     = 1'b0;
      top_past    = 1'b0;
      views[port] = '0;

      if (active_i[port]) begin
        // Apply the change of the previous cycle
        after_older = state_i.last_port_valid;
        older_less  = less(older_last_i[port]);
        older_same  = same(older_last_i[port]);
        older_more  = !older_less && !older_same;
        head_less   = less(compare.head);
        head_same   = same(compare.head);
        head_more   = !head_less && !head_same;
        if (follow_head_i) begin
          head_same = older_plus_last_i[port];
          head_less = !older_more;
          head_more = older_more && !older_plus_last_i[port];
        end else if (follow_beat_i) begin
          head_same = older_same;
          head_less = older_less;
          head_more = older_more;
        end
        // A refused fill leaves its sequence listed, so a later copy may fill it
        copy = follow_copy_i && older_same;

        low_reached = state_i.last_opened ? !older_less : !less(compare.low);
        pending = state_i.open_valid && (port == Replay || state_i.open_line != port[0]) &&
            (low_reached || query_i[port].speculative);

        below_next = less(compare.next);

        // Read the hit entry, or entry 0
        hit = compare.hit && !copy;
        at_first = compare.at_first;
        at_last = compare.at_last;
        in_new = follow_append_i && !less(compare.head) && older_less && !compare.outside;
        unsure = in_new;
        moved_index = compare.index;
        if (follow_remove_i && index_above_last_i[port]) moved_index = index_below_i[port];
        if (follow_first_i && index_at_last_i[port]) at_first = older_plus_last_i[port];
        if ((follow_last_i && index_at_last_i[port]) ||
            (follow_split_i && (index_above_last_i[port] || index_at_last_i[port]))) begin
          unsure = hit;
        end
        // Doubt a top entry that may have grown
        if (follow_append_i && compare.at_top) unsure = unsure || hit;
        // A full table grew its top entry over everything up to the new range
        top_past = compare.top_past;
        if (after_older && state_i.last_grew && top_listed_i && older_less && top_past) begin
          unsure = 1'b1;
          hit = 1'b1;
        end

        views[port].active = 1'b1;
        views[port].older_more = older_more;
        views[port].head_less = head_less;
        views[port].head_same = head_same;
        views[port].head_more = head_more;
        views[port].copy = copy;
        views[port].pending = pending;
        views[port].below_next = below_next;
        views[port].at_next = same(compare.next);
        views[port].hit = hit;
        views[port].in_new = in_new;
        views[port].unsure = unsure;
        views[port].moved_index = moved_index;
        views[port].at_first = at_first;
        views[port].at_last = at_last;
        views[port].top_past = top_past;
        views[port].committed = less(compare.last_head) && !compare.intersects &&
            !(state_i.open_valid && !less(compare.last_low)) && !after_older;
        views[port].early = compare.below_window && !below_next;
      end
    end
  end

  // Decide one port, given the change an earlier port made in this cycle
  function automatic seq_decision_t decide(int port, seq_view_t view, seq_earlier_t earlier);
    seq_decision_t decision;
    /* verilator lint_off UNUSEDSIGNAL */
    seq_query_t    query;
    seq_compare_t  compare;
    /* verilator lint_on UNUSEDSIGNAL */
    logic          line;
    logic          pending;
    logic          copy;
    logic          unsure;
    logic          peer_less;
    logic          peer_same;
    logic          peer_listed;
    logic          wants_change;
    logic          extend_here;
    logic          start_here;
    logic          above;
    logic          refused;
    class_e        cls;

    query                 = query_i[port];
    compare               = compare_i[port];
    decision              = '0;
    decision.result.first = port == 0;
    decision.result.retry = 1'b1;
    decision.result.cls   = CLS_NONE;
    decision.kind         = CHANGE_NONE;
    decision.head         = state_i.head;
    line                  = port != Replay;
    pending               = view.pending;
    copy                  = view.copy;
    unsure                = view.unsure;
    peer_less             = 1'b0;
    peer_same             = 1'b0;
    peer_listed           = 1'b0;
    wants_change          = 1'b0;
    extend_here           = 1'b0;
    start_here            = 1'b0;
    above                 = 1'b0;
    refused               = 1'b0;
    cls                   = CLS_NONE;

    if (view.active) begin
      // Apply the earlier ports of this cycle
      if (earlier.commit) begin
        pending = 1'b0;
      end
      if (earlier.changed && earlier.port != port[1:0]) begin
        peer_less = less(compare.peer[earlier.port]);
        peer_same = same(compare.peer[earlier.port]);
        if (earlier.opened && (port == Replay || earlier.port[0] != port[0]) &&
            (!peer_less || query.speculative)) begin
          pending = 1'b1;
        end
        if (peer_same && earlier.kind != CHANGE_BEAT && earlier.kind != CHANGE_RESIZE) begin
          copy = !earlier.refused;
          peer_listed = earlier.refused;
        end
        // Doubt the range listed earlier in this cycle, or the top entry it grew
        if ((earlier.kind == CHANGE_AHEAD || earlier.kind == CHANGE_BEAT) && peer_less &&
            (!view.head_less || (table_grows_i && top_listed_i && view.top_past))) begin
          unsure = 1'b1;
          peer_listed = 1'b1;
        end
      end

      // Classify
      cls = CLS_DUPLICATE;
      if (query.op == SEQ_OP_MESSAGE || query.op == SEQ_OP_HEARTBEAT) begin
        if (pending) begin
          cls = CLS_PENDING;
        end else if (query.op == SEQ_OP_HEARTBEAT) begin
          cls = view.head_more ? CLS_AHEAD : CLS_DUPLICATE;
        end else if (view.below_next || copy) begin
          cls = CLS_DUPLICATE;
        end else if (line && view.head_same) begin
          cls = CLS_NEW;
        end else if (line && view.head_more) begin
          cls = CLS_AHEAD;
        end else if (view.head_less && (view.hit || view.in_new)) begin
          cls = CLS_FILL;
        end
      end

      // A full table cannot split an entry, so the fill is refused and its sequence stays listed
      refused = cls == CLS_FILL && !view.at_first && !view.at_last && table_full_i;

      // Replay at or above the head finds no copy to duplicate
      above = !line && query.op == SEQ_OP_MESSAGE && cls == CLS_DUPLICATE && !view.below_next &&
          !copy && !view.head_less;

      // Flag a claim of the sequence at next, which a step of next makes a copy
      decision.claims_next = view.at_next && query.op == SEQ_OP_MESSAGE && !refused &&
          (cls == CLS_NEW || cls == CLS_AHEAD || cls == CLS_FILL);

      wants_change = cls == CLS_NEW || cls == CLS_AHEAD || cls == CLS_FILL ||
          ((query.op == SEQ_OP_COMMIT || query.op == SEQ_OP_FAIL) && state_i.open_valid &&
           state_i.open_line == port[0] && line);

      // Keep fills of an open frame as a few runs, and hold one more until the frame resolves
      if (cls == CLS_FILL && !refused && query.speculative && line) begin
        if (state_i.run_count != '0 && (state_i.last_run ?
                                        older_plus_last_i[port] :
                                        compare.run_next_equal)) begin
          extend_here = 1'b1;
        end else begin
          start_here = 1'b1;
        end
      end

      if (state_i.barrier || table_busy_i || earlier.fail || view.early ||
          (wants_change && earlier.changed) || (cls == CLS_FILL && unsure) || peer_listed ||
          (start_here && state_i.run_count == run_count_t'(FILL_RUNS))) begin
        decision.result.retry = 1'b1;
        decision.stop = 1'b1;
      end else begin
        decision.result.retry = 1'b0;
        decision.result.cls =
            (query.op == SEQ_OP_MESSAGE || query.op == SEQ_OP_HEARTBEAT) ? cls : CLS_NONE;
        // Report replay above the head apart from the duplicates
        if (above) begin
          decision.result.cls = CLS_ABOVE;
        end
        if (refused) begin
          decision.result.cls = CLS_REFUSED;
        end
        decision.result.committed = cls == CLS_DUPLICATE && view.committed && !earlier.changed;
        decision.stop = cls == CLS_PENDING;
        if (wants_change) begin
          decision.accepted   = 1'b1;
          decision.index      = view.moved_index;
          decision.run_extend = extend_here;
          decision.run_start  = start_here;
          unique case (query.op)
            SEQ_OP_COMMIT: begin
              decision.commit    = 1'b1;
              decision.kind      = CHANGE_RESIZE;
              decision.change.op = TABLE_CLEAR_TAGS;
            end
            SEQ_OP_FAIL: begin
              decision.fail = 1'b1;
              decision.kind = CHANGE_RESIZE;
              if (state_i.open_top) begin
                decision.head = state_i.open_head;
              end
            end
            default: begin
              if (query.speculative && line && !state_i.open_valid && !refused) begin
                decision.opened = 1'b1;
              end
              if (!(query.speculative && line) && state_i.open_valid && !refused) begin
                decision.raised = state_i.last_opened ? !less(compare.head) :
                    (state_i.last_raised ? view.older_more : !less(compare.open_head));
              end
              decision.change.first = state_i.head;
              decision.change.last = minus_i[port];
              decision.change.stamp = query.stamp;
              decision.change.speculative = query.speculative && line;
              decision.change.index = view.moved_index;
              if (query.op == SEQ_OP_HEARTBEAT) begin
                decision.kind = CHANGE_BEAT;
                decision.change.op = TABLE_APPEND;
                decision.change.touch = 1'b1;
                decision.head = query.seq;
                decision.head_moved = 1'b1;
              end else if (cls == CLS_NEW) begin
                decision.kind = CHANGE_NEW;
                decision.head = plus_i[port];
                decision.head_moved = 1'b1;
              end else if (cls == CLS_AHEAD) begin
                decision.kind = CHANGE_AHEAD;
                decision.change.op = TABLE_APPEND;
                decision.head = plus_i[port];
                decision.head_moved = 1'b1;
              end else begin
                decision.kind = CHANGE_FILL;
                decision.change.first = plus_i[port];
                decision.change.last = minus_i[port];
                if (view.at_first && view.at_last) begin
                  decision.change.op = TABLE_FILL_REMOVE;
                end else if (view.at_first) begin
                  decision.change.op = TABLE_FILL_FIRST;
                end else if (view.at_last) begin
                  decision.change.op = TABLE_FILL_LAST;
                end else if (refused) begin
                  decision.change.op = TABLE_FILL_REFUSED;
                end else begin
                  decision.change.op = TABLE_FILL_SPLIT;
                end
              end
            end
          endcase
        end
      end
    end
    return decision;
  endfunction

  // Pass on what a later port reads
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic seq_earlier_t earlier_of(logic [1:0] port, seq_decision_t decision);
    seq_earlier_t earlier;
    earlier.changed = decision.accepted;
    earlier.port    = port;
    earlier.kind    = decision.kind;
    earlier.opened  = decision.opened;
    earlier.commit  = decision.commit;
    earlier.fail    = decision.fail;
    earlier.refused = decision.change.op == TABLE_FILL_REFUSED;
    return earlier;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Decode the entry each port would change as the slots from it up, ahead of the choice of
  // the port, so the moves of the table start from the choice alone
  logic [Ports-1:0][GAP_ENTRIES-1:0] from_index;

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      for (int slot = 0; slot < GAP_ENTRIES; slot++) begin
        from_index[port][slot] = gap_index_t'(slot) >= views[port].moved_index;
      end
    end
  end

  // Decide every port for each change an earlier port may make, then pick by the ports before
  // it. Only one port changes the state in a cycle, so a port after one that changes is never
  // accepted, and the change is picked from the ports decided alone. That keeps the change off
  // the decisions that follow an earlier port, which only the results and stops need.
  seq_decision_t first_port;
  seq_decision_t second_alone;
  seq_decision_t third_alone;
  // Only the results, stops and claims are read from the decisions after an earlier port
  /* verilator lint_off UNUSEDSIGNAL */
  seq_decision_t second_port;
  seq_decision_t third_port;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    first_port = decide(0, views[0], '0);
    second_alone = decide(1, views[1], '0);
    third_alone = decide(2, views[2], '0);
    second_port = first_port.accepted ? decide(1, views[1], earlier_of(2'd0, first_port)) :
        second_alone;
    if (first_port.accepted) begin
      third_port = decide(2, views[2], earlier_of(2'd0, first_port));
    end else if (second_alone.accepted) begin
      third_port = decide(2, views[2], earlier_of(2'd1, second_alone));
    end else begin
      third_port = third_alone;
    end
    outcome_o.chosen = first_port.accepted ? first_port :
        (second_alone.accepted ? second_alone : third_alone);
    outcome_o.change_from = first_port.accepted ? from_index[0] :
        (second_alone.accepted ? from_index[1] : from_index[2]);
    outcome_o.results = {third_port.result, second_port.result, first_port.result};
    outcome_o.stops = {third_port.stop, second_port.stop, first_port.stop};
    outcome_o.port = first_port.accepted ? 2'd0 :
        (second_alone.accepted ? 2'd1 : (third_alone.accepted ? 2'd2 : 2'd0));
    outcome_o.claims_next = first_port.claims_next || second_port.claims_next ||
        third_port.claims_next;
  end

  // Checks
  `GFH_ASSERT(one_change,
              $onehot0({outcome_o.chosen.commit, outcome_o.chosen.fail,
                        outcome_o.chosen.accepted && !outcome_o.chosen.commit &&
                        !outcome_o.chosen.fail}))
  `GFH_ASSERT(later_port_waits,
              !(first_port.accepted && (second_port.accepted || third_port.accepted)) &&
              !(second_port.accepted && third_port.accepted))
  `GFH_ASSERT(change_only_accepted,
              !outcome_o.chosen.accepted |-> outcome_o.chosen.change.op == TABLE_NONE)
  `GFH_ASSERT(claims_next_at_next,
              outcome_o.claims_next |-> views[0].at_next || views[1].at_next || views[2].at_next)
  for (genvar port = 0; port < Ports; port++) begin : g_check
    `GFH_ASSERT(retry_unclassified,
                outcome_o.results[port].retry |-> outcome_o.results[port].cls == CLS_NONE)
    `GFH_ASSERT(refused_on_full, outcome_o.results[port].cls == CLS_REFUSED |-> table_full_i)
  end
  `GFH_ASSERT(refused_claims_nothing,
              outcome_o.chosen.change.op == TABLE_FILL_REFUSED |->
              !outcome_o.chosen.opened && !outcome_o.chosen.raised &&
              !outcome_o.chosen.run_extend && !outcome_o.chosen.run_start)

endmodule
