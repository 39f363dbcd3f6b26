// Testbench top parts shared by builds U and T

// Register map
localparam logic [11:0] REG_ID = 12'h000;
localparam logic [11:0] REG_VERSION = 12'h004;
localparam logic [11:0] REG_CMD = 12'h010;
localparam logic [11:0] REG_JOIN_CTRL = 12'h014;
localparam logic [11:0] REG_JOIN_SESSION_0 = 12'h018;
localparam logic [11:0] REG_JOIN_SESSION_1 = 12'h01c;
localparam logic [11:0] REG_JOIN_SESSION_2 = 12'h020;
localparam logic [11:0] REG_JOIN_FIRST_LO = 12'h028;
localparam logic [11:0] REG_JOIN_FIRST_HI = 12'h02c;
localparam logic [11:0] REG_STATUS = 12'h040;
localparam logic [11:0] REG_NEXT_LO = 12'h048;
localparam logic [11:0] REG_HEAD_LO = 12'h050;
localparam logic [11:0] REG_SPILLED = 12'h058;
localparam logic [11:0] REG_REQUESTS = 12'h05c;
localparam logic [11:0] REG_RETRIES = 12'h060;
localparam logic [11:0] REG_RECOVERY = 12'h064;
localparam logic [11:0] REG_SESSION_0 = 12'h068;
localparam logic [11:0] REG_LIVE_SINCE_LO = 12'h078;
localparam logic [11:0] REG_JOIN_TIME_LO = 12'h080;
localparam logic [11:0] REG_SPILL_LOSS_SEQ_LO = 12'h088;
localparam logic [11:0] REG_SPILL_LOSS_SEQ_HI = 12'h08c;
localparam logic [11:0] REG_IRQ_STATUS = 12'h0a0;
localparam logic [11:0] REG_IRQ_ENABLE = 12'h0a4;
localparam logic [11:0] REG_LINE_A_GROUP = 12'h100;
localparam logic [11:0] REG_LINE_A_PORT = 12'h104;
localparam logic [11:0] REG_LINE_B_GROUP = 12'h108;
localparam logic [11:0] REG_LINE_B_PORT = 12'h10c;
localparam logic [11:0] REG_VLAN = 12'h110;
localparam logic [11:0] REG_LOCAL_MAC_LO = 12'h120;
localparam logic [11:0] REG_LOCAL_MAC_HI = 12'h124;
localparam logic [11:0] REG_LOCAL_IP = 12'h128;
localparam logic [11:0] REG_LOCAL_PORT = 12'h12c;
localparam logic [11:0] REG_TICK_CYCLES = 12'h140;
localparam logic [11:0] REG_PACE_RATE = 12'h144;
localparam logic [11:0] REG_PACE_BURST = 12'h148;
localparam logic [11:0] REG_PACE_OUTSTANDING = 12'h14c;
localparam logic [11:0] REG_GAP_WAIT = 12'h160;
localparam logic [11:0] REG_SKEW_WINDOW = 12'h164;
localparam logic [11:0] REG_LINE_DOWN_TIMEOUT = 12'h168;
localparam logic [11:0] REG_REQUEST_TIMEOUT = 12'h16c;
localparam logic [11:0] REG_BACKOFF = 12'h170;
localparam logic [11:0] REG_ATTEMPTS = 12'h174;
localparam logic [11:0] REG_DATA_RING_BASE_LO = 12'h180;
localparam logic [11:0] REG_DATA_RING_SIZE_LO = 12'h188;
localparam logic [11:0] REG_DATA_RING_SIZE_HI = 12'h18c;
localparam logic [11:0] REG_INDEX_RING_BASE_LO = 12'h190;
localparam logic [11:0] REG_INDEX_RING_SIZE_LO = 12'h198;
localparam logic [11:0] REG_INDEX_RING_SIZE_HI = 12'h19c;
localparam logic [11:0] REG_SPILL_LOW_WATER = 12'h1a0;
localparam logic [11:0] REG_SERVER_BASE = 12'h200;

