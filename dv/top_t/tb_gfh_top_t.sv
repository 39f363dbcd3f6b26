// Build T top-level testbench

`timescale 1ns / 1ps

module tb_gfh_top_t;

  import gfh_pkg::*;
  import gfh_tb_pkg::*;
  import gfh_ref_pkg::*;

  `include "gfh_top_common.svh"

  // The engine is reset once at power-up and keeps its connection across resets of the block
  logic engine_rst_n;
  assign engine_rst_n = !(powered && reset_count == 0);

  // Replay port
  logic [LINE_WIDTH-1:0] tcp_tx_tdata, tcp_rx_tdata;
  logic [LINE_KEEP_WIDTH-1:0] tcp_tx_tkeep, tcp_rx_tkeep;
  logic tcp_tx_tvalid, tcp_rx_tvalid;
  logic tcp_tx_tready, tcp_rx_tready;
  logic tcp_open_valid, tcp_open_ready, tcp_close;
  logic [31:0] tcp_open_ip;
  logic [15:0] tcp_open_port;
  logic [ 1:0] tcp_state;

  gfh_top_t dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .time_i          (time_value),
      .line_a_tdata_i  (line_a_tdata),
      .line_a_tkeep_i  (line_a_tkeep),
      .line_a_tvalid_i (line_a_tvalid),
      .line_a_tlast_i  (line_a_tlast),
      .line_a_tuser_i  (line_a_tuser),
      .line_a_tready_o (line_a_tready),
      .line_b_tdata_i  (line_b_tdata),
      .line_b_tkeep_i  (line_b_tkeep),
      .line_b_tvalid_i (line_b_tvalid),
      .line_b_tlast_i  (line_b_tlast),
      .line_b_tuser_i  (line_b_tuser),
      .line_b_tready_o (line_b_tready),
      .tcp_tx_tdata_o  (tcp_tx_tdata),
      .tcp_tx_tkeep_o  (tcp_tx_tkeep),
      .tcp_tx_tvalid_o (tcp_tx_tvalid),
      .tcp_tx_tready_i (tcp_tx_tready),
      .tcp_rx_tdata_i  (tcp_rx_tdata),
      .tcp_rx_tkeep_i  (tcp_rx_tkeep),
      .tcp_rx_tvalid_i (tcp_rx_tvalid),
      .tcp_rx_tready_o (tcp_rx_tready),
      .tcp_open_valid_o(tcp_open_valid),
      .tcp_open_ready_i(tcp_open_ready),
      .tcp_open_ip_o   (tcp_open_ip),
      .tcp_open_port_o (tcp_open_port),
      .tcp_close_o     (tcp_close),
      .tcp_state_i     (tcp_state),
      .out_tdata_o     (out_tdata),
      .out_tkeep_o     (out_tkeep),
      .out_tvalid_o    (out_tvalid),
      .out_tlast_o     (out_tlast),
      .out_tuser_o     (out_tuser),
      .out_tready_i    (out_tready),
      .dram_awid_o     (dram_awid),
      .dram_awaddr_o   (dram_awaddr),
      .dram_awlen_o    (dram_awlen),
      .dram_awsize_o   (dram_awsize),
      .dram_awburst_o  (dram_awburst),
      .dram_awvalid_o  (dram_awvalid),
      .dram_awready_i  (dram_awready),
      .dram_wdata_o    (dram_wdata),
      .dram_wstrb_o    (dram_wstrb),
      .dram_wlast_o    (dram_wlast),
      .dram_wvalid_o   (dram_wvalid),
      .dram_wready_i   (dram_wready),
      .dram_bid_i      (dram_bid),
      .dram_bresp_i    (dram_bresp),
      .dram_bvalid_i   (dram_bvalid),
      .dram_bready_o   (dram_bready),
      .dram_arid_o     (dram_arid),
      .dram_araddr_o   (dram_araddr),
      .dram_arlen_o    (dram_arlen),
      .dram_arsize_o   (dram_arsize),
      .dram_arburst_o  (dram_arburst),
      .dram_arvalid_o  (dram_arvalid),
      .dram_arready_i  (dram_arready),
      .dram_rid_i      (dram_rid),
      .dram_rdata_i    (dram_rdata),
      .dram_rresp_i    (dram_rresp),
      .dram_rlast_i    (dram_rlast),
      .dram_rvalid_i   (dram_rvalid),
      .dram_rready_o   (dram_rready),
      .csr_awaddr_i    (csr_awaddr),
      .csr_awvalid_i   (csr_awvalid),
      .csr_awready_o   (csr_awready),
      .csr_wdata_i     (csr_wdata),
      .csr_wstrb_i     (csr_wstrb),
      .csr_wvalid_i    (csr_wvalid),
      .csr_wready_o    (csr_wready),
      .csr_bresp_o     (csr_bresp),
      .csr_bvalid_o    (csr_bvalid),
      .csr_bready_i    (csr_bready),
      .csr_araddr_i    (csr_araddr),
      .csr_arvalid_i   (csr_arvalid),
      .csr_arready_o   (csr_arready),
      .csr_rdata_o     (csr_rdata),
      .csr_rresp_o     (csr_rresp),
      .csr_rvalid_o    (csr_rvalid),
      .csr_rready_i    (csr_rready),
      .irq_o           (irq)
  );

  // TCP engine with the replay servers behind it
  gfh_tcp_engine #(
      .SEED(13)
  ) tcp (
      .clk_i       (clk),
      .rst_ni      (engine_rst_n),
      .cycle_i     (cycle),
      .time_i      (time_value),
      .tx_tdata_i  (tcp_tx_tdata),
      .tx_tkeep_i  (tcp_tx_tkeep),
      .tx_tvalid_i (tcp_tx_tvalid),
      .tx_tready_o (tcp_tx_tready),
      .rx_tdata_o  (tcp_rx_tdata),
      .rx_tkeep_o  (tcp_rx_tkeep),
      .rx_tvalid_o (tcp_rx_tvalid),
      .rx_tready_i (tcp_rx_tready),
      .open_valid_i(tcp_open_valid),
      .open_ready_o(tcp_open_ready),
      .open_ip_i   (tcp_open_ip),
      .open_port_i (tcp_open_port),
      .close_i     (tcp_close),
      .state_o     (tcp_state)
  );

  // Requests checked so far
  int unsigned requests_checked = 0;

  `include "gfh_top_t_harness.svh"
  `include "gfh_top_t_counters.svh"

  // Tests live in a class so that the simulator keeps each one a separate routine
  class gfh_top_t_tests;
    `include "gfh_top_t_steps.svh"
    `include "gfh_top_reduced_tests.svh"
    `include "gfh_top_t_tests.svh"
    `include "gfh_top_u_reg_tests.svh"
    `include "gfh_top_t_reg_tests.svh"
    `include "gfh_top_t_cover_tests.svh"
    `include "gfh_top_counter_tests.svh"
    `include "gfh_top_u_core_tests.svh"
    `include "gfh_top_session_tests.svh"
    `include "gfh_top_replay_tests.svh"
    `include "gfh_top_port_tests.svh"
    `include "gfh_top_latency_tests.svh"
    `include "gfh_top_spill_tests.svh"
    `include "gfh_top_recovery_checks.svh"
    `include "gfh_top_pace_tests.svh"
    `include "gfh_top_t_traced_tests.svh"
    `include "gfh_top_t_sweep_tests.svh"
  endclass

  gfh_top_t_tests env;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "live_basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = DEFAULT_MAX_CYCLES;
    if (test_name == "catchup") max_cycles = 4_000_000;
    build_environment();
    env = new();
    $display("test %s seed %0d", test_name, seed);
    power_up();
    if (env.reduced_case(test_name)) env.run_reduced();
    else if (env.traced_case(test_name)) env.run_traced();
    else if (env.sweep_case(test_name)) env.run_sweep();
    else env.run();
  end

endmodule
