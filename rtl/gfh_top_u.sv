// Guadalupe-FH top, build U

module gfh_top_u
  import gfh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [TIME_WIDTH-1:0] time_i,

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

    // Replay receive
    input  logic [     LINE_WIDTH-1:0] rply_rx_tdata_i,
    input  logic [LINE_KEEP_WIDTH-1:0] rply_rx_tkeep_i,
    input  logic                       rply_rx_tvalid_i,
    input  logic                       rply_rx_tlast_i,
    input  logic                       rply_rx_tuser_i,
    output logic                       rply_rx_tready_o,

    // Replay requests
    output logic [     LINE_WIDTH-1:0] rply_tx_tdata_o,
    output logic [LINE_KEEP_WIDTH-1:0] rply_tx_tkeep_o,
    output logic                       rply_tx_tvalid_o,
    output logic                       rply_tx_tlast_o,
    input  logic                       rply_tx_tready_i,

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

  // Reset branches of the replay units, from the synchronizer of the core
  logic [2:0] replay_rst_n;

  // Replay receive path
  gfh_cfg_t       cfg;
  logic           replay_beat_valid;
  rx_beat_t       replay_beat;
  logic           replay_rx_done_valid;
  rx_done_t       replay_rx_done;
  logic           replay_frame;
  rx_drop_t       replay_drop;
  logic           replay_msg_valid;
  msg_beat_t      replay_msg;
  logic           replay_header_valid;
  dgram_header_t  replay_header;
  logic           replay_done_valid;
  frame_done_t    replay_done;
  dgram_count_t   replay_count;
  logic           req_valid;
  logic           req_ready;
  request_t       req;
  session_t       session;
  epoch_t         epoch;
  logic           replay_valid;
  logic           replay_ready;
  msg_beat_t      replay;
  logic           replay_dropped;
  logic           replay_refusing;
  count_t         replay_drops;
  count_t         replay_refused;
  csr_rx_events_t replay_rx_events;

  // Servers enabled in the join set, for the source check of replay frames
  logic [SERVERS-1:0] join_servers;

  gfh_rx #(
      .SOURCE(SRC_REPLAY)
  ) u_rx_replay (
      .clk_i       (clk_i),
      .rst_ni      (replay_rst_n[0]),
      .cfg_i       (cfg),
      .time_i      (time_i),
      .servers_i   (join_servers),
      .s_tdata_i   (rply_rx_tdata_i),
      .s_tkeep_i   (rply_rx_tkeep_i),
      .s_tvalid_i  (rply_rx_tvalid_i),
      .s_tlast_i   (rply_rx_tlast_i),
      .s_tuser_i   (rply_rx_tuser_i),
      .s_tready_o  (rply_rx_tready_o),
      .beat_valid_o(replay_beat_valid),
      .beat_o      (replay_beat),
      .done_valid_o(replay_rx_done_valid),
      .done_o      (replay_rx_done),
      .frame_o     (replay_frame),
      .drop_o      (replay_drop)
  );

  gfh_dgram #(
      .SOURCE        (SRC_REPLAY),
      .RX_LENGTH_DROP(1'b1)
  ) u_dgram_replay (
      .clk_i         (clk_i),
      .rst_ni        (replay_rst_n[1]),
      .beat_valid_i  (replay_beat_valid),
      .beat_i        (replay_beat),
      .done_valid_i  (replay_rx_done_valid),
      .done_i        (replay_rx_done),
      .msg_valid_o   (replay_msg_valid),
      .msg_o         (replay_msg),
      .msg_late_o    (),
      .late_next_o   (),
      .msg_wait_o    (),
      .header_valid_o(replay_header_valid),
      .header_o      (replay_header),
      .done_valid_o  (replay_done_valid),
      .done_o        (replay_done),
      .events_o      (replay_count)
  );

  gfh_rply_u u_rply (
      .clk_i         (clk_i),
      .rst_ni        (replay_rst_n[2]),
      .cfg_i         (cfg),
      .req_valid_i   (req_valid),
      .req_ready_o   (req_ready),
      .req_i         (req),
      .req_sent_o    (),
      .tx_tdata_o    (rply_tx_tdata_o),
      .tx_tkeep_o    (rply_tx_tkeep_o),
      .tx_tvalid_o   (rply_tx_tvalid_o),
      .tx_tlast_o    (rply_tx_tlast_o),
      .tx_tready_i   (rply_tx_tready_i),
      .msg_valid_i   (replay_msg_valid),
      .msg_i         (replay_msg),
      .header_valid_i(replay_header_valid),
      .header_i      (replay_header),
      .done_valid_i  (replay_done_valid),
      .done_i        (replay_done),
      .session_i     (session),
      .epoch_i       (epoch),
      .replay_valid_o(replay_valid),
      .replay_ready_i(replay_ready),
      .replay_o      (replay),
      .dropped_o     (replay_dropped),
      .drops_o       (replay_drops),
      .refused_o     (replay_refused),
      .refusing_o    (replay_refusing)
  );

  // Count the replay receiver like a line
  assign replay_rx_events = rx_events_of(
      replay_frame, replay_drop, replay_count, 1'b0, replay_dropped, 1'b0
  );

  gfh_core #(
      .REPLAY_RESETS(3)
  ) u_core (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .replay_rst_no           (replay_rst_n),
      .time_i                  (time_i),
      .line_a_tdata_i          (line_a_tdata_i),
      .line_a_tkeep_i          (line_a_tkeep_i),
      .line_a_tvalid_i         (line_a_tvalid_i),
      .line_a_tlast_i          (line_a_tlast_i),
      .line_a_tuser_i          (line_a_tuser_i),
      .line_a_tready_o         (line_a_tready_o),
      .line_b_tdata_i          (line_b_tdata_i),
      .line_b_tkeep_i          (line_b_tkeep_i),
      .line_b_tvalid_i         (line_b_tvalid_i),
      .line_b_tlast_i          (line_b_tlast_i),
      .line_b_tuser_i          (line_b_tuser_i),
      .line_b_tready_o         (line_b_tready_o),
      .cfg_o                   (cfg),
      .req_valid_o             (req_valid),
      .req_ready_i             (req_ready),
      .req_o                   (req),
      .session_o               (session),
      .epoch_o                 (epoch),
      .replay_valid_i          (replay_valid),
      .replay_ready_o          (replay_ready),
      .replay_i                (replay),
      .replay_refusing_i       (replay_refusing),
      .replay_drops_i          (replay_drops),
      .replay_refused_i        (replay_refused),
      .replay_rx_events_i      (replay_rx_events),
      .rply_active_o           (),
      .rply_session_known_o    (),
      .rply_servers_o          (join_servers),
      .rply_server_o           (),
      .rply_server_i           ('0),
      .rply_tcp_state_i        (2'b00),
      .rply_connection_failed_i(1'b0),
      .rply_server_exhausted_i (1'b0),
      .rply_moved_i            (1'b0),
      .rply_replay_down_i      (1'b0),
      .out_tdata_o             (out_tdata_o),
      .out_tkeep_o             (out_tkeep_o),
      .out_tvalid_o            (out_tvalid_o),
      .out_tlast_o             (out_tlast_o),
      .out_tuser_o             (out_tuser_o),
      .out_tready_i            (out_tready_i),
      .dram_awid_o             (dram_awid_o),
      .dram_awaddr_o           (dram_awaddr_o),
      .dram_awlen_o            (dram_awlen_o),
      .dram_awsize_o           (dram_awsize_o),
      .dram_awburst_o          (dram_awburst_o),
      .dram_awvalid_o          (dram_awvalid_o),
      .dram_awready_i          (dram_awready_i),
      .dram_wdata_o            (dram_wdata_o),
      .dram_wstrb_o            (dram_wstrb_o),
      .dram_wlast_o            (dram_wlast_o),
      .dram_wvalid_o           (dram_wvalid_o),
      .dram_wready_i           (dram_wready_i),
      .dram_bid_i              (dram_bid_i),
      .dram_bresp_i            (dram_bresp_i),
      .dram_bvalid_i           (dram_bvalid_i),
      .dram_bready_o           (dram_bready_o),
      .dram_arid_o             (dram_arid_o),
      .dram_araddr_o           (dram_araddr_o),
      .dram_arlen_o            (dram_arlen_o),
      .dram_arsize_o           (dram_arsize_o),
      .dram_arburst_o          (dram_arburst_o),
      .dram_arvalid_o          (dram_arvalid_o),
      .dram_arready_i          (dram_arready_i),
      .dram_rid_i              (dram_rid_i),
      .dram_rdata_i            (dram_rdata_i),
      .dram_rresp_i            (dram_rresp_i),
      .dram_rlast_i            (dram_rlast_i),
      .dram_rvalid_i           (dram_rvalid_i),
      .dram_rready_o           (dram_rready_o),
      .csr_awaddr_i            (csr_awaddr_i),
      .csr_awvalid_i           (csr_awvalid_i),
      .csr_awready_o           (csr_awready_o),
      .csr_wdata_i             (csr_wdata_i),
      .csr_wstrb_i             (csr_wstrb_i),
      .csr_wvalid_i            (csr_wvalid_i),
      .csr_wready_o            (csr_wready_o),
      .csr_bresp_o             (csr_bresp_o),
      .csr_bvalid_o            (csr_bvalid_o),
      .csr_bready_i            (csr_bready_i),
      .csr_araddr_i            (csr_araddr_i),
      .csr_arvalid_i           (csr_arvalid_i),
      .csr_arready_o           (csr_arready_o),
      .csr_rdata_o             (csr_rdata_o),
      .csr_rresp_o             (csr_rresp_o),
      .csr_rvalid_o            (csr_rvalid_o),
      .csr_rready_i            (csr_rready_i),
      .irq_o                   (irq_o)
  );

  // Outputs known out of reset
  `GFH_ASSERT_KNOWN(ControlKnown, {line_a_tready_o, line_b_tready_o, rply_rx_tready_o,
                                   rply_tx_tvalid_o, out_tvalid_o, dram_awvalid_o, dram_wvalid_o,
                                   dram_arvalid_o, csr_awready_o, csr_arready_o, irq_o}, clk_i,
                    replay_rst_n[0])

endmodule
