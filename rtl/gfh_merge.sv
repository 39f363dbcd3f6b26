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
    input  logic                  hold_live_stored_i,
    output msg_beat_t             hold_live_o,
    output logic                  hold_live_window_o,
    output msg_desc_t             hold_live_ahead_o,
    output logic                  hold_live_moved_o,
    output logic                  hold_replay_valid_o,
    input  logic                  hold_replay_ready_i,
    input  logic                  hold_replay_refuse_i,
    input  logic                  hold_replay_stored_i,
    output msg_beat_t             hold_replay_o,
    output logic                  hold_replay_window_o,
    output msg_desc_t             hold_replay_ahead_o,
    output logic                  hold_replay_moved_o,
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
    input  epoch_t                spill_loss_epoch_i,
    input  spill_total_t          spill_discarded_i,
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
    output logic                  replay_copy_event_o,
    output logic [1:0]            lane_copy_event_o
);

  `include "gfh_assert.svh"
  `include "gfh_merge_pos.svh"

  typedef logic [OUT_CREDIT_WIDTH-1:0] credit_t;
  typedef logic [HOLD_INDEX_WIDTH:0] span_t;
  typedef logic [HOLD_INDEX_WIDTH-1:0] hold_index_t;
  typedef logic [MSG_BEATS_WIDTH-1:0] left_t;

  localparam credit_t CreditFull = credit_t'(OUT_CAPACITY);

  // Sequence state
  seq_t                 next_q;
  seq_half_t            next_hi_plus_q;
  seq_half_t            next_hi_minus_q;
  logic                 next_step;
  logic                 next_load;
  mode_e                mode_q;
  mode_e                mode_d;
  epoch_t               epoch_q;

  // Session drain
  logic                 draining_q;
  logic                 draining_d;
  seq_t                 new_first_d;
  seq_t                 next_out;
  seq_t                 old_last_q;
  seq_t                 new_first_q;
  seq_half_t            new_plus_q;
  seq_half_t            new_minus_q;
  logic                 drain_hand;
  logic                 drain_lane_load;
  logic                 drain_settled;
  logic                 rejoin;
  logic                 rejoin_due;
  logic                 rejoin_start;
  logic                 drain_base;
  seq_pos_t             head_pos_q;
  logic                 head_pos_valid_q;
  logic                 below_head;
  seq_t                 lane_next;
  seq_half_t            lane_next_plus;
  seq_half_t            lane_next_minus;
  logic                 lane_next_step;
  logic                 lane_next_load;

  // Output channel and open run
  merge_source_e        chan_q;
  credit_t              credit_q;
  logic                 bar_q;
  source_e              bar_source_q;
  frame_id_t            bar_frame_q;
  seq_t                 bar_first_q;
  seq_half_t            bar_first_plus_q;
  seq_half_t            bar_first_minus_q;
  span_t                bar_span_q;
  logic                 resolve_pending_q;
  logic                 resolve_retract;
  seq_t                 resolve_seq;

  // Open live frames
  logic                 open_q;
  source_e              open_source_q;
  frame_id_t            open_frame_q;
  logic                 lane_open_q;
  source_e              lane_open_source_q;
  frame_id_t            lane_open_frame_q;
  seq_t                 mark_q;
  seq_t                 mark_commit_q;
  logic          [31:0] spill_held_q;
  logic          [31:0] spill_open_q;
  spill_total_t         spill_discarded_q;
  logic          [31:0] spill_lost_q;
  logic                 spill_lost_step_q;

  // Cut of the open frame's message to hold
  logic                 cut_seen;
  hold_index_t          hold_index;
  hold_index_t          hold_index_q;
  logic                 cut_valid_q;
  hold_index_t          cut_index_q;
  left_t                cut_left_q;
  logic          [ 3:0] cut_tail_q;

  // Routes
  merge_route_e         live_route_q;
  merge_route_e         lane_route_q;
  merge_route_e         replay_route_q;
  merge_route_e         spill_route_q;
  logic                 live_take;
  logic                 live_to_lane;
  logic                 lane_take;
  logic                 lane_to_spill;
  logic                 lane_refuse;
  logic                 lane_copy;
  merge_route_e         lane_dest;
  logic                 leave_spill;
  logic                 replay_take;
  logic                 replay_to_hold;
  logic                 replay_drop;
  logic                 replay_refuse;
  logic                 replay_copy;
  logic                 spill_discard;
  logic                 spill_skid_busy;

  // Lanes
  logic                 lane_in_valid;
  logic                 lane_in_ready;
  logic                 lane_valid;
  logic                 lane_ready;
  msg_beat_t            lane_beat;
  seq_pos_t             lane_pos;
  logic                 lane_pos_valid;
  logic                 lane_above;
  logic                 lane_empty;
  logic                 lane_cut;
  left_t                lane_cut_left;
  logic                 replay_valid;
  logic                 replay_ready;
  msg_beat_t            replay_beat;
  seq_pos_t             replay_pos;
  logic                 replay_pos_valid;
  logic                 replay_empty;
  logic                 spill_valid;
  logic                 spill_ready;
  msg_beat_t            spill_beat;
  seq_pos_t             spill_pos;
  logic                 spill_pos_valid;
  logic                 spill_empty;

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
      .out_cut_o       (lane_cut),
      .out_cut_left_o  (lane_cut_left),
      .out_pos_o       (lane_pos),
      .out_pos_valid_o (lane_pos_valid),
      .out_above_mark_o(lane_above),
      .out_ahead_o     (hold_live_ahead_o),
      .out_moved_o     (hold_live_moved_o),
      .next_i          (lane_next),
      .next_hi_plus_i  (lane_next_plus),
      .next_hi_minus_i (lane_next_minus),
      .next_step_i     (lane_next_step),
      .next_load_i     (lane_next_load),
      .mark_i          (mark_q),
      .empty_o         (lane_empty)
  );

  // Wake a cycle after reset
  logic alive_q;
  logic replay_stage_ready;
  logic replay_in_valid;
  logic replay_in_ready;
  msg_beat_t replay_in;
  logic replay_lane_empty;
  logic spill_in_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign replay_ready_o   = replay_stage_ready && alive_q;
  assign spill_rd_ready_o = spill_in_ready && alive_q;

  // Stop after a leave or the end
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

  // Register the replay beat ahead of its lane, so that the head named to hold leaves a
  // register. Straight from the port, which keeps the 500 ps budget, that path had 150 ps.
  gfh_skid #(
      .WIDTH($bits(msg_beat_t))
  ) u_replay_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (replay_valid_i && alive_q),
      .in_ready_o (replay_stage_ready),
      .in_data_i  (replay_i),
      .out_valid_o(replay_in_valid),
      .out_ready_i(replay_in_ready),
      .out_data_o (replay_in)
  );

  assign replay_empty = replay_lane_empty && !replay_in_valid;

  gfh_merge_lane u_replay_lane (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .in_valid_i      (replay_in_valid),
      .in_ready_o      (replay_in_ready),
      .in_i            (replay_in),
      .out_valid_o     (replay_valid),
      .out_ready_i     (replay_ready),
      .out_o           (replay_beat),
      .out_cut_o       (),
      .out_cut_left_o  (),
      .out_pos_o       (replay_pos),
      .out_pos_valid_o (replay_pos_valid),
      .out_above_mark_o(),
      .out_ahead_o     (hold_replay_ahead_o),
      .out_moved_o     (hold_replay_moved_o),
      .next_i          (next_q),
      .next_hi_plus_i  (next_hi_plus_q),
      .next_hi_minus_i (next_hi_minus_q),
      .next_step_i     (next_step),
      .next_load_i     (next_load),
      .mark_i          ('0),
      .empty_o         (replay_lane_empty)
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
      .out_cut_o       (),
      .out_cut_left_o  (),
      .out_pos_o       (spill_pos),
      .out_pos_valid_o (spill_pos_valid),
      .out_above_mark_o(),
      .out_ahead_o     (),
      .out_moved_o     (),
      .next_i          (next_q),
      .next_hi_plus_i  (next_hi_plus_q),
      .next_hi_minus_i (next_hi_minus_q),
      .next_step_i     (next_step),
      .next_load_i     (next_load),
      .mark_i          ('0),
      .empty_o         (spill_empty)
  );

  // Take a frame event once nothing of its frame is still moving. A COMMIT or RETRACT then
  // waits in the output unit for room, so an output stall never holds up the live stream.
  // Starts, records and skips already wait out a pending resolve, so they test fe_arrive and
  // keep the frame compare of fe_take off the step of next.
  logic fe_quiet;
  logic fe_bar;
  logic fe_open;
  logic fe_arrive;
  logic fe_take;
  logic fe_retract;
  logic frame_record;
  logic stored_empty;
  logic chan_free;
  logic spill_drained;

  // Register the live write idle of hold at the port. A beat sent to hold in the cycle before
  // can make hold busy before the register shows it, so that cycle counts as busy.
  logic hold_idle_q;
  logic hold_sent_q;
  logic hold_live_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_idle_q <= 1'b0;
      hold_sent_q <= 1'b0;
    end else begin
      hold_idle_q <= hold_live_idle_i;
      hold_sent_q <= hold_live_valid_o && hold_live_ready_i;
    end
  end

  assign hold_live_idle = hold_idle_q && !hold_sent_q;

  assign chan_free = chan_q == SEL_NONE;
  assign spill_drained = (spill_held_q == '0) && spill_empty;
  assign stored_empty = hold_empty_i && spill_drained;
  assign fe_quiet = (live_route_q == ROUTE_NONE) && lane_empty && (lane_route_q == ROUTE_NONE) &&
      !spill_skid_busy && hold_live_idle && !hold_busy_i && chan_free;
  assign fe_bar = bar_q && (frame_i.source == bar_source_q) && (frame_i.frame == bar_frame_q);
  assign fe_open = open_q && (frame_i.source == open_source_q) && (frame_i.frame == open_frame_q);
  assign fe_arrive = frame_valid_i && alive_q && fe_quiet;
  assign fe_take = fe_arrive && !(fe_bar && resolve_pending_q);
  assign fe_retract = fe_take && fe_open && !frame_i.commit;
  assign frame_ready_o = fe_take;
  assign frame_record = fe_take && fe_bar;

  // Give the sequencer next back as soon as the open run's frame fails. The event itself waits
  // for a record from hold to leave, which can take longer than the sequencer allows.
  logic fe_back;

  assign fe_back = frame_valid_i && alive_q && fe_bar && !frame_i.commit;

  // Test the room for a whole message against its length directly, without counting its beats
  function automatic logic credit_fits(msg_len_t len);
    return (len == '0) ? (credit_q != '0) :
        ({credit_q, 4'b0000} >= (OUT_CREDIT_WIDTH + 4)'(len));
  endfunction

  // Find candidates at next
  logic          live_new;
  logic          live_cut;
  logic          live_bar_ok;
  logic          switch_ok;
  logic          cut_allowed;
  logic          hold_cand;
  logic          spill_cand;
  logic          spill_at_next;
  logic          replay_cand;
  merge_source_e start;
  msg_beat_t     start_beat;
  logic          start_spec;
  logic          spill_new;
  logic          replay_new;
  logic          lane_new;

  // Mark new session messages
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
      !hold_has_next_i && credit_fits(live_i.desc.len);

  assign hold_cand = hold_drain_valid_i && hold_drain_i.first && (hold_drain_i.desc.seq == next_q) &&
      (!bar_q || hold_drain_i.desc.flags.speculative) &&
      !(cut_valid_q && hold_drain_i.desc.flags.speculative) && credit_fits(hold_drain_i.desc.len);
  assign spill_at_next = spill_valid && spill_beat.first && (spill_route_q == ROUTE_NONE) &&
      !spill_new && spill_pos_valid && pos_at(
      spill_pos
  );
  assign spill_cand = spill_at_next && !bar_q && !hold_has_next_i &&
      credit_fits(spill_beat.desc.len);
  assign replay_cand = replay_valid && replay_beat.first && (replay_route_q == ROUTE_NONE) &&
      !replay_new && replay_pos_valid && pos_at(
      replay_pos
  ) && !bar_q && !hold_has_next_i && !frame_valid_i && credit_fits(replay_beat.desc.len);

  // Messages taken from the lane
  logic        open_start;
  logic        lane_first_take;
  logic        lane_spill_first;

  // Recovery records
  logic        record_valid;
  logic        record_due;
  logic        record_run;
  logic        record_room;
  logic        record_bar;
  logic        record_in_range;
  logic        jump_now;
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

  // Count the ring dry only after DryCycles quiet cycles, because its front takes a few cycles
  // to count a message. A dry ring has delivered all it stored, so the rest was dropped.
  localparam int unsigned DryCycles = 8;

  logic [3:0] dry_count_q;
  logic       spill_dry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dry_count_q <= '0;
      spill_dry_q <= 1'b0;
    end else if ((spill_count_i != '0) || !spill_empty || spill_skid_busy || spill_rd_valid_i) begin
      dry_count_q <= '0;
      spill_dry_q <= 1'b0;
    end else if (dry_count_q != 4'(DryCycles)) begin
      dry_count_q <= dry_count_q + 1'b1;
    end else begin
      spill_dry_q <= 1'b1;
    end
  end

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
  // Count only the old session's stores during the drain, since the new session's live messages
  // keep flowing. Pass a whole range at once only while no line holds or is answering a fill,
  // because the sequencer is not told of the jump in advance.
  assign quiet = hold_empty_i && replay_empty && !claim_wait_i && !query_busy_i && (draining_q ?
      (spill_drained || (spill_valid && spill_beat.first && spill_new)) :
      (spill_drained && lane_empty && (lane_route_q == ROUTE_NONE) &&
      (live_route_q == ROUTE_NONE) && !live_valid_i));
  // Weigh a start against the record without the candidates. A held run goes out ahead of any
  // candidate, so a start is barred whenever a run is open and a record could be taken.
  assign record_room = chan_free && !fe_arrive && !bar_q && !resolve_pending_q && !stop_q &&
      (credit_q != '0);
  assign record_take = record_room && (record_due || jump_now || (record_run && candidate));
  assign record_bar = record_room && (record_due || record_run);

  // Work out the jump here as well, so the start and the load of next see it without the
  // fanout of the record fields
  assign jump_now = record_in_range && quiet && missing;

  // Step over an unclaimed sequence only a cycle after announcing it to the sequencer, which
  // from then takes a copy of it as below next. A fill claimed in the cycle before the
  // announcement shows in claim_wait_i and holds the step back.
  logic skip_ok;
  logic skip_armed_q;

  assign skip_ok = skip && chan_free && !fe_arrive && !(record_room && (record_due || jump_now)) &&
      !candidate && !bar_q && !resolve_pending_q && !stop_q && !rejoin_start && !claim_wait_i;
  assign skip_take = skip_armed_q && skip_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_armed_q <= 1'b0;
    end else begin
      skip_armed_q <= skip_ok && !skip_armed_q && !next_step && !next_load;
    end
  end

  // Find the end of a spill run
  logic spill_beyond;
  logic spill_step;

  assign spill_beyond = (spill_valid && spill_beat.first && (spill_route_q == ROUTE_NONE) &&
                         spill_pos_valid && !pos_at(
      spill_pos
  ) && !pos_before(
      spill_pos
  )) || ((spill_held_q == '0) && !hold_empty_i) || (spill_dry_q && below_head);

  // Session event against next
  localparam int unsigned NextValues = 6;

  seq_t                  event_seq_d;
  logic [NextValues-1:0] event_match;
  logic [NextValues-1:0] next_pick;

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
      .spill_loss_epoch_i(spill_loss_epoch_i),
      .spill_beyond_i    (spill_beyond),
      .spill_write_i     (lane_spill_first),
      .spill_write_seq_i (lane_beat.desc.seq),
      .spill_write_epoch_i(lane_beat.desc.epoch),
      .rejoin_i          (rejoin),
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
      .event_seq_d_o     (event_seq_d),
      .next_match_i      (event_match),
      .next_pick_i       (next_pick),
      .candidate_i       (candidate),
      .spill_at_next_i   (spill_at_next),
      .missing_i         (missing),
      .quiet_i           (quiet),
      .record_valid_o    (record_valid),
      .record_due_o      (record_due),
      .run_o             (record_run),
      .in_range_o        (record_in_range),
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

  // Start the next message
  logic start_ok;
  logic start_live;
  logic start_hold;
  logic start_spill;
  logic start_replay;

  // A jump needs nothing at next, which rules out a live, hold or replay candidate by their own
  // terms, so only the spill candidate waits for it
  assign start_ok = chan_free && !fe_arrive && !record_bar && !resolve_pending_q && !stop_q &&
      !rejoin_start;
  assign start_live = start_ok && live_cut;
  assign start_hold = start_ok && !live_cut && hold_cand;
  assign start_spill = start_ok && !(record_room && jump_now) && !live_cut && !hold_cand &&
      spill_cand;
  assign start_replay = start_ok && !live_cut && !hold_cand && !spill_cand && replay_cand;

  always_comb begin
    start = SEL_NONE;
    if (start_live) begin
      start = SEL_LIVE;
    end else if (start_hold) begin
      start = SEL_HOLD;
    end else if (start_spill) begin
      start = SEL_SPILL;
    end else if (start_replay) begin
      start = SEL_REPLAY;
    end
  end

  // Select with the one-hot starts, so the beat does not wait for the encoded choice
  assign start_beat = ({$bits(msg_beat_t){start_live}} & live_i) |
      ({$bits(msg_beat_t){start_hold}} & hold_drain_i) |
      ({$bits(msg_beat_t){start_spill}} & spill_beat) |
      ({$bits(msg_beat_t){!start_live && !start_hold && !start_spill}} & replay_beat);

  assign start_spec = start_beat.desc.flags.speculative &&
      ((start == SEL_LIVE) || (start == SEL_HOLD));

  logic hold_replay_kept;
  logic hold_replay_new;

  gfh_merge_steer u_steer (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .alive_i             (alive_q),
      .stop_i              (stop_q),
      .draining_i          (draining_q),
      .mode_i              (mode_q),
      .start_select_i      ({start_replay, start_spill, start_hold, start_live}),
      .chan_i              (chan_q),
      .bar_i               (bar_q),
      .bar_span_i          (bar_span_q),
      .frame_valid_i       (frame_valid_i),
      .live_valid_i        (live_valid_i),
      .live_ready_o        (live_ready_o),
      .live_i              (live_i),
      .live_new_i          (live_new),
      .live_take_o         (live_take),
      .live_to_lane_o      (live_to_lane),
      .lane_in_valid_o     (lane_in_valid),
      .lane_in_ready_i     (lane_in_ready),
      .lane_valid_i        (lane_valid),
      .lane_ready_o        (lane_ready),
      .lane_i              (lane_beat),
      .lane_pos_i          (lane_pos),
      .lane_pos_valid_i    (lane_pos_valid),
      .lane_above_i        (lane_above),
      .lane_new_i          (lane_new),
      .lane_empty_i        (lane_empty),
      .lane_open_i         (lane_open_q),
      .lane_open_source_i  (lane_open_source_q),
      .lane_open_frame_i   (lane_open_frame_q),
      .lane_take_o         (lane_take),
      .lane_spill_first_o  (lane_spill_first),
      .lane_to_spill_o     (lane_to_spill),
      .lane_refuse_o       (lane_refuse),
      .lane_copy_o         (lane_copy),
      .lane_dest_o         (lane_dest),
      .leave_spill_o       (leave_spill),
      .replay_valid_i      (replay_valid),
      .replay_ready_o      (replay_ready),
      .replay_i            (replay_beat),
      .replay_pos_i        (replay_pos),
      .replay_pos_valid_i  (replay_pos_valid),
      .replay_new_i        (replay_new),
      .replay_take_o       (replay_take),
      .replay_to_hold_o    (replay_to_hold),
      .replay_drop_o       (replay_drop),
      .replay_refuse_o     (replay_refuse),
      .replay_copy_o       (replay_copy),
      .spill_valid_i       (spill_valid),
      .spill_ready_o       (spill_ready),
      .spill_i             (spill_beat),
      .spill_pos_i         (spill_pos),
      .spill_pos_valid_i   (spill_pos_valid),
      .spill_new_i         (spill_new),
      .spill_discard_o     (spill_discard),
      .hold_live_valid_o   (hold_live_valid_o),
      .hold_live_ready_i   (hold_live_ready_i),
      .hold_live_refuse_i  (hold_live_refuse_i),
      .hold_live_stored_i  (hold_live_stored_i),
      .hold_live_o         (hold_live_o),
      .hold_live_window_o  (hold_live_window_o),
      .hold_replay_kept_o  (hold_replay_kept),
      .hold_replay_new_o   (hold_replay_new),
      .hold_replay_ready_i (hold_replay_ready_i),
      .hold_replay_refuse_i(hold_replay_refuse_i),
      .hold_replay_stored_i(hold_replay_stored_i),
      .hold_replay_o       (hold_replay_o),
      .hold_replay_window_o(hold_replay_window_o),
      .hold_drain_ready_o  (hold_drain_ready_o),
      .hold_busy_i         (hold_busy_i),
      .spill_wr_valid_o    (spill_wr_valid_o),
      .spill_wr_ready_i    (spill_wr_ready_i),
      .spill_wr_o          (spill_wr_o),
      .spill_busy_o        (spill_skid_busy),
      .spill_count_i       (spill_count_i),
      .spill_low_water_i   (spill_low_water_i),
      .live_route_o        (live_route_q),
      .lane_route_o        (lane_route_q),
      .replay_route_o      (replay_route_q),
      .spill_route_o       (spill_route_q)
  );

  assign hold_replay_valid_o = hold_replay_kept || (hold_replay_new && !frame_valid_i);

  // Work out the credit after each possible start here, beside the choice. In the output unit
  // the start would be an early input, and synthesis would share one adder behind the choice.
  typedef logic [MSG_BEATS_WIDTH-1:0] beats_t;

  function automatic credit_t credit_after(msg_len_t len, logic last);
    beats_t beats;
    beats_t back;
    beats = msg_beats(len);
    back = last ? beats - 1'b1 : '0;
    return credit_q + credit_t'(out_pop_i) + credit_t'(back) - credit_t'(beats);
  endfunction

  credit_t [3:0] start_credit;

  assign start_credit[0] = credit_after(live_i.desc.len, live_i.last);
  assign start_credit[1] = credit_after(hold_drain_i.desc.len, hold_drain_i.last);
  assign start_credit[2] = credit_after(spill_beat.desc.len, spill_beat.last);
  assign start_credit[3] = credit_after(replay_beat.desc.len, replay_beat.last);

  gfh_merge_output u_output (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .join_i           (join_i),
      .start_i          (start),
      .start_select_i   ({start_replay, start_spill, start_hold, start_live}),
      .start_credit_i   (start_credit),
      .start_beat_i     (start_beat),
      .start_spec_i     (start_spec),
      .live_valid_i     (live_valid_i),
      .live_i           (live_i),
      .hold_valid_i     (hold_drain_valid_i),
      .hold_i           (hold_drain_i),
      .spill_valid_i    (spill_valid),
      .spill_i          (spill_beat),
      .replay_valid_i   (replay_valid),
      .replay_i         (replay_beat),
      .record_take_i    (record_take),
      .record_i         (record_item),
      .frame_record_i   (frame_record),
      .frame_commit_i   (frame_i.commit),
      .epoch_i          (epoch_q),
      .cut_valid_i      (cut_valid_q),
      .cut_index_i      (cut_index_q),
      .cut_left_i       (cut_left_q),
      .cut_tail_i       (cut_tail_q),
      .next_i           (next_q),
      .next_hi_plus_i   (next_hi_plus_q),
      .next_hi_minus_i  (next_hi_minus_q),
      .chan_o           (chan_q),
      .credit_o         (credit_q),
      .bar_o            (bar_q),
      .bar_source_o     (bar_source_q),
      .bar_frame_o      (bar_frame_q),
      .bar_first_o      (bar_first_q),
      .bar_first_plus_o (bar_first_plus_q),
      .bar_first_minus_o(bar_first_minus_q),
      .bar_span_o       (bar_span_q),
      .resolve_pending_o(resolve_pending_q),
      .resolve_retract_o(resolve_retract),
      .resolve_seq_o    (resolve_seq),
      .out_valid_o      (out_valid_o),
      .out_o            (out_o),
      .out_pop_i        (out_pop_i)
  );

  // Note where the lane found the open frame's message to hold cut short. Its record from hold
  // closes there, and no other speculative message leaves hold before the frame fails. The cut
  // is noted while the beat waits at the lane head, so hold's write ready does not reach it.
  assign cut_seen = lane_valid && lane_cut && (lane_dest == ROUTE_HOLD);
  assign hold_index = lane_beat.first ? lane_beat.desc.seq[HOLD_INDEX_WIDTH-1:0] : hold_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_index_q <= '0;
      cut_valid_q  <= 1'b0;
      cut_index_q  <= '0;
      cut_left_q   <= '0;
      cut_tail_q   <= '0;
    end else begin
      if (lane_valid && lane_beat.first) begin
        hold_index_q <= lane_beat.desc.seq[HOLD_INDEX_WIDTH-1:0];
      end
      if (join_i || fe_take) begin
        cut_valid_q <= 1'b0;
      end else if (cut_seen) begin
        cut_valid_q <= 1'b1;
        cut_index_q <= hold_index;
        cut_left_q  <= lane_cut_left;
        cut_tail_q  <= lane_beat.desc.len[3:0];
      end
    end
  end

  // Track open frames and the mark
  assign open_start = live_take && live_i.first && live_i.desc.flags.speculative && !stop_q;
  assign lane_first_take = lane_take && lane_beat.first;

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
    end else if (join_i) begin
      open_q        <= 1'b0;
      lane_open_q   <= 1'b0;
      mark_q        <= join_first_i;
      mark_commit_q <= join_first_i;
    end else if (change_i) begin
      // Restart the mark at 0, since the new session starts at 1 and is spilled during the drain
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

      // Track the lane head frame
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
      end else if (lane_first_take && lane_above && !lane_beat.desc.flags.speculative) begin
        mark_commit_q <= lane_beat.desc.seq;
      end
    end
  end

  // Count the open frame's messages sent to the spill ring a cycle late. The spill of a live
  // message is decided at the end of the cycle, after hold's refusal, and must not reach the
  // adder. A retract counts the message still pending.
  logic spill_open_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_open_q      <= '0;
      spill_open_step_q <= 1'b0;
    end else if (join_i) begin
      spill_open_q      <= '0;
      spill_open_step_q <= 1'b0;
    end else begin
      spill_open_q <= (fe_take && !change_i) ? '0 : spill_open_q + 32'(spill_open_step_q);
      spill_open_step_q <= !change_i && !fe_take && lane_spill_first &&
          lane_beat.desc.flags.speculative;
    end
  end

  // Count the messages sent to the spill ring and not yet out. A message the full ring dropped
  // is counted out as next steps over it, and the messages that a DRAM error discarded inside the
  // ring one a cycle. Every sum is made from registers, and the late steps of the cycle only pick
  // one. The sums are kept as nets, so that synthesis cannot fold a late step into their carry
  // chains. A retract takes the lane and the skip out of the cycle, since both wait for its event.
  logic [31:0] spill_lost_next;
  logic [31:0] held_base;
  (* keep *) logic [31:0] held_up;
  (* keep *) logic [31:0] held_down;
  (* keep *) logic [31:0] held_down_two;
  (* keep *) logic [31:0] held_retract;
  (* keep *) logic [31:0] held_retract_down;
  logic [31:0] held_next;
  logic        held_above_one;
  logic        spill_out;
  logic        skip_out;

  assign spill_lost_next = spill_lost_q + 32'(spill_discarded_q) - 32'(spill_lost_step_q);
  assign held_base = spill_held_q - 32'(spill_lost_step_q);
  assign held_up = held_base + 1'b1;
  assign held_down = held_base - 1'b1;
  assign held_down_two = held_base - 32'd2;
  assign held_retract = held_base - spill_open_q - 32'(spill_open_step_q);
  assign held_retract_down = held_retract - 1'b1;
  assign held_above_one = spill_held_q > 32'd1;
  assign spill_out = start_spill || spill_discard;
  assign skip_out = skip_take && spill_step &&
      (spill_discard ? held_above_one : (spill_held_q != '0));

  // Pick the count with and without a spilled first beat, which comes late, and take it last
  logic [31:0] held_kept;
  logic [31:0] held_spilled;

  always_comb begin
    unique case ({spill_out, skip_out})
      2'b00:   held_kept = held_base;
      2'b11:   held_kept = held_down_two;
      default: held_kept = held_down;
    endcase
    unique case ({spill_out, skip_out})
      2'b00:   held_spilled = held_up;
      2'b11:   held_spilled = held_down;
      default: held_spilled = held_base;
    endcase
    if (fe_retract) begin
      held_kept    = spill_out ? held_retract_down : held_retract;
      held_spilled = held_kept;
    end
  end

  assign held_next = lane_spill_first ? held_spilled : held_kept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_held_q      <= '0;
      spill_discarded_q <= '0;
      spill_lost_q      <= '0;
      spill_lost_step_q <= 1'b0;
    end else begin
      spill_discarded_q <= spill_discarded_i;
      spill_lost_q      <= stop_q ? '0 : spill_lost_next;
      spill_lost_step_q <= !stop_q && (spill_lost_next != '0);
      if (stop_q) begin
        spill_held_q <= '0;
      end else if (join_i || change_i) begin
        spill_held_q <= held_base;
      end else begin
        spill_held_q <= held_next;
      end
    end
  end

  // Session drain
  gfh_merge_drain u_drain (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alive_i         (alive_q),
      .join_i          (join_i),
      .leave_i         (leave_i),
      .change_i        (change_i),
      .join_first_i    (join_first_i),
      .head_i          (head_i),
      .next_i          (next_q),
      .next_hi_plus_i  (next_hi_plus_q),
      .next_hi_minus_i (next_hi_minus_q),
      .next_step_i     (next_step),
      .next_load_i     (next_load),
      .loss_ready_i    (loss_ready),
      .settled_i       (drain_settled),
      .hand_o          (drain_hand),
      .rejoin_o        (rejoin),
      .rejoin_due_o    (rejoin_due),
      .draining_o      (draining_q),
      .draining_d_o    (draining_d),
      .lane_load_o     (drain_lane_load),
      .old_last_o      (old_last_q),
      .new_first_o     (new_first_q),
      .new_first_d_o   (new_first_d),
      .new_plus_o      (new_plus_q),
      .new_minus_o     (new_minus_q),
      .head_pos_o      (head_pos_q),
      .head_pos_valid_o(head_pos_valid_q),
      .below_head_o    (below_head)
  );

  assign drain_base = !record_busy && chan_free && !bar_q && !resolve_pending_q && hold_empty_i;
  assign drain_settled = drain_base && !fe_arrive;

  // Test a rejoin for a start or skip without the frame event, which both test themselves
  assign rejoin_start = rejoin_due && drain_base;
  assign record_loss_valid = drain_hand || (loss_valid_i && alive_q && !draining_q);
  assign record_loss = drain_hand ? '{first: next_q, last: old_last_q} : loss_i;

  // Point the live lane at the new session
  assign lane_next = draining_q ? new_first_q : next_q;
  assign lane_next_plus = draining_q ? new_plus_q : next_hi_plus_q;
  assign lane_next_minus = draining_q ? new_minus_q : next_hi_minus_q;
  assign lane_next_step = next_step && !draining_q;
  assign lane_next_load = next_load || drain_lane_load;

  // Move next. The load is worked out here rather than taken from the next unit, where it
  // selects every bit of next and would leave from the end of its buffers.
  logic next_jump;
  logic next_retract;

  assign next_step = start_live || start_hold || start_spill || start_replay || skip_take;
  assign next_jump = record_room && jump_now;
  assign next_retract = frame_record && !frame_i.commit;
  assign next_load = join_i || rejoin || next_jump || next_retract;

  gfh_merge_next u_next (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .step_i         (next_step),
      .join_i         (join_i),
      .join_first_i   (join_first_i),
      .rejoin_i       (rejoin),
      .new_first_i    (new_first_q),
      .new_plus_i     (new_plus_q),
      .new_minus_i    (new_minus_q),
      .jump_i         (next_jump),
      .jump_value_i   (jump_value),
      .jump_plus_i    (jump_hi_plus),
      .jump_minus_i   (jump_hi_minus),
      .retract_i      (next_retract),
      .back_i         (fe_back),
      .retract_first_i(bar_first_q),
      .retract_plus_i (bar_first_plus_q),
      .retract_minus_i(bar_first_minus_q),
      .draining_d_i   (draining_d),
      .new_first_d_i  (new_first_d),
      .match_seq_d_i  (event_seq_d),
      .match_each_o   (event_match),
      .match_pick_o   (next_pick),
      .out_o          (next_out),
      .next_o         (next_q),
      .next_hi_plus_o (next_hi_plus_q),
      .next_hi_minus_o(next_hi_minus_q)
  );

  // Mode
  always_comb begin
    mode_d = mode_q;
    if (live_to_lane && live_take && (mode_q == MODE_CUT_THROUGH)) begin
      mode_d = MODE_HOLDING;
    end
    if (start_live && (mode_q == MODE_HOLDING) && switch_ok) begin
      mode_d = MODE_CUT_THROUGH;
    end
    if (lane_to_spill) begin
      mode_d = MODE_SPILLING;
    end else if (leave_spill) begin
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

  // Drive hold events
  assign hold_step_o = next_step;
  assign hold_load_o = next_load;
  assign hold_commit_o = fe_take && fe_open && frame_i.commit;
  assign hold_retract_o = fe_retract;

  // Flush hold when quiet
  assign hold_flush = flush_pending_q && (chan_q != SEL_HOLD) && hold_live_idle &&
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
      lane_copy_event_o     <= '0;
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
      retract_event_o <= resolve_retract;
      loss_event_o <= record_take && (record_item.kind == REC_LOSS);
      end_sent_o <= end_sent;
      // Count a replay copy that hold had no cell for as a refusal alone
      replay_drop_event_o <= replay_take && replay_drop && !stop_q &&
          (!replay_to_hold || replay_copy);
      replay_refuse_event_o <= replay_take && replay_drop && replay_to_hold && !replay_copy;
      replay_copy_event_o <= replay_take && replay_copy;
      lane_copy_event_o <= {2{lane_take && lane_copy}} &
          {lane_beat.desc.source == SRC_LINE_B, lane_beat.desc.source == SRC_LINE_A};
    end
  end

  assign idle_o = stop_q && !flush_pending_q && hold_empty_i && chan_free && !bar_q &&
      !resolve_pending_q && (credit_q == CreditFull) && lane_empty &&
      (lane_route_q == ROUTE_NONE) && (live_route_q == ROUTE_NONE) && !spill_skid_busy;

  assign next_o = next_out;
  assign draining_o = draining_q;
  assign next_skip_o = skip_armed_q && !draining_q;
  assign hold_next_o = next_q;
  assign mode_o = mode_q;
  assign spill_publish_o = mode_q != MODE_SPILLING;

  // Checks
  logic back_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_q <= 1'b0;
    end else begin
      back_q <= fe_back && !join_i && !draining_d;
    end
  end

`ifndef SYNTHESIS
  seq_t check_next_q;
  logic check_valid_q;

  // Follow the output sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
      check_next_q  <= '0;
    end else if (join_i) begin
      check_valid_q <= 1'b1;
      check_next_q  <= join_first_i;
    end else if (rejoin) begin
      check_next_q <= new_first_q;
    end else if (resolve_retract) begin
      check_next_q <= resolve_seq;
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
  `GFH_ASSERT(next_out_follows,
              next_out == (draining_q ? new_first_q : (back_q ? bar_first_q : next_q)))
  `GFH_ASSERT(output_at_next, (start != SEL_NONE) |-> (start_beat.desc.seq == next_q))
  `GFH_ASSERT(record_take_offered, record_take == (record_valid && record_room))
  `GFH_ASSERT(credit_fits_beats,
              credit_fits(hold_drain_i.desc.len) == (credit_q >= credit_t'(msg_beats(hold_drain_i.desc.len))))
  `GFH_ASSERT(jump_here, jump_now == jump)
  `GFH_ASSERT(jump_without_candidate, jump |-> !live_cut && !hold_cand && !replay_cand)
  `GFH_ASSERT(
      only_open_frame_follows,
      bar_q |-> !record_take && !skip_take && ((start == SEL_NONE) || (start_spec && (start_beat.desc.source == bar_source_q) && (start_beat.desc.frame == bar_frame_q))))
  `GFH_ASSERT(barrier_in_open_frame,
              bar_q |-> open_q && (open_source_q == bar_source_q) && (open_frame_q == bar_frame_q))
  `GFH_ASSERT(one_start, (start != SEL_NONE) |-> !fe_take)
  `GFH_ASSERT(rejoin_start_exact, !fe_arrive |-> (rejoin_start == rejoin))
  `GFH_ASSERT(spill_lost_held, !stop_q && spill_lost_step_q |-> spill_held_q != '0)
  `GFH_ASSERT(retract_alone, fe_retract |-> !lane_spill_first && !skip_out)
  `GFH_ASSERT(spill_count_sane,
              (spill_held_q == '0) && !stop_q |-> !(spill_discard || (start == SEL_SPILL)))
  `GFH_ASSERT(nothing_starts_stopped, stop_q |-> (start == SEL_NONE) && !record_take && !skip_take)
  `GFH_ASSERT(flush_when_quiet, hold_flush |-> !hold_live_valid_o && !hold_replay_valid_o)
  `GFH_ASSERT(
      one_open_frame,
      live_take && live_i.first && live_i.desc.flags.speculative && open_q |-> (live_i.desc.source == open_source_q) && (live_i.desc.frame == open_frame_q))
  `GFH_ASSERT(drain_keeps_old,
              draining_q && (start != SEL_NONE) |-> start_beat.desc.epoch == epoch_q)
  `GFH_ASSERT(mode_legal, mode_q inside {MODE_CUT_THROUGH, MODE_HOLDING, MODE_SPILLING})
  `GFH_ASSERT_HANDSHAKE(live_stable, live_valid_i, live_ready_o, live_i)
  `GFH_ASSERT_HANDSHAKE(frame_stable, frame_valid_i, frame_ready_o, frame_i)
  `GFH_ASSERT(hold_idle_late, hold_live_idle |-> hold_live_idle_i)
  `GFH_ASSERT_KNOWN(valid_known, {live_ready_o, frame_ready_o, out_valid_o})

endmodule