// Status and interrupt fields
localparam int unsigned STATE_IDLE = 0;
localparam int unsigned STATE_WAIT_LIVE = 1;
localparam int unsigned STATE_CATCHUP = 2;
localparam int unsigned STATE_LIVE = 3;
localparam int unsigned IRQ_LINE_A_DOWN = 0;
localparam int unsigned IRQ_LINE_B_DOWN = 1;
localparam int unsigned IRQ_LIVE = 2;
localparam int unsigned IRQ_SESSION = 3;
localparam int unsigned IRQ_END_OF_SESSION = 4;
localparam int unsigned IRQ_LOSS = 5;
localparam int unsigned IRQ_SPILL_LOSS = 6;
localparam int unsigned IRQ_DRAM_ERROR = 7;
localparam int unsigned IRQ_FAILOVER = 8;
localparam int unsigned IRQ_CMD_ERROR = 9;
localparam int unsigned IRQ_IDLE = 10;
localparam int unsigned IRQ_REPLAY_DOWN = 11;

// Feed addressing
localparam logic [31:0] GROUP_A = 32'hef01_0101;
localparam logic [31:0] GROUP_B = 32'hef01_0102;
localparam logic [15:0] PORT_A = 16'd5001;
localparam logic [15:0] PORT_B = 16'd5002;
localparam time_t TIME_BASE = 64'h0000_1000_0000_0000;
localparam u64_t DEFAULT_MAX_CYCLES = 2_000_000;

// Clock, cycle count and ingress time
logic  clk = 1'b0;
logic  rst_n = 1'b1;
logic  models_rst_n;
bit    powered = 1'b0;
int    reset_count = 0;
u64_t  cycle = 0;
time_t time_value;
always #1 clk = ~clk;
always @(posedge clk) cycle <= cycle + 1;

// The models leave their random initial state at once and stay in reset until the block's
// first reset ends, so nothing is taken from the block before then.
initial #0.1 powered = 1'b1;
assign models_rst_n = rst_n && !(powered && reset_count == 0);
assign time_value   = TIME_BASE + time_t'(cycle);

// Ports common to both tops
logic [LINE_WIDTH-1:0] line_a_tdata, line_b_tdata;
logic [LINE_KEEP_WIDTH-1:0] line_a_tkeep, line_b_tkeep;
logic line_a_tvalid, line_b_tvalid;
logic line_a_tlast, line_b_tlast;
logic line_a_tuser, line_b_tuser;
logic line_a_tready, line_b_tready;
logic [MSG_WIDTH-1:0] out_tdata;
logic [MSG_KEEP_WIDTH-1:0] out_tkeep;
logic out_tvalid, out_tlast, out_tready;
out_user_t out_tuser;
logic [DRAM_ID_WIDTH-1:0] dram_awid, dram_bid, dram_arid, dram_rid;
logic [DRAM_ADDR_WIDTH-1:0] dram_awaddr, dram_araddr;
logic [7:0] dram_awlen, dram_arlen;
logic [2:0] dram_awsize, dram_arsize;
logic [1:0] dram_awburst, dram_arburst, dram_bresp, dram_rresp;
logic dram_awvalid, dram_awready, dram_wlast, dram_wvalid, dram_wready, dram_bvalid, dram_bready;
logic dram_arvalid, dram_arready, dram_rlast, dram_rvalid, dram_rready;
logic [DRAM_DATA_WIDTH-1:0] dram_wdata, dram_rdata;
logic [DRAM_STRB_WIDTH-1:0] dram_wstrb;
logic [CSR_ADDR_WIDTH-1:0] csr_awaddr, csr_araddr;
logic [CSR_DATA_WIDTH-1:0] csr_wdata, csr_rdata;
logic [3:0] csr_wstrb;
logic [1:0] csr_bresp, csr_rresp;
logic csr_awvalid, csr_awready, csr_wvalid, csr_wready, csr_bvalid, csr_bready;
logic csr_arvalid, csr_arready, csr_rvalid, csr_rready;
logic irq;

// Models around the top
gfh_stream_source #(
    .SEED(11)
) line_a (
    .clk_i   (clk),
    .rst_ni  (models_rst_n),
    .cycle_i (cycle),
    .time_i  (time_value),
    .tdata_o (line_a_tdata),
    .tkeep_o (line_a_tkeep),
    .tvalid_o(line_a_tvalid),
    .tlast_o (line_a_tlast),
    .tuser_o (line_a_tuser),
    .tready_i(line_a_tready)
);

gfh_stream_source #(
    .SEED(12)
) line_b (
    .clk_i   (clk),
    .rst_ni  (models_rst_n),
    .cycle_i (cycle),
    .time_i  (time_value),
    .tdata_o (line_b_tdata),
    .tkeep_o (line_b_tkeep),
    .tvalid_o(line_b_tvalid),
    .tlast_o (line_b_tlast),
    .tuser_o (line_b_tuser),
    .tready_i(line_b_tready)
);

