// Register file

module gfh_csr
  import gfh_pkg::*;
#(
    parameter bit BUILD_T = 1'b0
) (
    input  logic                               clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  time_t                              time_i,
    input  logic        [  CSR_ADDR_WIDTH-1:0] awaddr_i,
    input  logic                               awvalid_i,
    output logic                               awready_o,
    input  logic        [  CSR_DATA_WIDTH-1:0] wdata_i,
    input  logic        [CSR_DATA_WIDTH/8-1:0] wstrb_i,
    input  logic                               wvalid_i,
    output logic                               wready_o,
    output logic        [                 1:0] bresp_o,
    output logic                               bvalid_o,
    input  logic                               bready_i,
    input  logic        [  CSR_ADDR_WIDTH-1:0] araddr_i,
    input  logic                               arvalid_i,
    output logic                               arready_o,
    output logic        [  CSR_DATA_WIDTH-1:0] rdata_o,
    output logic        [                 1:0] rresp_o,
    output logic                               rvalid_o,
    input  logic                               rready_i,
    input  csr_status_t                        status_i,
    input  csr_events_t                        events_i,
    output gfh_cfg_t                           cfg_o,
    output gfh_cmd_t                           cmd_o,
    output logic                               irq_o
);

  `include "gfh_assert.svh"

  typedef logic [CSR_DATA_WIDTH-1:0] word_t;
  typedef logic [CSR_ADDR_WIDTH-1:0] addr_t;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam word_t IdBuildU = 32'h4746_4855;
  localparam word_t IdBuildT = 32'h4746_4854;
  localparam word_t Version = 32'h0001_0000;

  // Read-only and command offsets
  localparam addr_t AddrId = 12'h000;
  localparam addr_t AddrVersion = 12'h004;
  localparam addr_t AddrCmd = 12'h010;
  localparam addr_t AddrStatus = 12'h040;
  localparam addr_t AddrNextLo = 12'h048;
  localparam addr_t AddrNextHi = 12'h04C;
  localparam addr_t AddrHeadLo = 12'h050;
  localparam addr_t AddrHeadHi = 12'h054;
  localparam addr_t AddrSpilled = 12'h058;
  localparam addr_t AddrRequests = 12'h05C;
  localparam addr_t AddrRetries = 12'h060;
  localparam addr_t AddrRecovery = 12'h064;
  localparam addr_t AddrSession0 = 12'h068;
  localparam addr_t AddrSession1 = 12'h06C;
  localparam addr_t AddrSession2 = 12'h070;
  localparam addr_t AddrLiveSinceLo = 12'h078;
  localparam addr_t AddrLiveSinceHi = 12'h07C;
  localparam addr_t AddrJoinTimeLo = 12'h080;
  localparam addr_t AddrJoinTimeHi = 12'h084;
  localparam addr_t AddrSpillLossLo = 12'h088;
  localparam addr_t AddrSpillLossHi = 12'h08C;
  localparam addr_t AddrLossSeqLo = 12'h090;
  localparam addr_t AddrLossSeqHi = 12'h094;
  localparam addr_t AddrLineSkew = 12'h098;
  localparam addr_t AddrIrqStatus = 12'h0A0;

  // Read-write registers, by index
  localparam int unsigned JoinCtrl = 0;
  localparam int unsigned JoinSession0 = 1;
  localparam int unsigned JoinSession1 = 2;
  localparam int unsigned JoinSession2 = 3;
  localparam int unsigned JoinFirstLo = 4;
  localparam int unsigned JoinFirstHi = 5;
  localparam int unsigned IrqEnable = 6;
  localparam int unsigned LineAGroup = 7;
  localparam int unsigned LineAPort = 8;
  localparam int unsigned LineBGroup = 9;
  localparam int unsigned LineBPort = 10;
  localparam int unsigned Vlan = 11;
  localparam int unsigned LocalMacLo = 12;
  localparam int unsigned LocalMacHi = 13;
  localparam int unsigned LocalIp = 14;
  localparam int unsigned LocalPort = 15;
  localparam int unsigned TickCycles = 16;
  localparam int unsigned PaceRate = 17;
  localparam int unsigned PaceBurst = 18;
  localparam int unsigned PaceOutstanding = 19;
  localparam int unsigned GapWait = 20;
  localparam int unsigned SkewWindow = 21;
  localparam int unsigned LineDownTimeout = 22;
  localparam int unsigned RequestTimeout = 23;
  localparam int unsigned Backoff = 24;
  localparam int unsigned Attempts = 25;
  localparam int unsigned DataRingBaseLo = 26;
  localparam int unsigned DataRingBaseHi = 27;
  localparam int unsigned DataRingSizeLo = 28;
  localparam int unsigned DataRingSizeHi = 29;
  localparam int unsigned IndexRingBaseLo = 30;
  localparam int unsigned IndexRingBaseHi = 31;
  localparam int unsigned IndexRingSizeLo = 32;
  localparam int unsigned IndexRingSizeHi = 33;
  localparam int unsigned SpillLowWater = 34;
  localparam int unsigned ServerFirst = 35;
  localparam int unsigned ServerRegs = 5;
  localparam int unsigned RwCount = ServerFirst + ServerRegs * SERVERS;

  // Counters: four blocks of sixteen, the receivers and then recovery
  localparam int unsigned RxCounters = $bits(csr_rx_events_t);
  localparam int unsigned RecoveryCounters = 16;
  localparam int unsigned CounterBlock = 16;
  localparam int unsigned RxDuplicates = 13;
  localparam int unsigned CounterSlots = (CSR_RECEIVERS + 1) * CounterBlock;
  localparam int unsigned Interrupts = 14;
  localparam int unsigned SkewWidth = 16;

  typedef logic [Interrupts-1:0] irq_t;

  // Interrupt status bits
  localparam int unsigned IrqLineADown = 0;
  localparam int unsigned IrqLineBDown = 1;
  localparam int unsigned IrqLive = 2;
  localparam int unsigned IrqSession = 3;
  localparam int unsigned IrqEndOfSession = 4;
  localparam int unsigned IrqLoss = 5;
  localparam int unsigned IrqSpillLoss = 6;
  localparam int unsigned IrqDramError = 7;
  localparam int unsigned IrqFailover = 8;
  localparam int unsigned IrqCmdError = 9;
  localparam int unsigned IrqIdle = 10;
  localparam int unsigned IrqReplayDown = 11;
  localparam int unsigned IrqLineAUp = 12;
  localparam int unsigned IrqLineBUp = 13;

  // Offset of a read-write register
  function automatic addr_t rw_addr(int unsigned index);
    addr_t addr;
    case (index)
      JoinCtrl:        addr = 12'h014;
      JoinSession0:    addr = 12'h018;
      JoinSession1:    addr = 12'h01C;
      JoinSession2:    addr = 12'h020;
      JoinFirstLo:     addr = 12'h028;
      JoinFirstHi:     addr = 12'h02C;
      IrqEnable:       addr = 12'h0A4;
      LineAGroup:      addr = 12'h100;
      LineAPort:       addr = 12'h104;
      LineBGroup:      addr = 12'h108;
      LineBPort:       addr = 12'h10C;
      Vlan:            addr = 12'h110;
      LocalMacLo:      addr = 12'h120;
      LocalMacHi:      addr = 12'h124;
      LocalIp:         addr = 12'h128;
      LocalPort:       addr = 12'h12C;
      TickCycles:      addr = 12'h140;
      PaceRate:        addr = 12'h144;
      PaceBurst:       addr = 12'h148;
      PaceOutstanding: addr = 12'h14C;
      GapWait:         addr = 12'h160;
      SkewWindow:      addr = 12'h164;
      LineDownTimeout: addr = 12'h168;
      RequestTimeout:  addr = 12'h16C;
      Backoff:         addr = 12'h170;
      Attempts:        addr = 12'h174;
      DataRingBaseLo:  addr = 12'h180;
      DataRingBaseHi:  addr = 12'h184;
      DataRingSizeLo:  addr = 12'h188;
      DataRingSizeHi:  addr = 12'h18C;
      IndexRingBaseLo: addr = 12'h190;
      IndexRingBaseHi: addr = 12'h194;
      IndexRingSizeLo: addr = 12'h198;
      IndexRingSizeHi: addr = 12'h19C;
      SpillLowWater:   addr = 12'h1A0;
      default: begin
        addr = 12'h200 + addr_t'(((index - ServerFirst) / ServerRegs) * 32'h20) +
            addr_t'(((index - ServerFirst) % ServerRegs) * 32'h4);
      end
    endcase
    return addr;
  endfunction

  // Writable bits of a read-write register
  function automatic word_t rw_mask(int unsigned index);
    word_t mask;
    case (index)
      JoinCtrl: mask = 32'h1 | (word_t'((1 << SERVERS) - 1) << 8);
      JoinSession2, LineAPort, LineBPort, LocalMacHi, LocalPort: mask = 32'h0000_FFFF;
      TickCycles, PaceRate, PaceBurst, SkewWindow, SpillLowWater: mask = 32'h0000_FFFF;
      IrqEnable: mask = word_t'((1 << Interrupts) - 1);
      Vlan: mask = 32'h0001_0FFF;
      PaceOutstanding, Attempts: mask = 32'h0000_000F;
      DataRingBaseLo, DataRingSizeLo, IndexRingBaseLo, IndexRingSizeLo: mask = 32'hFFFF_F000;
      DataRingBaseHi, DataRingSizeHi, IndexRingBaseHi, IndexRingSizeHi: mask = 32'h0000_00FF;
      JoinSession0, JoinSession1, JoinFirstLo, JoinFirstHi, LineAGroup, LineBGroup, LocalMacLo,
          LocalIp, GapWait, LineDownTimeout, RequestTimeout, Backoff:
      mask = 32'hFFFF_FFFF;
      default: begin
        case ((index - ServerFirst) % ServerRegs)
          0:       mask = 32'h0000_0001;
          2, 4:    mask = 32'h0000_FFFF;
          default: mask = 32'hFFFF_FFFF;
        endcase
      end
    endcase
    return mask;
  endfunction

  // Reset value of a read-write register
  function automatic word_t rw_reset(int unsigned index);
    word_t value;
    case (index)
      JoinFirstLo:     value = 32'd1;
      TickCycles:      value = 32'd600;
      PaceRate:        value = 32'd6;
      PaceBurst:       value = 32'd512;
      PaceOutstanding: value = 32'd8;
      GapWait:         value = 32'd1200;
      SkewWindow:      value = 32'd1200;
      LineDownTimeout: value = 32'd600000;
      RequestTimeout:  value = 32'd60000;
      Backoff:         value = 32'd6000;
      Attempts:        value = 32'd3;
      SpillLowWater:   value = 32'd256;
      default:         value = '0;
    endcase
    return value;
  endfunction

  // Registers that change only while the block is idle
  function automatic bit rw_idle(int unsigned index);
    return (index >= LineAGroup && index <= LocalPort) ||
        (index >= DataRingBaseLo && index <= IndexRingSizeHi) || (index >= ServerFirst);
  endfunction

  // Slot of a counter, or CounterSlots for an offset that holds none
  function automatic int unsigned counter_slot(logic [CSR_ADDR_WIDTH-1:2] word);
    int unsigned block;
    int unsigned index;
    block = int'(word[7:6]);
    index = int'(word[5:2]);
    if (word[11:8] == 4'h4 && block < CSR_RECEIVERS && index < RxCounters) begin
      return block * CounterBlock + index;
    end
    if (word[11:8] == 4'h5 && block == 0 && index < RecoveryCounters) begin
      return CSR_RECEIVERS * CounterBlock + index;
    end
    return CounterSlots;
  endfunction

  logic                               out_of_reset_q;
  logic                               aw_held_q;
  addr_t                              aw_addr_q;
  logic                               w_held_q;
  word_t                              w_data_q;
  logic        [CSR_DATA_WIDTH/8-1:0] w_strb_q;
  logic                               bvalid_q;
  logic        [                 1:0] bresp_q;
  logic                               rvalid_q;
  logic        [                 1:0] rresp_q;
  word_t                              rdata_q;

  word_t                              rw_q             [     RwCount];
  word_t                              counter_q        [CounterSlots];
  logic        [    CounterSlots-1:0] counter_present;
  csr_events_t                        events_q;
  csr_status_t                        status_q;
  logic        [                 1:0] line_up_q;
  logic                               lost_q;
  word_t                              lost_span_q;
  word_t                              requests_q;
  word_t                              retries_q;
  time_t                              live_since_q;
  time_t                              join_time_q;
  logic        [                63:0] spill_loss_seq_q;
  logic        [                63:0] loss_seq_q;
  logic                               skew_measured_q;
  logic                               skew_late_b_q;
  logic        [       SkewWidth-1:0] skew_q;
  irq_t                               irq_status_q;
  logic                               irq_q;
  logic                               join_pending_q;
  gfh_cmd_t                           cmd_q;

  // High halves latched by reads of the low halves
  word_t                              next_hi_q;
  word_t                              head_hi_q;
  word_t                              live_since_hi_q;
  word_t                              join_time_hi_q;
  word_t                              spill_loss_hi_q;
  word_t                              loss_seq_hi_q;
  logic        [                47:0] session_hi_q;

  logic                               aw_take;
  logic                               w_take;
  logic                               ar_take;
  logic                               r_done;
  logic                               b_done;
  logic                               write_go;
  word_t                              write_mask;
  logic        [         RwCount-1:0] write_hit;
  logic                               write_rw;
  logic                               write_ro;
  logic                               write_cmd;
  logic                               write_irq;
  logic                               write_ok;
  logic                               block_idle;
  logic                               join_request;
  logic                               leave_request;
  logic                               join_valid;
  logic                               join_accept;
  logic                               leave_accept;
  logic                               cmd_refused;
  irq_t                               irq_set;
  irq_t                               irq_clear;
  irq_t                               irq_enable;
  logic                               irq_pending;
  logic                               write_counter;
  logic                               unused_low_bits;
  logic        [                63:0] next_wide;
  logic        [                63:0] head_wide;
  logic        [                63:0] join_first;
  logic        [                39:0] data_ring_size;
  logic        [                39:0] index_ring_size;
  logic        [         SERVERS-1:0] servers_enabled;
  logic        [         SERVERS-1:0] join_servers;
  word_t                              read_value;
  logic                               read_hit;
  word_t                              rw_read;
  logic                               rw_read_hit;
  int unsigned                        read_slot;

  // Ignore the byte address within a register
  assign unused_low_bits = ^{awaddr_i[1:0], araddr_i[1:0]};

  assign next_wide = 64'(status_q.next);
  assign head_wide = 64'(status_q.head);

  // Accept nothing in reset and one transfer of each kind at a time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign awready_o = out_of_reset_q && !aw_held_q && !bvalid_q;
  assign wready_o  = out_of_reset_q && !w_held_q && !bvalid_q;
  assign arready_o = out_of_reset_q && !rvalid_q;
  assign aw_take   = awvalid_i && awready_o;
  assign w_take    = wvalid_i && wready_o;
  assign ar_take   = arvalid_i && arready_o;
  assign b_done    = bvalid_q && bready_i;
  assign r_done    = rvalid_q && rready_i;
  assign write_go  = aw_held_q && w_held_q && !bvalid_q;

  // Hold write address and data until both are in
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      bvalid_q  <= 1'b0;
      bresp_q   <= RespOkay;
      rvalid_q  <= 1'b0;
      rresp_q   <= RespOkay;
    end else begin
      if (aw_take) begin
        aw_held_q <= 1'b1;
      end else if (write_go) begin
        aw_held_q <= 1'b0;
      end
      if (w_take) begin
        w_held_q <= 1'b1;
      end else if (write_go) begin
        w_held_q <= 1'b0;
      end
      if (write_go) begin
        bvalid_q <= 1'b1;
        bresp_q  <= write_ok ? RespOkay : RespSlverr;
      end else if (b_done) begin
        bvalid_q <= 1'b0;
      end
      if (ar_take) begin
        rvalid_q <= 1'b1;
        rresp_q  <= read_hit ? RespOkay : RespSlverr;
      end else if (r_done) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_take) begin
      aw_addr_q <= {awaddr_i[CSR_ADDR_WIDTH-1:2], 2'b00};
    end
    if (w_take) begin
      w_data_q <= wdata_i;
      w_strb_q <= wstrb_i;
    end
  end

  assign bvalid_o = bvalid_q;
  assign bresp_o  = bresp_q;
  assign rvalid_o = rvalid_q;
  assign rresp_o  = rresp_q;
  assign rdata_o  = rdata_q;

  // Decode the write
  for (genvar b = 0; b < CSR_DATA_WIDTH / 8; b++) begin : g_strobe
    assign write_mask[b*8+:8] = {8{w_strb_q[b]}};
  end

  for (genvar i = 0; i < RwCount; i++) begin : g_write_hit
    assign write_hit[i] = aw_addr_q == rw_addr(i);
  end

  assign write_rw = |write_hit;
  assign write_cmd = aw_addr_q == AddrCmd;
  assign write_irq = aw_addr_q == AddrIrqStatus;
  assign write_counter = counter_slot(aw_addr_q[CSR_ADDR_WIDTH-1:2]) != CounterSlots;
  assign write_ro = (aw_addr_q == AddrId) || (aw_addr_q == AddrVersion) || write_counter ||
      (aw_addr_q >= AddrStatus && aw_addr_q <= AddrLineSkew && aw_addr_q != 12'h044 &&
       aw_addr_q != 12'h074);

  // A join may be pending in the units for a few cycles before STATE leaves IDLE
  assign block_idle = (status_i.state == RCV_IDLE) && !status_i.leaving && !join_pending_q;

  always_comb begin
    write_ok = 1'b1;
    if (!(write_rw || write_cmd || write_irq || write_ro)) begin
      write_ok = 1'b0;
    end
    for (int i = 0; i < RwCount; i++) begin
      if (write_hit[i] && rw_idle(i) && !block_idle) begin
        write_ok = 1'b0;
      end
    end
  end

  // Check commands
  assign data_ring_size = {rw_q[DataRingSizeHi][7:0], rw_q[DataRingSizeLo][31:12], 12'h000};
  assign index_ring_size = {rw_q[IndexRingSizeHi][7:0], rw_q[IndexRingSizeLo][31:12], 12'h000};
  assign join_servers = rw_q[JoinCtrl][8+:SERVERS];
  assign join_first = {rw_q[JoinFirstHi], rw_q[JoinFirstLo]};

  for (genvar n = 0; n < SERVERS; n++) begin : g_enabled
    assign servers_enabled[n] = rw_q[ServerFirst+n*ServerRegs][0];
  end

  assign join_request = write_go && write_cmd && w_strb_q[0] && w_data_q[0];
  assign leave_request = write_go && write_cmd && w_strb_q[0] && w_data_q[1];
  assign join_valid = block_idle && |(join_servers & servers_enabled) &&
      (data_ring_size != '0) && (index_ring_size != '0);
  assign join_accept = join_request && !leave_request && join_valid;
  assign leave_accept = leave_request && !join_request &&
      !((status_i.state == RCV_IDLE) && !status_i.leaving && !join_pending_q);
  assign cmd_refused = join_request && (leave_request || !join_valid);

  // Issue commands, keeping the join arguments until the next join
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q          <= '0;
      join_pending_q <= 1'b0;
      join_time_q    <= '0;
    end else begin
      cmd_q.join_session  <= join_accept;
      cmd_q.leave_session <= leave_accept;
      if (join_accept) begin
        cmd_q.session_any <= rw_q[JoinCtrl][0];
        cmd_q.session <= {rw_q[JoinSession2][15:0], rw_q[JoinSession1], rw_q[JoinSession0]};
        cmd_q.first <= (join_first == '0) ? seq_t'(1) : seq_t'(join_first);
        cmd_q.servers <= join_servers;
      end
      if (join_accept) begin
        join_pending_q <= 1'b1;
      end else if (status_i.state != RCV_IDLE) begin
        join_pending_q <= 1'b0;
      end
      if (join_accept) begin
        join_time_q <= time_i;
      end
    end
  end

  assign cmd_o = cmd_q;

  // Read-write registers
  for (genvar i = 0; i < RwCount; i++) begin : g_rw
    localparam word_t Mask = rw_mask(i);
    localparam word_t ResetValue = rw_reset(i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rw_q[i] <= ResetValue;
      end else if (write_go && write_hit[i] && write_ok) begin
        rw_q[i] <= (rw_q[i] & ~(write_mask & Mask)) | (w_data_q & write_mask & Mask);
      end
    end
  end

  // Configuration
  always_comb begin
    cfg_o = '0;
    cfg_o.line[0].group = rw_q[LineAGroup];
    cfg_o.line[0].port = rw_q[LineAPort][15:0];
    cfg_o.line[1].group = rw_q[LineBGroup];
    cfg_o.line[1].port = rw_q[LineBPort][15:0];
    cfg_o.vlan_check = rw_q[Vlan][16];
    cfg_o.vlan_id = rw_q[Vlan][11:0];
    cfg_o.local_mac = {rw_q[LocalMacHi][15:0], rw_q[LocalMacLo]};
    cfg_o.local_ip = rw_q[LocalIp];
    cfg_o.local_port = rw_q[LocalPort][15:0];
    cfg_o.tick_cycles = rw_q[TickCycles][15:0];
    cfg_o.pace_rate = rw_q[PaceRate][15:0];
    cfg_o.pace_burst = rw_q[PaceBurst][15:0];
    cfg_o.gap_wait = rw_q[GapWait];
    cfg_o.skew_window = rw_q[SkewWindow][15:0];
    cfg_o.line_down_timeout = rw_q[LineDownTimeout];
    cfg_o.request_timeout = rw_q[RequestTimeout];
    cfg_o.backoff = rw_q[Backoff];
    cfg_o.data_ring_base = {rw_q[DataRingBaseHi][7:0], rw_q[DataRingBaseLo][31:12], 12'h000};
    cfg_o.data_ring_size = data_ring_size;
    cfg_o.index_ring_base = {rw_q[IndexRingBaseHi][7:0], rw_q[IndexRingBaseLo][31:12], 12'h000};
    cfg_o.index_ring_size = index_ring_size;
    cfg_o.spill_low_water = rw_q[SpillLowWater][15:0];

    // Apply the documented floors and ceilings
    cfg_o.pace_outstanding = (rw_q[PaceOutstanding][3:0] > 4'(OUTSTANDING)) ? 4'(OUTSTANDING) :
        rw_q[PaceOutstanding][3:0];
    cfg_o.attempts = (rw_q[Attempts][3:0] == 4'd0) ? 4'd1 : rw_q[Attempts][3:0];

    for (int n = 0; n < SERVERS; n++) begin
      cfg_o.server[n].enable = rw_q[ServerFirst+n*ServerRegs][0];
      cfg_o.server[n].mac = {
        rw_q[ServerFirst+n*ServerRegs+2][15:0], rw_q[ServerFirst+n*ServerRegs+1]
      };
      cfg_o.server[n].ip = rw_q[ServerFirst+n*ServerRegs+3];
      cfg_o.server[n].port = rw_q[ServerFirst+n*ServerRegs+4][15:0];
    end
  end

  // Register events and status as they arrive from across the core
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q    <= '0;
      status_q    <= '0;
      line_up_q   <= '0;
      lost_q      <= 1'b0;
      lost_span_q <= '0;
    end else begin
      events_q    <= events_i;
      status_q    <= status_i;
      line_up_q   <= {status_q.line_b_up, status_q.line_a_up};
      lost_q      <= events_q.loss;
      lost_span_q <= word_t'(events_q.loss_last) - word_t'(events_q.loss_first);
    end
  end

  // Count events, wrapping at 2^32
  for (genvar slot = 0; slot < CounterSlots; slot++) begin : g_counter
    localparam int unsigned Block = slot / CounterBlock;
    localparam int unsigned Index = slot % CounterBlock;

    if ((Block < CSR_RECEIVERS && Index < RxCounters) || Block == CSR_RECEIVERS) begin : g_present
      word_t increment;
      logic  carry;

      if (Block < CSR_RECEIVERS) begin : g_rx
        logic [RxCounters-1:0] flags;

        // Field order of csr_rx_events_t matches the counter offsets, FRAMES first
        assign flags = events_q.rx[Block];
        assign carry = 1'b0;

        // Add the copies a line drops with a whole-frame skip or hold drops as held already, and
        // the replay copies that the arbiter and the merge drop, to DUPLICATES
        if (Index == RxDuplicates) begin : g_skipped
          assign increment = word_t'(flags[RxCounters-1-Index]) + word_t'(events_q.skipped[Block]);
        end else begin : g_single
          assign increment = word_t'(flags[RxCounters-1-Index]);
        end
      end else begin : g_recovery
        // A LOSS record adds last - first + 1, the one taken as the carry into the add
        always_comb begin
          carry = 1'b0;
          case (Index)
            0:       increment = word_t'(events_q.gap_opened);
            1:       increment = word_t'(events_q.gap_merge);
            2:       increment = word_t'(events_q.gap_split_refused);
            3:       increment = word_t'(events_q.request);
            4:       increment = word_t'(events_q.retry);
            5:       increment = word_t'(events_q.timeouts);
            6:       increment = word_t'(events_q.failover);
            7:       increment = word_t'(events_q.loss);
            8: begin
              increment = lost_q ? lost_span_q : '0;
              carry     = lost_q;
            end
            9:       increment = word_t'(events_q.spill_drop);
            10:      increment = word_t'(events_q.retract);
            11:      increment = word_t'(events_q.frames_failed);
            12:      increment = word_t'(events_q.replay_drop);
            13:      increment = word_t'(events_q.replay_refusal);
            14:      increment = word_t'(events_q.dram_errors);
            default: increment = word_t'(events_q.session_change);
          endcase
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          counter_q[slot] <= '0;
        end else begin
          counter_q[slot] <= counter_q[slot] + increment + word_t'(carry);
        end
      end

      assign counter_present[slot] = 1'b1;
    end else begin : g_absent
      assign counter_q[slot] = '0;
      assign counter_present[slot] = 1'b0;
    end
  end

  // Status counts, restarted by each accepted join
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requests_q <= '0;
      retries_q  <= '0;
    end else if (cmd_q.join_session) begin
      requests_q <= '0;
      retries_q  <= '0;
    end else begin
      requests_q <= requests_q + word_t'(events_q.request);
      retries_q  <= retries_q + word_t'(events_q.retry);
    end
  end

  // Capture the time of entering LIVE and the last skew measurement
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_since_q    <= '0;
      skew_measured_q <= 1'b0;
      skew_late_b_q   <= 1'b0;
      skew_q          <= '0;
    end else begin
      if (events_i.entered_live) begin
        live_since_q <= time_i;
      end
      if (events_q.skew_valid) begin
        skew_measured_q <= 1'b1;
        skew_late_b_q <= events_q.skew_late_b;
        skew_q <= (events_q.skew[STAMP_WIDTH-1:SkewWidth] != '0) ? '1 :
            events_q.skew[SkewWidth-1:0];
      end
    end
  end

  // Interrupt status, where a set wins over a clear in the same cycle
  always_comb begin
    irq_set                  = '0;
    irq_set[IrqLineADown]    = events_q.line_a_down;
    irq_set[IrqLineBDown]    = events_q.line_b_down;
    irq_set[IrqLive]         = events_q.entered_live;
    irq_set[IrqSession]      = events_q.session_adopted;
    irq_set[IrqEndOfSession] = events_q.end_of_session;
    irq_set[IrqLoss]         = events_q.loss;
    irq_set[IrqSpillLoss]    = events_q.spill_loss;
    irq_set[IrqDramError]    = events_q.dram_errors != '0;
    irq_set[IrqFailover]     = events_q.failover;
    irq_set[IrqCmdError]     = cmd_refused;
    irq_set[IrqIdle]         = events_q.returned_idle;
    irq_set[IrqReplayDown]   = events_q.replay_down;
    irq_set[IrqLineAUp]      = status_q.line_a_up && !line_up_q[0];
    irq_set[IrqLineBUp]      = status_q.line_b_up && !line_up_q[1];
  end

  assign irq_enable  = rw_q[IrqEnable][Interrupts-1:0];
  assign irq_pending = |(irq_status_q & irq_enable);
  assign irq_clear   = (write_go && write_irq) ? irq_t'(w_data_q & write_mask) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_q        <= irq_pending;
    end
  end

  assign irq_o = irq_q;

  // Capture the first sequence of a loss each time its bit is set from clear. An event in the
  // cycle of a clear counts as a new one, so software that clears and then reads is not left
  // with the sequence of the loss it has already handled.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_loss_seq_q <= '0;
      loss_seq_q       <= '0;
    end else begin
      if (irq_set[IrqSpillLoss] && (!irq_status_q[IrqSpillLoss] || irq_clear[IrqSpillLoss])) begin
        spill_loss_seq_q <= 64'(events_q.spill_loss_seq);
      end
      if (irq_set[IrqLoss] && (!irq_status_q[IrqLoss] || irq_clear[IrqLoss])) begin
        loss_seq_q <= 64'(events_q.loss_first);
      end
    end
  end

  // Select read data
  always_comb begin
    rw_read = '0;
    rw_read_hit = 1'b0;
    for (int i = 0; i < RwCount; i++) begin
      if (araddr_i[CSR_ADDR_WIDTH-1:2] == rw_addr(i) [CSR_ADDR_WIDTH-1:2]) begin
        rw_read = rw_read | rw_q[i];
        rw_read_hit = 1'b1;
      end
    end
  end

  assign read_slot = counter_slot(araddr_i[CSR_ADDR_WIDTH-1:2]);

  always_comb begin
    read_value = '0;
    read_hit   = 1'b1;
    case ({
      araddr_i[CSR_ADDR_WIDTH-1:2], 2'b00
    })
      AddrId:          read_value = BUILD_T ? IdBuildT : IdBuildU;
      AddrVersion:     read_value = Version;
      AddrCmd:         read_value = '0;
      AddrStatus: begin
        read_value[1:0]   = status_q.state;
        read_value[3:2]   = status_q.mode;
        read_value[4]     = status_q.line_a_up;
        read_value[5]     = status_q.line_b_up;
        read_value[7:6]   = status_q.epoch;
        read_value[8]     = status_q.leaving;
        read_value[9]     = status_q.draining;
        read_value[13:12] = 2'(status_q.server);
        read_value[17:16] = BUILD_T ? status_q.tcp_state : 2'b00;
      end
      AddrNextLo:      read_value = next_wide[31:0];
      AddrNextHi:      read_value = next_hi_q;
      AddrHeadLo:      read_value = head_wide[31:0];
      AddrHeadHi:      read_value = head_hi_q;
      AddrSpilled:     read_value = status_q.spilled;
      AddrRequests:    read_value = requests_q;
      AddrRetries:     read_value = retries_q;
      AddrRecovery: begin
        read_value[5:0]   = status_q.gaps;
        read_value[11:8]  = status_q.in_flight;
        read_value[31:16] = status_q.tokens;
      end
      AddrSession0:    read_value = status_q.session[31:0];
      AddrSession1:    read_value = session_hi_q[31:0];
      AddrSession2:    read_value = word_t'(session_hi_q[47:32]);
      AddrLiveSinceLo: read_value = live_since_q[31:0];
      AddrLiveSinceHi: read_value = live_since_hi_q;
      AddrJoinTimeLo:  read_value = join_time_q[31:0];
      AddrJoinTimeHi:  read_value = join_time_hi_q;
      AddrSpillLossLo: read_value = spill_loss_seq_q[31:0];
      AddrSpillLossHi: read_value = spill_loss_hi_q;
      AddrLossSeqLo:   read_value = loss_seq_q[31:0];
      AddrLossSeqHi:   read_value = loss_seq_hi_q;
      AddrLineSkew: begin
        read_value[SkewWidth-1:0] = skew_q;
        read_value[16]            = skew_late_b_q;
        read_value[31]            = skew_measured_q;
      end
      AddrIrqStatus:   read_value = word_t'(irq_status_q);
      default: begin
        if (rw_read_hit) begin
          read_value = rw_read;
        end else if (read_slot != CounterSlots && counter_present[read_slot]) begin
          read_value = counter_q[read_slot];
        end else begin
          read_hit = 1'b0;
        end
      end
    endcase
  end

  // Answer reads and latch high halves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q         <= '0;
      next_hi_q       <= '0;
      head_hi_q       <= '0;
      live_since_hi_q <= '0;
      join_time_hi_q  <= '0;
      spill_loss_hi_q <= '0;
      loss_seq_hi_q   <= '0;
      session_hi_q    <= '0;
    end else if (ar_take) begin
      rdata_q <= read_value;
      case ({
        araddr_i[CSR_ADDR_WIDTH-1:2], 2'b00
      })
        AddrNextLo:      next_hi_q <= next_wide[63:32];
        AddrHeadLo:      head_hi_q <= head_wide[63:32];
        AddrLiveSinceLo: live_since_hi_q <= live_since_q[63:32];
        AddrJoinTimeLo:  join_time_hi_q <= join_time_q[63:32];
        AddrSpillLossLo: spill_loss_hi_q <= spill_loss_seq_q[63:32];
        AddrLossSeqLo:   loss_seq_hi_q <= loss_seq_q[63:32];
        AddrSession0:    session_hi_q <= status_q.session[79:32];
        default:         ;
      endcase
    end
  end

  // Checks
  `GFH_ASSERT_HANDSHAKE(b_stable, bvalid_o, bready_i, bresp_o)
  `GFH_ASSERT_HANDSHAKE(r_stable, rvalid_o, rready_i, {rresp_o, rdata_o})
  `GFH_ASSERT(one_write_at_a_time, bvalid_o |-> !awready_o && !wready_o)
  `GFH_ASSERT(one_read_at_a_time, rvalid_o |-> !arready_o)
  `GFH_ASSERT(no_join_and_leave, !(cmd_o.join_session && cmd_o.leave_session))
  `GFH_ASSERT(join_pulse, cmd_o.join_session |=> !cmd_o.join_session)
  `GFH_ASSERT(irq_follows_status, irq_o == $past(irq_pending))
  `GFH_ASSERT_KNOWN(outputs_known, {awready_o, wready_o, bvalid_o, arready_o, rvalid_o, irq_o})
  `GFH_ASSERT(irq_set_wins, $past(irq_set) == ($past(irq_set) & irq_status_q))
  `GFH_ASSERT(irq_clear_without_set, $past(irq_clear & ~irq_set) == ($past(irq_clear & ~irq_set)
              & ~irq_status_q))

endmodule
