// Gate-level reset check, build U

module tb_gate_x;
  import gfh_pkg::*;

  localparam int unsigned ResetCycles = 20;
  localparam int unsigned RunCycles = 200;
  localparam int unsigned Controls = 19;

  logic                       clk;
  logic                       rst_n;
  logic [     TIME_WIDTH-1:0] time_count;

  // Idle stimulus
  logic [     LINE_WIDTH-1:0] zero_data = '0;
  logic [LINE_KEEP_WIDTH-1:0] zero_keep = '0;

  // Control outputs
  logic                       line_a_tready;
  logic                       line_b_tready;
  logic                       rply_rx_tready;
  logic                       rply_tx_tvalid;
  logic                       out_tvalid;
  logic                       dram_awvalid;
  logic                       dram_wvalid;
  logic                       dram_bready;
  logic                       dram_arvalid;
  logic                       dram_rready;
  logic                       csr_awready;
  logic                       csr_wready;
  logic                       csr_bvalid;
  logic                       csr_arready;
  logic                       csr_rvalid;
  logic                       irq;
  logic                       rply_tx_tlast;
  logic                       out_tlast;
  logic                       dram_wlast;
  logic [       Controls-1:0] controls;

  // Open data outputs
  // Only the control outputs must be known after reset, so the data is left unread.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [     LINE_WIDTH-1:0] rply_tx_tdata;
  logic [LINE_KEEP_WIDTH-1:0] rply_tx_tkeep;
  logic [      MSG_WIDTH-1:0] out_tdata;
  logic [ MSG_KEEP_WIDTH-1:0] out_tkeep;
  logic [ OUT_USER_WIDTH-1:0] out_tuser;
  logic [  DRAM_ID_WIDTH-1:0] dram_awid;
  logic [DRAM_ADDR_WIDTH-1:0] dram_awaddr;
  logic [                7:0] dram_awlen;
  logic [                2:0] dram_awsize;
  logic [                1:0] dram_awburst;
  logic [DRAM_DATA_WIDTH-1:0] dram_wdata;
  logic [DRAM_STRB_WIDTH-1:0] dram_wstrb;
  logic [  DRAM_ID_WIDTH-1:0] dram_arid;
  logic [DRAM_ADDR_WIDTH-1:0] dram_araddr;
  logic [                7:0] dram_arlen;
  logic [                2:0] dram_arsize;
  logic [                1:0] dram_arburst;
  logic [                1:0] csr_bresp;
  logic [ CSR_DATA_WIDTH-1:0] csr_rdata;
  logic [                1:0] csr_rresp;
  /* verilator lint_on UNUSEDSIGNAL */

  gfh_top_u u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .time_i          (time_count),
      .line_a_tdata_i  (zero_data),
      .line_a_tkeep_i  (zero_keep),
      .line_a_tvalid_i (1'b0),
      .line_a_tlast_i  (1'b0),
      .line_a_tuser_i  (1'b0),
      .line_a_tready_o (line_a_tready),
      .line_b_tdata_i  (zero_data),
      .line_b_tkeep_i  (zero_keep),
      .line_b_tvalid_i (1'b0),
      .line_b_tlast_i  (1'b0),
      .line_b_tuser_i  (1'b0),
      .line_b_tready_o (line_b_tready),
      .rply_rx_tdata_i (zero_data),
      .rply_rx_tkeep_i (zero_keep),
      .rply_rx_tvalid_i(1'b0),
      .rply_rx_tlast_i (1'b0),
      .rply_rx_tuser_i (1'b0),
      .rply_rx_tready_o(rply_rx_tready),
      .rply_tx_tdata_o (rply_tx_tdata),
      .rply_tx_tkeep_o (rply_tx_tkeep),
      .rply_tx_tvalid_o(rply_tx_tvalid),
      .rply_tx_tlast_o (rply_tx_tlast),
      .rply_tx_tready_i(1'b1),
      .out_tdata_o     (out_tdata),
      .out_tkeep_o     (out_tkeep),
      .out_tvalid_o    (out_tvalid),
      .out_tlast_o     (out_tlast),
      .out_tuser_o     (out_tuser),
      .out_tready_i    (1'b1),
      .dram_awid_o     (dram_awid),
      .dram_awaddr_o   (dram_awaddr),
      .dram_awlen_o    (dram_awlen),
      .dram_awsize_o   (dram_awsize),
      .dram_awburst_o  (dram_awburst),
      .dram_awvalid_o  (dram_awvalid),
      .dram_awready_i  (1'b1),
      .dram_wdata_o    (dram_wdata),
      .dram_wstrb_o    (dram_wstrb),
      .dram_wlast_o    (dram_wlast),
      .dram_wvalid_o   (dram_wvalid),
      .dram_wready_i   (1'b1),
      .dram_bid_i      ('0),
      .dram_bresp_i    ('0),
      .dram_bvalid_i   (1'b0),
      .dram_bready_o   (dram_bready),
      .dram_arid_o     (dram_arid),
      .dram_araddr_o   (dram_araddr),
      .dram_arlen_o    (dram_arlen),
      .dram_arsize_o   (dram_arsize),
      .dram_arburst_o  (dram_arburst),
      .dram_arvalid_o  (dram_arvalid),
      .dram_arready_i  (1'b1),
      .dram_rid_i      ('0),
      .dram_rdata_i    ('0),
      .dram_rresp_i    ('0),
      .dram_rlast_i    (1'b0),
      .dram_rvalid_i   (1'b0),
      .dram_rready_o   (dram_rready),
      .csr_awaddr_i    ('0),
      .csr_awvalid_i   (1'b0),
      .csr_awready_o   (csr_awready),
      .csr_wdata_i     ('0),
      .csr_wstrb_i     ('0),
      .csr_wvalid_i    (1'b0),
      .csr_wready_o    (csr_wready),
      .csr_bresp_o     (csr_bresp),
      .csr_bvalid_o    (csr_bvalid),
      .csr_bready_i    (1'b1),
      .csr_araddr_i    ('0),
      .csr_arvalid_i   (1'b0),
      .csr_arready_o   (csr_arready),
      .csr_rdata_o     (csr_rdata),
      .csr_rresp_o     (csr_rresp),
      .csr_rvalid_o    (csr_rvalid),
      .csr_rready_i    (1'b1),
      .irq_o           (irq)
  );

  assign controls = {
    line_a_tready,
    line_b_tready,
    rply_rx_tready,
    rply_tx_tvalid,
    out_tvalid,
    dram_awvalid,
    dram_wvalid,
    dram_bready,
    dram_arvalid,
    dram_rready,
    csr_awready,
    csr_wready,
    csr_bvalid,
    csr_arready,
    csr_rvalid,
    irq,
    rply_tx_tvalid ? rply_tx_tlast : 1'b0,
    out_tvalid ? out_tlast : 1'b0,
    dram_wvalid ? dram_wlast : 1'b0
  };

  // Run the clock and the time input
  // The netlist carries no delays, so one time unit per half period is enough.
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial time_count = '0;

  always @(posedge clk) time_count <= time_count + 1'b1;

  // Hold reset, release it and watch the control outputs
  int passed = 0;
  int failed = 0;

  task automatic check_known(input string phase, input int cycle);
    if ($isunknown(controls)) begin
      failed++;
      if (failed <= 10) begin
        $display("gate_x: %s cycle %0d, unknown control outputs %b", phase, cycle, controls);
      end
    end else begin
      passed++;
    end
  endtask

  initial begin
    rst_n = 1'b0;
    $display("gate_x: reset asserted from time zero, every flop starts unknown");
    repeat (ResetCycles) @(negedge clk);
    check_known("in reset", ResetCycles);

    rst_n = 1'b1;
    $display("gate_x: reset released, checking %0d cycles", RunCycles);
    for (int cycle = 0; cycle < RunCycles; cycle++) begin
      @(negedge clk);
      check_known("after reset", cycle);
    end

    $display("gate_x: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "gate_x: control outputs unknown after reset");
    $finish;
  end

endmodule