gfh_out_sink #(
    .SEED(15)
) out (
    .clk_i   (clk),
    .rst_ni  (models_rst_n),
    .cycle_i (cycle),
    .tdata_i (out_tdata),
    .tkeep_i (out_tkeep),
    .tvalid_i(out_tvalid),
    .tlast_i (out_tlast),
    .tuser_i (out_tuser),
    .tready_o(out_tready)
);

gfh_dram_model #(
    .READ_LATENCY (120),
    .SEED         (16),
    .STOP_ON_ERROR(1'b0)
) dram (
    .clk_i         (clk),
    .rst_ni        (models_rst_n),
    .dram_awid_i   (dram_awid),
    .dram_awaddr_i (dram_awaddr),
    .dram_awlen_i  (dram_awlen),
    .dram_awsize_i (dram_awsize),
    .dram_awburst_i(dram_awburst),
    .dram_awvalid_i(dram_awvalid),
    .dram_awready_o(dram_awready),
    .dram_wdata_i  (dram_wdata),
    .dram_wstrb_i  (dram_wstrb),
    .dram_wlast_i  (dram_wlast),
    .dram_wvalid_i (dram_wvalid),
    .dram_wready_o (dram_wready),
    .dram_bid_o    (dram_bid),
    .dram_bresp_o  (dram_bresp),
    .dram_bvalid_o (dram_bvalid),
    .dram_bready_i (dram_bready),
    .dram_arid_i   (dram_arid),
    .dram_araddr_i (dram_araddr),
    .dram_arlen_i  (dram_arlen),
    .dram_arsize_i (dram_arsize),
    .dram_arburst_i(dram_arburst),
    .dram_arvalid_i(dram_arvalid),
    .dram_arready_o(dram_arready),
    .dram_rid_o    (dram_rid),
    .dram_rdata_o  (dram_rdata),
    .dram_rresp_o  (dram_rresp),
    .dram_rlast_o  (dram_rlast),
    .dram_rvalid_o (dram_rvalid),
    .dram_rready_i (dram_rready)
);

gfh_csr_master #(
    .SEED(17)
) csr (
    .clk_i        (clk),
    .rst_ni       (models_rst_n),
    .cycle_i      (cycle),
    .csr_awaddr_o (csr_awaddr),
    .csr_awvalid_o(csr_awvalid),
    .csr_awready_i(csr_awready),
    .csr_wdata_o  (csr_wdata),
    .csr_wstrb_o  (csr_wstrb),
    .csr_wvalid_o (csr_wvalid),
    .csr_wready_i (csr_wready),
    .csr_bresp_i  (csr_bresp),
    .csr_bvalid_i (csr_bvalid),
    .csr_bready_o (csr_bready),
    .csr_araddr_o (csr_araddr),
    .csr_arvalid_o(csr_arvalid),
    .csr_arready_i(csr_arready),
    .csr_rdata_i  (csr_rdata),
    .csr_rresp_i  (csr_rresp),
    .csr_rvalid_i (csr_rvalid),
    .csr_rready_o (csr_rready)
);

// Environment
string test_name;
int unsigned seed;
u64_t max_cycles;
gfh_random rng;
gfh_publisher publisher;
gfh_line_model model_a;
gfh_line_model model_b;
gfh_replay_farm farm;
gfh_refmodel refmodel;
gfh_pcap pcap;
gfh_record records[$];
int unsigned passed = 0;
int unsigned failed = 0;
bit in_reset = 1'b0;
int unsigned reset_edges = 0;
int unsigned reset_errors = 0;
int unsigned pacing_errors = 0;

// Token bucket shadow for the pacing check
int unsigned shadow_rate = 6;
int unsigned shadow_burst = 512;
int unsigned shadow_tick = 600;
int unsigned shadow_outstanding = 8;
longint shadow_tokens = 0;
u64_t shadow_tick_count = 0;
u64_t reset_release_cycle = 0;
int unsigned timeout_cycles = 60_000;
u64_t stall_limit = 100_000;
u64_t last_progress_cycle = 0;
int unsigned feeders = 0;
u64_t cancel_cycle = 0;
bit stop_feed = 1'b0;
string pcap_dir;

`include "gfh_top_u_cover.svh"
`include "gfh_counter_check.svh"
`include "gfh_catchup_check.svh"
