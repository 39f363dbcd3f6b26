// Gap offer bound on the whole sequencer

module gfh_seq_request
  import gfh_pkg::*;
#(
    parameter int unsigned BOUND = 8
) (
    input logic             clk_i,
    input logic       [2:0] query_valid_i,
    input seq_query_t [2:0] query_i,
    input logic             init_valid_i,
    input seq_t             init_next_i,
    input seq_t             init_head_i,
    input seq_t             next_i,
    input logic             next_skip_i,
    input logic             relist_valid_i,
    input seq_range_t       relist_i,
    input logic             relist_immediate_i,
    input logic             ask_valid_i,
    input seq_range_t       ask_i,
    input logic             answer_ready_i,
    input logic             offer_ready_i,
    input stamp_t           gap_wait_i,
    input logic       [1:0] line_up_i,
    input seq_t             watch_i
);

  localparam int unsigned Entries = GAP_ENTRIES;
  localparam seq_t Top = seq_t'(2 ** SEQ_WIDTH - 2 * HOLD_WINDOW);

  // Units under proof, wired as in gfh_arb_seq, which start in their reset state
  seq_result_t [        2:0] result;
  seq_t                      head;
  logic                      relist_ready;
  logic                      mark_valid;
  gap_index_t                mark_index;
  logic                      mark_taken;
  seq_range_t                mark_range;
  logic                      table_edit;
  logic        [Entries-1:0] moved_down;
  logic        [Entries-1:0] moved_up;
  logic        [Entries-1:0] renewed;
  logic        [Entries-1:0] past;
  logic        [Entries-1:0] near;
  stamp_t                    stamp;
  seq_gap_t    [Entries-1:0] gaps;
  logic                      offer_valid;
  seq_range_t                offer;

  /* verilator lint_off PINCONNECTEMPTY */
  gfh_seq u_seq (
      .clk_i             (clk_i),
      .rst_ni            (1'b1),
      .query_valid_i     (query_valid_i),
      .query_i           (query_i),
      .result_o          (result),
      .init_valid_i      (init_valid_i),
      .init_next_i       (init_next_i),
      .init_head_i       (init_head_i),
      .next_i            (next_i),
      .next_skip_i       (next_skip_i),
      .head_o            (head),
      .gaps_empty_o      (),
      .relist_valid_i    (relist_valid_i),
      .relist_ready_o    (relist_ready),
      .relist_i          (relist_i),
      .relist_immediate_i(relist_immediate_i),
      .mark_valid_i      (mark_valid),
      .mark_index_i      (mark_index),
      .mark_taken_o      (mark_taken),
      .mark_range_o      (mark_range),
      .edit_o            (table_edit),
      .moved_down_o      (moved_down),
      .moved_up_o        (moved_up),
      .renewed_o         (renewed),
      .past_o            (past),
      .near_o            (near),
      .stamp_o           (stamp),
      .ask_valid_i       (ask_valid_i),
      .ask_ready_o       (),
      .ask_i             (ask_i),
      .answer_valid_o    (),
      .answer_ready_i    (answer_ready_i),
      .answer_part_o     (),
      .answer_o          (),
      .answer_end_o      (),
      .gaps_o            (gaps),
      .events_o          ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  gfh_seq_offer u_offer (
      .clk_i        (clk_i),
      .rst_ni       (1'b1),
      .gaps_i       (gaps),
      .past_i       (past),
      .near_i       (near),
      .edit_i       (table_edit),
      .moved_down_i (moved_down),
      .moved_up_i   (moved_up),
      .renewed_i    (renewed),
      .init_i       (init_valid_i),
      .stamp_i      (stamp),
      .gap_wait_i   (gap_wait_i),
      .hurry_i      (line_up_i != 2'b11),
      .mark_valid_o (mark_valid),
      .mark_index_o (mark_index),
      .mark_taken_i (mark_taken),
      .mark_range_i (mark_range),
      .offer_valid_o(offer_valid),
      .offer_ready_i(offer_ready_i),
      .offer_o      (offer)
  );

  // History of the inputs
  logic       first_q = 1'b1;
  stamp_t     gap_wait_q;
  seq_t       next_q;
  seq_range_t relist_q;
  logic       relist_wait_q = 1'b0;
  logic       relist_immediate_q;
  seq_t       watch_q;

  always_ff @(posedge clk_i) begin
    first_q            <= 1'b0;
    watch_q            <= watch_i;
    gap_wait_q         <= gap_wait_i;
    next_q             <= next_i;
    relist_wait_q      <= relist_valid_i && !relist_ready;
    relist_q           <= relist_i;
    relist_immediate_q <= relist_immediate_i;
  end

  // Neighbours: GAP_WAIT and the watched sequence hold, sequences stay clear of the top, next
  // stays at or below the head and never moves back, and a relist waits until it is taken
  always_comb begin
    if (!first_q) assume (gap_wait_i == gap_wait_q && watch_i == watch_q);
    for (int port = 0; port < 3; port++) begin
      assume (query_i[port].seq < Top && query_i[port].last < Top);
    end
    assume (init_next_i < Top && init_head_i < Top);
    assume (relist_i.last < Top);
    assume (next_i <= head);
    if (!first_q) assume (next_i >= next_q);

    // No join and no failed frame, so that every edit comes from ordinary traffic. Replay is
    // never speculative, a message asks about itself and the rest of its frame and carries a
    // stamp from the past, and a refused range was claimed, so it lies from next to below the
    // head.
    assume (!init_valid_i);
    for (int port = 0; port < 3; port++) begin
      if (query_valid_i[port]) begin
        assume (query_i[port].op inside {SEQ_OP_MESSAGE, SEQ_OP_HEARTBEAT, SEQ_OP_COMMIT});
        assume (query_i[port].last >= query_i[port].seq);
        assume (stamp_t'(stamp - query_i[port].stamp) < stamp_t'(2 ** (STAMP_WIDTH - 1)));
        if (port == 2) begin
          assume (query_i[port].op == SEQ_OP_MESSAGE && !query_i[port].speculative);
        end
      end
    end
    if (relist_valid_i && !relist_wait_q) assume (relist_i.first >= next_i && relist_i.last < head);
    if (relist_valid_i) assume (relist_i.first <= relist_i.last);
    if (relist_wait_q) begin
      assume (relist_valid_i);
      assume (relist_i == relist_q);
      assume (relist_immediate_i == relist_immediate_q);
    end
  end

  // The gap that holds the watched sequence is due by the specification: listed by a committed
  // frame, not yet requested, starting inside the request window and at least GAP_WAIT old
  logic due;

  always_comb begin
    due = 1'b0;
    for (int slot = 0; slot < Entries; slot++) begin
      if (gaps[slot].valid && gaps[slot].gap.first <= watch_i && watch_i <= gaps[slot].gap.last &&
          !gaps[slot].speculative && !gaps[slot].gap.requested &&
          {1'b0, gaps[slot].gap.first} < {1'b0, next_i} + (SEQ_WIDTH + 1)'(HOLD_WINDOW) &&
          stamp - gaps[slot].gap.detected >= gap_wait_i) begin
        due = 1'b1;
      end
    end
  end

  // A lower gap that may be requested by the specification, by its age, at once, because both
  // lines are past it or because a line is down. Gaps are requested lowest first, so the bound
  // does not apply while one is due.
  logic lower_due;

  always_comb begin
    lower_due = 1'b0;
    for (int slot = 0; slot < Entries; slot++) begin
      if (gaps[slot].valid && gaps[slot].gap.last < watch_i && !gaps[slot].speculative &&
          !gaps[slot].gap.requested &&
          {1'b0, gaps[slot].gap.first} < {1'b0, next_i} + (SEQ_WIDTH + 1)'(HOLD_WINDOW) &&
          (stamp - gaps[slot].gap.detected >= gap_wait_i || gaps[slot].immediate || past[slot] ||
           line_up_i != 2'b11)) begin
        lower_due = 1'b1;
      end
    end
  end

  // Count the cycles in which the gap is due, no offer waits for the recovery engine and no
  // lower gap is due. The count starts again only once the gap is not due.
  logic [7:0] waiting_q = '0;

  always_ff @(posedge clk_i) begin
    if (!due) begin
      waiting_q <= '0;
    end else if (!offer_valid && !lower_due && waiting_q != '1) begin
      waiting_q <= waiting_q + 8'd1;
    end
  end

  always_comb begin
    if (!first_q) assert (waiting_q < 8'(BOUND));
  end

endmodule
