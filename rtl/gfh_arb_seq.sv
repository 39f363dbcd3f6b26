// Line arbiter with its sequence tracker

module gfh_arb_seq
  import gfh_pkg::*;
(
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
    input  seq_t       init_next_i,
    input  seq_t       init_head_i,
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
    input  seq_t         next_i,
    output seq_t         head_o,
    output logic         gaps_empty_o,

    // Gap table, read by the recovery engine
    output seq_gap_t [GAP_ENTRIES-1:0] gaps_o,

    // Status
    output logic        [1:0] line_up_o,
    output logic              skew_valid_o,
    output source_e           skew_line_o,
    output stamp_t            skew_o,
    output logic              end_valid_o,
    output seq_t              end_seq_o,
    output arb_events_t       arb_events_o,
    output seq_events_t       seq_events_o
);

  logic        [2:0] query_valid;
  seq_query_t  [2:0] query;
  seq_result_t [2:0] result;

  gfh_arb u_arb (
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
      .line_up_o            (line_up_o),
      .skew_valid_o         (skew_valid_o),
      .skew_line_o          (skew_line_o),
      .skew_o               (skew_o),
      .replay_fill_valid_o  (),
      .replay_fill_seq_o    (),
      .end_valid_o          (end_valid_o),
      .end_seq_o            (end_seq_o),
      .events_o             (arb_events_o)
  );

  gfh_seq u_seq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .query_valid_i (query_valid),
      .query_i       (query),
      .result_o      (result),
      .init_valid_i  (init_valid_i),
      .init_next_i   (init_next_i),
      .init_head_i   (init_head_i),
      .next_i        (next_i),
      .head_o        (head_o),
      .gaps_empty_o  (gaps_empty_o),
      .relist_valid_i(1'b0),
      .relist_ready_o(),
      .relist_i      ('0),
      .gaps_o        (gaps_o),
      .events_o      (seq_events_o)
  );

endmodule
