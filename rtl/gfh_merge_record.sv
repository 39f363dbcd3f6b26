// Loss and session records

module gfh_merge_record
  import gfh_pkg::*;
#(
    // Values next can take: join, rejoin, jump, retract, step and stay
    localparam int unsigned NextValues = 6
) (
    input  logic                            clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                            loss_valid_i,
    output logic                            loss_ready_o,
    input  loss_range_t                     loss_i,
    input  logic                            session_valid_i,
    output logic                            session_ready_o,
    input  session_event_t                  session_i,
    // First sequences of runs the spill ring dropped, and the end of the session or a leave
    input  logic                            spill_loss_valid_i,
    input  seq_t                            spill_loss_seq_i,
    input  epoch_t                          spill_loss_epoch_i,
    input  logic                            spill_beyond_i,
    // Each message sent to the spill ring, and the return to the new session after a drain
    input  logic                            spill_write_i,
    input  seq_t                            spill_write_seq_i,
    input  epoch_t                          spill_write_epoch_i,
    input  logic                            rejoin_i,
    input  logic                            clear_i,
    input  logic                            at_head_i,
    // SESSION waits while the old session drains
    input  logic                            session_hold_i,
    output logic                            busy_o,
    output logic                            spill_step_o,
    // next as kept by the merge
    input  seq_t                            next_i,
    input  seq_half_t                       next_hi_plus_i,
    input  seq_half_t                       next_hi_minus_i,
    input  logic                            next_step_i,
    input  logic                            next_load_i,
    // Sequence the session event will hold next cycle, its compares with every value next can
    // take and the value next takes
    output seq_t                            event_seq_d_o,
    input  logic           [NextValues-1:0] next_match_i,
    input  logic           [NextValues-1:0] next_pick_i,
    // What the merge sees at next
    input  logic                            candidate_i,
    input  logic                            spill_at_next_i,
    input  logic                            missing_i,
    input  logic                            quiet_i,
    // Requests to the merge
    output logic                            record_valid_o,
    output logic                            record_due_o,
    output logic                            run_o,
    output logic                            in_range_o,
    output out_item_t                       record_o,
    input  logic                            record_take_i,
    output logic                            skip_o,
    input  logic                            skip_take_i,
    output logic                            jump_o,
    output seq_t                            jump_value_o,
    output seq_half_t                       jump_hi_plus_o,
    output seq_half_t                       jump_hi_minus_o,
    output epoch_t                          epoch_o
);

  `include "gfh_assert.svh"
  `include "gfh_merge_pos.svh"

  localparam int unsigned PrepCycles = 3;
  localparam int unsigned SpillRuns = 4;
  localparam int unsigned SpillPtrWidth = $clog2(SpillRuns);

  // Loss range and the run of lost sequences not yet reported
  logic              loss_q;
  loss_range_t       range_q;
  logic        [1:0] prep_q;
  logic              carry_q;
  seq_t              after_q;
  seq_half_t         after_plus_q;
  seq_half_t         after_minus_q;
  seq_pos_t          first_pos_q;
  seq_pos_t          last_pos_q;
  logic              pos_valid_q;
  logic              run_q;
  seq_t              run_first_q;
  seq_t              run_last_q;
  logic              in_range;
  logic              past_range;
  logic              ready;
  logic              flush_run;
  logic              end_due;
  logic              session_open;
  logic              jump;

  // Place both ends of the range against next every cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_pos_q <= '0;
      last_pos_q  <= '0;
      pos_valid_q <= 1'b0;
    end else begin
      first_pos_q <= seq_position(range_q.first, next_i, next_hi_plus_i, next_hi_minus_i);
      last_pos_q  <= seq_position(range_q.last, next_i, next_hi_plus_i, next_hi_minus_i);
      pos_valid_q <= loss_q && !next_step_i && !next_load_i && !(loss_valid_i && loss_ready_o);
    end
  end

  assign ready = loss_q && pos_valid_q && (prep_q == 2'(PrepCycles));
  assign in_range = ready && (pos_before(first_pos_q) || pos_at(first_pos_q)) &&
      !pos_before(last_pos_q);
  assign past_range = ready && pos_before(last_pos_q);

  // Session records wait for next where they end a session
  logic           session_q;
  session_event_t event_q;
  epoch_t         epoch_q;
  logic           session_due;

  // Spill loss runs, lowest first
  seq_t     [    SpillRuns-1:0] spill_first_q;
  epoch_t   [    SpillRuns-1:0] spill_epoch_q;
  logic     [    SpillRuns-1:0] spill_wait_q;
  logic     [SpillPtrWidth-1:0] spill_head_q;
  logic     [SpillPtrWidth-1:0] spill_tail_q;
  logic     [  SpillPtrWidth:0] spill_count_q;
  seq_pos_t                     spill_pos_q;
  logic                         spill_pos_valid_q;
  logic                         spill_run;
  logic                         in_spill;
  logic                         spill_done;
  logic                         spill_push;
  logic                         spill_pop;
  logic                         spill_stale;
  logic                         spill_reach;
  logic                         spill_move;
  logic                         epoch_load;

  // Highest sequence sent to the spill ring, placed against next
  seq_t     spill_top_q;
  epoch_t   spill_top_epoch_q;
  logic     spill_top_valid_q;
  seq_pos_t spill_top_pos_q;
  logic     spill_top_pos_valid_q;
  logic     purge_q;
  epoch_t   purge_epoch_q;

  assign spill_run = spill_count_q != '0;
  assign in_spill = spill_pos_valid_q && (pos_before(spill_pos_q) || pos_at(spill_pos_q));

  // A spill run ends at the first message the ring stores again. A message that hold delivers
  // inside the run does not end it, since the ring may still be dropping what is sent there.
  assign spill_done = in_spill && spill_at_next_i;
  assign spill_step_o = in_spill;

  // Park the head run once next has passed every sequence sent to the ring. The ring drops
  // nothing it was not sent, so the run can only go on at the next message sent there, where
  // it restarts. A gap at next is then recovered rather than stepped over.
  assign spill_reach = in_spill && !candidate_i && spill_top_pos_valid_q &&
      (spill_top_epoch_q == spill_epoch_q[spill_head_q]) && pos_before(spill_top_pos_q);
  assign spill_move = spill_run && (spill_wait_q[spill_head_q] || spill_reach) &&
      !spill_stale && spill_write_i && (spill_write_epoch_i == spill_epoch_q[spill_head_q]);

  // Drop the runs of a drained session once next has returned to the new one, since the
  // drain has passed their sequences or handed them over as one lost range
  assign spill_stale = spill_run && purge_q && (spill_epoch_q[spill_head_q] == purge_epoch_q);
  assign spill_push = spill_loss_valid_i && !(purge_q && (spill_loss_epoch_i == purge_epoch_q));
  assign spill_pop = spill_done || spill_stale;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_top_q           <= '0;
      spill_top_epoch_q     <= '0;
      spill_top_valid_q     <= 1'b0;
      spill_top_pos_q       <= '0;
      spill_top_pos_valid_q <= 1'b0;
      purge_q               <= 1'b0;
      purge_epoch_q         <= '0;
    end else if (clear_i) begin
      spill_top_valid_q     <= 1'b0;
      spill_top_pos_valid_q <= 1'b0;
      purge_q               <= 1'b0;
    end else begin
      if (spill_write_i) begin
        spill_top_q       <= spill_write_seq_i;
        spill_top_epoch_q <= spill_write_epoch_i;
        spill_top_valid_q <= 1'b1;
      end
      spill_top_pos_q <= seq_position(spill_top_q, next_i, next_hi_plus_i, next_hi_minus_i);
      spill_top_pos_valid_q <= spill_top_valid_q && !spill_write_i && !next_step_i &&
          !next_load_i;
      if (rejoin_i) begin
        purge_q       <= 1'b1;
        purge_epoch_q <= epoch_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_head_q      <= '0;
      spill_tail_q      <= '0;
      spill_count_q     <= '0;
      spill_wait_q      <= '0;
      spill_pos_q       <= '0;
      spill_pos_valid_q <= 1'b0;
    end else if (clear_i) begin
      spill_head_q      <= '0;
      spill_tail_q      <= '0;
      spill_count_q     <= '0;
      spill_wait_q      <= '0;
      spill_pos_valid_q <= 1'b0;
    end else begin
      if (spill_push) begin
        spill_tail_q               <= spill_tail_q + 1'b1;
        spill_wait_q[spill_tail_q] <= 1'b0;
      end
      if (spill_pop) begin
        spill_head_q <= spill_head_q + 1'b1;
      end
      if (spill_move) begin
        spill_wait_q[spill_head_q] <= 1'b0;
      end else if (spill_reach) begin
        spill_wait_q[spill_head_q] <= 1'b1;
      end
      spill_count_q <= spill_count_q + (SpillPtrWidth + 1)'(spill_push) -
          (SpillPtrWidth + 1)'(spill_pop);
      spill_pos_q <= seq_position(
          spill_first_q[spill_head_q], next_i, next_hi_plus_i, next_hi_minus_i
      );
      // Only a run of the session next walks counts, and not while it is parked
      spill_pos_valid_q <= spill_run && !spill_pop && !spill_reach && !spill_move &&
          !spill_wait_q[spill_head_q] && (spill_epoch_q[spill_head_q] == epoch_q) &&
          !epoch_load && !next_step_i && !next_load_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (spill_push) begin
      spill_first_q[spill_tail_q] <= spill_loss_seq_i;
      spill_epoch_q[spill_tail_q] <= spill_loss_epoch_i;
    end
    if (spill_move) begin
      spill_first_q[spill_head_q] <= spill_write_seq_i;
    end
  end

  // Report a run before a stored message at next, when the range is over, and at head. Inside a spill run
  // next is stepped over only once a later message is stored, since the run ends there.
  assign flush_run = run_q && (candidate_i || past_range || at_head_i || end_due);
  assign jump = in_range && quiet_i && missing_i;
  // Step nothing while a SESSION record is due. A spill run left over from the old session
  // could otherwise start a run of the new one ahead of its SESSION record.
  assign skip_o = ((in_range && !quiet_i) || (in_spill && spill_beyond_i)) && missing_i &&
      !session_open;

  // Match the event against next a cycle ahead, as the late step of next would otherwise
  // wait on a compare of the whole sequence
  logic event_at_next_q;

  assign event_seq_d_o = (!clear_i && session_valid_i && session_ready_o) ? session_i.seq :
      event_q.seq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_at_next_q <= 1'b1;
    end else begin
      event_at_next_q <= |(next_match_i & next_pick_i);
    end
  end

  // Flush a held run when next reaches the end. The step onto the end hides the head compare
  // for a cycle, and END_OF_SESSION would otherwise leave ahead of the run's LOSS.
  assign end_due = session_q && event_q.end_of_session && event_at_next_q;
  assign session_open = session_q && !event_q.end_of_session && !session_hold_i;
  assign session_due = end_due || session_open;
  assign epoch_load = record_take_i && !flush_run && !jump && session_due &&
      !event_q.end_of_session;

  always_comb begin
    record_o = '0;
    record_o.last = 1'b1;
    record_o.keep = '1;
    record_o.desc.epoch = epoch_q;
    if (flush_run || jump) begin
      record_o.kind = REC_LOSS;
      record_o.desc.seq = run_q ? run_first_q : next_i;
      record_o.range_last = jump ? range_q.last : run_last_q;
    end else begin
      record_o.kind = event_q.end_of_session ? REC_END_OF_SESSION : REC_SESSION;
      record_o.desc.seq = event_q.seq;
      record_o.desc.epoch = event_q.end_of_session ? epoch_q : event_q.epoch;
      record_o.desc.ingress_time = event_q.ingress_time;
      record_o.desc.source = event_q.source;
      record_o.data = MSG_WIDTH'(event_q.session);
    end
  end

  assign record_valid_o = flush_run || jump || session_due;
  // Offer the record without the candidate and jump terms, so the merge can weigh a start
  // against it early. The merge works out the jump itself, away from the fanout of the fields.
  assign record_due_o = (run_q && (past_range || at_head_i || end_due)) || session_due;
  assign run_o = run_q;
  assign in_range_o = in_range;
  // A run held below a range goes out with it as one LOSS, and next moves past both
  assign jump_o = jump;
  assign jump_value_o = after_q;
  assign jump_hi_plus_o = after_plus_q;
  assign jump_hi_minus_o = after_minus_q;
  assign loss_ready_o = !loss_q;
  assign session_ready_o = !session_q;
  assign epoch_o = epoch_q;
  assign busy_o = loss_q || run_q;

  // Take a range, then work out last + 1 and its neighbours over three cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loss_q        <= 1'b0;
      range_q       <= '0;
      prep_q        <= '0;
      carry_q       <= 1'b0;
      after_q       <= '0;
      after_plus_q  <= '0;
      after_minus_q <= '0;
      run_q         <= 1'b0;
      run_first_q   <= '0;
      run_last_q    <= '0;
    end else if (clear_i) begin
      loss_q <= 1'b0;
      run_q  <= 1'b0;
    end else begin
      if (loss_valid_i && loss_ready_o) begin
        loss_q  <= 1'b1;
        range_q <= loss_i;
        prep_q  <= '0;
      end else if (loss_q && (prep_q != 2'(PrepCycles))) begin
        prep_q <= prep_q + 1'b1;
        unique case (prep_q)
          2'd0: begin
            {carry_q, after_q[SEQ_HALF-1:0]} <= {1'b0, range_q.last[SEQ_HALF-1:0]} + 1'b1;
          end
          2'd1: begin
            after_q[SEQ_WIDTH-1:SEQ_HALF] <= range_q.last[SEQ_WIDTH-1:SEQ_HALF] +
                seq_half_t'(carry_q);
          end
          default: begin
            after_plus_q  <= after_q[SEQ_WIDTH-1:SEQ_HALF] + 1'b1;
            after_minus_q <= after_q[SEQ_WIDTH-1:SEQ_HALF] - 1'b1;
          end
        endcase
      end else if (record_take_i && jump) begin
        loss_q <= 1'b0;
      end else if (past_range && (!run_q || record_take_i)) begin
        loss_q <= 1'b0;
      end

      // The run of skipped sequences not yet reported
      if (record_take_i && (flush_run || jump)) begin
        run_q <= 1'b0;
      end else if (skip_take_i) begin
        run_q      <= 1'b1;
        run_last_q <= next_i;
        if (!run_q) begin
          run_first_q <= next_i;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      session_q <= 1'b0;
      event_q   <= '0;
      epoch_q   <= '0;
    end else if (clear_i) begin
      session_q <= 1'b0;
    end else begin
      if (session_valid_i && session_ready_o) begin
        session_q <= 1'b1;
        event_q   <= session_i;
      end else if (record_take_i && !flush_run && !jump && session_due) begin
        session_q <= 1'b0;
        if (epoch_load) begin
          epoch_q <= event_q.epoch;
        end
      end
    end
  end

  // Checks
  `GFH_ASSERT(event_match_exact, event_at_next_q == (event_q.seq == next_i))
  `GFH_ASSERT_ONEHOT0(one_next_pick, next_pick_i)
  `GFH_ASSERT(skip_only_missing, skip_take_i |-> skip_o)
  `GFH_ASSERT(take_only_offered, record_take_i |-> record_valid_o)
  `GFH_ASSERT(due_and_run, record_valid_o == (record_due_o || jump || (run_q && candidate_i)))
  `GFH_ASSERT(spill_runs_fit, spill_push |-> (spill_count_q < (SpillPtrWidth + 1)'(SpillRuns)))
  `GFH_ASSERT(parked_not_in_spill, spill_pos_valid_q |-> !spill_wait_q[spill_head_q])
  `GFH_ASSERT(range_ordered, loss_valid_i && loss_ready_o |-> !seq_greater(
                             loss_i.first, loss_i.last))

endmodule
