// Old session drain and head position

module gfh_merge_drain
  import gfh_pkg::*;
(
    input  logic      clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic      alive_i,
    input  logic      join_i,
    input  logic      leave_i,
    input  logic      change_i,
    input  seq_t      join_first_i,
    input  seq_t      head_i,
    // next as kept by the merge
    input  seq_t      next_i,
    input  seq_half_t next_hi_plus_i,
    input  seq_half_t next_hi_minus_i,
    input  logic      next_step_i,
    input  logic      next_load_i,
    // Hand-over of the old range and the return to the new session
    input  logic      loss_ready_i,
    input  logic      settled_i,
    output logic      hand_o,
    output logic      rejoin_o,
    // Rejoin waits only for settled_i
    output logic      rejoin_due_o,
    output logic      draining_o,
    output logic      draining_d_o,
    output logic      lane_load_o,
    output seq_t      old_last_o,
    output seq_t      new_first_o,
    output seq_t      new_first_d_o,
    output seq_half_t new_plus_o,
    output seq_half_t new_minus_o,
    // Head against next
    output seq_pos_t  head_pos_o,
    output logic      head_pos_valid_o,
    output logic      below_head_o
);

  `include "gfh_assert.svh"

  logic      draining_q;
  drain_e    drain_q;
  seq_t      old_head_q;
  seq_t      old_last_q;
  logic      old_borrow_q;
  seq_t      new_first_q;
  seq_half_t new_plus_q;
  seq_half_t new_minus_q;
  seq_pos_t  head_pos_q;
  logic      head_pos_valid_q;
  logic      below_head;
  logic      head_reached;
  logic      hand;
  logic      rejoin;
  seq_half_t join_hi;

  assign join_hi = join_first_i[SEQ_WIDTH-1:SEQ_HALF];

  // Place the head against next
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_pos_q       <= '0;
      head_pos_valid_q <= 1'b0;
    end else begin
      head_pos_q <= seq_position(
          draining_q ? old_head_q : head_i, next_i, next_hi_plus_i, next_hi_minus_i
      );
      head_pos_valid_q <= !next_step_i && !next_load_i;
    end
  end

  // Sequences below head were claimed, so a dry ring has dropped them
  assign below_head = head_pos_valid_q && (head_pos_q.above ||
      (!head_pos_q.below && !head_pos_q.offset[SEQ_OFFSET_WIDTH-1] && (head_pos_q.offset != '0)));

  // Hand over the old range, then rejoin at its head
  assign head_reached = head_pos_valid_q && !below_head;
  assign hand = (drain_q == DRAIN_RANGE) && head_pos_valid_q && below_head && loss_ready_i &&
      alive_i;
  assign rejoin = (drain_q == DRAIN_STEP) && head_reached && settled_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      draining_q   <= 1'b0;
      drain_q      <= DRAIN_NONE;
      old_head_q   <= '0;
      old_last_q   <= '0;
      old_borrow_q <= 1'b0;
      new_first_q  <= '0;
      new_plus_q   <= '0;
      new_minus_q  <= '0;
    end else if (join_i || leave_i) begin
      draining_q <= 1'b0;
      drain_q    <= DRAIN_NONE;
    end else if (change_i) begin
      draining_q  <= 1'b1;
      drain_q     <= DRAIN_LOW;
      old_head_q  <= head_i;
      new_first_q <= join_first_i;
      new_plus_q  <= join_hi + 1'b1;
      new_minus_q <= join_hi - 1'b1;
    end else begin
      unique case (drain_q)
        DRAIN_LOW: begin
          {old_borrow_q, old_last_q[SEQ_HALF-1:0]} <= {1'b0, old_head_q[SEQ_HALF-1:0]} - 1'b1;
          drain_q <= DRAIN_HIGH;
        end
        DRAIN_HIGH: begin
          old_last_q[SEQ_WIDTH-1:SEQ_HALF] <= old_head_q[SEQ_WIDTH-1:SEQ_HALF] -
              seq_half_t'(old_borrow_q);
          drain_q <= DRAIN_RANGE;
        end
        DRAIN_RANGE: begin
          if (hand || head_reached) drain_q <= DRAIN_STEP;
        end
        DRAIN_STEP: begin
          if (rejoin) begin
            draining_q <= 1'b0;
            drain_q    <= DRAIN_NONE;
          end
        end
        default: ;
      endcase
    end
  end

  // Give the values these registers take next, for the registered next_o
  assign draining_d_o = !(join_i || leave_i) && (change_i || (draining_q && !rejoin));
  assign new_first_d_o = (!(join_i || leave_i) && change_i) ? join_first_i : new_first_q;

  assign hand_o = hand;
  assign rejoin_o = rejoin;
  assign rejoin_due_o = (drain_q == DRAIN_STEP) && head_reached;
  assign draining_o = draining_q;
  assign lane_load_o = drain_q == DRAIN_LOW;
  assign old_last_o = old_last_q;
  assign new_first_o = new_first_q;
  assign new_plus_o = new_plus_q;
  assign new_minus_o = new_minus_q;
  assign head_pos_o = head_pos_q;
  assign head_pos_valid_o = head_pos_valid_q;
  assign below_head_o = below_head;

  // Checks
  `GFH_ASSERT(draining_in_drain, draining_q == (drain_q != DRAIN_NONE))
  `GFH_ASSERT(one_drain, change_i |-> !draining_q)
  `GFH_ASSERT(new_halves, draining_q |-> (new_plus_q == new_first_q[SEQ_WIDTH-1:SEQ_HALF] + 1'b1))
  `GFH_ASSERT_KNOWN(state_known, {draining_q, drain_q})

endmodule
