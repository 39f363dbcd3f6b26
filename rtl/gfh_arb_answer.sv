// Classification answer of a line

// The answer arrives late in the cycle. This module is large enough for synthesis to keep it
// whole, so the decode of the answer and the gates that pick among the prepared outcomes stay at
// the end of the path and are not merged into the logic that prepares them. The line passes its
// own entry and query types.
module gfh_arb_answer
  import gfh_pkg::*;
#(
    parameter type         entry_t   = logic,
    parameter type         query_t   = logic,
    parameter type         shown_t   = logic,
    parameter int unsigned RingWidth = 3
) (
    // Only the retry and the class are read
    /* verilator lint_off UNUSEDSIGNAL */
    input seq_result_t result_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        answer_entry_i,
    input logic        answer_message_i,

    // Prepared outcomes for a rewind to the head and for the cursor as it stands
    input entry_t                 entry_back_i,
    input entry_t                 entry_kept_i,
    input logic                   valid_back_i,
    input logic                   valid_kept_i,
    input logic                   droppable_back_i,
    input logic                   droppable_kept_i,
    input logic                   live_back_i,
    input logic                   live_kept_i,
    input logic                   passed_back_i,
    input logic                   passed_kept_i,
    input logic                   ranged_back_i,
    input logic                   ranged_kept_i,
    input query_t                 query_back_i,
    input query_t                 query_kept_i,
    input logic                   resolve_due_i,
    input query_t                 resolve_query_i,
    input shown_t                 shown_back_i,
    input shown_t                 shown_kept_i,

    // Prepared outcomes that also weigh a drop of the answered entry
    input logic                   free_back_i,
    input logic                   free_kept_i,
    input logic                   free_dropped_i,
    input logic                   ready_back_i,
    input logic                   ready_kept_i,
    input logic                   ready_dropped_i,
    input logic   [RingWidth-1:0] next_back_i,
    input logic   [RingWidth-1:0] next_kept_i,
    input logic   [RingWidth-1:0] next_dropped_i,

    output logic                 rewind_o,
    output logic                 drop_o,
    output entry_t               entry_o,
    output logic                 valid_o,
    output logic                 droppable_o,
    output logic                 live_o,
    output logic                 passed_o,
    output logic                 ranged_o,
    output query_t               query_o,
    output shown_t               shown_o,
    output logic                 free_o,
    output logic                 ready_o,
    output logic [RingWidth-1:0] next_o
);

  logic back;
  logic dropped;
  logic kept;

  // Decode the answer
  assign rewind_o = answer_entry_i && (result_i.retry || result_i.cls == CLS_PENDING ||
      (result_i.cls == CLS_NONE && answer_message_i));
  assign drop_o = answer_message_i && !result_i.retry && result_i.cls == CLS_DUPLICATE;

  assign back = rewind_o;
  assign dropped = drop_o;
  assign kept = !rewind_o && !drop_o;

  // Pick with plain gates
  assign entry_o = ({$bits(entry_t){back}} & entry_back_i) | ({$bits(entry_t){!back}} & entry_kept_i);
  assign valid_o = (back && valid_back_i) || (!back && valid_kept_i);
  assign droppable_o = (back && droppable_back_i) || (!back && droppable_kept_i);
  assign live_o = (back && live_back_i) || (!back && live_kept_i);
  assign passed_o = (back && passed_back_i) || (!back && passed_kept_i);
  assign ranged_o = (back && ranged_back_i) || (!back && ranged_kept_i);
  assign query_o = ({$bits(query_t){resolve_due_i}} & resolve_query_i) |
      ({$bits(query_t){!resolve_due_i && back}} & query_back_i) |
      ({$bits(query_t){!resolve_due_i && !back}} & query_kept_i);
  assign shown_o = ({$bits(shown_t){back}} & shown_back_i) |
      ({$bits(shown_t){!back}} & shown_kept_i);
  assign free_o = (back && free_back_i) || (dropped && free_dropped_i) || (kept && free_kept_i);
  assign ready_o = (back && ready_back_i) || (dropped && ready_dropped_i) ||
      (kept && ready_kept_i);
  assign next_o = ({RingWidth{back}} & next_back_i) | ({RingWidth{dropped}} & next_dropped_i) |
      ({RingWidth{kept}} & next_kept_i);

endmodule
