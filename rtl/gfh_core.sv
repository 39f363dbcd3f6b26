// Guadalupe-FH core, shared by both builds

module gfh_core
  import gfh_pkg::*;
#(
    parameter bit          BUILD_T       = 1'b0,
    parameter int unsigned REPLAY_RESETS = 3
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    output logic [REPLAY_RESETS-1:0] replay_rst_no,
    input  time_t                    time_i,

    // Line A
    input  logic [     LINE_WIDTH-1:0] line_a_tdata_i,
    input  logic [LINE_KEEP_WIDTH-1:0] line_a_tkeep_i,
    input  logic                       line_a_tvalid_i,
    input  logic                       line_a_tlast_i,
    input  logic                       line_a_tuser_i,
    output logic                       line_a_tready_o,

    // Line B
    input  logic [     LINE_WIDTH-1:0] line_b_tdata_i,
    input  logic [LINE_KEEP_WIDTH-1:0] line_b_tkeep_i,
    input  logic                       line_b_tvalid_i,
    input  logic                       line_b_tlast_i,
    input  logic                       line_b_tuser_i,
    output logic                       line_b_tready_o,

    // Replay port of the build
    output gfh_cfg_t       cfg_o,
    output logic           req_valid_o,
    input  logic           req_ready_i,
    output request_t       req_o,
    output session_t       session_o,
    output epoch_t         epoch_o,
    input  logic           replay_valid_i,
    output logic           replay_ready_o,
    input  msg_beat_t      replay_i,
    input  logic           replay_refusing_i,
    input  count_t         replay_drops_i,
    input  count_t         replay_refused_i,
    input  csr_rx_events_t replay_rx_events_i,

    // Session client of build T
    output logic                  rply_active_o,
    output logic                  rply_session_known_o,
    output logic    [SERVERS-1:0] rply_servers_o,
    output server_t               rply_server_o,
    input  server_t               rply_server_i,
    input  logic    [        1:0] rply_tcp_state_i,
    // Connection events of build T, tied low by default for build U
    input  logic                  rply_connection_failed_i = 1'b0,
    input  logic                  rply_server_exhausted_i = 1'b0,
    input  logic                  rply_moved_i = 1'b0,
    input  logic                  rply_replay_down_i = 1'b0,
    input  logic                  rply_request_sent_i = 1'b0,

    // Output records
    output logic [     MSG_WIDTH-1:0] out_tdata_o,
    output logic [MSG_KEEP_WIDTH-1:0] out_tkeep_o,
    output logic                      out_tvalid_o,
    output logic                      out_tlast_o,
    output logic [OUT_USER_WIDTH-1:0] out_tuser_o,
    input  logic                      out_tready_i,

    // DRAM
    output logic [  DRAM_ID_WIDTH-1:0] dram_awid_o,
    output logic [DRAM_ADDR_WIDTH-1:0] dram_awaddr_o,
    output logic [                7:0] dram_awlen_o,
    output logic [                2:0] dram_awsize_o,
    output logic [                1:0] dram_awburst_o,
    output logic                       dram_awvalid_o,
    input  logic                       dram_awready_i,
    output logic [DRAM_DATA_WIDTH-1:0] dram_wdata_o,
    output logic [DRAM_STRB_WIDTH-1:0] dram_wstrb_o,
    output logic                       dram_wlast_o,
    output logic                       dram_wvalid_o,
    input  logic                       dram_wready_i,
    input  logic [  DRAM_ID_WIDTH-1:0] dram_bid_i,
    input  logic [                1:0] dram_bresp_i,
    input  logic                       dram_bvalid_i,
    output logic                       dram_bready_o,
    output logic [  DRAM_ID_WIDTH-1:0] dram_arid_o,
    output logic [DRAM_ADDR_WIDTH-1:0] dram_araddr_o,
    output logic [                7:0] dram_arlen_o,
    output logic [                2:0] dram_arsize_o,
    output logic [                1:0] dram_arburst_o,
    output logic                       dram_arvalid_o,
    input  logic                       dram_arready_i,
    input  logic [  DRAM_ID_WIDTH-1:0] dram_rid_i,
    input  logic [DRAM_DATA_WIDTH-1:0] dram_rdata_i,
    input  logic [                1:0] dram_rresp_i,
    input  logic                       dram_rlast_i,
    input  logic                       dram_rvalid_i,
    output logic                       dram_rready_o,

    // Registers
    input  logic [  CSR_ADDR_WIDTH-1:0] csr_awaddr_i,
    input  logic                        csr_awvalid_i,
    output logic                        csr_awready_o,
    input  logic [  CSR_DATA_WIDTH-1:0] csr_wdata_i,
    input  logic [CSR_DATA_WIDTH/8-1:0] csr_wstrb_i,
    input  logic                        csr_wvalid_i,
    output logic                        csr_wready_o,
    output logic [                 1:0] csr_bresp_o,
    output logic                        csr_bvalid_o,
    input  logic                        csr_bready_i,
    input  logic [  CSR_ADDR_WIDTH-1:0] csr_araddr_i,
    input  logic                        csr_arvalid_i,
    output logic                        csr_arready_o,
    output logic [  CSR_DATA_WIDTH-1:0] csr_rdata_o,
    output logic [                 1:0] csr_rresp_o,
    output logic                        csr_rvalid_o,
    input  logic                        csr_rready_i,

    output logic irq_o
);

  `include "gfh_assert.svh"

  gfh_cfg_t cfg;
  gfh_cmd_t cmd;

  assign cfg_o = cfg;

  // Reset branches of the units, from the synchronizer in gfh_control
  // The replay units of the build take the branches above the core's own.
  typedef enum int unsigned {
    RST_RX_A,
    RST_RX_B,
    RST_DGRAM_A,
    RST_DGRAM_B,
    RST_ARB_SEQ,
    RST_STORE,
    RST_SPILL,
    RST_RCV,
    RST_CSR,
    RST_UNITS
  } rst_branch_e;

  logic [RST_UNITS+REPLAY_RESETS-1:0] unit_rst_n;

  assign replay_rst_no = unit_rst_n[RST_UNITS+:REPLAY_RESETS];

  // Line front ends
  localparam int unsigned DecoderWaitWidth = 4;

  logic          [1:0] rx_beat_valid;
  rx_beat_t      [1:0] rx_beat;
  logic          [1:0] rx_done_valid;
  rx_done_t      [1:0] rx_done;
  logic          [1:0] rx_frame;
  rx_drop_t      [1:0] rx_drop;
  logic          [1:0] msg_valid;
  msg_beat_t     [1:0] msg;
  logic          [1:0] msg_late;
  logic          [1:0] late_next;
  logic          [1:0][DecoderWaitWidth-1:0] msg_wait;
  logic          [1:0] header_valid;
  dgram_header_t [1:0] header;
  logic          [1:0] done_valid;
  frame_done_t   [1:0] done;
  dgram_count_t  [1:0] dgram_count;

  gfh_rx #(
      .SOURCE(SRC_LINE_A)
  ) u_rx_a (
      .clk_i       (clk_i),
      .rst_ni      (unit_rst_n[RST_RX_A]),
      .cfg_i       (cfg),
      .time_i      (time_i),
      .servers_i   ('0),
      .s_tdata_i   (line_a_tdata_i),
      .s_tkeep_i   (line_a_tkeep_i),
      .s_tvalid_i  (line_a_tvalid_i),
      .s_tlast_i   (line_a_tlast_i),
      .s_tuser_i   (line_a_tuser_i),
      .s_tready_o  (line_a_tready_o),
      .beat_valid_o(rx_beat_valid[0]),
      .beat_o      (rx_beat[0]),
      .done_valid_o(rx_done_valid[0]),
      .done_o      (rx_done[0]),
      .frame_o     (rx_frame[0]),
      .drop_o      (rx_drop[0])
  );

  gfh_rx #(
      .SOURCE(SRC_LINE_B)
  ) u_rx_b (
      .clk_i       (clk_i),
      .rst_ni      (unit_rst_n[RST_RX_B]),
      .cfg_i       (cfg),
      .time_i      (time_i),
      .servers_i   ('0),
      .s_tdata_i   (line_b_tdata_i),
      .s_tkeep_i   (line_b_tkeep_i),
      .s_tvalid_i  (line_b_tvalid_i),
      .s_tlast_i   (line_b_tlast_i),
      .s_tuser_i   (line_b_tuser_i),
      .s_tready_o  (line_b_tready_o),
      .beat_valid_o(rx_beat_valid[1]),
      .beat_o      (rx_beat[1]),
      .done_valid_o(rx_done_valid[1]),
      .done_o      (rx_done[1]),
      .frame_o     (rx_frame[1]),
      .drop_o      (rx_drop[1])
  );

  gfh_dgram #(
      .SOURCE    (SRC_LINE_A),
      .WAIT_WIDTH(DecoderWaitWidth)
  ) u_dgram_a (
      .clk_i         (clk_i),
      .rst_ni        (unit_rst_n[RST_DGRAM_A]),
      .beat_valid_i  (rx_beat_valid[0]),
      .beat_i        (rx_beat[0]),
      .done_valid_i  (rx_done_valid[0]),
      .done_i        (rx_done[0]),
      .msg_valid_o   (msg_valid[0]),
      .msg_o         (msg[0]),
      .msg_late_o    (msg_late[0]),
      .late_next_o   (late_next[0]),
      .msg_wait_o    (msg_wait[0]),
      .header_valid_o(header_valid[0]),
      .header_o      (header[0]),
      .done_valid_o  (done_valid[0]),
      .done_o        (done[0]),
      .events_o      (dgram_count[0])
  );

  gfh_dgram #(
      .SOURCE    (SRC_LINE_B),
      .WAIT_WIDTH(DecoderWaitWidth)
  ) u_dgram_b (
      .clk_i         (clk_i),
      .rst_ni        (unit_rst_n[RST_DGRAM_B]),
      .beat_valid_i  (rx_beat_valid[1]),
      .beat_i        (rx_beat[1]),
      .done_valid_i  (rx_done_valid[1]),
      .done_i        (rx_done[1]),
      .msg_valid_o   (msg_valid[1]),
      .msg_o         (msg[1]),
      .msg_late_o    (msg_late[1]),
      .late_next_o   (late_next[1]),
      .msg_wait_o    (msg_wait[1]),
      .header_valid_o(header_valid[1]),
      .header_o      (header[1]),
      .done_valid_o  (done_valid[1]),
      .done_o        (done[1]),
      .events_o      (dgram_count[1])
  );

  // Arbitration and sequence tracking
  rcv_state_e                            rcv_state;
  logic                                  learning;
  session_t                              join_session;
  logic                                  session_any;
  session_t                              session;
  epoch_t                                epoch;
  logic                                  init_valid;
  seq_t                                  init_next;
  seq_t                                  init_head;
  logic                                  learn_valid;
  learn_t                                learn;
  logic                                  adopt_valid;
  learn_t                                adopt;
  logic                                  live_valid;
  logic                                  live_ready;
  msg_beat_t                             live;
  logic                                  replay_out_valid;
  logic                                  replay_out_ready;
  msg_beat_t                             replay_out;
  logic                                  frame_valid;
  logic                                  frame_ready;
  frame_event_t                          frame;
  seq_t                                  next;
  logic                                  next_skip;
  logic                                  claim_wait;
  logic                                  query_busy;
  seq_t                                  head;
  logic                                  gaps_empty;
  seq_gap_t      [      GAP_ENTRIES-1:0] gaps;
  logic          [                  1:0] line_up;
  logic                                  skew_valid;
  source_e                               skew_line;
  stamp_t                                skew;
  logic                                  end_valid;
  seq_t                                  end_seq;
  time_t                                 end_time;
  source_e                               end_source;
  arb_events_t                           arb_events;
  seq_events_t                           seq_events;
  logic                                  draining;

  // Between the gap table, the recovery engine and the stores
  logic                                  offer_valid;
  logic                                  offer_ready;
  seq_range_t                            offer;
  logic                                  query_valid;
  logic                                  query_ready;
  seq_range_t                            query;
  logic                                  answer_valid;
  logic                                  answer_ready;
  logic                                  answer_part;
  seq_range_t                            answer;
  logic                                  answer_end;
  logic                                  replay_fill_valid;
  seq_t                                  replay_fill_seq;
  logic                                  replay_split_valid;
  seq_t                                  replay_split_seq;
  logic                                  lost_valid;
  logic                                  lost_ready;
  seq_range_t                            lost;
  logic                                  leave;
  logic          [                 31:0] requests;
  logic          [                 31:0] retries;
  rcv_events_t                           rcv_events;
  logic           [$clog2(OUTSTANDING):0] rcv_connection_timeouts;
  count_t                                rcv_tokens;
  logic          [$clog2(OUTSTANDING):0] rcv_in_flight;
  server_t                               rcv_server;
  logic                                  dram_error_valid;
  seq_t                                  dram_error_first;
  seq_t                                  dram_error_last;
  logic                                  refuse_valid;
  seq_t                                  refuse_seq;
  logic                                  loss_valid;
  logic                                  loss_ready;
  loss_range_t                           loss;

  // The replay port releases only datagrams of the current session and epoch, so the arbiter's
  // own session check is given the current session
  dgram_header_t                         replay_header;

  always_comb begin
    replay_header         = '0;
    replay_header.session = session;
  end

  gfh_arb_seq #(
      .WAIT_WIDTH(DecoderWaitWidth)
  ) u_arb_seq (
      .clk_i                (clk_i),
      .rst_ni               (unit_rst_n[RST_ARB_SEQ]),
      .cfg_i                (cfg),
      .line_a_msg_valid_i   (msg_valid[0]),
      .line_a_msg_i         (msg[0]),
      .line_a_header_valid_i(header_valid[0]),
      .line_a_header_i      (header[0]),
      .line_a_done_valid_i  (done_valid[0]),
      .line_a_done_i        (done[0]),
      .line_b_msg_valid_i   (msg_valid[1]),
      .line_b_msg_i         (msg[1]),
      .line_b_header_valid_i(header_valid[1]),
      .line_b_header_i      (header[1]),
      .line_b_done_valid_i  (done_valid[1]),
      .line_b_done_i        (done[1]),
      .msg_late_i           (msg_late),
      .msg_wait_i           (msg_wait),
      .line_a_late_next_i   (late_next[0]),
      .replay_valid_i       (replay_valid_i),
      .replay_ready_o       (replay_ready_o),
      .replay_i             (replay_i),
      .replay_header_valid_i(1'b1),
      .replay_header_i      (replay_header),
      .state_i              (rcv_state),
      .learning_i           (learning),
      .join_session_i       (join_session),
      .join_any_i           (session_any),
      .session_i            (session),
      .epoch_i              (epoch),
      .init_valid_i         (init_valid),
      .draining_i           (draining),
      .init_next_i          (init_next),
      .init_head_i          (init_head),
      .leave_i              (leave),
      .learn_valid_o        (learn_valid),
      .learn_o              (learn),
      .adopt_valid_o        (adopt_valid),
      .adopt_o              (adopt),
      .live_valid_o         (live_valid),
      .live_ready_i         (live_ready),
      .live_o               (live),
      .replay_out_valid_o   (replay_out_valid),
      .replay_out_ready_i   (replay_out_ready),
      .replay_out_o         (replay_out),
      .frame_valid_o        (frame_valid),
      .frame_ready_i        (frame_ready),
      .frame_o              (frame),
      .claim_wait_o         (claim_wait),
      .query_busy_o         (query_busy),
      .next_i               (next),
      .next_skip_i          (next_skip),
      .head_o               (head),
      .gaps_empty_o         (gaps_empty),
      .refuse_valid_i       (refuse_valid),
      .refuse_seq_i         (refuse_seq),
      .dram_error_valid_i   (dram_error_valid),
      .dram_error_first_i   (dram_error_first),
      .dram_error_last_i    (dram_error_last),
      .offer_valid_o        (offer_valid),
      .offer_ready_i        (offer_ready),
      .offer_o              (offer),
      .ask_valid_i          (query_valid),
      .ask_ready_o          (query_ready),
      .ask_i                (query),
      .answer_valid_o       (answer_valid),
      .answer_ready_i       (answer_ready),
      .answer_part_o        (answer_part),
      .answer_o             (answer),
      .answer_end_o         (answer_end),
      .replay_fill_valid_o  (replay_fill_valid),
      .replay_fill_seq_o    (replay_fill_seq),
      .replay_split_valid_o (replay_split_valid),
      .replay_split_seq_o   (replay_split_seq),
      .lost_valid_i         (lost_valid),
      .lost_ready_o         (lost_ready),
      .lost_i               (lost),
      .loss_valid_o         (loss_valid),
      .loss_ready_i         (loss_ready),
      .loss_o               (loss),
      .gaps_o               (gaps),
      .line_up_o            (line_up),
      .skew_valid_o         (skew_valid),
      .skew_line_o          (skew_line),
      .skew_o               (skew),
      .end_valid_o          (end_valid),
      .end_seq_o            (end_seq),
      .end_time_o           (end_time),
      .end_source_o         (end_source),
      .arb_events_o         (arb_events),
      .seq_events_o         (seq_events)
  );

  // Merge, hold and output
  logic                                  merge_idle;
  logic                                  end_sent;
  logic                                  session_end;
  logic                                  merge_join;
  logic                                  merge_change;
  logic           [HOLD_COUNT_WIDTH-1:0] hold_free_cells;
  logic                                  spill_wr_valid;
  logic                                  spill_wr_ready;
  msg_beat_t                             spill_wr;
  logic                                  spill_frame_valid;
  frame_event_t                          spill_frame;
  logic                                  spill_publish;
  logic                                  spill_rd_valid;
  logic                                  spill_rd_ready;
  msg_beat_t                             spill_rd;
  logic           [                31:0] spill_count;
  logic                                  spill_discarding;
  logic                                  spill_loss_valid;
  seq_t                                  spill_loss_seq;
  epoch_t                                spill_loss_epoch;
  logic                                  spill_drop;
  spill_total_t                          spill_discarded;
  logic           [                 1:0] dram_resp_error;
  logic                                  session_valid;
  logic                                  session_ready;
  session_event_t                        session_event;
  mode_e                                 mode;
  logic                                  retract_event;
  logic                                  loss_event;
  logic                                  replay_drop_event;
  logic                                  replay_refuse_event;
  logic                                  replay_copy_event;
  logic                  [           1:0] lane_copy_event;

  gfh_merge_store u_merge_store (
      .clk_i                (clk_i),
      .rst_ni               (unit_rst_n[RST_STORE]),
      .live_valid_i         (live_valid),
      .live_ready_o         (live_ready),
      .live_i               (live),
      .replay_valid_i       (replay_out_valid),
      .replay_ready_o       (replay_out_ready),
      .replay_i             (replay_out),
      .frame_valid_i        (frame_valid),
      .frame_ready_o        (frame_ready),
      .frame_i              (frame),
      .head_i               (head),
      .gaps_empty_i         (gaps_empty),
      .next_o               (next),
      .next_skip_o          (next_skip),
      .claim_wait_i         (claim_wait),
      .query_busy_i         (query_busy),
      .refuse_valid_o       (refuse_valid),
      .refuse_seq_o         (refuse_seq),
      .join_i               (merge_join),
      .change_i             (merge_change),
      .join_first_i         (init_next),
      .leave_i              (leave),
      .idle_o               (merge_idle),
      .end_sent_o           (end_sent),
      .draining_o           (draining),
      .spill_low_water_i    (cfg.spill_low_water),
      .loss_valid_i         (loss_valid),
      .loss_ready_o         (loss_ready),
      .loss_i               (loss),
      .session_valid_i      (session_valid),
      .session_ready_o      (session_ready),
      .session_i            (session_event),
      .spill_wr_valid_o     (spill_wr_valid),
      .spill_wr_ready_i     (spill_wr_ready),
      .spill_wr_o           (spill_wr),
      .spill_frame_valid_o  (spill_frame_valid),
      .spill_frame_o        (spill_frame),
      .spill_publish_o      (spill_publish),
      .spill_rd_valid_i     (spill_rd_valid),
      .spill_rd_ready_o     (spill_rd_ready),
      .spill_rd_i           (spill_rd),
      .spill_count_i        (spill_count),
      .spill_loss_valid_i   (spill_loss_valid),
      .spill_loss_seq_i     (spill_loss_seq),
      .spill_loss_epoch_i   (spill_loss_epoch),
      .spill_discarded_i    (spill_discarded),
      .out_tdata_o          (out_tdata_o),
      .out_tkeep_o          (out_tkeep_o),
      .out_tvalid_o         (out_tvalid_o),
      .out_tlast_o          (out_tlast_o),
      .out_tuser_o          (out_tuser_o),
      .out_tready_i         (out_tready_i),
      .mode_o               (mode),
      .hold_free_cells_o    (hold_free_cells),
      .retract_event_o      (retract_event),
      .loss_event_o         (loss_event),
      .replay_drop_event_o  (replay_drop_event),
      .replay_refuse_event_o(replay_refuse_event),
      .replay_copy_event_o  (replay_copy_event),
      .lane_copy_event_o    (lane_copy_event)
  );

  // Spill ring in DRAM
  gfh_spill u_spill (
      .clk_i              (clk_i),
      .rst_ni             (unit_rst_n[RST_SPILL]),
      .cfg_i              (cfg),
      .spill_wr_valid_i   (spill_wr_valid),
      .spill_wr_ready_o   (spill_wr_ready),
      .spill_wr_i         (spill_wr),
      .spill_frame_valid_i(spill_frame_valid),
      .spill_frame_i      (spill_frame),
      .spill_publish_i    (spill_publish),
      .spill_discard_i    (leave),
      .spill_discarding_o (spill_discarding),
      .spill_rd_valid_o   (spill_rd_valid),
      .spill_rd_ready_i   (spill_rd_ready),
      .spill_rd_o         (spill_rd),
      .spill_count_o      (spill_count),
      .spill_loss_valid_o (spill_loss_valid),
      .spill_loss_seq_o   (spill_loss_seq),
      .spill_loss_epoch_o (spill_loss_epoch),
      .spill_drop_o       (spill_drop),
      .spill_discarded_o  (spill_discarded),
      .dram_error_valid_o (dram_error_valid),
      .dram_error_first_o (dram_error_first),
      .dram_error_last_o  (dram_error_last),
      .dram_resp_error_o  (dram_resp_error),
      .dram_awid_o        (dram_awid_o),
      .dram_awaddr_o      (dram_awaddr_o),
      .dram_awlen_o       (dram_awlen_o),
      .dram_awsize_o      (dram_awsize_o),
      .dram_awburst_o     (dram_awburst_o),
      .dram_awvalid_o     (dram_awvalid_o),
      .dram_awready_i     (dram_awready_i),
      .dram_wdata_o       (dram_wdata_o),
      .dram_wstrb_o       (dram_wstrb_o),
      .dram_wlast_o       (dram_wlast_o),
      .dram_wvalid_o      (dram_wvalid_o),
      .dram_wready_i      (dram_wready_i),
      .dram_bid_i         (dram_bid_i),
      .dram_bresp_i       (dram_bresp_i),
      .dram_bvalid_i      (dram_bvalid_i),
      .dram_bready_o      (dram_bready_o),
      .dram_arid_o        (dram_arid_o),
      .dram_araddr_o      (dram_araddr_o),
      .dram_arlen_o       (dram_arlen_o),
      .dram_arsize_o      (dram_arsize_o),
      .dram_arburst_o     (dram_arburst_o),
      .dram_arvalid_o     (dram_arvalid_o),
      .dram_arready_i     (dram_arready_i),
      .dram_rid_i         (dram_rid_i),
      .dram_rdata_i       (dram_rdata_i),
      .dram_rresp_i       (dram_rresp_i),
      .dram_rlast_i       (dram_rlast_i),
      .dram_rvalid_i      (dram_rvalid_i),
      .dram_rready_o      (dram_rready_o)
  );

  // Recovery engine
  logic       rcv_offer_valid;
  logic       rcv_offer_ready;
  logic       output_stalled;
  logic [2:0] seen_valid;

  gfh_rcv u_rcv (
      .clk_i              (clk_i),
      .rst_ni             (unit_rst_n[RST_RCV]),
      .cfg_i              (cfg),
      .cmd_i              (cmd),
      .learning_o         (learning),
      .join_session_o     (join_session),
      .join_any_o         (session_any),
      .learn_valid_i      (learn_valid),
      .learn_i            (learn),
      .adopt_valid_i      (adopt_valid),
      .adopt_i            (adopt),
      .init_valid_o       (init_valid),
      .init_next_o        (init_next),
      .init_head_o        (init_head),
      .leave_o            (leave),
      .session_o          (session),
      .epoch_o            (epoch),
      .session_end_i      (session_end),
      .next_i             (next),
      .mode_i             (mode),
      .hold_free_cells_i  (hold_free_cells),
      .refusing_i         (replay_refusing_i),
      .replay_refused_i   (refuse_valid),
      .refuse_seq_i       (refuse_seq),
      .output_stalled_i   (output_stalled),
      .seen_valid_i       (seen_valid),
      .seen_len_i         ({replay_i.desc.len, msg[1].desc.len, msg[0].desc.len}),
      .offer_valid_i      (rcv_offer_valid),
      .offer_ready_o      (rcv_offer_ready),
      .offer_i            (offer),
      .query_valid_o      (query_valid),
      .query_ready_i      (query_ready),
      .query_o            (query),
      .answer_valid_i     (answer_valid),
      .answer_ready_o     (answer_ready),
      .answer_part_i      (answer_part),
      .answer_i           (answer),
      .answer_end_i       (answer_end),
      .replay_fill_valid_i(replay_fill_valid),
      .replay_fill_seq_i  (replay_fill_seq),
      .replay_split_valid_i(replay_split_valid),
      .replay_split_seq_i (replay_split_seq),
      .req_valid_o        (req_valid_o),
      .req_ready_i        (req_ready_i),
      .req_o              (req_o),
      .connection_failed_i(rply_connection_failed_i),
      .connection_moved_i (rply_moved_i),
      .server_exhausted_i (rply_server_exhausted_i),
      .connection_server_i(rply_server_i),
      .replay_down_i      (rply_replay_down_i),
      .lost_valid_o       (lost_valid),
      .lost_ready_i       (lost_ready),
      .lost_o             (lost),
      .state_o            (rcv_state),
      .usable_servers_o   (rply_servers_o),
      .requests_o         (requests),
      .retries_o          (retries),
      .events_o           (rcv_events),
      .connection_timeouts_o(rcv_connection_timeouts),
      .tokens_o           (rcv_tokens),
      .in_flight_o        (rcv_in_flight),
      .server_o           (rcv_server)
  );

  assign rply_server_o = rcv_server;
  assign session_o     = session;
  assign epoch_o       = epoch;

  // Mark what has no consumer yet: the request counts are kept in the register file, the
  // record counts are taken at the output port, and only line B waits for a late first beat of
  // the other line
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_signals;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_signals = ^{requests, retries, late_next[1], retract_event, loss_event};

  // Session control, the register view and the reset synchronizer
  csr_status_t                   status;
  csr_events_t                   events;
  logic        [GAP_ENTRIES-1:0] gap_valid;

  for (genvar entry = 0; entry < GAP_ENTRIES; entry++) begin : g_gap_valid
    assign gap_valid[entry] = gaps[entry].valid;
  end

  gfh_control #(
      .BUILD_T(BUILD_T),
      .UNITS  (RST_UNITS + REPLAY_RESETS)
  ) u_control (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .unit_rst_no              (unit_rst_n),
      .cmd_join_i               (cmd.join_session),
      .cmd_leave_i              (cmd.leave_session),
      .rcv_state_i              (rcv_state),
      .init_valid_i             (init_valid),
      .init_next_i              (init_next),
      .leave_i                  (leave),
      .session_i                (session),
      .epoch_i                  (epoch),
      .rcv_events_i             (rcv_events),
      .rcv_connection_timeouts_i(rcv_connection_timeouts),
      .rcv_tokens_i             (rcv_tokens),
      .rcv_in_flight_i          (rcv_in_flight),
      .rcv_server_i             (rcv_server),
      .session_end_o            (session_end),
      .seen_valid_o             (seen_valid),
      .output_stalled_o         (output_stalled),
      .offer_valid_i            (offer_valid),
      .offer_ready_o            (offer_ready),
      .rcv_offer_valid_o        (rcv_offer_valid),
      .rcv_offer_ready_i        (rcv_offer_ready),
      .learn_valid_i            (learn_valid),
      .learn_time_i             (learn.ingress_time),
      .learn_source_i           (learn.source),
      .adopt_valid_i            (adopt_valid),
      .adopt_time_i             (adopt.ingress_time),
      .adopt_source_i           (adopt.source),
      .end_valid_i              (end_valid),
      .end_seq_i                (end_seq),
      .end_time_i               (end_time),
      .end_source_i             (end_source),
      .head_i                   (head),
      .gap_valid_i              (gap_valid),
      .line_up_i                (line_up),
      .skew_valid_i             (skew_valid),
      .skew_line_i              (skew_line),
      .skew_i                   (skew),
      .arb_events_i             (arb_events),
      .seq_events_i             (seq_events),
      .merge_idle_i             (merge_idle),
      .end_sent_i               (end_sent),
      .draining_i               (draining),
      .next_i                   (next),
      .mode_i                   (mode),
      .replay_drop_event_i      (replay_drop_event),
      .replay_refuse_event_i    (replay_refuse_event),
      .replay_copy_event_i      (replay_copy_event),
      .lane_copy_event_i        (lane_copy_event),
      .merge_join_o             (merge_join),
      .merge_change_o           (merge_change),
      .session_valid_o          (session_valid),
      .session_ready_i          (session_ready),
      .session_o                (session_event),
      .spill_count_i            (spill_count),
      .spill_discarding_i       (spill_discarding),
      .spill_loss_valid_i       (spill_loss_valid),
      .spill_loss_seq_i         (spill_loss_seq),
      .spill_drop_i             (spill_drop),
      .dram_resp_error_i        (dram_resp_error),
      .rx_frame_i               (rx_frame),
      .rx_drop_i                (rx_drop),
      .dgram_count_i            (dgram_count),
      .beat_valid_i             ({replay_valid_i, msg_valid[1], msg_valid[0]}),
      .beat_first_i             ({replay_i.first, msg[1].first, msg[0].first}),
      .replay_drops_i           (replay_drops_i),
      .replay_refused_i         (replay_refused_i),
      .replay_rx_events_i       (replay_rx_events_i),
      .rply_active_o            (rply_active_o),
      .rply_session_known_o     (rply_session_known_o),
      .rply_server_i            (rply_server_i),
      .rply_tcp_state_i         (rply_tcp_state_i),
      .rply_moved_i             (rply_moved_i),
      .rply_replay_down_i       (rply_replay_down_i),
      .rply_request_sent_i      (rply_request_sent_i),
      .out_tuser_i              (out_tuser_o),
      .out_last_seq_i           (out_tdata_o[SEQ_WIDTH-1:0]),
      .out_tvalid_i             (out_tvalid_o),
      .out_tlast_i              (out_tlast_o),
      .out_tready_i             (out_tready_i),
      .dram_awvalid_i           (dram_awvalid_o),
      .dram_awready_i           (dram_awready_i),
      .dram_bvalid_i            (dram_bvalid_i),
      .dram_bready_i            (dram_bready_o),
      .dram_arvalid_i           (dram_arvalid_o),
      .dram_arready_i           (dram_arready_i),
      .dram_rvalid_i            (dram_rvalid_i),
      .dram_rready_i            (dram_rready_o),
      .dram_rlast_i             (dram_rlast_i),
      .status_o                 (status),
      .events_o                 (events)
  );

  gfh_csr #(
      .BUILD_T(BUILD_T)
  ) u_csr (
      .clk_i    (clk_i),
      .rst_ni   (unit_rst_n[RST_CSR]),
      .time_i   (time_i),
      .awaddr_i (csr_awaddr_i),
      .awvalid_i(csr_awvalid_i),
      .awready_o(csr_awready_o),
      .wdata_i  (csr_wdata_i),
      .wstrb_i  (csr_wstrb_i),
      .wvalid_i (csr_wvalid_i),
      .wready_o (csr_wready_o),
      .bresp_o  (csr_bresp_o),
      .bvalid_o (csr_bvalid_o),
      .bready_i (csr_bready_i),
      .araddr_i (csr_araddr_i),
      .arvalid_i(csr_arvalid_i),
      .arready_o(csr_arready_o),
      .rdata_o  (csr_rdata_o),
      .rresp_o  (csr_rresp_o),
      .rvalid_o (csr_rvalid_o),
      .rready_i (csr_rready_i),
      .status_i (status),
      .events_i (events),
      .cfg_o    (cfg),
      .cmd_o    (cmd),
      .irq_o    (irq_o)
  );

endmodule
