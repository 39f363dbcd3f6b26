// Merge, hold and output

module gfh_merge_store
  import gfh_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // Arbiter side
    input  logic                                  live_valid_i,
    output logic                                  live_ready_o,
    input  msg_beat_t                             live_i,
    input  logic                                  replay_valid_i,
    output logic                                  replay_ready_o,
    input  msg_beat_t                             replay_i,
    input  logic                                  frame_valid_i,
    output logic                                  frame_ready_o,
    input  frame_event_t                          frame_i,
    input  seq_t                                  head_i,
    input  logic                                  gaps_empty_i,
    output seq_t                                  next_o,
    output logic                                  next_skip_o,
    input  logic                                  claim_wait_i,
    input  logic                                  query_busy_i,
    output logic                                  refuse_valid_o,
    output seq_t                                  refuse_seq_o,
    // Join and configuration
    input  logic                                  join_i,
    input  logic                                  change_i,
    input  seq_t                                  join_first_i,
    input  logic                                  leave_i,
    output logic                                  idle_o,
    output logic                                  end_sent_o,
    output logic                                  draining_o,
    input  logic           [                15:0] spill_low_water_i,
    // Recovery records
    input  logic                                  loss_valid_i,
    output logic                                  loss_ready_o,
    input  loss_range_t                           loss_i,
    input  logic                                  session_valid_i,
    output logic                                  session_ready_o,
    input  session_event_t                        session_i,
    // Spill
    output logic                                  spill_wr_valid_o,
    input  logic                                  spill_wr_ready_i,
    output msg_beat_t                             spill_wr_o,
    output logic                                  spill_frame_valid_o,
    output frame_event_t                          spill_frame_o,
    output logic                                  spill_publish_o,
    input  logic                                  spill_rd_valid_i,
    output logic                                  spill_rd_ready_o,
    input  msg_beat_t                             spill_rd_i,
    input  logic           [                31:0] spill_count_i,
    input  logic                                  spill_loss_valid_i,
    input  seq_t                                  spill_loss_seq_i,
    input  epoch_t                                spill_loss_epoch_i,
    input  spill_total_t                          spill_discarded_i,
    // Block output
    output logic           [       MSG_WIDTH-1:0] out_tdata_o,
    output logic           [  MSG_KEEP_WIDTH-1:0] out_tkeep_o,
    output logic                                  out_tvalid_o,
    output logic                                  out_tlast_o,
    output logic           [  OUT_USER_WIDTH-1:0] out_tuser_o,
    input  logic                                  out_tready_i,
    // Status and counter events
    output mode_e                                 mode_o,
    output logic           [HOLD_COUNT_WIDTH-1:0] hold_free_cells_o,
    output logic                                  retract_event_o,
    output logic                                  loss_event_o,
    output logic                                  replay_drop_event_o,
    output logic                                  replay_refuse_event_o,
    output logic                                  replay_copy_event_o,
    output logic           [                 1:0] lane_copy_event_o
);

  logic      hold_live_valid;
  logic      hold_live_ready;
  logic      hold_live_refuse;
  logic      hold_live_stored;
  msg_beat_t hold_live;
  logic      hold_live_window;
  msg_desc_t hold_live_ahead;
  logic      hold_live_moved;
  logic      hold_replay_valid;
  logic      hold_replay_ready;
  logic      hold_replay_refuse;
  logic      hold_replay_stored;
  msg_beat_t hold_replay;
  logic      hold_replay_window;
  msg_desc_t hold_replay_ahead;
  logic      hold_replay_moved;
  logic      hold_drain_valid;
  logic      hold_drain_ready;
  msg_beat_t hold_drain;
  logic      hold_step;
  logic      hold_load;
  logic      hold_commit;
  logic      hold_retract;
  logic      hold_flush;
  logic      hold_empty;
  logic      hold_live_idle;
  logic      hold_busy;
  logic      hold_has_next;
  seq_t      hold_next;
  logic      out_valid;
  out_item_t out_item;
  logic      out_pop;

  gfh_merge u_merge (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .live_valid_i         (live_valid_i),
      .live_ready_o         (live_ready_o),
      .live_i               (live_i),
      .replay_valid_i       (replay_valid_i),
      .replay_ready_o       (replay_ready_o),
      .replay_i             (replay_i),
      .frame_valid_i        (frame_valid_i),
      .frame_ready_o        (frame_ready_o),
      .frame_i              (frame_i),
      .head_i               (head_i),
      .gaps_empty_i         (gaps_empty_i),
      .next_o               (next_o),
      .next_skip_o          (next_skip_o),
      .claim_wait_i         (claim_wait_i),
      .query_busy_i         (query_busy_i),
      .refuse_valid_o       (refuse_valid_o),
      .refuse_seq_o         (refuse_seq_o),
      .join_i               (join_i),
      .change_i             (change_i),
      .join_first_i         (join_first_i),
      .leave_i              (leave_i),
      .idle_o               (idle_o),
      .end_sent_o           (end_sent_o),
      .draining_o           (draining_o),
      .spill_low_water_i    (spill_low_water_i),
      .loss_valid_i         (loss_valid_i),
      .loss_ready_o         (loss_ready_o),
      .loss_i               (loss_i),
      .session_valid_i      (session_valid_i),
      .session_ready_o      (session_ready_o),
      .session_i            (session_i),
      .hold_live_valid_o    (hold_live_valid),
      .hold_live_ready_i    (hold_live_ready),
      .hold_live_refuse_i   (hold_live_refuse),
      .hold_live_stored_i   (hold_live_stored),
      .hold_live_o          (hold_live),
      .hold_live_window_o   (hold_live_window),
      .hold_live_ahead_o    (hold_live_ahead),
      .hold_live_moved_o    (hold_live_moved),
      .hold_replay_valid_o  (hold_replay_valid),
      .hold_replay_ready_i  (hold_replay_ready),
      .hold_replay_refuse_i (hold_replay_refuse),
      .hold_replay_stored_i (hold_replay_stored),
      .hold_replay_o        (hold_replay),
      .hold_replay_window_o (hold_replay_window),
      .hold_replay_ahead_o  (hold_replay_ahead),
      .hold_replay_moved_o  (hold_replay_moved),
      .hold_drain_valid_i   (hold_drain_valid),
      .hold_drain_ready_o   (hold_drain_ready),
      .hold_drain_i         (hold_drain),
      .hold_step_o          (hold_step),
      .hold_load_o          (hold_load),
      .hold_commit_o        (hold_commit),
      .hold_retract_o       (hold_retract),
      .hold_flush_o         (hold_flush),
      .hold_empty_i         (hold_empty),
      .hold_live_idle_i     (hold_live_idle),
      .hold_busy_i          (hold_busy),
      .hold_has_next_i      (hold_has_next),
      .hold_next_o          (hold_next),
      .spill_wr_valid_o     (spill_wr_valid_o),
      .spill_wr_ready_i     (spill_wr_ready_i),
      .spill_wr_o           (spill_wr_o),
      .spill_frame_valid_o  (spill_frame_valid_o),
      .spill_frame_o        (spill_frame_o),
      .spill_publish_o      (spill_publish_o),
      .spill_rd_valid_i     (spill_rd_valid_i),
      .spill_rd_ready_o     (spill_rd_ready_o),
      .spill_rd_i           (spill_rd_i),
      .spill_count_i        (spill_count_i),
      .spill_loss_valid_i   (spill_loss_valid_i),
      .spill_loss_seq_i     (spill_loss_seq_i),
      .spill_loss_epoch_i   (spill_loss_epoch_i),
      .spill_discarded_i    (spill_discarded_i),
      .out_valid_o          (out_valid),
      .out_o                (out_item),
      .out_pop_i            (out_pop),
      .mode_o               (mode_o),
      .retract_event_o      (retract_event_o),
      .loss_event_o         (loss_event_o),
      .replay_drop_event_o  (replay_drop_event_o),
      .replay_refuse_event_o(replay_refuse_event_o),
      .replay_copy_event_o  (replay_copy_event_o),
      .lane_copy_event_o    (lane_copy_event_o)
  );

  gfh_hold u_hold (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .next_i         (hold_next),
      .step_i         (hold_step),
      .load_i         (hold_load),
      .live_valid_i   (hold_live_valid),
      .live_ready_o   (hold_live_ready),
      .live_refuse_o  (hold_live_refuse),
      .live_stored_o  (hold_live_stored),
      .live_i         (hold_live),
      .live_window_i  (hold_live_window),
      .live_ahead_i   (hold_live_ahead),
      .live_moved_i   (hold_live_moved),
      .replay_valid_i (hold_replay_valid),
      .replay_ready_o (hold_replay_ready),
      .replay_refuse_o(hold_replay_refuse),
      .replay_stored_o(hold_replay_stored),
      .replay_i       (hold_replay),
      .replay_window_i(hold_replay_window),
      .replay_ahead_i (hold_replay_ahead),
      .replay_moved_i (hold_replay_moved),
      .drain_valid_o  (hold_drain_valid),
      .drain_ready_i  (hold_drain_ready),
      .drain_o        (hold_drain),
      .commit_i       (hold_commit),
      .retract_i      (hold_retract),
      .flush_i        (hold_flush),
      .empty_o        (hold_empty),
      .live_idle_o    (hold_live_idle),
      .busy_o         (hold_busy),
      .has_next_o     (hold_has_next),
      .free_cells_o   (hold_free_cells_o)
  );

  gfh_out u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (out_valid),
      .in_i        (out_item),
      .pop_o       (out_pop),
      .out_tdata_o (out_tdata_o),
      .out_tkeep_o (out_tkeep_o),
      .out_tvalid_o(out_tvalid_o),
      .out_tlast_o (out_tlast_o),
      .out_tuser_o (out_tuser_o),
      .out_tready_i(out_tready_i)
  );

endmodule
