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

  // The line with the open frame asks without the speculative mark only about a frame that has
  // passed, which happens when its frame passes while messages are in flight. That frame is
  // then the open one, so the line resolves it with a commit.
  logic passed_q = 1'b0;

  always_ff @(posedge clk_i) begin
    for (int line = 0; line < 2; line++) begin
      if (u_seq.held_q[line] && u_seq.open_valid_q && u_seq.open_line_q == line[0] &&
          u_seq.query_q[line].op inside {SEQ_OP_MESSAGE, SEQ_OP_HEARTBEAT} &&
          !u_seq.query_q[line].speculative) begin
        passed_q <= 1'b1;
      end
    end
    if (u_seq.commit || u_seq.fail || init_valid_i) passed_q <= 1'b0;
  end

  // Neighbours: sequences stay clear of the top, replay is never speculative, a message asks about
  // itself and the rest of its frame, a relist waits until it is taken, the line with an open
  // frame that has passed never fails it, and nothing comes before the first join
  always_comb begin
    if (!first_q) assume (watch_i == watch_q);
    for (int port = 0; port < 3; port++) begin
      assume (query_i[port].seq != '0 && query_i[port].seq < Top && query_i[port].last < Top);
      assume (query_i[port].stamp == '0);
      if (port == 2) assume (!query_i[port].speculative);
      if (port == 2 && query_valid_i[port]) assume (query_i[port].op == SEQ_OP_MESSAGE);
    end
    assume (init_next_i != '0 && init_next_i < Top && init_head_i != '0 && init_head_i < Top);
    assume (relist_i.first != '0 && relist_i.last < Top);
    for (int port = 0; port < 3; port++) begin
      if (query_valid_i[port] && query_i[port].op == SEQ_OP_MESSAGE) begin
        assume (query_i[port].last >= query_i[port].seq);
      end
    end
    if (relist_valid_i) assume (relist_i.first <= relist_i.last);
    if (u_seq.relist) assume (relist_i.last < u_seq.head_q);
    if (!joined_q && !init_valid_i) assume (query_valid_i == '0 && !u_seq.relist);
    for (int line = 0; line < 2; line++) begin
      if (u_seq.held_q[line] && u_seq.open_valid_q && u_seq.open_line_q == line[0] &&
          u_seq.query_q[line].op == SEQ_OP_FAIL) begin
        assume (!passed_q);
      end
    end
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

  // Next moves back only to the first sequence of a join or change, in the next cycle, or for the
  // retract of a failed frame, once and within RetractCycles of the failure. A retract takes it
  // back only over sequences that the frame claimed, so the watched sequence must have been one.
  localparam int unsigned RetractCycles = 4;

  logic       init_q = 1'b0;
  seq_t       init_next_q;
  logic [3:0] retract_age_q = '1;
  logic       returned_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q      <= init_valid_i;
    init_next_q <= init_next_i;
    if (init_valid_i) begin
      retract_age_q <= '1;
      returned_q    <= 1'b0;
    end else if (u_seq.fail) begin
      retract_age_q <= '0;
      returned_q    <= open_claim_q;
    end else if (!first_q && next_i < next_q) begin
      retract_age_q <= '1;
      returned_q    <= 1'b0;
    end else if (retract_age_q != '1) begin
      retract_age_q <= retract_age_q + 1'b1;
    end
  end

  always_comb begin
    if (!first_q) begin
      if (init_q) begin
        assume (next_i == init_next_q);
      end else if (next_i < next_q) begin
        assume (retract_age_q < RetractCycles);
        if (next_i <= watch_i && watch_i < next_q) assume (returned_q);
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

  // Steps of the gap table
  localparam logic [4:0] StepTrimCompare = 5'd1;
  localparam logic [4:0] StepTrimApply = 5'd2;
  localparam logic [4:0] StepInitPrepare = 5'd3;
  localparam logic [4:0] StepInitApply = 5'd4;
  localparam logic [4:0] StepRunPrepare = 5'd5;
  localparam logic [4:0] StepNearLow = 5'd9;
  localparam logic [4:0] StepNearApply = 5'd12;
  localparam logic [4:0] StepCutPrepare = 5'd13;
  localparam logic [4:0] StepTouchPrepare = 5'd16;
  localparam logic [4:0] StepTouchWiden = 5'd17;
  localparam logic [4:0] StepTouchCompare = 5'd18;
  localparam logic [4:0] StepTouchApply = 5'd19;
  localparam logic [4:0] StepQueryApply = 5'd22;

  logic [4:0] step;
  logic       in_init;
  logic       in_runs;
  logic       in_near;
  logic       in_undo;
  logic       relevant;
  logic       waiting;
  logic       in_frame_runs;

  always_comb begin
    step     = u_seq.u_table.u_steps.step_q;
    in_init  = step == StepInitPrepare || step == StepInitApply;
    in_runs  = step >= StepRunPrepare && step <= StepNearApply;
    in_near  = step >= StepNearLow && step <= StepNearApply;
    in_undo  = step >= StepRunPrepare && step <= StepTouchApply;

    // Unclaimed and still to be delivered
    relevant = !first_q && joined_q && !claimed_q && watch_i >= wanted_q &&
        watch_i < u_seq.head_q &&
        (watch_i >= next_q || (returned_q && retract_age_q < RetractCycles));

    // Held in the run being listed again or in a run still to come
    waiting = u_seq.u_table.u_steps.range_first_q <= watch_i &&
        watch_i <= u_seq.u_table.u_steps.range_last_q;
    for (int run = 1; run < FILL_RUNS; run++) begin
      if (run > u_seq.u_table.u_steps.run_at_q &&
          run < u_seq.u_table.u_steps.run_at_q + u_seq.u_table.u_steps.runs_left_q &&
          u_seq.u_table.u_steps.runs_q[run].first <= watch_i &&
          watch_i <= u_seq.u_table.u_steps.runs_q[run].last) begin
        waiting = 1'b1;
      end
    end

    // Filled by the open frame
    in_frame_runs = 1'b0;
    for (int run = 0; run < FILL_RUNS; run++) begin
      if (run < u_seq.run_count_q && u_seq.runs_q[run].first <= watch_i &&
          watch_i <= u_seq.runs_q[run].last) begin
        in_frame_runs = 1'b1;
      end
    end
  end

  // Reachable states, asserted so that the induction may rely on them. They hold from the reset
  // state on, so they are checked in the first cycle too.
  always_comb begin
    begin
      // Idle before the first join
      if (!joined_q) begin
        assert (!claimed_q && u_seq.held_q == '0 && !u_seq.open_valid_q);
        assert (u_seq.table_count == '0 && u_seq.run_count_q == '0);
        assert (step == '0 || step > StepTouchApply);
      end else begin
        assert (u_seq.head_q != '0);
      end
      if (first_q) assert (!joined_q && retract_age_q == '1);

      // Claims below the head, and those of the open frame listed again or cut when it fails. A
      // frame that has passed may have raised its return point, but it can no longer fail.
      if (claimed_q) assert (watch_i < u_seq.head_q);
      if (open_claim_q) assert (claimed_q && u_seq.open_valid_q);
      if (open_claim_q && !in_frame_runs) begin
        assert (u_seq.open_top_q && watch_i >= u_seq.open_low_q);
        if (!passed_q) assert (watch_i >= u_seq.open_head_q);
      end
      if (claimed_q && !open_claim_q && u_seq.open_valid_q && !passed_q) begin
        assert (watch_i < u_seq.open_head_q);
      end
      if (u_seq.open_valid_q) assert (u_seq.open_head_q != '0);
      if (u_seq.open_valid_q && !passed_q) assert (u_seq.open_head_q <= u_seq.head_q);
      if (passed_q) assert (u_seq.open_valid_q && joined_q);
      if (u_seq.open_valid_q) assert (u_seq.open_low_q <= u_seq.head_q);
      if (u_seq.run_count_q != '0) begin
        assert (u_seq.open_valid_q);
        assert (u_seq.run_next_q == u_seq.runs_q[u_seq.run_count_q-1'b1].last + 1'b1);
      end
      if (retract_age_q < RetractCycles) assert (!u_seq.open_valid_q && !open_claim_q);
      if (relisted_q) assert (claimed_q);

      // Counters in range
      assert (u_seq.table_count <= Entries);
      assert (u_seq.run_count_q <= FILL_RUNS);
      assert (step <= StepQueryApply);
      assert (u_seq.u_table.u_steps.busy_q == (in_init || in_undo));
      assert (u_seq.u_table.u_steps.runs_left_q <= FILL_RUNS);
      if (in_runs) begin
        assert (u_seq.u_table.u_steps.runs_left_q != '0);
        assert (u_seq.u_table.u_steps.run_at_q + u_seq.u_table.u_steps.runs_left_q <= FILL_RUNS);
      end

      // A failed frame cuts at the head it returned to
      if (in_undo && step < StepTouchPrepare && u_seq.u_table.u_steps.cut_q) begin
        assert (u_seq.u_table.u_steps.bound_q == u_seq.head_q);
      end

      // A retract comes before the table next reads next
      if (retract_age_q < RetractCycles) begin
        assert (in_undo);
        if (retract_age_q == 4'd0) assert (step < StepTouchWiden);
        if (retract_age_q == 4'd1) assert (step < StepTouchCompare);
        if (retract_age_q == 4'd2) assert (step < StepTouchApply);
      end
      if (step == StepTrimCompare || step == StepTrimApply) begin
        assert (u_seq.u_table.u_steps.operand_a_q <= next_q);
      end

      // An unclaimed sequence below the head is listed, or is being listed again
      if (relevant && !in_init) assert (listed || (in_runs && waiting));

      // Sequences clear of zero and the top
      assert (u_seq.head_q <= Top);
      for (int run = 0; run < FILL_RUNS; run++) begin
        if (run < u_seq.run_count_q) begin
          assert (u_seq.runs_q[run].last < Top);
          if (joined_q) assert (u_seq.runs_q[run].first != '0);
        end
        if (in_runs && run > u_seq.u_table.u_steps.run_at_q &&
            run < u_seq.u_table.u_steps.run_at_q + u_seq.u_table.u_steps.runs_left_q) begin
          assert (u_seq.u_table.u_steps.runs_q[run].last < Top);
          if (joined_q) assert (u_seq.u_table.u_steps.runs_q[run].first != '0);
        end
      end
      if (in_runs) begin
        assert (u_seq.u_table.u_steps.range_last_q < Top);
        if (joined_q) assert (u_seq.u_table.u_steps.range_first_q != '0);
      end
      for (int slot = 0; slot < Entries; slot++) begin
        if (u_seq.table_gaps[slot].valid) begin
          assert (u_seq.table_gaps[slot].gap.last < Top);
          if (joined_q && !in_init) assert (u_seq.table_gaps[slot].gap.first != '0);
        end
      end

      // Runs well formed and below the head until a failed frame cuts what lies above it
      for (int run = 0; run < FILL_RUNS; run++) begin
        if (run < u_seq.run_count_q) begin
          assert (u_seq.runs_q[run].first <= u_seq.runs_q[run].last);
          assert (u_seq.runs_q[run].last < u_seq.head_q || u_seq.open_top_q);
        end
      end
      if (in_runs) begin
        assert (u_seq.u_table.u_steps.range_first_q <= u_seq.u_table.u_steps.range_last_q);
        assert (u_seq.u_table.u_steps.range_last_q < u_seq.head_q ||
                u_seq.u_table.u_steps.cut_q);
        for (int run = 1; run < FILL_RUNS; run++) begin
          if (run > u_seq.u_table.u_steps.run_at_q &&
              run < u_seq.u_table.u_steps.run_at_q + u_seq.u_table.u_steps.runs_left_q) begin
            assert (u_seq.u_table.u_steps.runs_q[run].first <=
                    u_seq.u_table.u_steps.runs_q[run].last);
            assert (u_seq.u_table.u_steps.runs_q[run].last < u_seq.head_q ||
                    u_seq.u_table.u_steps.cut_q);
          end
        end
      end

      // Operands of a run, and a run that no entry touches in a full table
      if (step == StepRunPrepare + 5'd1) begin
        assert (u_seq.u_table.u_steps.operand_a_q == u_seq.u_table.u_steps.range_first_q);
        assert (u_seq.u_table.u_steps.operand_b_q == u_seq.u_table.u_steps.range_last_q + 1'b1);
        assert (u_seq.u_table.u_steps.operand_c_q == u_seq.u_table.u_steps.range_first_q - 1'b1);
        assert (u_seq.u_table.u_steps.operand_d_q == u_seq.u_table.u_steps.range_last_q);
      end
      if (in_near) begin
        automatic int below = 0;
        assert (u_seq.table_count == Entries);
        for (int slot = 0; slot < Entries; slot++) begin
          assert (u_seq.table_gaps[slot].gap.last + 1'b1 < u_seq.u_table.u_steps.range_first_q ||
                  u_seq.table_gaps[slot].gap.first > u_seq.u_table.u_steps.range_last_q + 1'b1);
          if (u_seq.table_gaps[slot].gap.last < u_seq.u_table.u_steps.range_first_q) below++;
        end
        assert (u_seq.u_table.u_steps.near_index_q == gap_index_t'(below));
        assert (u_seq.u_table.u_steps.near_below_index_q == gap_index_t'(below - 1));
        assert (u_seq.u_table.u_steps.near_has_below_q == (below != 0));
        assert (u_seq.u_table.u_steps.near_has_above_q == (below != Entries));
      end
      if (step == StepCutPrepare + 5'd1) begin
        assert (u_seq.u_table.u_steps.operand_a_q == u_seq.u_table.u_steps.bound_q);
        assert (u_seq.u_table.u_steps.operand_c_q == u_seq.u_table.u_steps.bound_q);
      end

      // Entries well formed, ordered and below the head, except those a join is about to clear.
      // Within a merge of several entries the grown entry may overlap the next one until the
      // merge is repeated.
      for (int slot = 0; slot < Entries; slot++) begin
        if (u_seq.table_gaps[slot].valid) begin
          assert (u_seq.table_gaps[slot].gap.first <= u_seq.table_gaps[slot].gap.last);
          if (!in_init && !(in_undo && step < StepTouchPrepare && u_seq.u_table.u_steps.cut_q)) begin
            assert (u_seq.table_gaps[slot].gap.last < u_seq.head_q);
          end
        end
        if (slot + 1 < Entries && u_seq.table_gaps[slot+1].valid && !in_init) begin
          assert (u_seq.table_gaps[slot].valid);
          assert (u_seq.table_gaps[slot].gap.first < u_seq.table_gaps[slot+1].gap.first);
          assert (u_seq.table_gaps[slot].gap.last < u_seq.table_gaps[slot+1].gap.first ||
                  (in_runs && !in_near &&
                   u_seq.table_gaps[slot].gap.first == u_seq.u_table.u_steps.range_first_q &&
                   u_seq.table_gaps[slot].gap.last == u_seq.u_table.u_steps.range_last_q));
        end
      end
    end
  end

endmodule
