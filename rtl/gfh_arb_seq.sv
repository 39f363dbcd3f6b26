// Line arbiter with its sequence tracker

module gfh_arb_seq
  import gfh_pkg::*;
#(
    parameter int unsigned WAIT_WIDTH = 4
) (
    input logic     clk_i,
    input logic     rst_ni,
    input gfh_cfg_t cfg_i,

    // Line A from its datagram decoder
    input logic          line_a_msg_valid_i,
    input msg_beat_t     line_a_msg_i,
    input logic          line_a_header_valid_i,
    input dgram_header_t line_a_header_i,
    input logic          line_a_done_valid_i,
    input frame_done_t   line_a_done_i,

    // Line B from its datagram decoder
    input logic          line_b_msg_valid_i,
    input msg_beat_t     line_b_msg_i,
    input logic          line_b_header_valid_i,
    input dgram_header_t line_b_header_i,
    input logic          line_b_done_valid_i,
    input frame_done_t   line_b_done_i,

    // Late first beats of each line, and the cycles each waited in its decoder
    input logic [1:0]                 msg_late_i,
    input logic [1:0][WAIT_WIDTH-1:0] msg_wait_i,
    input logic                       line_a_late_next_i,

    // Replay datagrams that passed every check
    input  logic          replay_valid_i,
    output logic          replay_ready_o,
    input  msg_beat_t     replay_i,
    input  logic          replay_header_valid_i,
    input  dgram_header_t replay_header_i,

    // Session, with the recovery engine
    input  rcv_state_e state_i,
    input  logic       learning_i,
    input  session_t   join_session_i,
    input  logic       join_any_i,
    input  session_t   session_i,
    input  epoch_t     epoch_i,
    input  logic       init_valid_i,
    input  logic       draining_i,
    input  seq_t       init_next_i,
    input  seq_t       init_head_i,
    input  logic       leave_i,
    output logic       learn_valid_o,
    output learn_t     learn_o,
    output logic       adopt_valid_o,
    output learn_t     adopt_o,

    // Towards the merge
    output logic         live_valid_o,
    input  logic         live_ready_i,
    output msg_beat_t    live_o,
    output logic         replay_out_valid_o,
    input  logic         replay_out_ready_i,
    output msg_beat_t    replay_out_o,
    output logic         frame_valid_o,
    input  logic         frame_ready_i,
    output frame_event_t frame_o,
    output logic         claim_wait_o,
    output logic         query_busy_o,
    input  seq_t         next_i,
    input  logic         next_skip_i,
    output seq_t         head_o,
    output logic         gaps_empty_o,

    // What the stores could not keep, to be listed again
    input logic refuse_valid_i,
    input seq_t refuse_seq_i,
    input logic dram_error_valid_i,
    input seq_t dram_error_first_i,
    input seq_t dram_error_last_i,

    // Recovery engine
    output logic       offer_valid_o,
    input  logic       offer_ready_i,
    output seq_range_t offer_o,
    input  logic       ask_valid_i,
    output logic       ask_ready_o,
    input  seq_range_t ask_i,
    output logic       answer_valid_o,
    input  logic       answer_ready_i,
    output logic       answer_part_o,
    output seq_range_t answer_o,
    output logic       answer_end_o,
    output logic       replay_fill_valid_o,
    output seq_t       replay_fill_seq_o,
    output logic       replay_split_valid_o,
    output seq_t       replay_split_seq_o,
    input  logic       lost_valid_i,
    output logic       lost_ready_o,
    input  seq_range_t lost_i,

    // Lost ranges to the merge
    output logic        loss_valid_o,
    input  logic        loss_ready_i,
    output loss_range_t loss_o,

    // Gap table, read by the recovery engine
    output seq_gap_t [GAP_ENTRIES-1:0] gaps_o,

    // Status
    output logic        [1:0] line_up_o,
    output logic              skew_valid_o,
    output source_e           skew_line_o,
    output stamp_t            skew_o,
    output logic              end_valid_o,
    output seq_t              end_seq_o,
    output time_t             end_time_o,
    output source_e           end_source_o,
    output arb_events_t       arb_events_o,
    output seq_events_t       seq_events_o
);

  `include "gfh_assert.svh"

  logic        [            2:0] query_valid;
  seq_query_t  [            2:0] query;
  seq_result_t [            2:0] result;
  logic        [            1:0] line_up;
  seq_gap_t    [GAP_ENTRIES-1:0] gaps;
  logic                          mark_valid;
  gap_index_t                    mark_index;
  logic                          mark_taken;
  seq_range_t                    mark_range;
  logic                          table_edit;
  logic        [GAP_ENTRIES-1:0] moved_down;
  logic        [GAP_ENTRIES-1:0] moved_up;
  logic        [GAP_ENTRIES-1:0] renewed;
  logic        [GAP_ENTRIES-1:0] joined;
  logic        [GAP_ENTRIES-1:0] past;
  logic        [GAP_ENTRIES-1:0] near;
  stamp_t                        stamp;
  assign line_up_o = line_up;

  gfh_arb #(
      .WAIT_WIDTH(WAIT_WIDTH)
  ) u_arb (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cfg_i                (cfg_i),
      .line_a_msg_valid_i   (line_a_msg_valid_i),
      .line_a_msg_i         (line_a_msg_i),
      .line_a_header_valid_i(line_a_header_valid_i),
      .line_a_header_i      (line_a_header_i),
      .line_a_done_valid_i  (line_a_done_valid_i),
      .line_a_done_i        (line_a_done_i),
      .line_b_msg_valid_i   (line_b_msg_valid_i),
      .line_b_msg_i         (line_b_msg_i),
      .line_b_header_valid_i(line_b_header_valid_i),
      .line_b_header_i      (line_b_header_i),
      .line_b_done_valid_i  (line_b_done_valid_i),
      .line_b_done_i        (line_b_done_i),
      .msg_late_i           (msg_late_i),
      .msg_wait_i           (msg_wait_i),
      .line_a_late_next_i   (line_a_late_next_i),
      .replay_valid_i       (replay_valid_i),
      .replay_ready_o       (replay_ready_o),
      .replay_i             (replay_i),
      .replay_header_valid_i(replay_header_valid_i),
      .replay_header_i      (replay_header_i),
      .state_i              (state_i),
      .learning_i           (learning_i),
      .join_session_i       (join_session_i),
      .join_any_i           (join_any_i),
      .session_i            (session_i),
      .epoch_i              (epoch_i),
      .init_valid_i         (init_valid_i),
      .draining_i           (draining_i),
      .learn_valid_o        (learn_valid_o),
      .learn_o              (learn_o),
      .adopt_valid_o        (adopt_valid_o),
      .adopt_o              (adopt_o),
      .query_valid_o        (query_valid),
      .query_o              (query),
      .result_i             (result),
      .live_valid_o         (live_valid_o),
      .live_ready_i         (live_ready_i),
      .live_o               (live_o),
      .replay_out_valid_o   (replay_out_valid_o),
      .replay_out_ready_i   (replay_out_ready_i),
      .replay_out_o         (replay_out_o),
      .frame_valid_o        (frame_valid_o),
      .frame_ready_i        (frame_ready_i),
      .frame_o              (frame_o),
      .claim_wait_o         (claim_wait_o),
      .query_busy_o         (query_busy_o),
      .line_up_o            (line_up),
      .skew_valid_o         (skew_valid_o),
      .skew_line_o          (skew_line_o),
      .skew_o               (skew_o),
      .replay_fill_valid_o  (replay_fill_valid_o),
      .replay_fill_seq_o    (replay_fill_seq_o),
      .end_valid_o          (end_valid_o),
      .end_seq_o            (end_seq_o),
      .end_time_o           (end_time_o),
      .end_source_o         (end_source_o),
      .events_o             (arb_events_o)
  );

  // Ranges to list again, and the restart and hurry of the offer and loss units
  logic       relist_valid;
  logic       relist_ready;
  seq_range_t relist;
  logic       relist_immediate;
  logic       restart;
  logic       hurry;

  gfh_seq_relist u_relist (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .refuse_valid_i    (refuse_valid_i),
      .refuse_seq_i      (refuse_seq_i),
      .dram_error_valid_i(dram_error_valid_i),
      .dram_error_first_i(dram_error_first_i),
      .dram_error_last_i (dram_error_last_i),
      .relist_valid_o    (relist_valid),
      .relist_ready_i    (relist_ready),
      .relist_o          (relist),
      .relist_immediate_o(relist_immediate),
      .init_valid_i      (init_valid_i),
      .leave_i           (leave_i),
      .line_up_i         (line_up),
      .restart_o         (restart),
      .hurry_o           (hurry)
  );

  gfh_seq u_seq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .query_valid_i     (query_valid),
      .query_i           (query),
      .result_o          (result),
      .init_valid_i      (init_valid_i),
      .init_next_i       (init_next_i),
      .init_head_i       (init_head_i),
      .leave_i           (leave_i),
      .next_i            (next_i),
      .next_skip_i       (next_skip_i),
      .head_o            (head_o),
      .gaps_empty_o      (gaps_empty_o),
      .relist_valid_i    (relist_valid),
      .relist_ready_o    (relist_ready),
      .relist_i          (relist),
      .relist_immediate_i(relist_immediate),
      .mark_valid_i      (mark_valid),
      .mark_index_i      (mark_index),
      .mark_taken_o      (mark_taken),
      .mark_range_o      (mark_range),
      .edit_o            (table_edit),
      .moved_down_o      (moved_down),
      .moved_up_o        (moved_up),
      .renewed_o         (renewed),
      .joined_o          (joined),
      .past_o            (past),
      .near_o            (near),
      .stamp_o           (stamp),
      .ask_valid_i       (ask_valid_i),
      .ask_ready_o       (ask_ready_o),
      .ask_i             (ask_i),
      .answer_valid_o    (answer_valid_o),
      .answer_ready_i    (answer_ready_i),
      .answer_part_o     (answer_part_o),
      .answer_o          (answer_o),
      .answer_end_o      (answer_end_o),
      .split_refused_valid_o(replay_split_valid_o),
      .split_refused_seq_o  (replay_split_seq_o),
      .gaps_o            (gaps),
      .events_o          (seq_events_o)
  );

  assign gaps_o = gaps;

  // Gap offers to the recovery engine
  gfh_seq_offer u_offer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .gaps_i       (gaps),
      .past_i       (past),
      .near_i       (near),
      .edit_i       (table_edit),
      .moved_down_i (moved_down),
      .moved_up_i   (moved_up),
      .renewed_i    (renewed),
      .joined_i     (joined),
      .init_i       (restart),
      .stamp_i      (stamp),
      .gap_wait_i   (stamp_t'(cfg_i.gap_wait)),
      .hurry_i      (hurry),
      .mark_valid_o (mark_valid),
      .mark_index_o (mark_index),
      .mark_taken_i (mark_taken),
      .mark_range_i (mark_range),
      .offer_valid_o(offer_valid_o),
      .offer_ready_i(offer_ready_i),
      .offer_o      (offer_o)
  );

  // Lost ranges, handed to the merge once the output reaches them
  gfh_seq_lost u_lost (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_i      (restart),
      .next_i      (next_i),
      .lost_valid_i(lost_valid_i),
      .lost_ready_o(lost_ready_o),
      .lost_i      (lost_i),
      .loss_valid_o(loss_valid_o),
      .loss_ready_i(loss_ready_i),
      .loss_o      (loss_o)
  );

endmodule
