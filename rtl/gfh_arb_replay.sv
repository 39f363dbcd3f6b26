// Replay classification feed

module gfh_arb_replay
  import gfh_pkg::*;
(
    input logic clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Replay messages and their datagram headers
    input  logic          replay_valid_i,
    output logic          replay_ready_o,
    input  msg_beat_t     replay_i,
    input  logic          replay_header_valid_i,
    // Only the session of a replay header is checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input  dgram_header_t replay_header_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Block state
    input logic     hold_i,
    input logic     session_known_i,
    input session_t session_i,

    // Classification port
    output logic        query_valid_o,
    output seq_query_t  query_o,
    // A replay message asks about itself alone, so the range answer is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  seq_result_t result_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Replay towards the merge
    output logic      out_valid_o,
    input  logic      out_ready_i,
    output msg_beat_t out_o,

    output logic drop_o,
    output logic duplicate_o,
    output logic fill_claim_o,
    output logic fill_valid_o,
    output seq_t fill_seq_o
);

  `include "gfh_assert.svh"

  localparam int unsigned Depth = 4;

  typedef enum logic [1:0] {
    FATE_UNKNOWN = 2'd0,
    FATE_FORWARD = 2'd1,
    FATE_DROP    = 2'd2
  } fate_e;

  typedef logic [2:0] ring_t;

  msg_beat_t             beat_q         [Depth];
  logic      [Depth-1:0] accept_q;
  fate_e                 fate_q         [Depth];
  ring_t                 head_q;
  ring_t                 next_q;
  ring_t                 tail_q;
  ring_t                 count;
  logic                  take;
  logic                  session_ok_q;
  logic                  running_q;

  logic                  port_valid_q;
  ring_t                 port_slot_q;
  logic                  shadow_valid_q;
  logic                  shadow_void_q;
  ring_t                 shadow_slot_q;
  logic                  rewind;
  logic                  answer;
  logic                  present;
  seq_t                  present_seq;
  frame_id_t             present_frame;

  msg_beat_t             out_q          [    2];
  logic      [      1:0] out_count_q;
  logic                  out_head_q;
  logic                  out_room;
  logic                  out_push;
  logic                  out_pop;
  fate_e                 message_fate_q;
  logic                  head_valid;
  msg_beat_t             head_beat;
  fate_e                 head_fate;
  logic                  pop;

  assign count = tail_q - head_q;
  assign replay_ready_o = running_q && count != ring_t'(Depth);
  assign take = replay_valid_i && replay_ready_o;

  // Note the session of each replay datagram
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      session_ok_q <= 1'b0;
      running_q    <= 1'b0;
    end else begin
      running_q <= 1'b1;
      if (replay_header_valid_i) begin
        session_ok_q <= session_known_i && replay_header_i.session == session_i;
      end
    end
  end

  // Answers come one cycle after the question
  assign answer = shadow_valid_q && !shadow_void_q;
  assign rewind = answer && (result_i.retry || result_i.cls == CLS_PENDING ||
      result_i.cls == CLS_NONE);

  // Ask about first beats only, one per cycle
  // The beat at the cursor and the one a rewind goes back to are both read ahead of the answer,
  // which then only picks the query.
  localparam int unsigned Kept = 0;
  localparam int unsigned Back = 1;

  ring_t     option_slot   [2];
  logic      option_present[2];
  seq_t      option_seq    [2];
  frame_id_t option_frame  [2];
  logic      load_back;
  logic      load_kept;
  logic      load_none;

  assign option_slot[Kept] = next_q;
  assign option_slot[Back] = shadow_slot_q;

  for (genvar option = 0; option < 2; option++) begin : g_option
    assign option_present[option] = option_slot[option] != tail_q &&
        beat_q[2'(option_slot[option])].first && !hold_i && accept_q[2'(option_slot[option])];
    assign option_seq[option] = beat_q[2'(option_slot[option])].desc.seq;
    assign option_frame[option] = beat_q[2'(option_slot[option])].desc.frame;
  end

  // Move the cursor past examined beats, for either option
  // A rewind goes back to the answered beat unless that beat is presented again at once.
  ring_t option_next[2];

  for (genvar option = 0; option < 2; option++) begin : g_option_next
    logic here;
    logic first;

    assign here = option_slot[option] != tail_q;
    assign first = beat_q[2'(option_slot[option])].first;
    logic accept;
    logic step;

    assign accept = accept_q[2'(option_slot[option])];
    if (option == Back) begin : g_back
      assign step = here && (!first || (!hold_i && accept));
    end else begin : g_kept
      assign step = here && (!first || !hold_i || !accept);
    end
    assign option_next[option] = step ? option_slot[option] + 1'b1 : option_slot[option];
  end

  assign present = (rewind && option_present[Back]) || (!rewind && option_present[Kept]);

  assign load_back = rewind && option_present[Back];
  assign load_kept = !rewind && option_present[Kept];
  assign load_none = !load_back && !load_kept;

  assign present_seq = ({SEQ_WIDTH{load_back}} & option_seq[Back]) |
      ({SEQ_WIDTH{load_kept}} & option_seq[Kept]) | ({SEQ_WIDTH{load_none}} & query_o.seq);
  assign present_frame = ({$bits(frame_id_t){load_back}} & option_frame[Back]) |
      ({$bits(frame_id_t){load_kept}} & option_frame[Kept]) |
      ({$bits(frame_id_t){load_none}} & query_o.frame);

  assign query_valid_o = port_valid_q;
  always_ff @(posedge clk_i) begin
    query_o.op          <= SEQ_OP_MESSAGE;
    query_o.speculative <= 1'b0;
    query_o.stamp       <= '0;
    query_o.seq         <= present_seq;
    query_o.last        <= present_seq;
    query_o.frame       <= present_frame;
    port_slot_q         <= ({$bits(ring_t){load_back}} & shadow_slot_q) |
        ({$bits(ring_t){load_kept}} & next_q) | ({$bits(ring_t){load_none}} & port_slot_q);
    shadow_slot_q       <= port_slot_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q         <= '0;
      next_q         <= '0;
      tail_q         <= '0;
      port_valid_q   <= 1'b0;
      shadow_valid_q <= 1'b0;
      shadow_void_q  <= 1'b0;
      accept_q       <= '0;
      for (int slot = 0; slot < Depth; slot++) begin
        fate_q[slot] <= FATE_UNKNOWN;
      end
    end else begin
      tail_q         <= tail_q + ring_t'(take);
      head_q         <= head_q + ring_t'(pop);
      port_valid_q   <= present;
      shadow_valid_q <= port_valid_q;
      shadow_void_q  <= rewind;

      next_q <= ({$bits(ring_t){rewind}} & option_next[Back]) |
          ({$bits(ring_t){!rewind}} & option_next[Kept]);

      if (take) begin
        accept_q[2'(tail_q)] <= replay_i.first ? session_ok_q : accept_q[2'(tail_q-1'b1)];
        fate_q[2'(tail_q)]   <= (replay_i.first && !session_ok_q) ? FATE_DROP : FATE_UNKNOWN;
      end
      if (answer && !rewind) begin
        fate_q[2'(shadow_slot_q)] <= result_i.cls == CLS_FILL || result_i.cls == CLS_NEW ?
            FATE_FORWARD : FATE_DROP;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      beat_q[2'(tail_q)] <= replay_i;
    end
    if (answer && !rewind) begin
      beat_q[2'(shadow_slot_q)].desc.cls <= result_i.cls;
    end
  end

  // Release beats in order once their message is decided
  assign head_valid = count != '0;
  assign head_beat = beat_q[2'(head_q)];
  assign head_fate = head_beat.first ? fate_q[2'(head_q)] : message_fate_q;
  assign out_room = out_count_q != 2'd2 || out_pop;
  assign pop = head_valid && ((head_fate == FATE_FORWARD && out_room) || head_fate == FATE_DROP);
  assign out_push = pop && head_fate == FATE_FORWARD;
  assign out_pop = out_valid_o && out_ready_i;
  assign drop_o = pop && head_beat.first && head_fate == FATE_DROP;
  assign duplicate_o = drop_o && head_beat.desc.cls == CLS_DUPLICATE;

  // Tell the recovery engine about every replayed fill, a cycle after its answer
  logic fill_valid_q;
  seq_t fill_seq_q;

  assign fill_claim_o = answer && !rewind && result_i.cls == CLS_FILL;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= 1'b0;
    end else begin
      fill_valid_q <= fill_claim_o;
    end
  end

  always_ff @(posedge clk_i) begin
    fill_seq_q <= beat_q[2'(shadow_slot_q)].desc.seq;
  end

  assign fill_valid_o = fill_valid_q;
  assign fill_seq_o = fill_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      message_fate_q <= FATE_DROP;
      out_count_q    <= '0;
      out_head_q     <= 1'b0;
    end else begin
      if (pop && head_beat.first) begin
        message_fate_q <= head_fate;
      end
      out_count_q <= out_count_q + 2'(out_push) - 2'(out_pop);
      out_head_q  <= out_head_q ^ out_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_push) begin
      out_q[out_head_q^out_count_q[0]] <= head_beat;
      out_q[out_head_q^out_count_q[0]].desc.flags.speculative <= 1'b0;
      out_q[out_head_q^out_count_q[0]].desc.source <= SRC_REPLAY;
    end
  end

  assign out_valid_o = out_count_q != '0;
  assign out_o = out_q[out_head_q];

  // Checks
  `GFH_ASSERT_HANDSHAKE(out_handshake, out_valid_o, out_ready_i, out_o)
  `GFH_ASSERT(out_within_depth, out_count_q <= 2'd2)
  `GFH_ASSERT(ring_within_depth, count <= ring_t'(Depth))
  `GFH_ASSERT(cursor_within_ring, ring_t'(next_q - head_q) <= count)
  `GFH_ASSERT(answer_in_ring, answer |-> ring_t'(shadow_slot_q - head_q) < count)
  `GFH_ASSERT(replay_never_speculative, out_valid_o |-> !out_o.desc.flags.speculative)

endmodule
