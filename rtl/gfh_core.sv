// Guadalupe-FH core, shared by both builds

module gfh_core
  import gfh_pkg::*;
#(
    parameter bit BUILD_T = 1'b0
) (
    input logic  clk_i,
    input logic  rst_ni,
    input time_t time_i,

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

  // Reset synchronizer with one branch per unit
  // rst_ni is the asynchronous reset of the block. Each unit takes its own branch, so no
  // single net drives every reset pin of the core.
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
    RST_CORE,
    RST_BRANCHES
  } rst_branch_e;

  logic [RST_BRANCHES-1:0] unit_rst_n;

  gfh_rst_sync #(
      .COUNT(RST_BRANCHES)
  ) u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(unit_rst_n)
  );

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
  logic                                  session_known_q;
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

  // A session learned since the join makes the next adoption a session change
  always_ff @(posedge clk_i or negedge unit_rst_n[RST_CORE]) begin
    if (!unit_rst_n[RST_CORE]) begin
      session_known_q <= 1'b0;
    end else begin
      session_known_q <= init_valid ||
          (session_known_q && (rcv_state == RCV_CATCHUP || rcv_state == RCV_LIVE));
    end
  end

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
      .join_i               (init_valid && !session_known_q),
      .change_i             (init_valid && session_known_q),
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

  // Recovery engine. No gap is offered while the old session drains, since hold still
  // belongs to it and a response of the new session would only be refused.
  logic rcv_offer_ready;

  assign offer_ready = rcv_offer_ready && !draining;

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
      .output_stalled_i   (out_tvalid_o && !out_tready_i),
      .seen_valid_i       ({
        replay_valid_i && replay_i.first, msg_valid[1] && msg[1].first, msg_valid[0] && msg[0].first
      }),
      .seen_len_i         ({replay_i.desc.len, msg[1].desc.len, msg[0].desc.len}),
      .offer_valid_i      (offer_valid && !draining),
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

  // Recovery state for the session client of build T
  assign rply_active_o        = rcv_state != RCV_IDLE;
  assign rply_session_known_o = rcv_state == RCV_CATCHUP || rcv_state == RCV_LIVE;
  assign rply_server_o        = rcv_server;

  assign session_o            = session;
  assign epoch_o              = epoch;

  // Mark what has no consumer yet: two arbiter counters have no register, the request counts
  // are kept in the register file, the record counts are taken at the output port, and only line
  // B waits for a late first beat of the other line
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_signals;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_signals = ^{arb_events.overflow, arb_events.frame_skipped, requests, retries,
      late_next[1],
      retract_event, loss_event, rcv_events.loss};

  // Session records: SESSION at each adoption, END_OF_SESSION when the end is known
  logic           session_pending_q;
  session_event_t session_pending_q_event;
  logic           end_pending_q;
  logic           end_known_q;
  logic           end_check_q;
  logic           end_high_greater_q;
  logic           end_high_equal_q;
  logic           end_low_greater_q;
  seq_t           end_head_q;
  seq_t           end_seq_q;
  time_t          end_time_q;
  source_e        end_source_q;
  logic           end_take;
  logic           ending_q;

  // Take only the first end of a session; an adoption or a leave forgets it
  assign end_take = end_valid && !end_known_q;

  always_ff @(posedge clk_i or negedge unit_rst_n[RST_CORE]) begin
    if (!unit_rst_n[RST_CORE]) begin
      session_pending_q <= 1'b0;
      end_pending_q     <= 1'b0;
      end_known_q       <= 1'b0;
      end_check_q       <= 1'b0;
    end else begin
      if (session_valid && session_ready) begin
        if (session_pending_q) session_pending_q <= 1'b0;
        else end_pending_q <= 1'b0;
      end
      end_check_q <= end_take;
      if (end_check_q) end_pending_q <= 1'b1;
      if (end_take) end_known_q <= 1'b1;
      if (init_valid) begin
        session_pending_q <= 1'b1;
        end_pending_q     <= 1'b0;
        end_known_q       <= 1'b0;
        end_check_q       <= 1'b0;
      end
      if (leave) begin
        session_pending_q <= 1'b0;
        end_pending_q     <= 1'b0;
        end_known_q       <= 1'b0;
        end_check_q       <= 1'b0;
      end
    end
  end

  // Remember the datagram each session was learned from
  time_t   learned_time_q;
  source_e learned_source_q;

  always_ff @(posedge clk_i) begin
    if (learn_valid) begin
      learned_time_q   <= learn.ingress_time;
      learned_source_q <= learn.source;
    end
    if (adopt_valid) begin
      learned_time_q   <= adopt.ingress_time;
      learned_source_q <= adopt.source;
    end
  end

  // Fix the end at the datagram's sequence, or at the head if that is higher. The halves are
  // compared in the first cycle and the end chosen in the second.
  always_ff @(posedge clk_i) begin
    if (init_valid) begin
      session_pending_q_event <= '{
          end_of_session: 1'b0,
          session: session,
          seq: init_next,
          epoch: epoch,
          ingress_time: learned_time_q,
          source: learned_source_q
      };
    end
    if (end_take) begin
      end_high_greater_q <= head[SEQ_WIDTH-1:SEQ_WIDTH/2] > end_seq[SEQ_WIDTH-1:SEQ_WIDTH/2];
      end_high_equal_q   <= head[SEQ_WIDTH-1:SEQ_WIDTH/2] == end_seq[SEQ_WIDTH-1:SEQ_WIDTH/2];
      end_low_greater_q  <= head[SEQ_WIDTH/2-1:0] > end_seq[SEQ_WIDTH/2-1:0];
      end_head_q         <= head;
      end_seq_q          <= end_seq;
      end_time_q         <= end_time;
      end_source_q       <= end_source;
    end
    if (end_check_q && (end_high_greater_q || (end_high_equal_q && end_low_greater_q))) begin
      end_seq_q <= end_head_q;
    end
  end

  assign session_valid = session_pending_q || end_pending_q;
  assign session_event = session_pending_q ? session_pending_q_event : '{
          end_of_session: 1'b1,
          session: session,
          seq: end_seq_q,
          epoch: epoch,
          ingress_time: end_time_q,
          source: end_source_q
      };

  // Return to IDLE once END_OF_SESSION has left and the merge has let go of the output and hold
  always_ff @(posedge clk_i or negedge unit_rst_n[RST_CORE]) begin
    if (!unit_rst_n[RST_CORE]) begin
      ending_q <= 1'b0;
    end else if (init_valid || leave || session_end) begin
      ending_q <= 1'b0;
    end else if (end_sent) begin
      ending_q <= 1'b1;
    end
  end

  assign session_end = ending_q && merge_idle;

  // Bursts open on the DRAM port, which a leave waits for
  localparam int unsigned BurstCountWidth = 8;

  logic       [BurstCountWidth-1:0] reads_open_q;
  logic       [BurstCountWidth-1:0] writes_open_q;
  logic                             read_start;
  logic                             read_end;
  logic                             write_start;
  logic                             write_end;
  logic                             leave_busy_q;
  logic                             leave_seen_q;
  logic                             leave_done;
  rcv_state_e                       leave_state_q;
  rcv_state_e                       shown_state;

  assign read_start  = dram_arvalid_o && dram_arready_i;
  assign read_end    = dram_rvalid_i && dram_rready_o && dram_rlast_i;
  assign write_start = dram_awvalid_o && dram_awready_i;
  assign write_end   = dram_bvalid_i && dram_bready_o;

  always_ff @(posedge clk_i or negedge unit_rst_n[RST_CORE]) begin
    if (!unit_rst_n[RST_CORE]) begin
      reads_open_q  <= '0;
      writes_open_q <= '0;
    end else begin
      reads_open_q  <= reads_open_q + BurstCountWidth'(read_start) - BurstCountWidth'(read_end);
      writes_open_q <= writes_open_q + BurstCountWidth'(write_start) - BurstCountWidth'(write_end);
    end
  end

  // Keep STATE and LEAVING until the output is empty and the DRAM has answered. The leave must
  // first have reached the units, since the spill ring starts its discard a cycle after it.
  assign leave_done = leave_busy_q && leave_seen_q && !cmd.leave_session && !leave &&
      rcv_state == RCV_IDLE && !spill_discarding && merge_idle && !out_tvalid_o &&
      reads_open_q == '0 && writes_open_q == '0;

  always_ff @(posedge clk_i or negedge unit_rst_n[RST_CORE]) begin
    if (!unit_rst_n[RST_CORE]) begin
      leave_busy_q  <= 1'b0;
      leave_seen_q  <= 1'b0;
      leave_state_q <= RCV_IDLE;
    end else begin
      if (cmd.leave_session && !leave_busy_q) begin
        leave_state_q <= shown_state;
      end
      if (cmd.leave_session) begin
        leave_busy_q <= 1'b1;
        leave_seen_q <= 1'b0;
      end else if (leave) begin
        leave_seen_q <= 1'b1;
      end else if (leave_done) begin
        leave_busy_q <= 1'b0;
        leave_seen_q <= 1'b0;
      end
    end
  end

  // Show WAIT_LIVE from the cycle a join is issued, before the recovery engine has taken it
  logic join_busy_q;

  always_ff @(posedge clk_i or negedge unit_rst_n[RST_CORE]) begin
    if (!unit_rst_n[RST_CORE]) begin
      join_busy_q <= 1'b0;
    end else if (cmd.join_session) begin
      join_busy_q <= 1'b1;
    end else if (rcv_state != RCV_IDLE || cmd.leave_session) begin
      join_busy_q <= 1'b0;
    end
  end

  always_comb begin
    if (leave_busy_q) begin
      shown_state = leave_state_q;
    end else if (cmd.join_session || join_busy_q) begin
      shown_state = RCV_WAIT_LIVE;
    end else begin
      shown_state = rcv_state;
    end
  end

  // Registers
  csr_status_t       status;
  csr_events_t       events;
  rcv_state_e        shown_state_q;
  logic        [5:0] gap_count;

  always_comb begin
    gap_count = '0;
    for (int entry = 0; entry < GAP_ENTRIES; entry++) gap_count += 6'(gaps[entry].valid);
  end

  always_ff @(posedge clk_i or negedge unit_rst_n[RST_CORE]) begin
    if (!unit_rst_n[RST_CORE]) shown_state_q <= RCV_IDLE;
    else shown_state_q <= shown_state;
  end

  always_comb begin
    status           = '0;
    status.state     = shown_state;
    status.mode      = mode;
    status.line_a_up = line_up[0];
    status.line_b_up = line_up[1];
    status.epoch     = epoch;
    status.leaving   = ending_q || spill_discarding || leave_busy_q || cmd.leave_session;
    status.draining  = draining;
    status.next      = next;
    status.head      = head;
    status.spilled   = spill_count;
    status.gaps      = gap_count;
    status.session   = session;
    status.server    = BUILD_T ? rply_server_i : rcv_server;
    status.in_flight = 4'(rcv_in_flight);
    status.tokens    = rcv_tokens;
    status.tcp_state = rply_tcp_state_i;
  end

  // Records as they leave the output port, of which only the kind and sequence are counted
  /* verilator lint_off UNUSEDSIGNAL */
  out_user_t out_user;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      record_sent;

  assign out_user    = out_user_t'(out_tuser_o);
  assign record_sent = out_tvalid_o && out_tready_i && out_tlast_o;

  // Keep whether the request that the session client is sending asks again. Build T counts a
  // request only once its last byte has gone, since a failed connection drops a request that is
  // still being sent. The client sends one message at a time, so one flag covers it.
  logic rply_retry_q;

  always_ff @(posedge clk_i or negedge unit_rst_n[RST_CORE]) begin
    if (!unit_rst_n[RST_CORE]) rply_retry_q <= 1'b0;
    else if (rcv_events.request) rply_retry_q <= rcv_events.retry;
  end

  always_comb begin
    events = '0;
    for (int line = 0; line < 2; line++) begin
      events.rx[line] = rx_events_of(
        rx_frame[line],
        rx_drop[line],
        dgram_count[line],
        arb_events.duplicate[line],
        arb_events.other_session[line],
        arb_events.buffer_full[line]
      );
    end
    for (int line = 0; line < 2; line++) begin
      events.skipped[line] = arb_events.skipped[line] + SKIP_COUNT_WIDTH'(lane_copy_event[line]);
    end
    events.skipped[2]        = SKIP_COUNT_WIDTH'(arb_events.replay_duplicate) +
        SKIP_COUNT_WIDTH'(replay_copy_event);
    events.rx[2] = replay_rx_events_i;
    events.gap_opened = seq_events.opened;
    events.gap_merge = seq_events.merged;
    events.gap_split_refused = seq_events.split_refused;
    events.request = BUILD_T ? rply_request_sent_i : rcv_events.request;
    events.retry = BUILD_T ? rply_request_sent_i && rply_retry_q : rcv_events.retry;
    events.timeouts = 4'(rcv_events.timeout) + 4'(rcv_connection_timeouts);
    events.failover = BUILD_T ? rply_moved_i : rcv_events.failover;
    events.loss = record_sent && out_user.kind == REC_LOSS;
    events.loss_first = out_user.seq;
    events.loss_last = seq_t'(out_tdata_o[SEQ_WIDTH-1:0]);
    events.spill_drop = spill_drop;
    events.spill_loss = spill_loss_valid;
    events.spill_loss_seq = spill_loss_seq;
    events.retract = record_sent && out_user.kind == REC_RETRACT;
    events.frames_failed = 2'(arb_events.frame_failed);
    events.replay_drop = count_t'(replay_drop_event) + count_t'(arb_events.replay_drop) +
        replay_drops_i;
    events.replay_refusal = count_t'(replay_refuse_event) + replay_refused_i;
    events.dram_errors = 2'(dram_resp_error[0]) + 2'(dram_resp_error[1]);
    events.session_change = arb_events.session_change;
    events.line_a_down = arb_events.went_down[0];
    events.line_b_down = arb_events.went_down[1];
    events.entered_live = shown_state == RCV_LIVE && shown_state_q != RCV_LIVE;
    events.session_adopted = init_valid;
    events.end_of_session = record_sent && out_user.kind == REC_END_OF_SESSION;
    events.returned_idle = shown_state == RCV_IDLE && shown_state_q != RCV_IDLE;
    events.replay_down = rply_replay_down_i;
    events.skew_valid = skew_valid;
    events.skew_late_b = skew_line == SRC_LINE_B;
    events.skew = skew;
  end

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

  // Checks
  `GFH_ASSERT(reads_counted, !(read_end && !read_start && reads_open_q == '0), clk_i,
              unit_rst_n[RST_CORE])
  `GFH_ASSERT(writes_counted, !(write_end && !write_start && writes_open_q == '0), clk_i,
              unit_rst_n[RST_CORE])

endmodule
