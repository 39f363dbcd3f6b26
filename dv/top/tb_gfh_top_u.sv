// Build U top-level testbench

`timescale 1ns / 1ps

module tb_gfh_top_u;

  import gfh_pkg::*;
  import gfh_tb_pkg::*;
  import gfh_ref_pkg::*;

  `include "gfh_top_common.svh"

  // Replay port
  logic [LINE_WIDTH-1:0] rply_rx_tdata, rply_tx_tdata;
  logic [LINE_KEEP_WIDTH-1:0] rply_rx_tkeep, rply_tx_tkeep;
  logic rply_rx_tvalid, rply_tx_tvalid;
  logic rply_rx_tlast, rply_tx_tlast;
  logic rply_rx_tuser;
  logic rply_rx_tready, rply_tx_tready;

  gfh_top_u dut (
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
      .rply_rx_tdata_i (rply_rx_tdata),
      .rply_rx_tkeep_i (rply_rx_tkeep),
      .rply_rx_tvalid_i(rply_rx_tvalid),
      .rply_rx_tlast_i (rply_rx_tlast),
      .rply_rx_tuser_i (rply_rx_tuser),
      .rply_rx_tready_o(rply_rx_tready),
      .rply_tx_tdata_o (rply_tx_tdata),
      .rply_tx_tkeep_o (rply_tx_tkeep),
      .rply_tx_tvalid_o(rply_tx_tvalid),
      .rply_tx_tlast_o (rply_tx_tlast),
      .rply_tx_tready_i(rply_tx_tready),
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

  // Unicast MAC models
  gfh_stream_source #(
      .SEED(13)
  ) rply_rx (
      .clk_i   (clk),
      .rst_ni  (models_rst_n),
      .cycle_i (cycle),
      .time_i  (time_value),
      .tdata_o (rply_rx_tdata),
      .tkeep_o (rply_rx_tkeep),
      .tvalid_o(rply_rx_tvalid),
      .tlast_o (rply_rx_tlast),
      .tuser_o (rply_rx_tuser),
      .tready_i(rply_rx_tready)
  );

  gfh_stream_sink #(
      .SEED(14)
  ) rply_tx (
      .clk_i   (clk),
      .rst_ni  (models_rst_n),
      .cycle_i (cycle),
      .tdata_i (rply_tx_tdata),
      .tkeep_i (rply_tx_tkeep),
      .tvalid_i(rply_tx_tvalid),
      .tlast_i (rply_tx_tlast),
      .tready_o(rply_tx_tready)
  );

  // Request forwarding to the servers
  bit forward_requests = 1'b1;

  `include "gfh_top_u_harness.svh"
  `include "gfh_top_u_counters.svh"

  // Tests live in a class so that the simulator keeps each one a separate routine
  class gfh_top_u_tests;
    `include "gfh_top_u_steps.svh"
    `include "gfh_top_reduced_tests.svh"
    `include "gfh_top_u_tests.svh"
    `include "gfh_top_u_model_tests.svh"
    `include "gfh_top_counter_tests.svh"
    `include "gfh_top_sweep_tests.svh"
  endclass

  gfh_top_u_tests env;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "live_basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = DEFAULT_MAX_CYCLES;
    if (test_name == "catchup") max_cycles = 4_000_000;
    build_environment();
    if ($test$plusargs("keep_going")) refmodel.stop_on_error = 1'b0;
    env = new();
    $display("test %s seed %0d", test_name, seed);
    power_up();
    if (env.reduced_case(test_name)) env.run_reduced();
    else if (env.sweep_case(test_name)) env.run_sweep();
    else env.run();
  end

endmodule
