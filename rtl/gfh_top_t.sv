// Guadalupe-FH top, build T

module gfh_top_t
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

    // Replay session to the TCP engine
    output logic [     LINE_WIDTH-1:0] tcp_tx_tdata_o,
    output logic [LINE_KEEP_WIDTH-1:0] tcp_tx_tkeep_o,
    output logic                       tcp_tx_tvalid_o,
    input  logic                       tcp_tx_tready_i,
    input  logic [     LINE_WIDTH-1:0] tcp_rx_tdata_i,
    input  logic [LINE_KEEP_WIDTH-1:0] tcp_rx_tkeep_i,
    input  logic                       tcp_rx_tvalid_i,
    output logic                       tcp_rx_tready_o,
    output logic                       tcp_open_valid_o,
    input  logic                       tcp_open_ready_i,
    output logic [               31:0] tcp_open_ip_o,
    output logic [               15:0] tcp_open_port_o,
    output logic                       tcp_close_o,
    input  logic [                1:0] tcp_state_i,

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

  // Reset of the session client, from the synchronizer of the core
  logic rst_n;

  // Replay session client
  gfh_cfg_t                     cfg;
  logic                         req_valid;
  logic                         req_ready;
  request_t                     req;
  session_t                     session;
  epoch_t                       epoch;
  logic                         replay_valid;
  logic                         replay_ready;
  msg_beat_t                    replay;
  logic                         replay_refusing;
  count_t                       replay_drops;
  count_t                       replay_refused;
  csr_rx_events_t               replay_rx_events;
  server_t                      connection_server;
  logic                         logged_in;
  logic                         connection_failed;
  logic                         server_exhausted;
  logic                         connection_moved;
  logic                         replay_down;
  logic                         request_sent;

  // Recovery state from the core
  logic                         core_joined;
  logic                         core_session_known;
  logic           [SERVERS-1:0] core_join_servers;
  server_t                      core_server;

  gfh_rply_t u_rply (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .cfg_i              (cfg),
      .time_i             (time_i),
      .active_i           (core_joined),
      .session_valid_i    (core_session_known),
      .usable_i           (core_join_servers),
      .server_i           (core_server),
      .req_valid_i        (req_valid),
      .req_ready_o        (req_ready),
      .req_i              (req),
      .tcp_tx_tdata_o     (tcp_tx_tdata_o),
      .tcp_tx_tkeep_o     (tcp_tx_tkeep_o),
      .tcp_tx_tvalid_o    (tcp_tx_tvalid_o),
      .tcp_tx_tready_i    (tcp_tx_tready_i),
      .tcp_rx_tdata_i     (tcp_rx_tdata_i),
      .tcp_rx_tkeep_i     (tcp_rx_tkeep_i),
      .tcp_rx_tvalid_i    (tcp_rx_tvalid_i),
      .tcp_rx_tready_o    (tcp_rx_tready_o),
      .tcp_open_valid_o   (tcp_open_valid_o),
      .tcp_open_ready_i   (tcp_open_ready_i),
      .tcp_open_ip_o      (tcp_open_ip_o),
      .tcp_open_port_o    (tcp_open_port_o),
      .tcp_close_o        (tcp_close_o),
      .tcp_state_i        (tcp_state_i),
      .session_i          (session),
      .epoch_i            (epoch),
      .replay_valid_o     (replay_valid),
      .replay_ready_i     (replay_ready),
      .replay_o           (replay),
      .server_o           (connection_server),
      .logged_in_o        (logged_in),
      .connection_failed_o(connection_failed),
      .exhausted_o        (server_exhausted),
      .moved_o            (connection_moved),
      .replay_down_o      (replay_down),
      .request_sent_o     (request_sent),
      .dropped_o          (),
      .drops_o            (replay_drops),
      .refused_o          (replay_refused),
      .refusing_o         (replay_refusing),
      .rx_events_o        (replay_rx_events)
  );

  // Login state is shown only through the engine state
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_connection;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_connection = logged_in;

  gfh_core #(
      .BUILD_T      (1'b1),
      .REPLAY_RESETS(1)
  ) u_core (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .replay_rst_no           (rst_n),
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
      .rply_active_o           (core_joined),
      .rply_session_known_o    (core_session_known),
      .rply_servers_o          (core_join_servers),
      .rply_server_o           (core_server),
      .rply_server_i           (connection_server),
      .rply_tcp_state_i        (tcp_state_i),
      .rply_connection_failed_i(connection_failed),
      .rply_server_exhausted_i (server_exhausted),
      .rply_moved_i            (connection_moved),
      .rply_replay_down_i      (replay_down),
      .rply_request_sent_i     (request_sent),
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
  `GFH_ASSERT_KNOWN(ControlKnown, {line_a_tready_o, line_b_tready_o, tcp_rx_tready_o,
                                   tcp_tx_tvalid_o, tcp_open_valid_o, tcp_close_o, out_tvalid_o,
                                   dram_awvalid_o, dram_wvalid_o, dram_arvalid_o, csr_awready_o,
                                   csr_arready_o, irq_o}, clk_i, rst_n)

endmodule
