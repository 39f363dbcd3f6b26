// Merge and switchover

module gfh_merge
  import gfh_pkg::*;
(
    input  logic                  clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Arbiter side
    input  logic                  live_valid_i,
    output logic                  live_ready_o,
    input  msg_beat_t             live_i,
    input  logic                  replay_valid_i,
    output logic                  replay_ready_o,
    input  msg_beat_t             replay_i,
    input  logic                  frame_valid_i,
    output logic                  frame_ready_o,
    input  frame_event_t          frame_i,
    input  seq_t                  head_i,
    input  logic                  gaps_empty_i,
    output seq_t                  next_o,
    output logic                  next_skip_o,
    input  logic                  claim_wait_i,
    input  logic                  query_busy_i,
    output logic                  refuse_valid_o,
    output seq_t                  refuse_seq_o,
    // Join and configuration
    input  logic                  join_i,
    input  logic                  change_i,
    input  seq_t                  join_first_i,
    input  logic                  leave_i,
    output logic                  idle_o,
    output logic                  end_sent_o,
    output logic                  draining_o,
    input  logic           [15:0] spill_low_water_i,
    // Recovery records
    input  logic                  loss_valid_i,
    output logic                  loss_ready_o,
    input  loss_range_t           loss_i,
    input  logic                  session_valid_i,
    output logic                  session_ready_o,
    input  session_event_t        session_i,
    // Hold
    output logic                  hold_live_valid_o,
    input  logic                  hold_live_ready_i,
    input  logic                  hold_live_refuse_i,
    output msg_beat_t             hold_live_o,
    output logic                  hold_live_window_o,
    output logic                  hold_replay_valid_o,
    input  logic                  hold_replay_ready_i,
    input  logic                  hold_replay_refuse_i,
    output msg_beat_t             hold_replay_o,
    output logic                  hold_replay_window_o,
    input  logic                  hold_drain_valid_i,
    output logic                  hold_drain_ready_o,
    input  msg_beat_t             hold_drain_i,
    output seq_t                  hold_next_o,
    output logic                  hold_step_o,
    output logic                  hold_load_o,
    output logic                  hold_commit_o,
    output logic                  hold_retract_o,
    output logic                  hold_flush_o,
    input  logic                  hold_empty_i,
    input  logic                  hold_live_idle_i,
    input  logic                  hold_busy_i,
    input  logic                  hold_has_next_i,
    // Spill
    output logic                  spill_wr_valid_o,
    input  logic                  spill_wr_ready_i,
    output msg_beat_t             spill_wr_o,
    output logic                  spill_frame_valid_o,
    output frame_event_t          spill_frame_o,
    output logic                  spill_publish_o,
    input  logic                  spill_rd_valid_i,
    output logic                  spill_rd_ready_o,
    input  msg_beat_t             spill_rd_i,
    input  logic           [31:0] spill_count_i,
    input  logic                  spill_loss_valid_i,
    input  seq_t                  spill_loss_seq_i,
    // Output
    output logic                  out_valid_o,
    output out_item_t             out_o,
    input  logic                  out_pop_i,
    // Status and counter events
    output mode_e                 mode_o,
    output logic                  retract_event_o,
    output logic                  loss_event_o,
    output logic                  replay_drop_event_o,
    output logic                  replay_refuse_event_o,
    output logic                  replay_copy_event_o
);

  `include "gfh_assert.svh"

  typedef logic [OUT_CREDIT_WIDTH-1:0] credit_t;
  typedef logic [HOLD_INDEX_WIDTH:0] span_t;

  localparam credit_t CreditFull = credit_t'(OUT_CAPACITY);
  localparam span_t SpanMax = '1;

  // Sequence state
  seq_t                                next_q;
  seq_half_t                           next_hi_plus_q;
  seq_half_t                           next_hi_minus_q;
  logic                                next_step;
  logic                                next_load;
  seq_t                                load_value;
  seq_half_t                           load_hi_plus;
  seq_half_t                           load_hi_minus;
  mode_e                               mode_q;
  mode_e                               mode_d;
  epoch_t                              epoch_q;

  // Old session drained after a session change, and where the new one starts
  logic                                draining_q;
  drain_e                              drain_q;
  seq_t                                old_head_q;
  seq_t                                old_last_q;
  logic                                old_borrow_q;
  seq_t                                new_first_q;
  seq_half_t                           new_plus_q;
  seq_half_t                           new_minus_q;
  logic                                drain_hand;
  logic                                rejoin;
  seq_t                                lane_next;
  seq_half_t                           lane_next_plus;
  seq_half_t                           lane_next_minus;
  logic                                lane_next_step;
  logic                                lane_next_load;

  // Speculative frame on the output, which nothing else may pass
  logic                                bar_q;
  source_e                             bar_source_q;
  frame_id_t                           bar_frame_q;
  seq_t                                bar_first_q;
  seq_half_t                           bar_first_plus_q;
  seq_half_t                           bar_first_minus_q;
  seq_t                                bar_last_q;
  span_t                               bar_span_q;
  time_t                               bar_time_q;

  // Open speculative frame on the live stream
  logic                                open_q;
  source_e                             open_source_q;
  frame_id_t                           open_frame_q;
  logic                                lane_open_q;
  source_e                             lane_open_source_q;
  frame_id_t                           lane_open_frame_q;
  seq_t                                mark_q;
  seq_t                                mark_commit_q;
  logic          [               31:0] spill_held_q;
  logic          [               31:0] spill_open_q;

  // Output channel
  merge_source_e                       chan_q;
  msg_desc_t                           chan_desc_q;
  msg_len_t                            chan_bytes_q;
  logic          [MSG_BEATS_WIDTH-1:0] chan_left_q;
  credit_t                             credit_q;
  logic                                out_valid_q;
  out_item_t                           out_q;

  // Routes of messages in progress
  merge_route_e                        live_route_q;
  merge_route_e                        lane_route_q;
  merge_route_e                        replay_route_q;
  merge_route_e                        spill_route_q;

  // Lanes
  logic                                lane_in_valid;
  logic                                lane_in_ready;
  logic                                lane_valid;
  logic                                lane_ready;
  msg_beat_t                           lane_beat;
  seq_pos_t                            lane_pos;
  logic                                lane_pos_valid;
  logic                                lane_above;
  logic                                lane_empty;
  logic                                replay_valid;
  logic                                replay_ready;
  msg_beat_t                           replay_beat;
  seq_pos_t                            replay_pos;
  logic                                replay_pos_valid;
  logic                                replay_empty;
  logic                                spill_valid;
  logic                                spill_ready;
  msg_beat_t                           spill_beat;
  seq_pos_t                            spill_pos;
  logic                                spill_pos_valid;
  logic                                spill_empty;

  gfh_merge_lane #(
      .MARK(1'b1)
  ) u_live_lane (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .in_valid_i      (lane_in_valid),
      .in_ready_o      (lane_in_ready),
      .in_i            (live_i),
      .out_valid_o     (lane_valid),
      .out_ready_i     (lane_ready),
      .out_o           (lane_beat),
      .out_pos_o       (lane_pos),
      .out_pos_valid_o (lane_pos_valid),
      .out_above_mark_o(lane_above),
      .next_i          (lane_next),
      .next_hi_plus_i  (lane_next_plus),
      .next_hi_minus_i (lane_next_minus),
      .next_step_i     (lane_next_step),
      .next_load_i     (lane_next_load),
      .mark_i          (mark_q),
      .empty_o         (lane_empty)
  );

  // Accept nothing until the cycle after reset
  logic alive_q;
  logic replay_in_ready;
  logic spill_in_ready;
  logic live_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign replay_ready_o   = replay_in_ready && alive_q;
  assign spill_rd_ready_o = spill_in_ready && alive_q;

  // Stopped by a leave or after END_OF_SESSION until the next join. Messages in progress are
  // completed, the open run is resolved, and everything else is dropped.
  logic stop_q;
  logic flush_pending_q;
  logic hold_flush;
  logic end_sent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q          <= 1'b0;
      flush_pending_q <= 1'b0;
    end else if (join_i) begin
      stop_q          <= 1'b0;
      flush_pending_q <= 1'b0;
    end else if (leave_i || end_sent) begin
      stop_q          <= 1'b1;
      flush_pending_q <= 1'b1;
    end else if (hold_flush) begin
      flush_pending_q <= 1'b0;
    end
  end

  gfh_merge_lane u_replay_lane (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .in_valid_i      (replay_valid_i && alive_q),
      .in_ready_o      (replay_in_ready),
      .in_i            (replay_i),
      .out_valid_o     (replay_valid),
      .out_ready_i     (replay_ready),
      .out_o           (replay_beat),
      .out_pos_o       (replay_pos),
      .out_pos_valid_o (replay_pos_valid),
      .out_above_mark_o(),
      .next_i          (next_q),
      .next_hi_plus_i  (next_hi_plus_q),
      .next_hi_minus_i (next_hi_minus_q),
      .next_step_i     (next_step),
      .next_load_i     (next_load),
      .mark_i          ('0),
      .empty_o         (replay_empty)
  );

  gfh_merge_lane u_spill_lane (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .in_valid_i      (spill_rd_valid_i && alive_q),
      .in_ready_o      (spill_in_ready),
      .in_i            (spill_rd_i),
      .out_valid_o     (spill_valid),
      .out_ready_i     (spill_ready),
      .out_o           (spill_beat),
      .out_pos_o       (spill_pos),
      .out_pos_valid_o (spill_pos_valid),
      .out_above_mark_o(),
      .next_i          (next_q),
      .next_hi_plus_i  (next_hi_plus_q),
      .next_hi_minus_i (next_hi_minus_q),
      .next_step_i     (next_step),
      .next_load_i     (next_load),
      .mark_i          ('0),
      .empty_o         (spill_empty)
  );

  function automatic logic pos_at(seq_pos_t pos);
    return !pos.below && !pos.above && (pos.offset == '0);
  endfunction

  function automatic logic pos_before(seq_pos_t pos);
    return pos.below || (!pos.above && pos.offset[SEQ_OFFSET_WIDTH-1]);
  endfunction

  // The window starts at the first sequence a retract could move next back to
  function automatic logic pos_in_window(seq_pos_t pos, span_t span);
    logic [SEQ_OFFSET_WIDTH:0] reach;
    reach = {1'b0, pos.offset} + (SEQ_OFFSET_WIDTH + 1)'(span);
    return !pos.below && !pos.above && !pos.offset[SEQ_OFFSET_WIDTH-1] &&
        (reach < (SEQ_OFFSET_WIDTH + 1)'(HOLD_WINDOW));
  endfunction

  function automatic msg_desc_t mark_source(msg_desc_t desc, merge_source_e source);
    msg_desc_t marked;
    marked = desc;
    marked.flags.stored = desc.flags.stored || (source == SEL_HOLD) || (source == SEL_SPILL);
    marked.flags.replayed = desc.flags.replayed || (source == SEL_REPLAY);
    return marked;
  endfunction

  // Spill write skid
  logic      spill_skid_valid;
  logic      spill_skid_ready;
  logic      spill_skid_busy;

  // Frame event, taken when nothing of its frame is still moving
  logic      fe_quiet;
  logic      fe_bar;
  logic      fe_open;
  logic      fe_take;

  // A COMMIT or RETRACT waits here for output room. The frame event itself is taken at once,
  // so an output stall never holds up the live stream.
  logic      resolve_pending_q;
  out_item_t resolve_item_q;
  logic      resolve_take;
  logic      fe_retract;
  logic      stored_empty;
  logic      chan_free;
  logic      spill_drained;

  assign chan_free = chan_q == SEL_NONE;
  assign spill_drained = (spill_held_q == '0) && spill_empty;
  assign stored_empty = hold_empty_i && spill_drained;
  assign fe_quiet = (live_route_q == ROUTE_NONE) && lane_empty && (lane_route_q == ROUTE_NONE) &&
      !spill_skid_busy && hold_live_idle_i && !hold_busy_i && chan_free;
  assign fe_bar = bar_q && (frame_i.source == bar_source_q) && (frame_i.frame == bar_frame_q);
  assign fe_open = open_q && (frame_i.source == open_source_q) && (frame_i.frame == open_frame_q);
  assign fe_take = frame_valid_i && alive_q && fe_quiet && !(fe_bar && resolve_pending_q);
  assign fe_retract = fe_take && fe_open && !frame_i.commit;
  assign frame_ready_o = fe_take;

  // Candidates for the next output message, each one at next
  logic          live_new;
  logic          live_cut;
  logic          live_bar_ok;
  logic          switch_ok;
  logic          cut_allowed;
  logic          hold_cand;
  logic          spill_cand;
  logic          replay_cand;
  merge_source_e start;
  msg_beat_t     start_beat;
  logic          start_spec;
  logic          spill_new;
  logic          replay_new;
  logic          lane_new;

  // Messages of the new session while the old one drains
  assign spill_new = draining_q && (spill_beat.desc.epoch != epoch_q);
  assign replay_new = draining_q && (replay_beat.desc.epoch != epoch_q);
  assign lane_new = draining_q && (lane_beat.desc.epoch != epoch_q);

  assign live_new = live_valid_i && live_i.first && (live_route_q == ROUTE_NONE) &&
      !frame_valid_i && alive_q;
  assign live_bar_ok = !bar_q || (live_i.desc.flags.speculative &&
                                  (live_i.desc.source == bar_source_q) &&
                                  (live_i.desc.frame == bar_frame_q));
  assign switch_ok = stored_empty && gaps_empty_i && lane_empty && (lane_route_q == ROUTE_NONE);
  assign cut_allowed = !draining_q && ((mode_q == MODE_CUT_THROUGH) ||
      ((mode_q == MODE_HOLDING) && ((live_i.desc.cls == CLS_FILL) || switch_ok)));
  assign live_cut = live_new && lane_in_ready && (live_i.desc.seq == next_q) && cut_allowed &&
      live_bar_ok &&
      !hold_has_next_i && (credit_q >= credit_t'(msg_beats(
      live_i.desc.len
  )));

  assign hold_cand = hold_drain_valid_i && hold_drain_i.first && (hold_drain_i.desc.seq == next_q) &&
      (!bar_q || hold_drain_i.desc.flags.speculative) &&
      (credit_q >= credit_t'(msg_beats(
      hold_drain_i.desc.len
  )));
  assign spill_cand = spill_valid && spill_beat.first && (spill_route_q == ROUTE_NONE) &&
      !spill_new && spill_pos_valid && pos_at(
      spill_pos
  ) && !bar_q && !hold_has_next_i && (credit_q >= credit_t'(msg_beats(
      spill_beat.desc.len
  )));
  assign replay_cand = replay_valid && replay_beat.first && (replay_route_q == ROUTE_NONE) &&
      !replay_new && replay_pos_valid && pos_at(
      replay_pos
  ) && !bar_q && !hold_has_next_i && !frame_valid_i && (credit_q >= credit_t'(msg_beats(
      replay_beat.desc.len
  )));

  // Recovery records: loss runs and session events
  logic        record_valid;
  out_item_t   record_item;
  logic        record_take;
  logic        skip;
  logic        skip_take;
  logic        jump;
  seq_t        jump_value;
  seq_half_t   jump_hi_plus;
  seq_half_t   jump_hi_minus;
  logic        candidate;
  logic        missing;
  logic        quiet;
  logic        spill_clear;

  logic        loss_ready;
  logic        session_ready;
  logic        record_busy;
  logic        record_loss_valid;
  loss_range_t record_loss;

  assign loss_ready_o = loss_ready && alive_q && !draining_q;
  assign session_ready_o = session_ready && alive_q;
  assign candidate = live_cut || hold_cand || spill_cand || replay_cand;
  // The ring has delivered every message it stored, so the rest of what went to it was dropped.
  // The front of the spill ring takes a few cycles to count a message, so the ring must stay
  // dry for DryCycles first.
  localparam int unsigned DryCycles = 8;

  logic     [3:0] dry_count_q;
  logic           spill_dry_q;
  seq_pos_t       head_pos_q;
  logic           head_pos_valid_q;
  logic           below_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dry_count_q      <= '0;
      spill_dry_q      <= 1'b0;
      head_pos_q       <= '0;
      head_pos_valid_q <= 1'b0;
    end else begin
      if ((spill_count_i != '0) || !spill_empty || spill_skid_busy || spill_rd_valid_i) begin
        dry_count_q <= '0;
        spill_dry_q <= 1'b0;
      end else if (dry_count_q != 4'(DryCycles)) begin
        dry_count_q <= dry_count_q + 1'b1;
      end else begin
        spill_dry_q <= 1'b1;
      end
      head_pos_q <= seq_position(
          draining_q ? old_head_q : head_i, next_q, next_hi_plus_q, next_hi_minus_q
      );
      head_pos_valid_q <= !next_step && !next_load;
    end
  end

  // Sequences below head were claimed, so a dry ring has dropped them
  assign below_head = head_pos_valid_q && (head_pos_q.above ||
      (!head_pos_q.below && !head_pos_q.offset[SEQ_OFFSET_WIDTH-1] && (head_pos_q.offset != '0)));

  assign spill_clear = (spill_held_q == '0) || spill_dry_q ||
      (spill_valid && spill_beat.first && spill_new) ||
      (spill_valid && spill_beat.first && spill_pos_valid && !pos_at(
      spill_pos
  ) && !pos_before(
      spill_pos
  ));
  assign missing = chan_free && !hold_has_next_i && !hold_drain_valid_i && spill_clear &&
      !(!draining_q && live_valid_i && live_i.first && (live_i.desc.seq == next_q)) &&
      !(!draining_q && lane_valid && lane_beat.first && (!lane_pos_valid || pos_at(
      lane_pos
  ))) && !(replay_valid && replay_beat.first && !replay_new && (!replay_pos_valid || pos_at(
      replay_pos
  )));
  // The new session's live messages keep flowing during the drain, so only the old session's
  // stores count there. A whole range is passed at once only while no line holds or is answering
  // a fill, since the sequencer is not told of the jump in advance.
  assign quiet = hold_empty_i && replay_empty && !claim_wait_i && !query_busy_i && (draining_q ?
      (spill_drained || (spill_valid && spill_beat.first && spill_new)) :
      (spill_drained && lane_empty && (lane_route_q == ROUTE_NONE) &&
      (live_route_q == ROUTE_NONE) && !live_valid_i));
  assign resolve_take = resolve_pending_q && chan_free && (credit_q != '0);
  assign record_take = record_valid && chan_free && !fe_take && !bar_q && !resolve_pending_q &&
      !stop_q && (credit_q != '0);
  // A sequence nothing claims is stepped over a cycle after it is announced to the sequencer,
  // which from then takes a copy of it as below next. A fill claimed in the cycle before
  // the announcement shows in claim_wait_i and holds the step back.
  logic skip_ok;
  logic skip_armed_q;

  assign skip_ok = skip && chan_free && !fe_take && !record_take && !candidate && !bar_q &&
      !resolve_pending_q && !stop_q && !rejoin && !claim_wait_i;
  assign skip_take = skip_armed_q && skip_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_armed_q <= 1'b0;
    end else begin
      skip_armed_q <= skip_ok && !skip_armed_q && !next_step && !next_load;
    end
  end

  // Evidence that a spill loss run ends above next: a later message is stored
  logic spill_beyond;
  logic spill_step;

  assign spill_beyond = (spill_valid && spill_beat.first && (spill_route_q == ROUTE_NONE) &&
                         spill_pos_valid && !pos_at(
      spill_pos
  ) && !pos_before(
      spill_pos
  )) || ((spill_held_q == '0) && !hold_empty_i) || (spill_dry_q && below_head);

  gfh_merge_record u_record (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .loss_valid_i      (record_loss_valid),
      .loss_ready_o      (loss_ready),
      .loss_i            (record_loss),
      .session_valid_i   (session_valid_i && alive_q),
      .session_ready_o   (session_ready),
      .session_i         (session_i),
      .spill_loss_valid_i(spill_loss_valid_i && alive_q),
      .spill_loss_seq_i  (spill_loss_seq_i),
      .spill_beyond_i    (spill_beyond),
      .clear_i           (leave_i || join_i),
      .at_head_i         (head_pos_valid_q && pos_at(head_pos_q)),
      .session_hold_i    (draining_q),
      .busy_o            (record_busy),
      .spill_step_o      (spill_step),
      .next_i            (next_q),
      .next_hi_plus_i    (next_hi_plus_q),
      .next_hi_minus_i   (next_hi_minus_q),
      .next_step_i       (next_step),
      .next_load_i       (next_load),
      .candidate_i       (candidate),
      .missing_i         (missing),
      .quiet_i           (quiet),
      .record_valid_o    (record_valid),
      .record_o          (record_item),
      .record_take_i     (record_take),
      .skip_o            (skip),
      .skip_take_i       (skip_take),
      .jump_o            (jump),
      .jump_value_o      (jump_value),
      .jump_hi_plus_o    (jump_hi_plus),
      .jump_hi_minus_o   (jump_hi_minus),
      .epoch_o           (epoch_q)
  );

  always_comb begin
    start = SEL_NONE;
    if (chan_free && !fe_take && !record_take && !resolve_pending_q && !stop_q && !rejoin) begin
      if (live_cut) begin
        start = SEL_LIVE;
      end else if (hold_cand) begin
        start = SEL_HOLD;
      end else if (spill_cand) begin
        start = SEL_SPILL;
      end else if (replay_cand) begin
        start = SEL_REPLAY;
      end
    end
  end

  always_comb begin
    unique case (start)
      SEL_LIVE:  start_beat = live_i;
      SEL_HOLD:  start_beat = hold_drain_i;
      SEL_SPILL: start_beat = spill_beat;
      default:   start_beat = replay_beat;
    endcase
  end

  assign start_spec = start_beat.desc.flags.speculative &&
      ((start == SEL_LIVE) || (start == SEL_HOLD));

  // Live input: cut through or into the lane
  logic live_to_lane;
  logic live_take;

  assign live_to_lane = live_new && (start != SEL_LIVE) && lane_in_ready && !stop_q;
  assign lane_in_valid = live_valid_i &&
      (live_to_lane || ((live_route_q == ROUTE_LANE) && !live_i.first));

  always_comb begin
    unique case (live_route_q)
      ROUTE_OUTPUT: live_ready = 1'b1;
      ROUTE_LANE:   live_ready = lane_in_ready;
      ROUTE_DROP:   live_ready = 1'b1;
      default:      live_ready = stop_q ? !frame_valid_i : (live_new && lane_in_ready);
    endcase
  end

  assign live_ready_o = live_ready && alive_q;
  assign live_take = live_valid_i && live_ready_o;

  // Live lane head: hold, spill or drop
  logic lane_first;
  logic lane_boundary;
  logic lane_leave_spill;
  logic lane_spilling;
  logic lane_window;
  logic lane_decide;
  logic lane_take;
  logic lane_to_spill;
  logic lane_to_hold;
  logic lane_drop;
  logic lane_refuse;

  assign lane_first = lane_valid && lane_beat.first && (lane_route_q == ROUTE_NONE);
  assign lane_boundary = !(lane_open_q && lane_beat.desc.flags.speculative &&
                           (lane_beat.desc.source == lane_open_source_q) &&
                           (lane_beat.desc.frame == lane_open_frame_q));
  // A block of up to one less than SPILL_BLOCK_MESSAGES is not published while spilling, so a
  // lower threshold could keep it back for good once the feed goes quiet
  logic [31:0] low_water;

  assign low_water = (spill_low_water_i < 16'(SPILL_BLOCK_MESSAGES)) ?
      32'(SPILL_BLOCK_MESSAGES) : {16'b0, spill_low_water_i};
  assign lane_leave_spill = (mode_q == MODE_SPILLING) && lane_boundary &&
      (spill_count_i < low_water);
  assign lane_spilling = (mode_q == MODE_SPILLING) && !lane_leave_spill;

  // A quiet live stream with no frame open is a boundary too, so the last spilled block is
  // published even when the feed stops
  logic quiet_leave_spill;

  assign quiet_leave_spill = (mode_q == MODE_SPILLING) && !lane_open_q && lane_empty &&
      (lane_route_q == ROUTE_NONE) && (live_route_q == ROUTE_NONE) && !live_valid_i &&
      (spill_count_i < low_water);
  assign lane_window = pos_in_window(lane_pos, bar_q ? bar_span_q : '0);
  assign lane_decide = lane_first && lane_pos_valid;

  always_comb begin
    lane_to_spill = 1'b0;
    lane_to_hold  = 1'b0;
    lane_drop     = 1'b0;
    lane_refuse   = 1'b0;
    if (lane_decide) begin
      if (stop_q) begin
        lane_drop = 1'b1;
      end else if (draining_q) begin
        // Spill the new session above its mark, and give back what it cannot spill
        lane_to_spill = lane_new && lane_above;
        lane_drop     = !(lane_new && lane_above);
        lane_refuse   = lane_new && !lane_above;
      end else if (lane_spilling && lane_above) begin
        lane_to_spill = 1'b1;
      end else begin
        lane_to_hold = 1'b1;
        if (hold_live_refuse_i) begin
          lane_to_spill = lane_above;
          lane_drop     = !lane_above;
          lane_refuse   = !lane_above;
        end
      end
    end
  end

  assign hold_live_valid_o = lane_valid && ((lane_route_q == ROUTE_HOLD) || lane_to_hold);
  assign hold_live_o = lane_beat;
  assign hold_live_window_o = lane_window;
  // Register the spill write port, so the hold lookup does not reach it
  assign spill_skid_valid = lane_valid && ((lane_route_q == ROUTE_SPILL) || lane_to_spill);

  gfh_skid #(
      .WIDTH($bits(msg_beat_t))
  ) u_spill_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (spill_skid_valid),
      .in_ready_o (spill_skid_ready),
      .in_data_i  (lane_beat),
      .out_valid_o(spill_wr_valid_o),
      .out_ready_i(spill_wr_ready_i),
      .out_data_o (spill_wr_o)
  );

  assign spill_skid_busy = spill_wr_valid_o || !spill_skid_ready;

  always_comb begin
    unique case (lane_route_q)
      ROUTE_HOLD:  lane_ready = hold_live_ready_i;
      ROUTE_SPILL: lane_ready = spill_skid_ready;
      ROUTE_DROP:  lane_ready = 1'b1;
      default: begin
        lane_ready = lane_drop || (lane_to_spill && spill_skid_ready) ||
            (lane_to_hold && !hold_live_refuse_i && hold_live_ready_i);
      end
    endcase
  end

  assign lane_take = lane_valid && lane_ready;

  // Destination of the lane beat of this cycle
  merge_route_e lane_dest;

  always_comb begin
    if (lane_route_q != ROUTE_NONE) begin
      lane_dest = lane_route_q;
    end else if (lane_to_spill) begin
      lane_dest = ROUTE_SPILL;
    end else if (lane_drop) begin
      lane_dest = ROUTE_DROP;
    end else begin
      lane_dest = ROUTE_HOLD;
    end
  end

  // Replay lane head: output at next, hold above it, dropped below it or beyond the window
  logic replay_first;
  logic replay_decide;
  logic replay_window;
  logic replay_to_hold;
  logic replay_drop;
  logic replay_refuse;
  logic replay_take;

  assign replay_first = replay_valid && replay_beat.first && (replay_route_q == ROUTE_NONE);
  // A pending frame event can move next back, so replay waits for it before dropping
  assign replay_decide = replay_first && (stop_q || replay_new || (replay_pos_valid && !pos_at(
      replay_pos
  ) && !frame_valid_i));
  assign replay_window = pos_in_window(replay_pos, bar_q ? bar_span_q : '0);

  always_comb begin
    replay_to_hold = 1'b0;
    replay_drop    = 1'b0;
    replay_refuse  = 1'b0;
    if (replay_decide) begin
      if (stop_q || (!replay_new && pos_before(replay_pos))) begin
        replay_drop = 1'b1;
      end else if (replay_new || !replay_window) begin
        replay_drop   = !lane_refuse;
        replay_refuse = !lane_refuse;
      end else begin
        replay_to_hold = 1'b1;
        replay_drop    = hold_replay_refuse_i && !lane_refuse;
        replay_refuse  = hold_replay_refuse_i && !lane_refuse;
      end
      // The new session's gaps are listed again, never the old one's
      if (draining_q && !replay_new) begin
        replay_refuse = 1'b0;
      end
    end
  end

  assign hold_replay_valid_o = replay_valid && ((replay_route_q == ROUTE_HOLD) || replay_to_hold);
  assign hold_replay_o = replay_beat;
  assign hold_replay_window_o = replay_window;

  always_comb begin
    unique case (replay_route_q)
      ROUTE_HOLD:   replay_ready = hold_replay_ready_i;
      ROUTE_OUTPUT: replay_ready = 1'b1;
      ROUTE_DROP:   replay_ready = 1'b1;
      default: begin
        replay_ready = (start == SEL_REPLAY) || replay_drop ||
            (replay_to_hold && !hold_replay_refuse_i && hold_replay_ready_i);
      end
    endcase
  end

  assign replay_take = replay_valid && replay_ready;

  // Spill lane head: output at next, discarded below it
  logic spill_discard;
  logic spill_take;

  assign spill_discard = spill_valid && spill_beat.first && (spill_route_q == ROUTE_NONE) &&
      (stop_q || (!spill_new && spill_pos_valid && pos_before(
      spill_pos
  )));

  always_comb begin
    unique case (spill_route_q)
      ROUTE_OUTPUT: spill_ready = 1'b1;
      ROUTE_DROP:   spill_ready = 1'b1;
      default:      spill_ready = (start == SEL_SPILL) || spill_discard;
    endcase
  end

  assign spill_take = spill_valid && spill_ready;

  // Hold drain beats belong to the channel
  assign hold_drain_ready_o = (start == SEL_HOLD) || (chan_q == SEL_HOLD);

  // Output beat of this cycle
  logic      [      MSG_WIDTH-1:0] chan_data;
  logic                            chan_last;
  logic                            chan_beat_valid;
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
        chan_data       = hold_drain_i.data;
        chan_last       = hold_drain_i.last;
        chan_beat_valid = hold_drain_valid_i;
      end
      SEL_SPILL: begin
        chan_data       = spill_beat.data;
        chan_last       = spill_beat.last;
        chan_beat_valid = spill_valid;
      end
      SEL_REPLAY: begin
        chan_data       = replay_beat.data;
        chan_last       = replay_beat.last;
        chan_beat_valid = replay_valid;
      end
      default: begin
        chan_data       = start_beat.data;
        chan_last       = start_beat.last;
        chan_beat_valid = 1'b0;
      end
    endcase
  end

  assign beat_out = (start != SEL_NONE) || chan_beat_valid;

  always_comb begin
    if (start != SEL_NONE) begin
      beat_bytes = start_beat.desc.len;
      beat_desc  = mark_source(start_beat.desc, start);
      beat_left  = msg_beats(start_beat.desc.len) - 1'b1;
    end else begin
      beat_bytes = chan_bytes_q;
      beat_desc  = chan_desc_q;
      beat_left  = chan_left_q - 1'b1;
    end
  end

  logic                      beat_last;
  logic      [MSG_WIDTH-1:0] beat_data;
  out_item_t                 out_q_next_item;
  logic                      record_out;
  logic                      frame_record;

  assign beat_data = (start != SEL_NONE) ? start_beat.data : chan_data;
  assign beat_last = (start != SEL_NONE) ? start_beat.last : chan_last;
  assign reclaim   = (beat_out && beat_last) ? beat_left : '0;

  always_comb begin
    out_q_next_item = '0;
    if (resolve_take) begin
      out_q_next_item = resolve_item_q;
    end else if (record_take) begin
      out_q_next_item = record_item;
    end else begin
      out_q_next_item.kind = REC_MESSAGE;
      out_q_next_item.last = beat_last;
      out_q_next_item.keep = keep_of(beat_bytes);
      out_q_next_item.data = beat_data;
      out_q_next_item.desc = beat_desc;
    end
  end

  assign frame_record = fe_take && fe_bar;
  assign record_out   = resolve_take || record_take;

  // Move next
  seq_half_t join_hi;

  assign join_hi = join_first_i[SEQ_WIDTH-1:SEQ_HALF];
  assign next_step = (start != SEL_NONE) || skip_take;
  assign next_load = join_i || rejoin || (frame_record && !frame_i.commit) || (record_take && jump);

  always_comb begin
    if (join_i) begin
      load_value    = join_first_i;
      load_hi_plus  = join_hi + 1'b1;
      load_hi_minus = join_hi - 1'b1;
    end else if (rejoin) begin
      load_value    = new_first_q;
      load_hi_plus  = new_plus_q;
      load_hi_minus = new_minus_q;
    end else if (record_take && jump) begin
      load_value    = jump_value;
      load_hi_plus  = jump_hi_plus;
      load_hi_minus = jump_hi_minus;
    end else begin
      load_value    = bar_first_q;
      load_hi_plus  = bar_first_plus_q;
      load_hi_minus = bar_first_minus_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q          <= '0;
      next_hi_plus_q  <= seq_half_t'(1);
      next_hi_minus_q <= '1;
    end else if (next_load) begin
      next_q          <= load_value;
      next_hi_plus_q  <= load_hi_plus;
      next_hi_minus_q <= load_hi_minus;
    end else if (next_step) begin
      if (&next_q[SEQ_HALF-1:0]) begin
        next_q          <= {next_hi_plus_q, {SEQ_HALF{1'b0}}};
        next_hi_plus_q  <= next_hi_plus_q + 1'b1;
        next_hi_minus_q <= next_q[SEQ_WIDTH-1:SEQ_HALF];
      end else begin
        next_q[SEQ_HALF-1:0] <= next_q[SEQ_HALF-1:0] + 1'b1;
      end
    end
  end

  // Mode
  always_comb begin
    mode_d = mode_q;
    if (live_to_lane && live_take && (mode_q == MODE_CUT_THROUGH)) begin
      mode_d = MODE_HOLDING;
    end
    if ((start == SEL_LIVE) && (mode_q == MODE_HOLDING) && switch_ok) begin
      mode_d = MODE_CUT_THROUGH;
    end
    if (lane_to_spill) begin
      mode_d = MODE_SPILLING;
    end else if ((lane_decide && lane_leave_spill && lane_take) || quiet_leave_spill) begin
      mode_d = MODE_HOLDING;
    end
    if (fe_retract && (mode_q == MODE_CUT_THROUGH)) begin
      mode_d = MODE_HOLDING;
    end
    if (join_i || change_i || draining_q) begin
      mode_d = MODE_SPILLING;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= MODE_CUT_THROUGH;
    end else begin
      mode_q <= mode_d;
    end
  end

  // Routes of messages in progress
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_route_q   <= ROUTE_NONE;
      lane_route_q   <= ROUTE_NONE;
      replay_route_q <= ROUTE_NONE;
      spill_route_q  <= ROUTE_NONE;
    end else begin
      if (live_take) begin
        if (live_i.last) begin
          live_route_q <= ROUTE_NONE;
        end else if (live_i.first) begin
          live_route_q <= (start == SEL_LIVE) ? ROUTE_OUTPUT : (stop_q ? ROUTE_DROP : ROUTE_LANE);
        end
      end

      if (lane_take && lane_beat.last) begin
        lane_route_q <= ROUTE_NONE;
      end else if (lane_take || lane_to_spill) begin
        lane_route_q <= lane_dest;
      end

      if (replay_take) begin
        if (replay_beat.last) begin
          replay_route_q <= ROUTE_NONE;
        end else if (replay_route_q == ROUTE_NONE) begin
          replay_route_q <= (start == SEL_REPLAY) ? ROUTE_OUTPUT :
              (replay_drop ? ROUTE_DROP : ROUTE_HOLD);
        end
      end

      if (spill_take) begin
        if (spill_beat.last) begin
          spill_route_q <= ROUTE_NONE;
        end else if (spill_route_q == ROUTE_NONE) begin
          spill_route_q <= (start == SEL_SPILL) ? ROUTE_OUTPUT : ROUTE_DROP;
        end
      end
    end
  end

  // Output channel, credits and the output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_q       <= SEL_NONE;
      chan_bytes_q <= '0;
      chan_left_q  <= '0;
      credit_q     <= CreditFull;
      out_valid_q  <= 1'b0;
    end else begin
      credit_q <= credit_q + credit_t'(out_pop_i) + credit_t'(reclaim) -
          ((start != SEL_NONE) ? credit_t'(msg_beats(
          start_beat.desc.len
      )) : '0) - credit_t'(record_out);
      out_valid_q <= record_out || beat_out;
      if (beat_out) begin
        chan_bytes_q <= (beat_bytes > msg_len_t'(MSG_KEEP_WIDTH)) ?
            beat_bytes - msg_len_t'(MSG_KEEP_WIDTH) : '0;
        chan_left_q <= beat_left;
        chan_q <= beat_last ? SEL_NONE : ((start != SEL_NONE) ? start : chan_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (record_out || beat_out) begin
      out_q <= out_q_next_item;
    end
    if (start != SEL_NONE) begin
      chan_desc_q <= beat_desc;
    end
  end

  // Close the output to other frames from the first speculative message to its resolution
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
    end else if (frame_record) begin
      bar_q <= 1'b0;
    end else if ((start != SEL_NONE) && bar_q) begin
      bar_last_q <= next_q;
      bar_span_q <= (bar_span_q == SpanMax) ? bar_span_q : bar_span_q + 1'b1;
    end else if (start_spec) begin
      bar_q             <= 1'b1;
      bar_source_q      <= start_beat.desc.source;
      bar_frame_q       <= start_beat.desc.frame;
      bar_first_q       <= next_q;
      bar_first_plus_q  <= next_hi_plus_q;
      bar_first_minus_q <= next_hi_minus_q;
      bar_last_q        <= next_q;
      bar_span_q        <= span_t'(1);
      bar_time_q        <= start_beat.desc.ingress_time;
    end
  end

  // Record of the resolved frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resolve_pending_q <= 1'b0;
    end else if (join_i) begin
      resolve_pending_q <= 1'b0;
    end else if (frame_record) begin
      resolve_pending_q <= 1'b1;
    end else if (resolve_take) begin
      resolve_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (frame_record) begin
      resolve_item_q                   <= '0;
      resolve_item_q.kind              <= frame_i.commit ? REC_COMMIT : REC_RETRACT;
      resolve_item_q.last              <= 1'b1;
      resolve_item_q.keep              <= '1;
      resolve_item_q.desc.seq          <= bar_first_q;
      resolve_item_q.desc.source       <= bar_source_q;
      resolve_item_q.desc.frame        <= bar_frame_q;
      resolve_item_q.desc.ingress_time <= bar_time_q;
      resolve_item_q.desc.epoch        <= epoch_q;
      resolve_item_q.range_last        <= bar_last_q;
    end
  end

  // Open live frame, the mark and spill accounting
  logic open_start;
  logic lane_first_take;
  logic lane_spill_first;

  assign open_start = live_take && live_i.first && live_i.desc.flags.speculative && !stop_q;
  assign lane_first_take = lane_take && lane_beat.first;
  assign lane_spill_first = lane_first_take && (lane_dest == ROUTE_SPILL);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q             <= 1'b0;
      open_source_q      <= SRC_LINE_A;
      open_frame_q       <= '0;
      lane_open_q        <= 1'b0;
      lane_open_source_q <= SRC_LINE_A;
      lane_open_frame_q  <= '0;
      mark_q             <= '0;
      mark_commit_q      <= '0;
      spill_held_q       <= '0;
      spill_open_q       <= '0;
    end else if (join_i) begin
      open_q        <= 1'b0;
      lane_open_q   <= 1'b0;
      mark_q        <= join_first_i;
      mark_commit_q <= join_first_i;
      spill_open_q  <= '0;
    end else if (change_i) begin
      // The new session starts at 1 and every live message of it is spilled during the drain
      mark_q        <= '0;
      mark_commit_q <= '0;
    end else begin
      if (fe_take && fe_open) begin
        open_q <= 1'b0;
      end else if (open_start) begin
        open_q        <= 1'b1;
        open_source_q <= live_i.desc.source;
        open_frame_q  <= live_i.desc.frame;
      end

      // The frame open at the lane head marks the live frame boundaries for the spill
      if (fe_take) begin
        lane_open_q <= 1'b0;
      end else if (lane_first_take && lane_beat.desc.flags.speculative) begin
        lane_open_q        <= 1'b1;
        lane_open_source_q <= lane_beat.desc.source;
        lane_open_frame_q  <= lane_beat.desc.frame;
      end

      if (fe_retract) begin
        mark_q <= mark_commit_q;
      end else if (lane_first_take && lane_above) begin
        mark_q <= lane_beat.desc.seq;
      end
      if (fe_take && !fe_retract) begin
        mark_commit_q <= mark_q;
      end

      if (stop_q) begin
        spill_held_q <= '0;
      end else begin
        // A message the full ring dropped is counted out as next steps over it
        spill_held_q <= spill_held_q + 32'(lane_spill_first) -
            32'((start == SEL_SPILL) || spill_discard) - (fe_retract ? spill_open_q : '0) -
            32'(skip_take && spill_step && (spill_held_q > 32'(spill_discard)));
      end
      if (fe_take) begin
        spill_open_q <= '0;
      end else if (lane_spill_first && lane_beat.desc.flags.speculative) begin
        spill_open_q <= spill_open_q + 1'b1;
      end
    end
  end

  // Drain of the old session after a session change. Its sequences from next to one below its
  // head are stepped through as one declared loss, and the new session starts once next has
  // reached that head with nothing of the old session left on the output.
  logic head_reached;

  assign head_reached = head_pos_valid_q && !below_head;
  assign drain_hand = (drain_q == DRAIN_RANGE) && head_pos_valid_q && below_head && loss_ready &&
      alive_q;
  assign rejoin = (drain_q == DRAIN_STEP) && head_reached && !record_busy && chan_free && !bar_q &&
      !resolve_pending_q && hold_empty_i && !fe_take;
  assign record_loss_valid = drain_hand || (loss_valid_i && alive_q && !draining_q);
  assign record_loss = drain_hand ? '{first: next_q, last: old_last_q} : loss_i;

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
          if (drain_hand || head_reached) drain_q <= DRAIN_STEP;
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

  // The live lane follows the new session from the cycle after the change
  assign lane_next = draining_q ? new_first_q : next_q;
  assign lane_next_plus = draining_q ? new_plus_q : next_hi_plus_q;
  assign lane_next_minus = draining_q ? new_minus_q : next_hi_minus_q;
  assign lane_next_step = next_step && !draining_q;
  assign lane_next_load = next_load || (drain_q == DRAIN_LOW);

  // Events to the hold and the spill
  assign hold_step_o = next_step;
  assign hold_load_o = next_load;
  assign hold_commit_o = fe_take && fe_open && frame_i.commit;
  assign hold_retract_o = fe_retract;

  // Discard the hold once nothing is written to it or read from it
  assign hold_flush = flush_pending_q && (chan_q != SEL_HOLD) && hold_live_idle_i &&
      !hold_busy_i && (lane_route_q != ROUTE_HOLD) && (replay_route_q != ROUTE_HOLD) &&
      !hold_live_valid_o && !hold_replay_valid_o && !fe_take;
  assign hold_flush_o = hold_flush;
  assign end_sent = record_take && (record_item.kind == REC_END_OF_SESSION);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_frame_valid_o   <= 1'b0;
      spill_frame_o         <= '0;
      refuse_valid_o        <= 1'b0;
      refuse_seq_o          <= '0;
      retract_event_o       <= 1'b0;
      end_sent_o            <= 1'b0;
      loss_event_o          <= 1'b0;
      replay_drop_event_o   <= 1'b0;
      replay_refuse_event_o <= 1'b0;
      replay_copy_event_o   <= 1'b0;
    end else begin
      spill_frame_valid_o <= fe_take;
      if (fe_take) begin
        spill_frame_o <= frame_i;
      end
      refuse_valid_o <= (lane_refuse && lane_take) || (replay_refuse && replay_take);
      if (lane_refuse) begin
        refuse_seq_o <= lane_beat.desc.seq;
      end else if (replay_refuse && replay_take) begin
        refuse_seq_o <= replay_beat.desc.seq;
      end
      retract_event_o <= resolve_take && (resolve_item_q.kind == REC_RETRACT);
      loss_event_o <= record_take && (record_item.kind == REC_LOSS);
      end_sent_o <= end_sent;
      replay_drop_event_o <= replay_take && replay_drop && !replay_to_hold && !stop_q;
      replay_refuse_event_o <= replay_take && replay_refuse && replay_to_hold;
      replay_copy_event_o <= replay_take && replay_drop && !replay_refuse && !stop_q;
    end
  end

  assign idle_o = stop_q && !flush_pending_q && hold_empty_i && chan_free && !bar_q &&
      !resolve_pending_q && (credit_q == CreditFull) && lane_empty &&
      (lane_route_q == ROUTE_NONE) && (live_route_q == ROUTE_NONE) && !spill_skid_busy;

  assign out_valid_o = out_valid_q;
  assign out_o = out_q;
  assign next_o = draining_q ? new_first_q : next_q;
  assign draining_o = draining_q;
  assign next_skip_o = skip_armed_q && !draining_q;
  assign hold_next_o = next_q;
  assign mode_o = mode_q;
  assign spill_publish_o = mode_q != MODE_SPILLING;

  // Checks
`ifndef SYNTHESIS
  seq_t check_next_q;
  logic check_valid_q;

  // Track the output sequence independently of next
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
      check_next_q  <= '0;
    end else if (join_i) begin
      check_valid_q <= 1'b1;
      check_next_q  <= join_first_i;
    end else if (rejoin) begin
      check_next_q <= new_first_q;
    end else if (resolve_take && (resolve_item_q.kind == REC_RETRACT)) begin
      check_next_q <= resolve_item_q.desc.seq;
    end else if (record_take && (record_item.kind == REC_LOSS)) begin
      check_next_q <= record_item.range_last + 1'b1;
    end else if (start != SEL_NONE) begin
      check_next_q <= start_beat.desc.seq + 1'b1;
    end
  end

  `GFH_ASSERT(
      loss_at_next,
      record_take && (record_item.kind == REC_LOSS) && check_valid_q |-> (record_item.desc.seq == check_next_q))
  `GFH_ASSERT(output_consecutive,
              (start != SEL_NONE) && check_valid_q |-> (start_beat.desc.seq == check_next_q))
