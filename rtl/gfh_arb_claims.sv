// Claims waiting to leave

module gfh_arb_claims
  import gfh_pkg::*;
#(
    parameter int unsigned ClaimDepth = 4
) (
    input logic clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // New claim from the classification answer, kept or leaving whole at once, and the head
    // leaving
    input logic   push_i,
    input logic   through_i,
    input claim_t push_entry_i,
    input logic   pop_i,

    // Head of the queue
    output claim_t           head_o,
    output logic             head_valid_o,
    output logic       [2:0] count_o,
    output beat_addr_t       next_start_o,
    output beat_addr_t       oldest_start_o,

    // Order between the lines and fills in waiting
    output logic    top_valid_o,
    output ticket_t top_ticket_o,
    output logic    fill_queued_o,

    // Claims on the oldest frame slot
    input  frame_slot_t slot_read_i,
    output logic        read_claimed_o
);

  `include "gfh_assert.svh"

  claim_t                  claim_q          [ClaimDepth];
  logic   [           2:0] claim_head_q;
  logic   [           2:0] claim_count_q;
  logic                    claim_any_q;
  logic                    claim_head_valid;
  logic   [           2:0] claim_count_d;
  logic   [ClaimDepth-1:0] claim_on_read;

  // Work out the count for every outcome of the push and the pop
  // Both follow the classification answer late, so they only pick among the prepared counts, with
  // plain gates so that synthesis moves no select ahead of the adders.
  logic [2:0] count_up;
  logic [2:0] count_down;

  assign count_up = claim_count_q + 3'd1;
  assign count_down = claim_count_q - 3'd1;
  logic [2:0] count_pushed;
  logic [2:0] count_alone;

  assign count_pushed = pop_i ? claim_count_q : count_up;
  assign count_alone = pop_i ? count_down : claim_count_q;
  assign claim_count_d = ({3{push_i}} & count_pushed) | ({3{!push_i}} & count_alone);

  // Beats leave from registered claims, except a fill claimed into an empty queue
  // Such a fill may start in its answer cycle, so the empty queue shows the entry being answered
  // as its head. The answer only gates the start, so it stays out of the fetch and of the order
  // between the lines.
  assign claim_head_valid = claim_count_q != '0;

  always_comb begin
    head_o = claim_q[2'(claim_head_q)];
    if (!claim_head_valid) begin
      head_o        = push_entry_i;
      head_o.cls    = CLS_FILL;
      head_o.ticket = '0;
    end
  end

  assign head_valid_o   = claim_head_valid;
  assign count_o        = claim_count_q;
  assign next_start_o   = claim_q[2'(claim_head_q+3'd1)].start;
  assign oldest_start_o = claim_q[2'(claim_head_q)].start;

  // Keep a copy of the non-empty flag for the frame event
  // The count fans out to every claim mux, so its buffer tree stays off the frame event path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_head_q  <= '0;
      claim_count_q <= '0;
      claim_any_q   <= 1'b0;
    end else begin
      claim_head_q  <= claim_head_q + 3'(pop_i || through_i);
      claim_count_q <= claim_count_d;
      claim_any_q   <= push_i || (pop_i ? count_down != '0 : claim_any_q);
    end
  end

  // Write the entry being answered into the free place whenever there is one
  // The place is counted only on a push, so the answer reaches the count alone. Room for every
  // claim is kept when its entry is presented, so a push never meets a full queue.
  always_ff @(posedge clk_i) begin
    if (claim_count_q != 3'(ClaimDepth)) begin
      claim_q[2'(claim_head_q+claim_count_q)] <= push_entry_i;
    end
  end

  // Oldest claim that continues the head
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

  // Any fill in the queue
  always_comb begin
    fill_queued_o = 1'b0;
    for (int index = 0; index < ClaimDepth; index++) begin
      if (3'(index) < claim_count_q && claim_q[2'(claim_head_q+3'(index))].cls == CLS_FILL) begin
        fill_queued_o = 1'b1;
      end
    end
  end

  // Claims on the oldest slot
  for (genvar index = 0; index < ClaimDepth; index++) begin : g_claim_on_read
    assign claim_on_read[index] = claim_q[index].slot == slot_read_i;
  end
  assign read_claimed_o = claim_any_q && claim_on_read[2'(claim_head_q)];

  // Checks
  `GFH_ASSERT(claims_within_depth, claim_count_q <= 3'(ClaimDepth))
  `GFH_ASSERT(claim_copy_matches, claim_any_q == (claim_count_q != '0))
  `GFH_ASSERT(claim_push_has_room, push_i || through_i |-> claim_count_q != 3'(ClaimDepth))
  `GFH_ASSERT(claim_pop_has_claim, pop_i |-> claim_head_valid)
  `GFH_ASSERT(through_into_empty_queue, through_i |-> !claim_head_valid && !push_i &&
                                        push_entry_i.cls == CLS_FILL)

endmodule
