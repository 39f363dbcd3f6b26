// Claim-once proof

module gfh_seq_once
  import gfh_pkg::*;
(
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
    input logic             mark_valid_i,
    input gap_index_t       mark_index_i,
    input logic             ask_valid_i,
    input seq_range_t       ask_i,
    input logic             answer_ready_i,
    input seq_t             watch_i
);

  localparam int unsigned Entries = GAP_ENTRIES;
  localparam int unsigned BlockBits = 3;
  localparam seq_t Top = seq_t'(2 ** SEQ_WIDTH - 2 * HOLD_WINDOW);

  // Unit under proof, which starts in its reset state
  seq_result_t [        2:0] result;
  seq_t                      head;
  logic                      relist_ready;
  seq_gap_t    [Entries-1:0] gaps;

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
      .mark_valid_i      (mark_valid_i),
      .mark_index_i      (mark_index_i),
      .mark_taken_o      (),
      .edit_o            (),
      .past_o            (),
      .near_o            (),
      .stamp_o           (),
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

  // History of next and the head
  logic       first_q = 1'b1;
  logic       joined_q = 1'b0;
  seq_t       watch_q;
  seq_t       next_q;
  seq_t       next_qq;
  seq_t       head_q;
  seq_range_t relist_q;
  logic       relist_wait_q = 1'b0;
  logic       relist_immediate_q;

  always_ff @(posedge clk_i) begin
    first_q            <= 1'b0;
    joined_q           <= joined_q || init_valid_i;
    watch_q            <= watch_i;
    next_q             <= next_i;
    next_qq            <= next_q;
    head_q             <= head;
    relist_wait_q      <= relist_valid_i && !relist_ready;
    relist_q           <= relist_i;
    relist_immediate_q <= relist_immediate_i;
  end

  // Neighbours: sequences stay clear of the top, replay is never speculative, a message asks about
  // itself and the rest of its frame, and a relist waits until it is taken. Next may move either
  // way, since a session change hands it from the old session to the new one.
  always_comb begin
    if (!first_q) assume (watch_i == watch_q);
    for (int port = 0; port < 3; port++) begin
      assume (query_i[port].seq < Top && query_i[port].last < Top);
      assume (query_i[port].stamp == '0);
      if (port == 2) assume (!query_i[port].speculative);
    end
    assume (init_next_i < Top && init_head_i < Top);
    assume (relist_i.last < Top);
    for (int port = 0; port < 3; port++) begin
      if (query_valid_i[port] && query_i[port].op == SEQ_OP_MESSAGE) begin
        assume (query_i[port].last >= query_i[port].seq);
      end
    end
    if (relist_valid_i) assume (relist_i.first <= relist_i.last);
    if (relist_wait_q) begin
      assume (relist_valid_i);
      assume (relist_i == relist_q);
      assume (relist_immediate_i == relist_immediate_q);
    end
  end

  // Decisions about the watched sequence in this cycle
  logic [2:0] decided;
  logic [2:0] claims;
  logic [2:0] drops;
  logic [2:0] speculative_claims;
  logic       listed;
  logic       relisted;

  always_comb begin
    for (int port = 0; port < 3; port++) begin
      decided[port] = u_seq.held_q[port] && !u_seq.kill_q[port] && !result[port].retry &&
          u_seq.query_q[port].op == SEQ_OP_MESSAGE;
      claims[port] = decided[port] && u_seq.query_q[port].seq == watch_i &&
          result[port].cls inside {CLS_NEW, CLS_AHEAD, CLS_FILL};
      speculative_claims[port] = claims[port] && u_seq.query_q[port].speculative;
      drops[port] = decided[port] && result[port].cls == CLS_DUPLICATE &&
          (u_seq.query_q[port].seq == watch_i || (result[port].committed &&
           u_seq.query_q[port].seq <= watch_i && watch_i <= u_seq.query_q[port].last));
    end
    listed = 1'b0;
    for (int slot = 0; slot < Entries; slot++) begin
      listed |= u_seq.table_gaps[slot].valid && u_seq.table_gaps[slot].gap.first <= watch_i &&
          watch_i <= u_seq.table_gaps[slot].gap.last;
    end
    relisted = u_seq.relist && relist_i.first <= watch_i && watch_i <= relist_i.last;
  end

  // The watched sequence is claimed in this epoch, by the open frame or for good. A failed frame
  // gives its claims back. A relist says that a store refused the message, and the claim ends
  // once the table lists the sequence again, since until then a copy is dropped.
  logic claimed_q = 1'b0;
  logic open_claim_q = 1'b0;
  logic relisted_q = 1'b0;
  seq_t wanted_q;

  always_ff @(posedge clk_i) begin
    if (init_valid_i) begin
      claimed_q    <= 1'b0;
      open_claim_q <= 1'b0;
      relisted_q   <= 1'b0;
      wanted_q     <= init_next_i;
    end else begin
      if (relisted && claimed_q) relisted_q <= 1'b1;
      if (listed && relisted_q) begin
        claimed_q    <= 1'b0;
        open_claim_q <= 1'b0;
        relisted_q   <= 1'b0;
      end
      if (u_seq.fail && open_claim_q) begin
        claimed_q  <= 1'b0;
        relisted_q <= 1'b0;
      end
      if (u_seq.fail || u_seq.commit) open_claim_q <= 1'b0;
      if (claims != '0) begin
        claimed_q    <= 1'b1;
        open_claim_q <= speculative_claims != '0;
        relisted_q   <= 1'b0;
      end
    end
  end

  // Inside the sequence window of the decision, at or above next and the first sequence wanted,
  // below the head, and not stepped over as lost
  logic in_window;

  assign in_window = joined_q && (watch_i[SEQ_WIDTH-1:BlockBits] == next_qq[SEQ_WIDTH-1:BlockBits] ||
      watch_i[SEQ_WIDTH-1:BlockBits] == next_qq[SEQ_WIDTH-1:BlockBits] + 1'b1) &&
      watch_i >= next_i && watch_i >= next_q && !(next_skip_i && watch_i == next_i) &&
      watch_i >= wanted_q && watch_i < head_q;

  always_comb begin
    if (!first_q) begin
      // Claimed once
      assert ((claims & (claims - 3'd1)) == '0);
      if (claims != '0 && !listed) assert (!claimed_q);

      // Dropped only as a copy of a claimed message
      if (drops != '0 && in_window) assert (claimed_q || claims != '0);
    end
  end

  // Reachable states, asserted so that the induction may rely on them
  always_comb begin
    if (!first_q) begin
      // Claims below the head
      if (claimed_q) assert (watch_i < u_seq.head_q);
      if (open_claim_q) assert (claimed_q && u_seq.open_valid_q);
      if (relisted_q) assert (claimed_q);

      // Counters in range
      assert (u_seq.table_count <= Entries);
      assert (u_seq.run_count_q <= FILL_RUNS);
      assert (u_seq.u_table.u_steps.step_q <= 5'd22);

      // Entries ordered and below the head between table steps
      for (int slot = 0; slot < Entries; slot++) begin
        if (u_seq.table_gaps[slot].valid && !u_seq.table_busy) begin
          assert (u_seq.table_gaps[slot].gap.first <= u_seq.table_gaps[slot].gap.last);
          assert (u_seq.table_gaps[slot].gap.last < u_seq.head_q);
        end
        if (slot + 1 < Entries && u_seq.table_gaps[slot+1].valid && !u_seq.table_busy) begin
          assert (u_seq.table_gaps[slot].gap.last < u_seq.table_gaps[slot+1].gap.first);
        end
      end
    end
  end

`ifdef GFH_ONCE_TRACE
  // Replay the counterexample: a join at 0x10, message 0x14 lists 0x10 to 0x13, next passes
  // 0x12 without a skip so the table trims it, then next returns to 0x10 and a copy of 0x12
  // arrives. These assumptions narrow a check that fails, so they are not asserted.
  logic [5:0] cycle_q = '0;

  always_ff @(posedge clk_i) begin
    if (cycle_q != '1) cycle_q <= cycle_q + 1'b1;
  end

  always_comb begin
    assume (watch_i == 8'h12);
    assume (!mark_valid_i && !ask_valid_i && answer_ready_i && !relist_valid_i && !next_skip_i);
    assume (init_valid_i == (cycle_q == 6'd1));
    assume (init_next_i == 8'h10 && init_head_i == 8'h10);
    if (cycle_q >= 6'd10 && cycle_q < 6'd15) begin
      assume (next_i == 8'h14);
    end else begin
      assume (next_i == 8'h10);
    end
    assume (query_valid_i == {2'b00, cycle_q == 6'd5 || cycle_q == 6'd17});
    assume (query_i[0].op == SEQ_OP_MESSAGE && !query_i[0].speculative && query_i[0].frame == '0);
    if (cycle_q == 6'd5) begin
      assume (query_i[0].seq == 8'h14 && query_i[0].last == 8'h14);
    end else begin
      assume (query_i[0].seq == 8'h12 && query_i[0].last == 8'h12);
    end
    assume (query_i[1] == '0 && query_i[2] == '0);
  end
`endif

endmodule
