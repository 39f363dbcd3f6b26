// Merge environment checks

module gfh_sva_merge_env
  import gfh_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input logic           join_i,
    input logic           change_i,
    input logic           leave_i,
    input seq_t           join_first_i,
    input logic           idle_i,
    input logic           draining_i,
    input seq_t           head_i,
    input logic           session_valid_i,
    input logic           session_ready_i,
    input session_event_t session_i,
    input logic           loss_valid_i,
    input logic           loss_ready_i,
    input loss_range_t    loss_i,
    input logic           spill_loss_valid_i,
    input logic           live_valid_i,
    input logic           frame_valid_i,
    input logic           hold_drain_valid_i,
    input logic           spill_rd_valid_i,
    input logic           replay_valid_i,
    input logic           out_valid_i,
    input out_item_t      out_i
);

  logic session_take;
  logic session_out;
  logic joining_q;
  logic announce_q;
  logic opening_q;
  logic awaiting_q;
  logic ended_q;
  logic joined_q;
  logic started_q;
  seq_t join_first_q;

  assign session_take = session_valid_i && session_ready_i && !session_i.end_of_session;
  assign session_out  = out_valid_i && (out_i.kind == REC_SESSION);

  // Follow each join or change until its SESSION record leaves the merge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      joining_q    <= 1'b0;
      announce_q   <= 1'b0;
      opening_q    <= 1'b0;
      awaiting_q   <= 1'b0;
      ended_q      <= 1'b0;
      joined_q     <= 1'b0;
      started_q    <= 1'b0;
      join_first_q <= '0;
    end else begin
      joining_q <= (join_i || change_i) && !leave_i;
      if (join_i || change_i) join_first_q <= join_first_i;
      if (leave_i) begin
        announce_q <= 1'b0;
        opening_q  <= 1'b0;
        awaiting_q <= 1'b0;
      end else begin
        if (join_i || change_i) announce_q <= 1'b1;
        else if (session_take) announce_q <= 1'b0;
        if (join_i) opening_q <= 1'b1;
        else if (session_out) opening_q <= 1'b0;
        if (join_i || change_i) awaiting_q <= 1'b1;
        else if (session_out) awaiting_q <= 1'b0;
      end
      if (join_i || leave_i) ended_q <= 1'b0;
      else if (session_valid_i && session_ready_i && session_i.end_of_session) ended_q <= 1'b1;
      if (join_i) started_q <= 1'b1;
      if (join_i) joined_q <= 1'b1;
      else if (leave_i) joined_q <= 1'b0;
    end
  end

  // Offers stay until they are taken, except that a leave withdraws them
  SessionHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      session_valid_i && !session_ready_i && !leave_i |=>
      session_valid_i && $stable(
      session_i
  ));
  LossHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      loss_valid_i && !loss_ready_i && !leave_i && !join_i |=> loss_valid_i && $stable(
      loss_i
  ));

  // Joins and changes, each followed by exactly one SESSION record. The merge leaves reset
  // without being stopped, so the first join finds it empty but not idle.
  NothingBeforeJoin :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !started_q |-> !live_valid_i && !frame_valid_i && !hold_drain_valid_i && !spill_rd_valid_i &&
      !replay_valid_i && !loss_valid_i && !spill_loss_valid_i && !session_valid_i);
  JoinWhenIdle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) join_i |-> idle_i || !started_q);
  ChangeWhenJoined :
  assert property (@(posedge clk_i) disable iff (!rst_ni) change_i |-> joined_q && !ended_q &&
      !(session_valid_i && session_i.end_of_session));
  OneChangeAtATime :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      join_i || change_i |-> !announce_q && !awaiting_q && !draining_i);
  SessionAfterJoin :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      joining_q |-> session_valid_i && !session_i.end_of_session);
  SessionAsAnnounced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      session_valid_i && !session_i.end_of_session |-> announce_q &&
      (session_i.seq == join_first_q));

  // Nothing stored or replayed ahead of the SESSION record, and no loss taken. A full ring can
  // report the first drops of a new session before its SESSION record.
  QuietAfterJoin :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      join_i || opening_q |-> !hold_drain_valid_i && !spill_rd_valid_i && !replay_valid_i &&
      !spill_loss_valid_i);
  NoLossAfterJoin :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      join_i || change_i || awaiting_q |-> !(loss_valid_i && loss_ready_i));

  // Every loss below the head, and the end at or above it
  logic loss_ordered;
  logic end_below_head;

  assign loss_ordered = seq_greater(head_i, loss_i.last) && !seq_greater(loss_i.first, loss_i.last);
  assign end_below_head = seq_greater(head_i, session_i.seq);

  LossBelowHead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) loss_valid_i |-> loss_ordered);
  EndAtHead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      session_valid_i && session_i.end_of_session |-> !end_below_head);

endmodule
