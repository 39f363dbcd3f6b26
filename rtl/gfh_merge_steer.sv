// Merge lane routes

module gfh_merge_steer
  import gfh_pkg::*;
(
    input  logic                               clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                               alive_i,
    input  logic                               stop_i,
    input  logic                               draining_i,
    input  mode_e                              mode_i,
    // One-hot start: replay, spill, hold, live
    input  logic          [               3:0] start_select_i,
    input  merge_source_e                      chan_i,
    input  logic                               bar_i,
    input  logic          [HOLD_INDEX_WIDTH:0] bar_span_i,
    input  logic                               frame_valid_i,
    // Live input
    input  logic                               live_valid_i,
    output logic                               live_ready_o,
    // Only the framing and the frame of a live or spill beat are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  msg_beat_t                          live_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               live_new_i,
    output logic                               live_take_o,
    output logic                               live_to_lane_o,
    // Live lane
    output logic                               lane_in_valid_o,
    input  logic                               lane_in_ready_i,
    input  logic                               lane_valid_i,
    output logic                               lane_ready_o,
    input  msg_beat_t                          lane_i,
    input  seq_pos_t                           lane_pos_i,
    input  logic                               lane_pos_valid_i,
    input  logic                               lane_above_i,
    input  logic                               lane_new_i,
    input  logic                               lane_empty_i,
    input  logic                               lane_open_i,
    input  source_e                            lane_open_source_i,
    input  frame_id_t                          lane_open_frame_i,
    output logic                               lane_take_o,
    output logic                               lane_spill_first_o,
    output logic                               lane_to_spill_o,
    output logic                               lane_refuse_o,
    output logic                               lane_copy_o,
    output merge_route_e                       lane_dest_o,
    output logic                               leave_spill_o,
    // Replay lane
    input  logic                               replay_valid_i,
    output logic                               replay_ready_o,
    input  msg_beat_t                          replay_i,
    input  seq_pos_t                           replay_pos_i,
    input  logic                               replay_pos_valid_i,
    input  logic                               replay_new_i,
    output logic                               replay_take_o,
    output logic                               replay_to_hold_o,
    output logic                               replay_drop_o,
    output logic                               replay_refuse_o,
    output logic                               replay_copy_o,
    // Spill lane
    input  logic                               spill_valid_i,
    output logic                               spill_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  msg_beat_t                          spill_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  seq_pos_t                           spill_pos_i,
    input  logic                               spill_pos_valid_i,
    input  logic                               spill_new_i,
    output logic                               spill_discard_o,
    // Hold
    output logic                               hold_live_valid_o,
    input  logic                               hold_live_ready_i,
    input  logic                               hold_live_refuse_i,
    input  logic                               hold_live_stored_i,
    output msg_beat_t                          hold_live_o,
    output logic                               hold_live_window_o,
    // The replay write to hold is valid if kept, or if new and no frame event waits
    output logic                               hold_replay_kept_o,
    output logic                               hold_replay_new_o,
    input  logic                               hold_replay_ready_i,
    input  logic                               hold_replay_refuse_i,
    input  logic                               hold_replay_stored_i,
    output msg_beat_t                          hold_replay_o,
    output logic                               hold_replay_window_o,
    output logic                               hold_drain_ready_o,
    input  logic                               hold_busy_i,
    // Spill ring
    output logic                               spill_wr_valid_o,
    input  logic                               spill_wr_ready_i,
    output msg_beat_t                          spill_wr_o,
    output logic                               spill_busy_o,
    input  logic          [              31:0] spill_count_i,
    input  logic          [              15:0] spill_low_water_i,
    // Routes of messages in progress
    output merge_route_e                       live_route_o,
    output merge_route_e                       lane_route_o,
    output merge_route_e                       replay_route_o,
    output merge_route_e                       spill_route_o
);

  `include "gfh_assert.svh"
  `include "gfh_merge_pos.svh"

  merge_route_e live_route_q;
  merge_route_e lane_route_q;
  merge_route_e replay_route_q;
  merge_route_e spill_route_q;

  logic start_live;
  logic start_hold;
  logic start_spill;
  logic start_replay;

  assign {start_replay, start_spill, start_hold, start_live} = start_select_i;

  // Cut through or queue live
  logic         live_to_lane;
  logic         live_ready;
  logic         live_take;

  assign live_to_lane = live_new_i && !start_live && lane_in_ready_i && !stop_i;
  assign lane_in_valid_o = live_valid_i &&
      (live_to_lane || ((live_route_q == ROUTE_LANE) && !live_i.first));

  always_comb begin
    unique case (live_route_q)
      ROUTE_OUTPUT: live_ready = 1'b1;
      ROUTE_LANE:   live_ready = lane_in_ready_i;
      ROUTE_DROP:   live_ready = 1'b1;
      default:      live_ready = stop_i ? !frame_valid_i : (live_new_i && lane_in_ready_i);
    endcase
  end

  assign live_ready_o = live_ready && alive_i;
  assign live_take = live_valid_i && live_ready_o;

  // Route the live lane head
  logic lane_first;
  logic lane_boundary;
  logic lane_leave_spill;
  logic lane_spilling;
  logic lane_window;
  logic lane_decide;
  logic lane_take;
  logic lane_ready;
  logic lane_to_spill;
  logic lane_to_hold;
  logic lane_drop;
  logic lane_refuse;
  logic lane_copy;

  assign lane_first = lane_valid_i && lane_i.first && (lane_route_q == ROUTE_NONE);
  assign lane_boundary = !(lane_open_i && lane_i.desc.flags.speculative &&
                           (lane_i.desc.source == lane_open_source_i) &&
                           (lane_i.desc.frame == lane_open_frame_i));

  // Clamp the low water mark to SPILL_BLOCK_MESSAGES. The ring keeps back a block smaller than
  // that while spilling, so a lower mark could hold it for good once the feed goes quiet.
  logic [31:0] low_water;
  logic        below_low_q;

  assign low_water = (spill_low_water_i < 16'(SPILL_BLOCK_MESSAGES)) ?
      32'(SPILL_BLOCK_MESSAGES) : {16'b0, spill_low_water_i};

  // Compare the spill count a cycle early, which keeps it off the hold write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      below_low_q <= 1'b0;
    end else begin
      below_low_q <= spill_count_i < low_water;
    end
  end

  assign lane_leave_spill = (mode_i == MODE_SPILLING) && lane_boundary && below_low_q;
  assign lane_spilling = (mode_i == MODE_SPILLING) && !lane_leave_spill;

  // A quiet live stream with no frame open is a boundary too, so the last spilled block is
  // published even when the feed stops
  logic quiet_leave_spill;

  assign quiet_leave_spill = (mode_i == MODE_SPILLING) && !lane_open_i && lane_empty_i &&
      (lane_route_q == ROUTE_NONE) && (live_route_q == ROUTE_NONE) && !live_valid_i &&
      below_low_q;
  assign lane_window = pos_in_window(lane_pos_i, bar_i ? bar_span_i : '0);
  assign lane_decide = lane_first && lane_pos_valid_i;

  // Refuse a head outside the window, or one that hold refuses, once hold has ended a retract.
  // Hold answers for the head it is offered whether or not the head is written, so its answer
  // waits on no part of the write.
  logic live_refused;
  logic live_stored;

  assign live_refused = !hold_busy_i && (!lane_window || hold_live_refuse_i);
  assign live_stored = lane_window && hold_live_stored_i;

  always_comb begin
    lane_to_spill = 1'b0;
    lane_to_hold  = 1'b0;
    lane_drop     = 1'b0;
    lane_refuse   = 1'b0;
    lane_copy     = 1'b0;
    if (lane_decide) begin
      if (stop_i) begin
        lane_drop = 1'b1;
      end else if (draining_i) begin
        // Spill or refuse the new session
        lane_to_spill = lane_new_i && lane_above_i;
        lane_drop     = !(lane_new_i && lane_above_i);
        lane_refuse   = lane_new_i && !lane_above_i;
      end else if (lane_spilling && lane_above_i) begin
        lane_to_spill = 1'b1;
      end else begin
        lane_to_hold = 1'b1;
        if (live_refused) begin
          lane_to_spill = lane_above_i;
          lane_drop     = !lane_above_i;
          lane_refuse   = !lane_above_i;
          lane_copy     = !lane_above_i && live_stored;
        end
      end
    end
  end

  assign hold_live_valid_o = lane_valid_i && ((lane_route_q == ROUTE_HOLD) || lane_to_hold);
  assign hold_live_o = lane_i;
  assign hold_live_window_o = lane_window;

  // Register the spill write port, so the hold lookup does not reach it
  logic spill_skid_valid;
  logic spill_skid_ready;

  assign spill_skid_valid = lane_valid_i && ((lane_route_q == ROUTE_SPILL) || lane_to_spill);

  gfh_skid #(
      .WIDTH($bits(msg_beat_t))
  ) u_spill_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (spill_skid_valid),
      .in_ready_o (spill_skid_ready),
      .in_data_i  (lane_i),
      .out_valid_o(spill_wr_valid_o),
      .out_ready_i(spill_wr_ready_i),
      .out_data_o (spill_wr_o)
  );

  assign spill_busy_o = spill_wr_valid_o || !spill_skid_ready;

  always_comb begin
    unique case (lane_route_q)
      ROUTE_HOLD:  lane_ready = hold_live_ready_i;
      ROUTE_SPILL: lane_ready = spill_skid_ready;
      ROUTE_DROP:  lane_ready = 1'b1;
      default: begin
        lane_ready = lane_drop || (lane_to_spill && spill_skid_ready) ||
            (lane_to_hold && !live_refused && hold_live_ready_i);
      end
    endcase
  end

  assign lane_take = lane_valid_i && lane_ready;

  // Take a first beat for the spill ring on the spill terms alone. A head bound for the ring is
  // never taken by hold, so hold's write ready stays off the spill count and the run records.
  assign lane_spill_first_o = lane_valid_i && lane_i.first && spill_skid_ready &&
      ((lane_route_q == ROUTE_SPILL) || lane_to_spill);

  // Pick the lane beat destination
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

  // Route the replay lane head
  logic replay_first;
  logic replay_decide;
  logic replay_window;
  logic replay_to_hold;
  logic replay_drop;
  logic replay_refuse;
  logic replay_copy;
  logic replay_ready;
  logic replay_take;

  assign replay_first = replay_valid_i && replay_i.first && (replay_route_q == ROUTE_NONE);
  // A pending frame event can move next back, so replay waits for it before dropping
  assign replay_decide = replay_first && (stop_i || replay_new_i || (replay_pos_valid_i && !pos_at(
      replay_pos_i
  ) && !frame_valid_i));
  assign replay_window = pos_in_window(replay_pos_i, bar_i ? bar_span_i : '0);

  // Refuse a replay head that hold refuses, or that a live write of the same slot holds up
  logic replay_clash;
  logic replay_refused;

  assign replay_clash = hold_live_valid_o && lane_i.first &&
      (lane_i.desc.seq[HOLD_INDEX_WIDTH-1:0] == replay_i.desc.seq[HOLD_INDEX_WIDTH-1:0]);
  assign replay_refused = !hold_busy_i && (replay_clash || hold_replay_refuse_i);

  always_comb begin
    replay_to_hold = 1'b0;
    replay_drop    = 1'b0;
    replay_refuse  = 1'b0;
    replay_copy    = 1'b0;
    if (replay_decide) begin
      if (stop_i || (!replay_new_i && pos_before(replay_pos_i))) begin
        replay_drop = 1'b1;
        replay_copy = !stop_i;
      end else if (replay_new_i || !replay_window) begin
        replay_drop   = !lane_refuse;
        replay_refuse = !lane_refuse;
      end else begin
        replay_to_hold = 1'b1;
        replay_drop    = replay_refused && !lane_refuse;
        replay_refuse  = replay_refused && !lane_refuse;
        replay_copy    = replay_refused && hold_replay_stored_i && !lane_refuse;
      end
      // The new session's gaps are listed again, never the old one's
      if (draining_i && !replay_new_i) begin
        replay_refuse = 1'b0;
      end
    end
  end

  // Leave the frame event out of the new write, so that gfh_merge applies it in the last gate
  // before its port. A frame event arrives with the 500 ps port budget, and the write valid must
  // reach hold by 850 ps.
  assign hold_replay_kept_o = replay_valid_i && (replay_route_q == ROUTE_HOLD);
  assign hold_replay_new_o = replay_first && !stop_i && !replay_new_i && replay_pos_valid_i &&
      !pos_at(replay_pos_i) && !pos_before(replay_pos_i) && replay_window;
  assign hold_replay_o = replay_i;
  assign hold_replay_window_o = replay_window;

  always_comb begin
    unique case (replay_route_q)
      ROUTE_HOLD:   replay_ready = hold_replay_ready_i;
      ROUTE_OUTPUT: replay_ready = 1'b1;
      ROUTE_DROP:   replay_ready = 1'b1;
      default: begin
        replay_ready = start_replay || replay_drop ||
            (replay_to_hold && !replay_refused && hold_replay_ready_i);
      end
    endcase
  end

  assign replay_take = replay_valid_i && replay_ready;

  // Route the spill lane head
  logic spill_discard;
  logic spill_ready;
  logic spill_take;

  assign spill_discard = spill_valid_i && spill_i.first && (spill_route_q == ROUTE_NONE) &&
      (stop_i || (!spill_new_i && spill_pos_valid_i && pos_before(
      spill_pos_i
  )));

  always_comb begin
    unique case (spill_route_q)
      ROUTE_OUTPUT: spill_ready = 1'b1;
      ROUTE_DROP:   spill_ready = 1'b1;
      default:      spill_ready = start_spill || spill_discard;
    endcase
  end

  assign spill_take = spill_valid_i && spill_ready;

  // Take hold beats for the channel
  assign hold_drain_ready_o = start_hold || (chan_i == SEL_HOLD);

  // Keep routes of open messages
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
          live_route_q <= start_live ? ROUTE_OUTPUT : (stop_i ? ROUTE_DROP : ROUTE_LANE);
        end
      end

      if (lane_take && lane_i.last) begin
        lane_route_q <= ROUTE_NONE;
      end else if (lane_take || lane_to_spill) begin
        lane_route_q <= lane_dest;
      end

      if (replay_take) begin
        if (replay_i.last) begin
          replay_route_q <= ROUTE_NONE;
        end else if (replay_route_q == ROUTE_NONE) begin
          replay_route_q <= start_replay ? ROUTE_OUTPUT :
              (replay_drop ? ROUTE_DROP : ROUTE_HOLD);
        end
      end

      if (spill_take) begin
        if (spill_i.last) begin
          spill_route_q <= ROUTE_NONE;
        end else if (spill_route_q == ROUTE_NONE) begin
          spill_route_q <= start_spill ? ROUTE_OUTPUT : ROUTE_DROP;
        end
      end
    end
  end

  assign live_take_o = live_take;
  assign live_to_lane_o = live_to_lane;
  assign lane_ready_o = lane_ready;
  assign lane_take_o = lane_take;
  assign lane_to_spill_o = lane_to_spill;
  assign lane_refuse_o = lane_refuse;
  assign lane_copy_o = lane_copy;
  assign lane_dest_o = lane_dest;
  assign leave_spill_o = (lane_decide && lane_leave_spill && lane_take) || quiet_leave_spill;
  assign replay_ready_o = replay_ready;
  assign replay_take_o = replay_take;
  assign replay_to_hold_o = replay_to_hold;
  assign replay_drop_o = replay_drop;
  assign replay_refuse_o = replay_refuse;
  assign replay_copy_o = replay_copy;
  assign spill_ready_o = spill_ready;
  assign spill_discard_o = spill_discard;
  assign live_route_o = live_route_q;
  assign lane_route_o = lane_route_q;
  assign replay_route_o = replay_route_q;
  assign spill_route_o = spill_route_q;

  // Checks
  `GFH_ASSERT(live_first_expected, live_valid_i && (live_route_q == ROUTE_NONE) |-> live_i.first)
  `GFH_ASSERT(live_never_below, lane_decide |-> !pos_before(lane_pos_i))
  `GFH_ASSERT(replay_new_write, replay_to_hold == (hold_replay_new_o && !frame_valid_i))
  `GFH_ASSERT(spill_or_drop, lane_to_spill |-> !lane_drop)
  `GFH_ASSERT(spill_first_exact,
              lane_spill_first_o == (lane_take && lane_i.first && (lane_dest == ROUTE_SPILL)))
  `GFH_ASSERT_HANDSHAKE(spill_write_stable, spill_wr_valid_o, spill_wr_ready_i, spill_wr_o)
  `GFH_ASSERT_KNOWN(valid_known, {live_ready_o, spill_wr_valid_o, hold_live_valid_o,
                                  hold_replay_kept_o, hold_replay_new_o})

endmodule
