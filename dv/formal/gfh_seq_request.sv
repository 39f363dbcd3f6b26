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

  // The claim-once harness of property 2 drives gfh_seq and holds its reachable states as
  // assertions, which the induction relies on
  logic       mark_valid;
  gap_index_t mark_index;

  gfh_seq_once u_once (
      .clk_i             (clk_i),
      .query_valid_i     (query_valid_i),
      .query_i           (query_i),
      .init_valid_i      (init_valid_i),
      .init_next_i       (init_next_i),
      .init_head_i       (init_head_i),
      .next_i            (next_i),
      .next_skip_i       (next_skip_i),
      .relist_valid_i    (relist_valid_i),
      .relist_i          (relist_i),
      .relist_immediate_i(relist_immediate_i),
      .mark_valid_i      (mark_valid),
      .mark_index_i      (mark_index),
      .ask_valid_i       (ask_valid_i),
      .ask_i             (ask_i),
      .answer_ready_i    (answer_ready_i),
      .watch_i           (watch_i)
  );

  // Offer unit, wired to the sequencer as in gfh_arb_seq
  seq_gap_t   [Entries-1:0] gaps;
  stamp_t                   stamp;
  logic       [Entries-1:0] past;
  logic                     mark_taken;
  logic                     offer_valid;
  seq_range_t               offer;

  assign gaps       = u_once.u_seq.gaps_o;
  assign stamp      = u_once.u_seq.stamp_q;
  assign past       = u_once.u_seq.past_o;
  assign mark_taken = u_once.u_seq.mark_taken_o;

  gfh_seq_offer u_offer (
      .clk_i        (clk_i),
      .rst_ni       (1'b1),
      .gaps_i       (gaps),
      .past_i       (past),
      .near_i       (u_once.u_seq.near_o),
      .edit_i       (u_once.u_seq.edit_o),
      .moved_down_i (u_once.u_seq.moved_down_o),
      .moved_up_i   (u_once.u_seq.moved_up_o),
      .renewed_i    (u_once.u_seq.renewed_o),
      .joined_i     (u_once.u_seq.joined_o),
      .init_i       (init_valid_i),
      .stamp_i      (stamp),
      .gap_wait_i   (gap_wait_i),
      .hurry_i      (line_up_i != 2'b11),
      .mark_valid_o (mark_valid),
      .mark_index_o (mark_index),
      .mark_taken_i (mark_taken),
      .mark_range_i (u_once.u_seq.mark_range_o),
      .offer_valid_o(offer_valid),
      .offer_ready_i(offer_ready_i),
      .offer_o      (offer)
  );

  // Neighbours beyond those of the claim-once harness: GAP_WAIT holds and lies below a quarter of
  // the stamp range, and a relisted range was claimed, so it starts at or above next. The table
  // compares ages only below half the stamp range, which the block's 32-bit stamp gives every
  // gap younger than 3.5 s, so the 8-bit stamp here keeps every entry that young.
  localparam stamp_t AgeLimit = stamp_t'(2 ** (STAMP_WIDTH - 1));

  logic   first_q = 1'b1;
  stamp_t gap_wait_q;

  always_ff @(posedge clk_i) begin
    first_q    <= 1'b0;
    gap_wait_q <= gap_wait_i;
  end

  always_comb begin
    if (!first_q) assume (gap_wait_i == gap_wait_q);
    assume (gap_wait_i < AgeLimit / 2);
    if (relist_valid_i) assume (relist_i.first >= next_i);
    for (int slot = 0; slot < Entries; slot++) begin
      if (gaps[slot].valid) assume (stamp_t'(stamp - gaps[slot].gap.detected) < AgeLimit);
    end
  end

  // A join discards the gap table a few cycles after it is asked for. The request window starts
  // at the lowest next of the last three cycles, since the offer unit judges an entry against
  // next as it stood two cycles before the entry, and next steps back for a retract.
  logic [2:0] init_q = '0;
  logic       joining;
  seq_t       next_q;
  seq_t       next_qq;
  seq_t       next_qqq;
  seq_t       window_low;

  always_ff @(posedge clk_i) begin
    init_q   <= {init_q[1:0], init_valid_i};
    next_q   <= next_i;
    next_qq  <= next_q;
    next_qqq <= next_qq;
  end

  always_comb begin
    window_low = next_q;
    if (next_qq < window_low) window_low = next_qq;
    if (next_qqq < window_low) window_low = next_qqq;
  end

  assign joining = init_valid_i || init_q != '0;

  // A merge of several entries widens the lowest one first and takes in the others one at a
  // time, and the widened entry overlaps them until then
  logic overlap;

  always_comb begin
    overlap = 1'b0;
    for (int slot = 0; slot + 1 < Entries; slot++) begin
      if (gaps[slot+1].valid && gaps[slot].gap.last >= gaps[slot+1].gap.first) overlap = 1'b1;
    end
  end

  // The gap that holds the watched sequence is due by the specification: listed by a committed
  // frame, not yet requested, starting inside the request window, at least GAP_WAIT old, not
  // about to be discarded by a join and not in the middle of a merge
  logic [Entries-1:0] due_slots;
  logic               due;

  always_comb begin
    for (int slot = 0; slot < Entries; slot++) begin
      due_slots[slot] = gaps[slot].valid && gaps[slot].gap.first <= watch_i &&
          watch_i <= gaps[slot].gap.last && !gaps[slot].speculative &&
          !gaps[slot].gap.requested &&
          {1'b0, gaps[slot].gap.first} < {1'b0, window_low} + (SEQ_WIDTH + 1)'(HOLD_WINDOW) &&
          stamp - gaps[slot].gap.detected >= gap_wait_i;
    end
    due = due_slots != '0 && !joining && !overlap;
  end

  // A lower gap that may be requested by the specification, by its age, at once, because both
  // lines are past it or because a line is down. Gaps are requested lowest first, so the bound
  // does not apply while one is due. The offer unit judges the table as it stood up to two
  // cycles before, so a gap counts as requestable for two cycles after a line comes back up or
  // a line shows a lower sequence again.
  logic [1:0]              line_down_q = '0;
  logic [1:0][Entries-1:0] past_q = '0;

  always_ff @(posedge clk_i) begin
    line_down_q <= {line_down_q[0], line_up_i != 2'b11};
    past_q      <= {past_q[0], past};
  end

  logic [Entries-1:0] lower_slots;
  logic               lower_due;

  always_comb begin
    for (int slot = 0; slot < Entries; slot++) begin
      lower_slots[slot] = gaps[slot].valid && gaps[slot].gap.last < watch_i &&
          !gaps[slot].speculative && !gaps[slot].gap.requested &&
          {1'b0, gaps[slot].gap.first} < {1'b0, window_low} + (SEQ_WIDTH + 1)'(HOLD_WINDOW) &&
          (stamp - gaps[slot].gap.detected >= gap_wait_i || gaps[slot].immediate || past[slot] ||
           past_q[0][slot] || past_q[1][slot] || line_up_i != 2'b11 || line_down_q != '0);
    end
    lower_due = lower_slots != '0;
  end

  // Count the cycles in which the gap is due, no offer waits for the recovery engine, none is
  // made and no lower gap is due. A fill that splits the gap as it is marked leaves the part
  // above the fill listed, and the offer of the lower part does not count. The count starts
  // again only once the gap is not due.
  logic [7:0] waiting_q = '0;

  always_ff @(posedge clk_i) begin
    if (!due) begin
      waiting_q <= '0;
    end else if (!offer_valid && !mark_taken && !lower_due && waiting_q != '1) begin
      waiting_q <= waiting_q + 8'd1;
    end
  end

  always_comb begin
    if (!first_q) assert (waiting_q < 8'(BOUND));
  end

  // Count the cycles for which the gap has been due
  logic [3:0] due_cycles_q = '0;

  always_ff @(posedge clk_i) begin
    if (!due) begin
      due_cycles_q <= '0;
    end else if (due_cycles_q != '1) begin
      due_cycles_q <= due_cycles_q + 4'd1;
    end
  end

  // Reachable states of the offer unit, asserted so that the induction may rely on them: an
  // entry it holds ready is listed, unrequested and resolved, and a gap due for three cycles is
  // held ready
  localparam logic [3:0] ReadyCycles = 4'd3;

  always_comb begin
    for (int slot = 0; slot < Entries; slot++) begin
      if (u_offer.ready[slot]) begin
        assert (gaps[slot].valid && !gaps[slot].speculative && !gaps[slot].gap.requested);
      end
    end
    if (due && due_cycles_q >= ReadyCycles) assert ((u_offer.ready & due_slots) != '0);
    for (int slot = 0; slot < Entries; slot++) begin
      if (due && u_offer.ready[slot] && gaps[slot].gap.last < watch_i) begin
        assert (lower_slots[slot]);
      end
    end

    // The gap is marked in its first counted cycle once it is held ready
    assert (waiting_q <= 8'(due_cycles_q));
    assert (waiting_q <= 8'(ReadyCycles) + 8'd1);
    if (waiting_q == 8'(ReadyCycles) + 8'd1) assert (!due);
  end

endmodule
