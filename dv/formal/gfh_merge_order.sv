// Merge output order and switchover proof

module gfh_merge_order
  import gfh_pkg::*;
#(
    parameter bit CHECK_SWITCH = 1'b1,
    parameter bit CHECK_ORDER  = 1'b1
) (
    input logic clk_i,
    input logic live_valid_i,
    input msg_beat_t live_i,
    input logic replay_valid_i,
    input msg_beat_t replay_i,
    input logic frame_valid_i,
    input frame_event_t frame_i,
    input seq_t head_i,
    input logic gaps_empty_i,
    input logic claim_wait_i,
    input logic join_i,
    input logic change_i,
    input seq_t join_first_i,
    input logic leave_i,
    input logic [15:0] spill_low_water_i,
    input logic loss_valid_i,
    input loss_range_t loss_i,
    input logic session_valid_i,
    input session_event_t session_i,
    input logic hold_live_ready_i,
    input logic hold_live_refuse_i,
    input logic hold_live_stored_i,
    input logic hold_replay_ready_i,
    input logic hold_replay_refuse_i,
    input logic hold_replay_stored_i,
    input logic hold_drain_valid_i,
    input msg_beat_t hold_drain_i,
    input logic hold_empty_i,
    input logic hold_live_idle_i,
    input logic hold_busy_i,
    input logic hold_has_next_i,
    input logic spill_wr_ready_i,
    input logic spill_rd_valid_i,
    input msg_beat_t spill_rd_i,
    input logic [31:0] spill_count_i,
    input logic spill_loss_valid_i,
    input seq_t spill_loss_seq_i,
    input epoch_t spill_loss_epoch_i,
    input spill_total_t spill_discarded_i,
    input logic out_pop_i
);

  // Unit under proof, which starts in its reset state
  logic live_ready;
  logic replay_ready;
  logic frame_ready;
  seq_t next;
  logic next_skip;
  logic refuse_valid;
  seq_t refuse_seq;
  logic idle;
  logic end_sent;
  logic draining;
  logic loss_ready;
  logic session_ready;
  logic hold_live_valid;
  msg_beat_t hold_live;
  logic hold_live_window;
  logic hold_replay_valid;
  msg_beat_t hold_replay;
  logic hold_replay_window;
  logic hold_drain_ready;
  seq_t hold_next;
  logic hold_step;
  logic hold_load;
  logic hold_commit;
  logic hold_retract;
  logic hold_flush;
  logic spill_wr_valid;
  msg_beat_t spill_wr;
  logic spill_frame_valid;
  frame_event_t spill_frame;
  logic spill_publish;
  logic spill_rd_ready;
  logic out_valid;
  out_item_t out;
  mode_e mode;
  logic retract_event;
  logic loss_event;
  logic replay_drop_event;
  logic replay_refuse_event;
  logic replay_copy_event;

  /* verilator lint_off PINCONNECTEMPTY */
  gfh_merge u_merge (
      .clk_i                (clk_i),
      .rst_ni               (1'b1),
      .live_valid_i         (live_valid_i),
      .live_ready_o         (live_ready),
      .live_i               (live_i),
      .replay_valid_i       (replay_valid_i),
      .replay_ready_o       (replay_ready),
      .replay_i             (replay_i),
      .frame_valid_i        (frame_valid_i),
      .frame_ready_o        (frame_ready),
      .frame_i              (frame_i),
      .head_i               (head_i),
      .gaps_empty_i         (gaps_empty_i),
      .next_o               (next),
      .next_skip_o          (next_skip),
      .claim_wait_i         (claim_wait_i),
      .refuse_valid_o       (refuse_valid),
      .refuse_seq_o         (refuse_seq),
      .join_i               (join_i),
      .change_i             (change_i),
      .join_first_i         (join_first_i),
      .leave_i              (leave_i),
      .idle_o               (idle),
      .end_sent_o           (end_sent),
      .draining_o           (draining),
      .spill_low_water_i    (spill_low_water_i),
      .loss_valid_i         (loss_valid_i),
      .loss_ready_o         (loss_ready),
      .loss_i               (loss_i),
      .session_valid_i      (session_valid_i),
      .session_ready_o      (session_ready),
      .session_i            (session_i),
      .hold_live_valid_o    (hold_live_valid),
      .hold_live_ready_i    (hold_live_ready_i),
      .hold_live_refuse_i   (hold_live_refuse_i),
      .hold_live_stored_i   (hold_live_stored_i),
      .hold_live_o          (hold_live),
      .hold_live_window_o   (hold_live_window),
      .hold_live_ahead_o    (),
      .hold_live_moved_o    (),
      .hold_replay_valid_o  (hold_replay_valid),
      .hold_replay_ready_i  (hold_replay_ready_i),
      .hold_replay_refuse_i (hold_replay_refuse_i),
      .hold_replay_stored_i (hold_replay_stored_i),
      .hold_replay_o        (hold_replay),
      .hold_replay_window_o (hold_replay_window),
      .hold_replay_ahead_o  (),
      .hold_replay_moved_o  (),
      .hold_drain_valid_i   (hold_drain_valid_i),
      .hold_drain_ready_o   (hold_drain_ready),
      .hold_drain_i         (hold_drain_i),
      .hold_next_o          (hold_next),
      .hold_step_o          (hold_step),
      .hold_load_o          (hold_load),
      .hold_commit_o        (hold_commit),
      .hold_retract_o       (hold_retract),
      .hold_flush_o         (hold_flush),
      .hold_empty_i         (hold_empty_i),
      .hold_live_idle_i     (hold_live_idle_i),
      .hold_busy_i          (hold_busy_i),
      .hold_has_next_i      (hold_has_next_i),
      .spill_wr_valid_o     (spill_wr_valid),
      .spill_wr_ready_i     (spill_wr_ready_i),
      .spill_wr_o           (spill_wr),
      .spill_frame_valid_o  (spill_frame_valid),
      .spill_frame_o        (spill_frame),
      .spill_publish_o      (spill_publish),
      .spill_rd_valid_i     (spill_rd_valid_i),
      .spill_rd_ready_o     (spill_rd_ready),
      .spill_rd_i           (spill_rd_i),
      .spill_count_i        (spill_count_i),
      .spill_loss_valid_i   (spill_loss_valid_i),
      .spill_loss_seq_i     (spill_loss_seq_i),
      .spill_loss_epoch_i   (spill_loss_epoch_i),
      .spill_discarded_i    (spill_discarded_i),
      .out_valid_o          (out_valid),
      .out_o                (out),
      .out_pop_i            (out_pop_i),
      .mode_o               (mode),
      .retract_event_o      (retract_event),
      .loss_event_o         (loss_event),
      .replay_drop_event_o  (replay_drop_event),
      .replay_refuse_event_o(replay_refuse_event),
      .replay_copy_event_o  (replay_copy_event),
      .lane_copy_event_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  // Take line messages, as gfh_arb sends them, on the live stream
  always_comb begin
    if (live_valid_i) begin
      assume (live_i.desc.source != SRC_REPLAY);
      assume (!live_i.desc.flags.stored);
    end
  end

  // Hold every offered input until it is taken. A leave withdraws a session event or loss
  // range, and a join withdraws a loss range.
  logic           live_wait_q = 1'b0;
  msg_beat_t      live_held_q;
  logic           frame_wait_q = 1'b0;
  frame_event_t   frame_held_q;
  logic           session_wait_q = 1'b0;
  session_event_t session_held_q;
  logic           loss_wait_q = 1'b0;
  loss_range_t    loss_held_q;

  always_ff @(posedge clk_i) begin
    live_wait_q    <= live_valid_i && !live_ready;
    live_held_q    <= live_i;
    frame_wait_q   <= frame_valid_i && !frame_ready;
    frame_held_q   <= frame_i;
    session_wait_q <= session_valid_i && !session_ready && !leave_i;
    session_held_q <= session_i;
    loss_wait_q    <= loss_valid_i && !loss_ready && !leave_i && !join_i;
    loss_held_q    <= loss_i;
  end

  always_comb begin
    if (live_wait_q) assume (live_valid_i && (live_i == live_held_q));
    if (frame_wait_q) assume (frame_valid_i && (frame_i == frame_held_q));
    if (session_wait_q) assume (session_valid_i && (session_i == session_held_q));
    if (loss_wait_q) assume (loss_valid_i && (loss_i == loss_held_q));
  end

  // Offer nothing before the first join, which need not find the merge idle. Join only while
  // the merge is idle after that, and change the session only once the last SESSION record
  // has left and the drain has ended, never after END_OF_SESSION was taken. Offer one SESSION
  // record for each join or change, from the cycle after it and with the first sequence that it
  // gave, as gfh_core does.
  logic joining_q = 1'b0;
  logic announce_q = 1'b0;
  logic opening_q = 1'b0;
  logic awaiting_q = 1'b0;
  logic ended_q = 1'b0;
  logic started_q = 1'b0;
  seq_t join_first_q;
  logic session_take;

  assign session_take = session_valid_i && session_ready && !session_i.end_of_session;

  always_ff @(posedge clk_i) begin
    joining_q <= (join_i || change_i) && !leave_i;
    if (join_i || leave_i) ended_q <= 1'b0;
    else if (session_valid_i && session_ready && session_i.end_of_session) ended_q <= 1'b1;
    if (join_i || change_i) join_first_q <= join_first_i;
    if (leave_i) begin
      announce_q <= 1'b0;
      opening_q  <= 1'b0;
      awaiting_q <= 1'b0;
    end else begin
      if (join_i || change_i) announce_q <= 1'b1;
      else if (session_take) announce_q <= 1'b0;
      if (join_i) opening_q <= 1'b1;
      else if (out_valid && (out.kind == REC_SESSION)) opening_q <= 1'b0;
      if (join_i || change_i) awaiting_q <= 1'b1;
      else if (out_valid && (out.kind == REC_SESSION)) awaiting_q <= 1'b0;
    end
  end

  always_comb begin
    if (CHECK_ORDER && join_i) assume (idle || !started_q);
    if (CHECK_ORDER && !started_q) begin
      assume (!live_valid_i && !frame_valid_i && !hold_drain_valid_i && !spill_rd_valid_i);
      assume (!replay_valid_i && !loss_valid_i && !spill_loss_valid_i && !session_valid_i);
    end
    if (CHECK_ORDER && change_i)
      assume (!ended_q && !(session_valid_i && session_i.end_of_session));
    if (CHECK_ORDER && (join_i || change_i)) assume (!announce_q && !awaiting_q && !draining);
    if (CHECK_ORDER && joining_q) assume (session_valid_i && !session_i.end_of_session);
    if (CHECK_ORDER && session_valid_i && !session_i.end_of_session) begin
      assume (announce_q && (session_i.seq == join_first_q));
    end
  end

  // Keep every loss range below the head, one past the highest sequence seen, and the end of the
  // session at or above it. Change the session only once one is known.
  logic joined_q = 1'b0;

  always_ff @(posedge clk_i) begin
    if (join_i) started_q <= 1'b1;
    if (join_i) joined_q <= 1'b1;
    else if (leave_i) joined_q <= 1'b0;
  end

  always_comb begin
    if (CHECK_ORDER && loss_valid_i) begin
      assume (seq_greater(head_i, loss_i.last) && !seq_greater(loss_i.first, loss_i.last));
    end
    if (CHECK_ORDER && session_valid_i && session_i.end_of_session) begin
      assume (!seq_greater(head_i, session_i.seq));
    end
    if (CHECK_ORDER && change_i) assume (joined_q);
  end

  // Offer no stored or replayed message between a join and the output of its SESSION record,
  // since the leave before it emptied hold and the spill ring, and have no loss taken from a join
  // or change until then. A full ring can report the first drops of a new session before its
  // SESSION record, so only a join rules out a spill loss.
  always_comb begin
    if (CHECK_ORDER && (join_i || opening_q)) begin
      assume (!hold_drain_valid_i && !spill_rd_valid_i && !replay_valid_i);
      assume (!spill_loss_valid_i);
    end
    if (CHECK_ORDER && (join_i || change_i || awaiting_q)) begin
      assume (!(loss_valid_i && loss_ready));
    end
  end

  // Remember the cycle before each mode change. The spill counts as drained when the merge holds
  // no message it wrote there, by its own count (spill_held_q), because gfh_spill counts a
  // message a few cycles after the merge writes it.
  mode_e mode_prev_q = MODE_CUT_THROUGH;
  logic  live_start_q = 1'b0;
  seq_t  next_prev_q;
  logic  settled_q = 1'b0;

  always_ff @(posedge clk_i) begin
    mode_prev_q  <= mode;
    live_start_q <= live_valid_i && live_ready && live_i.first && (live_i.desc.seq == next);
    next_prev_q  <= next;
    settled_q    <= gaps_empty_i && hold_empty_i && (u_merge.spill_held_q == '0);
  end

  // Check the switch to cut-through
  always_comb begin
    if (!first_q && CHECK_SWITCH && (mode == MODE_CUT_THROUGH) && (mode_prev_q != MODE_CUT_THROUGH))
    begin
      assert (mode_prev_q == MODE_HOLDING);
      assert (live_start_q);
      assert (settled_q);
      assert (out_valid && (out.kind == REC_MESSAGE) && (out.desc.seq == next_prev_q));
      assert ((out.desc.source != SRC_REPLAY) && !out.desc.flags.stored);
    end
  end

  // Follow N, the sequence the output expects next, from the first SESSION record after a join
  logic in_message_q = 1'b0;
  logic known_q = 1'b0;
  seq_t expect_q;
  logic in_message_d;
  logic known_d;
  seq_t expect_d;
  logic opens;

  assign opens = out_valid && (out.kind == REC_MESSAGE) && !in_message_q;

  always_comb begin
    in_message_d = in_message_q;
    known_d      = known_q;
    expect_d     = expect_q;
    if (out_valid) begin
      in_message_d = (out.kind == REC_MESSAGE) && !out.last;
      unique case (out.kind)
        REC_MESSAGE: if (!in_message_q) expect_d = out.desc.seq + 1'b1;
        REC_LOSS: expect_d = out.range_last + 1'b1;
        REC_RETRACT: expect_d = out.desc.seq;
        REC_SESSION: begin
          expect_d = out.desc.seq;
          known_d  = 1'b1;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    in_message_q <= in_message_d;
    expect_q     <= expect_d;
    known_q      <= known_d && !join_i;
  end

  // Check every record against N
  always_comb begin
    if (!first_q && CHECK_ORDER && out_valid) begin
      if (in_message_q) assert (out.kind == REC_MESSAGE);
      if (known_q && (opens || out.kind inside {REC_LOSS, REC_END_OF_SESSION})) begin
        assert (out.desc.seq == expect_q);
      end
    end
  end

  // Tie N to the merge's own next, so that k-induction can close. N after this cycle's record
  // is where next stands now, unless a SESSION record waits to set it, a RETRACT waits to move
  // it back, or the record unit holds a run of skipped sequences not yet reported as a loss.
  function automatic logic halves_follow(seq_t value, seq_half_t plus, seq_half_t minus);
    return (plus == value[SEQ_WIDTH-1:SEQ_HALF] + 1'b1) &&
        (minus == value[SEQ_WIDTH-1:SEQ_HALF] - 1'b1);
  endfunction

  logic session_pending;
  logic retract_pending;
  seq_t base;

  assign session_pending = u_merge.u_record.session_q && !u_merge.u_record.event_q.end_of_session;
  assign retract_pending = u_merge.resolve_pending_q &&
      (u_merge.u_output.resolve_item_q.kind == REC_RETRACT);

  always_comb begin
    if (session_pending && !u_merge.draining_q) base = u_merge.u_record.event_q.seq;
    else if (announce_q && !u_merge.draining_q) base = join_first_q;
    else if (retract_pending) base = u_merge.u_output.resolve_item_q.desc.seq;
    else base = expect_d;
  end

  // Check the merge's own state
  always_comb begin
    if (!first_q && CHECK_ORDER) begin
      assert (in_message_d == ((u_merge.chan_q != SEL_NONE) && !u_merge.u_output.dump_q));
      if (u_merge.u_output.dump_q) assert (u_merge.chan_q == SEL_HOLD);
      assert (u_merge.draining_q == (u_merge.u_drain.drain_q != DRAIN_NONE));
      assert (halves_follow(u_merge.next_q, u_merge.next_hi_plus_q, u_merge.next_hi_minus_q));
      if (u_merge.bar_q) begin
        assert (halves_follow(
            u_merge.bar_first_q, u_merge.bar_first_plus_q, u_merge.bar_first_minus_q
        ));
        assert (!u_merge.u_record.run_q);
      end
      if (u_merge.draining_q) begin
        assert (halves_follow(u_merge.new_first_q, u_merge.new_plus_q, u_merge.new_minus_q));
      end
      if (u_merge.u_record.loss_q && (u_merge.u_record.prep_q == 2'd3)) begin
        assert (u_merge.u_record.after_q == u_merge.u_record.range_q.last + 1'b1);
        assert (halves_follow(
            u_merge.u_record.after_q, u_merge.u_record.after_plus_q, u_merge.u_record.after_minus_q
        ));
      end
      if (u_merge.resolve_pending_q) begin
        assert (u_merge.u_output.resolve_item_q.kind inside {REC_COMMIT, REC_RETRACT});
        assert (u_merge.u_output.resolve_item_q.last);
      end
    end
  end

  // Check the bookkeeping of a join or change up to its SESSION record
  always_comb begin
    if (!first_q && CHECK_ORDER) begin
      if (!started_q) begin
        assert (!joined_q && !known_q && !awaiting_q && !announce_q && !u_merge.draining_q);
        assert ((u_merge.chan_q == SEL_NONE) && !u_merge.bar_q && !u_merge.resolve_pending_q);
        assert (!u_merge.u_record.run_q && !u_merge.u_record.loss_q && !u_merge.u_record.session_q);
        assert (u_merge.u_record.spill_count_q == '0);
        assert (u_merge.lane_empty && u_merge.replay_empty && u_merge.spill_empty);
        assert ((u_merge.live_route_q == ROUTE_NONE) && (u_merge.lane_route_q == ROUTE_NONE));
        assert ((u_merge.replay_route_q == ROUTE_NONE) && (u_merge.spill_route_q == ROUTE_NONE));
      end
      if (joining_q) assert (announce_q);
      if (announce_q) begin
        assert (joining_q || (session_wait_q && !session_held_q.end_of_session));
        assert (awaiting_q && !session_pending);
        if (!u_merge.draining_q) assert (opening_q);
      end
      if (session_pending) assert (awaiting_q);
      if (awaiting_q) begin
        assert (announce_q || session_pending || (out_valid && (out.kind == REC_SESSION)));
        if (!u_merge.draining_q) assert (!u_merge.u_record.loss_q && !u_merge.u_record.run_q);
        assert (!ended_q);
      end
      if (opening_q) begin
        assert (awaiting_q && !u_merge.bar_q && !u_merge.resolve_pending_q);
        assert ((u_merge.chan_q == SEL_NONE) && !u_merge.u_record.run_q);
        assert (!u_merge.u_record.loss_q && (u_merge.u_record.spill_count_q == '0));
      end
      if (session_pending && !u_merge.draining_q) begin
        assert (!u_merge.bar_q && !u_merge.resolve_pending_q && (u_merge.chan_q == SEL_NONE));
      end
      if (u_merge.draining_q) begin
        assert (awaiting_q && !opening_q);
        assert (announce_q ? (joining_q && (u_merge.u_drain.drain_q == DRAIN_LOW)) : session_pending);
        if (announce_q) assert (join_first_q == u_merge.new_first_q);
        if (session_pending) assert (u_merge.u_record.event_q.seq == u_merge.new_first_q);
      end
      if (u_merge.u_record.session_q && u_merge.u_record.event_q.end_of_session) begin
        assert (ended_q && !awaiting_q);
      end
    end
  end

  // Check N against next
  always_comb begin
    if (!first_q && CHECK_ORDER && !u_merge.stop_q &&
        (known_d || ((session_pending || announce_q) && !u_merge.draining_q))) begin
      if (u_merge.u_record.run_q) begin
        assert (u_merge.u_record.run_first_q == base);
        assert (u_merge.next_q == u_merge.u_record.run_last_q + 1'b1);
      end else begin
        assert (u_merge.next_q == base);
      end
    end
  end

endmodule