`endif
  `GFH_ASSERT(output_at_next, (start != SEL_NONE) |-> (start_beat.desc.seq == next_q))
  // Only the open frame's messages follow a speculative message until its resolution
  `GFH_ASSERT(
      only_open_frame_follows,
      bar_q |-> !record_take && !skip_take && ((start == SEL_NONE) || (start_spec && (start_beat.desc.source == bar_source_q) && (start_beat.desc.frame == bar_frame_q))))
  `GFH_ASSERT(record_at_boundary, record_out |-> chan_free)
  `GFH_ASSERT(resolve_first, (start != SEL_NONE) || record_take |-> !resolve_pending_q)
  `GFH_ASSERT(start_is_first, (start != SEL_NONE) |-> start_beat.first)
  `GFH_ASSERT(barrier_in_open_frame,
              bar_q |-> open_q && (open_source_q == bar_source_q) && (open_frame_q == bar_frame_q))
  `GFH_ASSERT(credit_bound, credit_q <= CreditFull)
  `GFH_ASSERT(one_start, (start != SEL_NONE) |-> !fe_take)
  `GFH_ASSERT(channel_owner, chan_beat_valid |-> (start == SEL_NONE))
  `GFH_ASSERT(spill_count_sane,
              (spill_held_q == '0) && !stop_q |-> !(spill_discard || (start == SEL_SPILL)))
  `GFH_ASSERT(nothing_starts_stopped, stop_q |-> (start == SEL_NONE) && !record_take && !skip_take)
  `GFH_ASSERT(flush_when_quiet, hold_flush |-> !hold_live_valid_o && !hold_replay_valid_o)
  `GFH_ASSERT(
      one_open_frame,
      live_take && live_i.first && live_i.desc.flags.speculative && open_q |-> (live_i.desc.source == open_source_q) && (live_i.desc.frame == open_frame_q))
  `GFH_ASSERT(live_first_expected, live_valid_i && (live_route_q == ROUTE_NONE) |-> live_i.first)
  `GFH_ASSERT(live_never_below, lane_decide |-> !pos_before(lane_pos))
  // Only the old session leaves while it drains
  `GFH_ASSERT(drain_keeps_old,
              draining_q && (start != SEL_NONE) |-> start_beat.desc.epoch == epoch_q)
  `GFH_ASSERT(mode_legal, mode_q inside {MODE_CUT_THROUGH, MODE_HOLDING, MODE_SPILLING})
  `GFH_ASSERT_HANDSHAKE(live_stable, live_valid_i, live_ready_o, live_i)
  `GFH_ASSERT_HANDSHAKE(frame_stable, frame_valid_i, frame_ready_o, frame_i)
  `GFH_ASSERT_HANDSHAKE(spill_write_stable, spill_wr_valid_o, spill_wr_ready_i, spill_wr_o)
  `GFH_ASSERT_KNOWN(valid_known, {live_ready_o, frame_ready_o, out_valid_o, spill_wr_valid_o,
                                  hold_live_valid_o, hold_replay_valid_o})

endmodule
