// Merge input lane

module gfh_merge_lane
  import gfh_pkg::*;
#(
    parameter bit MARK = 1'b0
) (
    input  logic                            clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                            in_valid_i,
    output logic                            in_ready_o,
    input  msg_beat_t                       in_i,
    output logic                            out_valid_o,
    input  logic                            out_ready_i,
    output msg_beat_t                       out_o,
    // The head beat is the last one its frame carried, and that many beats of padding follow
    output logic                            out_cut_o,
    output logic      [MSG_BEATS_WIDTH-1:0] out_cut_left_o,
    output seq_pos_t                        out_pos_o,
    output logic                            out_pos_valid_o,
    output logic                            out_above_mark_o,
    output msg_desc_t                       out_ahead_o,
    output logic                            out_moved_o,
    input  seq_t                            next_i,
    input  seq_half_t                       next_hi_plus_i,
    input  seq_half_t                       next_hi_minus_i,
    input  logic                            next_step_i,
    input  logic                            next_load_i,
    input  seq_t                            mark_i,
    output logic                            empty_o
);

  `include "gfh_assert.svh"

  localparam seq_offset_t OffsetMin = {1'b1, {(SEQ_OFFSET_WIDTH - 1) {1'b0}}};

  logic                            pad_q;
  logic      [MSG_BEATS_WIDTH-1:0] left_q;
  logic      [MSG_BEATS_WIDTH-1:0] left_after;
  logic                            lane_valid;
  logic                            lane_ready;
  logic                            lane_take;
  msg_beat_t                       lane_beat;
  logic                            out_valid_q;
  msg_beat_t                       out_q;
  logic                            spare_valid_q;
  msg_beat_t                       spare_q;
  logic                            out_take;
  logic                            load_out;
  seq_t                            seq_next_head;
  seq_pos_t                        pos_q;
  logic                            stepped_q;
  logic                            loaded_q;
  logic                            above_q;
  logic                            lane_cut;
  logic                            out_cut_q;
  logic                            spare_cut_q;
  logic      [MSG_BEATS_WIDTH-1:0] out_cut_left_q;
  logic      [MSG_BEATS_WIDTH-1:0] spare_cut_left_q;

  // Pad a message that ends before its length, so stores see whole messages
  assign left_after = in_i.first ? msg_beats(in_i.desc.len) - 1'b1 : left_q - 1'b1;

  always_comb begin
    lane_beat = in_i;
    if (pad_q) begin
      lane_beat.first = 1'b0;
      lane_beat.last  = left_q == MSG_BEATS_WIDTH'(1);
      lane_beat.data  = '0;
    end else if (in_i.last && (left_after != '0)) begin
      lane_beat.last = 1'b0;
    end
  end

  assign lane_cut   = !pad_q && in_i.last && (left_after != '0);
  assign lane_valid = pad_q || in_valid_i;
  assign lane_ready = !spare_valid_q;
  assign lane_take  = lane_valid && lane_ready;
  assign in_ready_o = lane_ready && !pad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pad_q  <= 1'b0;
      left_q <= '0;
    end else if (lane_take) begin
      if (pad_q) begin
        left_q <= left_q - 1'b1;
        pad_q  <= left_q != MSG_BEATS_WIDTH'(1);
      end else begin
        left_q <= left_after;
        pad_q  <= in_i.last && (left_after != '0);
      end
    end
  end

  // Hold the head beat and one spare, so the input ready is a register
  assign out_take = out_valid_q && out_ready_i;
  assign load_out = out_take || !out_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q   <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin
      if (load_out) begin
        out_valid_q   <= spare_valid_q || lane_take;
        spare_valid_q <= 1'b0;
      end else if (lane_take) begin
        spare_valid_q <= 1'b1;
      end
    end
  end

  // Keep the empty flag in a flop of its own, away from the fanout of the spare select
  logic empty_q;
  logic pad_d;

  assign pad_d = !lane_take ? pad_q : (pad_q ? (left_q != MSG_BEATS_WIDTH'(1)) :
      (in_i.last && (left_after != '0)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_q <= 1'b1;
    end else begin
      empty_q <= !pad_d && !lane_take && (load_out ? !spare_valid_q : !out_valid_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_out) begin
      out_q <= spare_valid_q ? spare_q : lane_beat;
    end
    if (lane_take && !load_out) begin
      spare_q <= lane_beat;
    end
    if (load_out) begin
      out_cut_left_q <= spare_valid_q ? spare_cut_left_q : left_after;
    end
    if (lane_take && !load_out) begin
      spare_cut_left_q <= left_after;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_cut_q   <= 1'b0;
      spare_cut_q <= 1'b0;
    end else begin
      if (load_out) begin
        out_cut_q <= spare_valid_q ? spare_cut_q : lane_cut;
      end
      if (lane_take && !load_out) begin
        spare_cut_q <= lane_cut;
      end
    end
  end

  // Place the beat that is head next cycle against next, one cycle ahead. Both the kept head
  // and the one that replaces it are placed, and the take, which the merge decides late in the
  // cycle, only picks one. Both places are kept as nets, so that synthesis cannot fold the take
  // into the compares.
  (* keep *) seq_pos_t pos_kept;
  (* keep *) seq_pos_t pos_moved;

  assign seq_next_head = spare_valid_q ? spare_q.desc.seq : lane_beat.desc.seq;
  assign pos_kept = seq_position(out_q.desc.seq, next_i, next_hi_plus_i, next_hi_minus_i);
  assign pos_moved = seq_position(seq_next_head, next_i, next_hi_plus_i, next_hi_minus_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q     <= '0;
      stepped_q <= 1'b0;
      loaded_q  <= 1'b1;
    end else begin
      pos_q     <= load_out ? pos_moved : pos_kept;
      stepped_q <= next_step_i;
      loaded_q  <= next_load_i;
    end
  end

  // Correct the registered position for a step of next in the same cycle
  always_comb begin
    out_pos_o = pos_q;
    if (stepped_q && !pos_q.below && !pos_q.above) begin
      if (pos_q.offset == OffsetMin) begin
        out_pos_o.below = 1'b1;
      end else begin
        out_pos_o.offset = pos_q.offset - 1'b1;
      end
    end
  end

  assign out_pos_valid_o = !loaded_q;

  // Compare with the mark, which the head raises to its own sequence when it leaves
  if (MARK) begin : g_mark
    logic raise;
    logic above_kept;
    logic above_moved;
    logic above_raised;

    assign raise = out_take && out_q.first && above_q;
    assign above_kept = seq_greater(out_q.desc.seq, mark_i);
    assign above_moved = seq_greater(seq_next_head, mark_i);
    assign above_raised = above_moved && seq_greater(seq_next_head, out_q.desc.seq);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        above_q <= 1'b0;
      end else begin
        above_q <= !load_out ? above_kept : (raise ? above_raised : above_moved);
      end
    end
  end else begin : g_no_mark
    assign above_q = 1'b0;
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the live lane keeps a mark
    seq_t unused_mark;
    assign unused_mark = mark_i;
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // Name the head of the next cycle if the head moves, and flag a head that moved in
  logic moved_q;

  assign out_ahead_o = spare_valid_q ? spare_q.desc : lane_beat.desc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      moved_q <= 1'b0;
    end else begin
      moved_q <= load_out;
    end
  end

  assign out_moved_o      = moved_q;
  assign out_valid_o      = out_valid_q;
  assign out_o            = out_q;
  assign out_cut_o        = out_cut_q;
  assign out_cut_left_o   = out_cut_left_q;
  assign out_above_mark_o = above_q;
  assign empty_o          = empty_q;

  // Checks
  `GFH_ASSERT_HANDSHAKE(in_stable, in_valid_i, in_ready_o, in_i)
  `GFH_ASSERT_HANDSHAKE(out_stable, out_valid_o, out_ready_i, out_o)
  `GFH_ASSERT(no_long_message, !(in_valid_i && !pad_q && !in_i.first && (left_q == '0)))
  `GFH_ASSERT(first_opens_message, in_valid_i && !pad_q && in_i.first |-> (left_q == '0))
  `GFH_ASSERT(spare_only_when_full, spare_valid_q |-> out_valid_q)
  `GFH_ASSERT(empty_follows, empty_q == (!out_valid_q && !spare_valid_q && !pad_q))
  `GFH_ASSERT_KNOWN(valid_known, {in_ready_o, out_valid_o})

endmodule
