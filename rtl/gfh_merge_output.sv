// Merge output channel

module gfh_merge_output
  import gfh_pkg::*;
(
    input  logic                                 clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                 join_i,
    // Message start
    input  merge_source_e                        start_i,
    // One-hot start: replay, spill, hold, live
    input  logic          [                 3:0] start_select_i,
    // Credit after each possible start, in the same order
    input  logic          [3:0][OUT_CREDIT_WIDTH-1:0] start_credit_i,
    input  msg_beat_t                            start_beat_i,
    input  logic                                 start_spec_i,
    // Channel beats
    // Only the data and last bit of a channel beat are read here, and on a live beat the aborted
    // flag and low length bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                 live_valid_i,
    input  msg_beat_t                            live_i,
    input  logic                                 hold_valid_i,
    input  msg_beat_t                            hold_i,
    input  logic                                 spill_valid_i,
    input  msg_beat_t                            spill_i,
    input  logic                                 replay_valid_i,
    input  msg_beat_t                            replay_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Records
    input  logic                                 record_take_i,
    input  out_item_t                            record_i,
    input  logic                                 frame_record_i,
    input  logic                                 frame_commit_i,
    input  epoch_t                               epoch_i,
    // Cut of the open frame's message in hold
    input  logic                                 cut_valid_i,
    input  logic          [HOLD_INDEX_WIDTH-1:0] cut_index_i,
    input  logic          [ MSG_BEATS_WIDTH-1:0] cut_left_i,
    input  logic          [                 3:0] cut_tail_i,
    input  seq_t                                 next_i,
    input  seq_half_t                            next_hi_plus_i,
    input  seq_half_t                            next_hi_minus_i,
    // Channel and credit state
    output merge_source_e                        chan_o,
    output logic          [OUT_CREDIT_WIDTH-1:0] credit_o,
    // Open speculative run on the output
    output logic                                 bar_o,
    output source_e                              bar_source_o,
    output frame_id_t                            bar_frame_o,
    output seq_t                                 bar_first_o,
    output seq_half_t                            bar_first_plus_o,
    output seq_half_t                            bar_first_minus_o,
    output logic          [  HOLD_INDEX_WIDTH:0] bar_span_o,
    // COMMIT or RETRACT waiting for room
    output logic                                 resolve_pending_o,
    output logic                                 resolve_retract_o,
    output seq_t                                 resolve_seq_o,
    // Output register
    output logic                                 out_valid_o,
    output out_item_t                            out_o,
    input  logic                                 out_pop_i
);

  `include "gfh_assert.svh"

  typedef logic [OUT_CREDIT_WIDTH-1:0] credit_t;
  typedef logic [HOLD_INDEX_WIDTH:0] span_t;

  localparam credit_t CreditFull = credit_t'(OUT_CAPACITY);
  localparam span_t SpanMax = '1;

  function automatic msg_desc_t mark_source(msg_desc_t desc, merge_source_e source);
    msg_desc_t marked;
    marked = desc;
    marked.flags.stored = desc.flags.stored || (source == SEL_HOLD) || (source == SEL_SPILL);
    marked.flags.replayed = desc.flags.replayed || (source == SEL_REPLAY);
    return marked;
  endfunction

  merge_source_e                       chan_q;
  msg_desc_t                           chan_desc_q;
  msg_len_t                            chan_bytes_q;
  logic          [MSG_BEATS_WIDTH-1:0] chan_left_q;
  credit_t                             credit_q;
  logic                                out_valid_q;
  out_item_t                           out_q;
  logic                                bar_q;
  source_e                             bar_source_q;
  frame_id_t                           bar_frame_q;
  seq_t                                bar_first_q;
  seq_half_t                           bar_first_plus_q;
  seq_half_t                           bar_first_minus_q;
  seq_t                                bar_last_q;
  span_t                               bar_span_q;
  time_t                               bar_time_q;
  logic                                resolve_pending_q;
  out_item_t                           resolve_item_q;
  logic                                resolve_take;
  logic                                chan_free;
  logic                                starting;

  assign chan_free = chan_q == SEL_NONE;
  assign starting = start_select_i != '0;
  assign resolve_take = resolve_pending_q && chan_free && (credit_q != '0);

  // Select the channel beat
  logic      [      MSG_WIDTH-1:0] chan_data;
  logic                            chan_last;
  logic                            chan_beat_valid;
  logic                            chan_cut;
  logic                            beat_out;
  msg_len_t                        beat_bytes;
  msg_desc_t                       beat_desc;
  logic      [MSG_BEATS_WIDTH-1:0] beat_left;
  logic      [MSG_BEATS_WIDTH-1:0] reclaim;

  always_comb begin
    unique case (chan_q)
      SEL_LIVE: begin
        chan_data       = live_i.data;
        chan_last       = live_i.last;
        chan_beat_valid = live_valid_i;
      end
      SEL_HOLD: begin
        chan_data       = hold_i.data;
        chan_last       = hold_i.last;
        chan_beat_valid = hold_valid_i;
      end
      SEL_SPILL: begin
        chan_data       = spill_i.data;
        chan_last       = spill_i.last;
        chan_beat_valid = spill_valid_i;
      end
      SEL_REPLAY: begin
        chan_data       = replay_i.data;
        chan_last       = replay_i.last;
        chan_beat_valid = replay_valid_i;
      end
      // Keep the start beat out of the idle channel's framing, since the start is late and the
      // framing reaches the credit
      default: begin
        chan_data       = start_beat_i.data;
        chan_last       = 1'b0;
        chan_beat_valid = 1'b0;
      end
    endcase
  end

  // A live record cut short by its frame closes with the bytes its last beat holds, given by the
  // low length bits of that beat, and sets flags.aborted there
  assign chan_cut = (chan_q == SEL_LIVE) && live_i.last && live_i.desc.flags.aborted;

  // Close a record from hold at the beat where the lane found its frame cut, and take the zero
  // padding that hold stored behind it without sending it
  logic dump_q;
  logic hold_cut;
  logic chan_end;
  logic dump_start;

  assign hold_cut = (chan_q == SEL_HOLD) && !dump_q && cut_valid_i &&
      (chan_desc_q.seq[HOLD_INDEX_WIDTH-1:0] == cut_index_i) &&
      (chan_left_q == cut_left_i + 1'b1);
  assign chan_end = chan_last || hold_cut;
  assign dump_start = chan_beat_valid && hold_cut && !chan_last;
  assign beat_out = starting || (chan_beat_valid && !dump_q);

  always_comb begin
    if (starting) begin
      beat_bytes = start_beat_i.desc.len;
      beat_desc  = mark_source(start_beat_i.desc, start_i);
      beat_left  = msg_beats(start_beat_i.desc.len) - 1'b1;
    end else begin
      beat_bytes = chan_bytes_q;
      beat_desc  = chan_desc_q;
      beat_left  = chan_left_q - 1'b1;
    end
  end

  // Build the output item
  logic                      beat_last;
  logic      [MSG_WIDTH-1:0] beat_data;
  out_item_t                 out_next;
  logic                      record_out;

  assign beat_data = starting ? start_beat_i.data : chan_data;
  assign beat_last = starting ? start_beat_i.last : chan_end;
  assign reclaim   = (beat_out && beat_last) ? beat_left : '0;

  always_comb begin
    out_next = '0;
    if (resolve_take) begin
      out_next = resolve_item_q;
    end else if (record_take_i) begin
      out_next = record_i;
    end else begin
      out_next.kind = REC_MESSAGE;
      out_next.last = beat_last;
      out_next.keep = keep_of(beat_bytes);
      out_next.data = beat_data;
      out_next.desc = beat_desc;
      if (!starting && chan_cut) begin
        out_next.keep = keep_of(msg_len_t'({live_i.desc.len[3:0] == '0, live_i.desc.len[3:0]}));
        out_next.desc.flags.aborted = 1'b1;
      end
      if (!starting && hold_cut) begin
        out_next.keep = keep_of(msg_len_t'({cut_tail_i == '0, cut_tail_i}));
        out_next.desc.flags.aborted = 1'b1;
      end
    end
  end

  assign record_out = resolve_take || record_take_i;

  // Pick the credit of the start, worked out beside the choice
  logic    [MSG_BEATS_WIDTH-1:0] reclaim_chan;
  credit_t                       credit_idle;
  (* keep *) credit_t            credit_kept;
  (* keep *) credit_t            credit_less;
  credit_t                       credit_d;

  // Work out the idle credit with and without a record, which comes late, and pick it last.
  // Each sum has an adder of its own and is kept as a net, so that synthesis cannot fold the
  // record or the start into a carry chain.
  assign reclaim_chan = (chan_beat_valid && !dump_q && chan_end) ? chan_left_q - 1'b1 : '0;
  assign credit_kept = credit_q + credit_t'(out_pop_i) + credit_t'(reclaim_chan);
  assign credit_less = credit_q + credit_t'(reclaim_chan) - credit_t'(!out_pop_i);
  assign credit_idle = record_out ? credit_less : credit_kept;
  assign credit_d = ({OUT_CREDIT_WIDTH{start_select_i[0]}} & start_credit_i[0]) |
      ({OUT_CREDIT_WIDTH{start_select_i[1]}} & start_credit_i[1]) |
      ({OUT_CREDIT_WIDTH{start_select_i[2]}} & start_credit_i[2]) |
      ({OUT_CREDIT_WIDTH{start_select_i[3]}} & start_credit_i[3]) |
      ({OUT_CREDIT_WIDTH{start_select_i == '0}} & credit_idle);

  // Count credits and register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_q       <= SEL_NONE;
      chan_bytes_q <= '0;
      chan_left_q  <= '0;
      credit_q     <= CreditFull;
      out_valid_q  <= 1'b0;
      dump_q       <= 1'b0;
    end else begin
      credit_q <= credit_d;
      out_valid_q <= record_out || beat_out;
      if (dump_q) begin
        if (chan_beat_valid && chan_last) begin
          chan_q <= SEL_NONE;
          dump_q <= 1'b0;
        end
      end else if (beat_out) begin
        chan_bytes_q <= (beat_bytes > msg_len_t'(MSG_KEEP_WIDTH)) ?
            beat_bytes - msg_len_t'(MSG_KEEP_WIDTH) : '0;
        chan_left_q <= beat_left;
        chan_q <= (beat_last && !dump_start) ? SEL_NONE : (starting ? start_i : chan_q);
        dump_q <= dump_start;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (record_out || beat_out) begin
      out_q <= out_next;
    end
    if (starting) begin
      chan_desc_q <= beat_desc;
    end
  end

  // Count the run's messages from a kept net, since a start comes late
  (* keep *) span_t bar_span_up;

  assign bar_span_up = (bar_span_q == SpanMax) ? bar_span_q : bar_span_q + 1'b1;

  // Bar other frames during a run
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bar_q             <= 1'b0;
      bar_source_q      <= SRC_LINE_A;
      bar_frame_q       <= '0;
      bar_first_q       <= '0;
      bar_first_plus_q  <= '0;
      bar_first_minus_q <= '0;
      bar_last_q        <= '0;
      bar_span_q        <= '0;
      bar_time_q        <= '0;
    end else if (join_i) begin
      bar_q <= 1'b0;
    end else if (frame_record_i) begin
      bar_q <= 1'b0;
    end else if (starting && bar_q) begin
      bar_last_q <= next_i;
      bar_span_q <= bar_span_up;
    end else if (start_spec_i) begin
      bar_q             <= 1'b1;
      bar_source_q      <= start_beat_i.desc.source;
      bar_frame_q       <= start_beat_i.desc.frame;
      bar_first_q       <= next_i;
      bar_first_plus_q  <= next_hi_plus_i;
      bar_first_minus_q <= next_hi_minus_i;
      bar_last_q        <= next_i;
      bar_span_q        <= span_t'(1);
      bar_time_q        <= start_beat_i.desc.ingress_time;
    end
  end

  // Hold the resolution record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resolve_pending_q <= 1'b0;
    end else if (join_i) begin
      resolve_pending_q <= 1'b0;
    end else if (frame_record_i) begin
      resolve_pending_q <= 1'b1;
    end else if (resolve_take) begin
      resolve_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (frame_record_i) begin
      resolve_item_q                   <= '0;
      resolve_item_q.kind              <= frame_commit_i ? REC_COMMIT : REC_RETRACT;
      resolve_item_q.last              <= 1'b1;
      resolve_item_q.keep              <= '1;
      resolve_item_q.desc.seq          <= bar_first_q;
      resolve_item_q.desc.source       <= bar_source_q;
      resolve_item_q.desc.frame        <= bar_frame_q;
      resolve_item_q.desc.ingress_time <= bar_time_q;
      resolve_item_q.desc.epoch        <= epoch_i;
      resolve_item_q.range_last        <= bar_last_q;
    end
  end

  assign chan_o = chan_q;
  assign credit_o = credit_q;
  assign bar_o = bar_q;
  assign bar_source_o = bar_source_q;
  assign bar_frame_o = bar_frame_q;
  assign bar_first_o = bar_first_q;
  assign bar_first_plus_o = bar_first_plus_q;
  assign bar_first_minus_o = bar_first_minus_q;
  assign bar_span_o = bar_span_q;
  assign resolve_pending_o = resolve_pending_q;
  assign resolve_retract_o = resolve_take && (resolve_item_q.kind == REC_RETRACT);
  assign resolve_seq_o = resolve_item_q.desc.seq;
  assign out_valid_o = out_valid_q;
  assign out_o = out_q;

  // Checks
  `GFH_ASSERT(record_at_boundary, record_out |-> chan_free)
  `GFH_ASSERT(resolve_first, starting || record_take_i |-> !resolve_pending_q)
  `GFH_ASSERT(credit_bound, credit_q <= CreditFull)
  `GFH_ASSERT(start_one_hot, $onehot0(start_select_i) && (starting == (start_i != SEL_NONE)))
  `GFH_ASSERT(
      credit_as_counted,
      credit_d == credit_t'(credit_q + credit_t'(out_pop_i) + credit_t'(reclaim) - (starting ? credit_t'(msg_beats(start_beat_i.desc.len)) : '0) - credit_t'(record_out)))
  `GFH_ASSERT(channel_owner, chan_beat_valid |-> !starting)
  `GFH_ASSERT(dump_from_hold, dump_q |-> (chan_q == SEL_HOLD))
  `GFH_ASSERT(start_is_first, starting |-> start_beat_i.first)
  `GFH_ASSERT_KNOWN(valid_known, {out_valid_o, bar_o, resolve_pending_o})

endmodule
