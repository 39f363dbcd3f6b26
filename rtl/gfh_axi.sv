// DRAM AXI4 master

module gfh_axi
  import gfh_pkg::*;
#(
    parameter int unsigned INDEX_READS = 4,
    parameter int unsigned BEAT_DEPTH  = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Read clients, index reader and data reader
    input  logic         [AXI_READ_CLIENTS-1:0] rd_cmd_valid_i,
    output logic         [AXI_READ_CLIENTS-1:0] rd_cmd_ready_o,
    input  axi_rd_cmd_t  [AXI_READ_CLIENTS-1:0] rd_cmd_i,
    output logic         [AXI_READ_CLIENTS-1:0] rd_beat_valid_o,
    input  logic         [AXI_READ_CLIENTS-1:0] rd_beat_ready_i,
    output axi_rd_beat_t [AXI_READ_CLIENTS-1:0] rd_beat_o,

    // Write client
    input  logic         wr_cmd_valid_i,
    output logic         wr_cmd_ready_o,
    input  axi_wr_cmd_t  wr_cmd_i,
    input  logic         wr_beat_valid_i,
    output logic         wr_beat_ready_o,
    input  axi_wr_beat_t wr_beat_i,
    output logic         wr_done_valid_o,
    output axi_wr_done_t wr_done_o,

    // Read beat (bit 1) and write response (bit 0) other than OKAY
    output logic [1:0] resp_error_o,

    // DRAM
    output logic [  DRAM_ID_WIDTH-1:0] dram_awid_o,
    output logic [DRAM_ADDR_WIDTH-1:0] dram_awaddr_o,
    output logic [ DRAM_LEN_WIDTH-1:0] dram_awlen_o,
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
    output logic [ DRAM_LEN_WIDTH-1:0] dram_arlen_o,
    output logic [                2:0] dram_arsize_o,
    output logic [                1:0] dram_arburst_o,
    output logic                       dram_arvalid_o,
    input  logic                       dram_arready_i,
    input  logic [  DRAM_ID_WIDTH-1:0] dram_rid_i,
    input  logic [DRAM_DATA_WIDTH-1:0] dram_rdata_i,
    input  logic [                1:0] dram_rresp_i,
    input  logic                       dram_rlast_i,
    input  logic                       dram_rvalid_i,
    output logic                       dram_rready_o
);

  `include "gfh_assert.svh"

  localparam int unsigned Clients = AXI_READ_CLIENTS;
  localparam int unsigned Tags = DRAM_READS;
  localparam int unsigned RobDepth = Tags * DRAM_BURST_BEATS;
  localparam int unsigned RobAddrWidth = $clog2(RobDepth);
  localparam int unsigned QuotaWidth = $clog2(Tags + 1);
  localparam int unsigned ArrivedWidth = DRAM_BURST_WIDTH + 1;
  localparam int unsigned WriteCountWidth = $clog2(DRAM_WRITES + 1);
  localparam int unsigned BeatCountWidth = $clog2(BEAT_DEPTH + 1);
  localparam int unsigned AddressWidth = DRAM_ID_WIDTH + DRAM_ADDR_WIDTH + DRAM_BURST_WIDTH;
  localparam int unsigned WriteWidth = DRAM_DATA_WIDTH + 1;
  localparam logic [QuotaWidth-1:0] IndexQuota = QuotaWidth'(INDEX_READS);
  localparam logic [QuotaWidth-1:0] DataQuota = QuotaWidth'(Tags - INDEX_READS);
  localparam logic [1:0] RespOkay = 2'b00;

  typedef struct packed {
    logic [DRAM_ID_WIDTH-1:0] id;
    dram_addr_t               addr;
    burst_len_t               len;
  } address_t;

  // Read tags, each with its own 16-beat slice of the reorder buffer
  logic         [            Tags-1:0] tag_busy_q;
  burst_len_t                          tag_len_q        [   Tags];
  logic         [    ArrivedWidth-1:0] tag_arrived_q    [   Tags];
  logic         [      QuotaWidth-1:0] client_reads_q   [Clients];
  logic         [      QuotaWidth-1:0] client_quota     [Clients];
  logic                                free_any;
  dram_tag_t                           free_tag;
  logic         [         Clients-1:0] client_open;
  logic                                read_pick;
  logic                                read_rr_q;
  logic                                read_issue;
  axi_rd_cmd_t                         issue_cmd;
  logic         [         Clients-1:0] order_push;
  logic         [         Clients-1:0] order_valid;
  dram_tag_t                           order_tag        [Clients];
  logic         [         Clients-1:0] order_pop;
  logic                                ar_ready;
  address_t                            ar_in;
  address_t                            ar_out;

  // Read data input stage
  logic                                rready_q;
  logic                                r_valid_q;
  dram_tag_t                           r_tag_q;
  logic         [ DRAM_DATA_WIDTH-1:0] r_data_q;
  logic         [                 1:0] r_resp_q;
  logic                                r_last_q;
  dram_tag_t                           r_tag;
  logic         [    ArrivedWidth-1:0] r_beat;
  logic         [    RobAddrWidth-1:0] rob_waddr;

  // Reorder buffer drain: each client's current and next burst, held in registers
  logic         [         Clients-1:0] cur_valid_q;
  dram_tag_t                           cur_tag_q        [Clients];
  burst_len_t                          cur_len_q        [Clients];
  logic         [    ArrivedWidth-1:0] cur_arrived_q    [Clients];
  logic         [         Clients-1:0] nxt_valid_q;
  dram_tag_t                           nxt_tag_q        [Clients];
  burst_len_t                          nxt_len_q        [Clients];
  logic         [    ArrivedWidth-1:0] nxt_arrived_q    [Clients];
  logic         [         Clients-1:0] finish;
  logic         [         Clients-1:0] promote;
  logic         [         Clients-1:0] drain_ready;
  logic         [DRAM_BURST_WIDTH-1:0] drain_beat_q     [Clients];
  logic         [         Clients-1:0] drain_grant;
  logic                                drain_rr_q;
  logic                                drain;
  logic                                drain_client;
  dram_tag_t                           drain_tag;
  logic                                drain_last;
  logic         [    RobAddrWidth-1:0] rob_raddr;
  logic         [      WriteWidth-1:0] rob_rdata;
  logic                                pending_q;
  logic                                pending_client_q;
  logic                                pending_last_q;
  logic         [         Clients-1:0] beat_push;
  logic         [         Clients-1:0] beat_room;
  logic         [  BeatCountWidth-1:0] beat_count       [Clients];
  axi_rd_beat_t                        beat_in;

  // Write path
  logic         [ WriteCountWidth-1:0] writes_q;
  logic                                aw_ready;
  address_t                            aw_in;
  address_t                            aw_out;
  logic                                cmd_take;
  logic                                wlen_ready;
  logic                                wlen_valid;
  burst_len_t                          wlen_head;
  logic                                beat_take;
  logic                                beat_last;
  burst_len_t                          w_beat_q;
  logic                                w_ready;
  logic         [      WriteWidth-1:0] w_out;
  logic                                bready_q;
  logic                                b_take;
  logic                                done_valid_q;
  axi_wr_done_t                        done_q;

  assign client_quota[AXI_RD_INDEX] = IndexQuota;
  assign client_quota[AXI_RD_DATA]  = DataQuota;

  // Find the lowest free tag
  always_comb begin
    free_any = 1'b0;
    free_tag = '0;
    for (int t = Tags - 1; t >= 0; t--) begin
      if (!tag_busy_q[t]) begin
        free_any = 1'b1;
        free_tag = dram_tag_t'(t);
      end
    end
  end

  // Choose a read client, alternating when both ask
  for (genvar c = 0; c < Clients; c++) begin : g_open
    assign client_open[c] = rd_cmd_valid_i[c] && (client_reads_q[c] != client_quota[c]);
  end

  assign read_pick  = (client_open == 2'b11) ? !read_rr_q : client_open[1];
  assign read_issue = (client_open != '0) && free_any && ar_ready;
  assign issue_cmd  = rd_cmd_i[read_pick];

  always_comb begin
    rd_cmd_ready_o = '0;
    order_push = '0;
    if (read_issue) begin
      rd_cmd_ready_o[read_pick] = 1'b1;
      order_push[read_pick] = 1'b1;
    end
  end

  assign ar_in = '{id: DRAM_ID_WIDTH'(free_tag), addr: issue_cmd.addr, len: issue_cmd.len};

  // Issue order per client
  for (genvar c = 0; c < Clients; c++) begin : g_order
    logic order_ready;

    gfh_fifo #(
        .WIDTH(DRAM_TAG_WIDTH),
        .DEPTH((c == AXI_RD_INDEX) ? INDEX_READS : Tags - INDEX_READS)
    ) u_order (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (order_push[c]),
        .in_ready_o (order_ready),
        .in_data_i  (free_tag),
        .out_valid_o(order_valid[c]),
        .out_ready_i(order_pop[c]),
        .out_data_o (order_tag[c]),
        .count_o    ()
    );

    `GFH_ASSERT(order_room, order_push[c] |-> order_ready)
  end

  gfh_skid #(
      .WIDTH(AddressWidth)
  ) u_ar (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (read_issue),
      .in_ready_o (ar_ready),
      .in_data_i  (ar_in),
      .out_valid_o(dram_arvalid_o),
      .out_ready_i(dram_arready_i),
      .out_data_o (ar_out)
  );

  assign dram_arid_o    = ar_out.id;
  assign dram_araddr_o  = ar_out.addr;
  assign dram_arlen_o   = DRAM_LEN_WIDTH'(ar_out.len);
  assign dram_arsize_o  = DRAM_SIZE_BEAT;
  assign dram_arburst_o = DRAM_BURST_INCR;

  // Register read data; rready stays high, since every burst has its slice reserved
  assign dram_rready_o  = rready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_q  <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      rready_q  <= 1'b1;
      r_valid_q <= dram_rvalid_i && rready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dram_rvalid_i && rready_q) begin
      r_tag_q  <= dram_rid_i[DRAM_TAG_WIDTH-1:0];
      r_data_q <= dram_rdata_i;
      r_resp_q <= dram_rresp_i;
      r_last_q <= dram_rlast_i;
    end
  end

  // Place each beat in its tag's slice
  assign r_tag = r_tag_q;
  assign r_beat = tag_arrived_q[r_tag];
  assign rob_waddr = {r_tag, r_beat[DRAM_BURST_WIDTH-1:0]};

  gfh_ram_1r1w #(
      .WIDTH(WriteWidth),
      .DEPTH(RobDepth)
  ) u_rob (
      .clk_i  (clk_i),
      .we_i   (r_valid_q),
      .waddr_i(rob_waddr),
      .wdata_i({r_resp_q != RespOkay, r_data_q}),
      .re_i   (drain),
      .raddr_i(rob_raddr),
      .rdata_o(rob_rdata)
  );

  // Drain each client's oldest burst as its beats arrive
  for (genvar c = 0; c < Clients; c++) begin : g_drain
    logic pending_here;

    assign pending_here = pending_q && (pending_client_q == c);
    assign beat_room[c] = (32'(beat_count[c]) + 32'(pending_here)) < BEAT_DEPTH;
    assign drain_ready[c] = cur_valid_q[c] && beat_room[c] &&
        (cur_arrived_q[c] > {1'b0, drain_beat_q[c]});
    assign finish[c] = drain && drain_last && (drain_client == c);
    assign promote[c] = nxt_valid_q[c] && (!cur_valid_q[c] || finish[c]);

    // Take the next burst from the issue order while the next slot is empty
    assign order_pop[c] = order_valid[c] && !nxt_valid_q[c];
  end

  always_comb begin
    drain_grant = '0;
    if (drain_ready == 2'b11) begin
      drain_grant[!drain_rr_q] = 1'b1;
    end else begin
      drain_grant = drain_ready;
    end
  end

  assign drain = drain_grant != '0;
  assign drain_client = drain_grant[1];
  assign drain_tag = cur_tag_q[drain_client];
  assign drain_last = drain_beat_q[drain_client] == cur_len_q[drain_client];
  assign rob_raddr = {drain_tag, drain_beat_q[drain_client]};

  // Hand each beat to its client
  assign beat_in = '{
          data: rob_rdata[DRAM_DATA_WIDTH-1:0],
          last: pending_last_q,
          error: rob_rdata[DRAM_DATA_WIDTH]
      };

  for (genvar c = 0; c < Clients; c++) begin : g_beat
    logic beat_ready;

    assign beat_push[c] = pending_q && (pending_client_q == c);

    gfh_fifo #(
        .WIDTH($bits(axi_rd_beat_t)),
        .DEPTH(BEAT_DEPTH)
    ) u_beat (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (beat_push[c]),
        .in_ready_o (beat_ready),
        .in_data_i  (beat_in),
        .out_valid_o(rd_beat_valid_o[c]),
        .out_ready_i(rd_beat_ready_i[c]),
        .out_data_o (rd_beat_o[c]),
        .count_o    (beat_count[c])
    );

    `GFH_ASSERT(beat_room_kept, beat_push[c] |-> beat_ready)
  end

  // Track tags, counts and the drain position
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_busy_q       <= '0;
      read_rr_q        <= 1'b0;
      drain_rr_q       <= 1'b0;
      pending_q        <= 1'b0;
      pending_client_q <= 1'b0;
      pending_last_q   <= 1'b0;
      for (int t = 0; t < Tags; t++) begin
        tag_len_q[t]     <= '0;
        tag_arrived_q[t] <= '0;
      end
      cur_valid_q <= '0;
      nxt_valid_q <= '0;
      for (int c = 0; c < Clients; c++) begin
        client_reads_q[c] <= '0;
        drain_beat_q[c]   <= '0;
        cur_tag_q[c]      <= '0;
        cur_len_q[c]      <= '0;
        cur_arrived_q[c]  <= '0;
        nxt_tag_q[c]      <= '0;
        nxt_len_q[c]      <= '0;
        nxt_arrived_q[c]  <= '0;
      end
    end else begin
      if (read_issue) begin
        tag_busy_q[free_tag] <= 1'b1;
        tag_len_q[free_tag]  <= issue_cmd.len;
        read_rr_q            <= read_pick;
      end
      if (r_valid_q) begin
        tag_arrived_q[r_tag] <= r_beat + 1'b1;
      end
      if (drain) begin
        drain_rr_q <= drain_client;
        if (drain_last) begin
          tag_busy_q[drain_tag]    <= 1'b0;
          tag_arrived_q[drain_tag] <= '0;
        end else begin
          drain_beat_q[drain_client] <= drain_beat_q[drain_client] + 1'b1;
        end
      end
      for (int c = 0; c < Clients; c++) begin
        // Count beats of the held bursts as they land
        if (r_valid_q && cur_valid_q[c] && (cur_tag_q[c] == r_tag)) begin
          cur_arrived_q[c] <= cur_arrived_q[c] + 1'b1;
        end
        if (r_valid_q && nxt_valid_q[c] && (nxt_tag_q[c] == r_tag)) begin
          nxt_arrived_q[c] <= nxt_arrived_q[c] + 1'b1;
        end

        // Move the next burst up, or retire the finished one
        if (promote[c]) begin
          cur_valid_q[c] <= 1'b1;
          cur_tag_q[c] <= nxt_tag_q[c];
          cur_len_q[c] <= nxt_len_q[c];
          cur_arrived_q[c] <= nxt_arrived_q[c] +
              ArrivedWidth'(r_valid_q && (nxt_tag_q[c] == r_tag));
          drain_beat_q[c] <= '0;
          nxt_valid_q[c] <= 1'b0;
        end else if (finish[c]) begin
          cur_valid_q[c]  <= 1'b0;
          drain_beat_q[c] <= '0;
        end

        // Fill the next slot, counting beats that came before the burst reached it
        if (order_pop[c]) begin
          nxt_valid_q[c] <= 1'b1;
          nxt_tag_q[c] <= order_tag[c];
          nxt_len_q[c] <= tag_len_q[order_tag[c]];
          nxt_arrived_q[c] <= tag_arrived_q[order_tag[c]] +
              ArrivedWidth'(r_valid_q && (order_tag[c] == r_tag));
        end

        if ((read_issue && (read_pick == 1'(c))) && !finish[c]) begin
          client_reads_q[c] <= client_reads_q[c] + 1'b1;
        end else if (!(read_issue && (read_pick == 1'(c))) && finish[c]) begin
          client_reads_q[c] <= client_reads_q[c] - 1'b1;
        end
      end
      pending_q        <= drain;
      pending_client_q <= drain_client;
      pending_last_q   <= drain_last;
    end
  end

  // Accept a write burst while fewer than the limit are outstanding
  assign cmd_take = wr_cmd_valid_i && aw_ready && wlen_ready &&
      (writes_q != WriteCountWidth'(DRAM_WRITES));
  assign wr_cmd_ready_o = cmd_take;
  assign aw_in = '{id: DRAM_ID_WIDTH'(wr_cmd_i.client), addr: wr_cmd_i.addr, len: wr_cmd_i.len};

  gfh_skid #(
      .WIDTH(AddressWidth)
  ) u_aw (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cmd_take),
      .in_ready_o (aw_ready),
      .in_data_i  (aw_in),
      .out_valid_o(dram_awvalid_o),
      .out_ready_i(dram_awready_i),
      .out_data_o (aw_out)
  );

  assign dram_awid_o    = aw_out.id;
  assign dram_awaddr_o  = aw_out.addr;
  assign dram_awlen_o   = DRAM_LEN_WIDTH'(aw_out.len);
  assign dram_awsize_o  = DRAM_SIZE_BEAT;
  assign dram_awburst_o = DRAM_BURST_INCR;

  // Keep each accepted burst's length to place wlast
  gfh_fifo #(
      .WIDTH(DRAM_BURST_WIDTH),
      .DEPTH(DRAM_WRITES)
  ) u_wlen (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cmd_take),
      .in_ready_o (wlen_ready),
      .in_data_i  (wr_cmd_i.len),
      .out_valid_o(wlen_valid),
      .out_ready_i(beat_take && beat_last),
      .out_data_o (wlen_head),
      .count_o    ()
  );

  // Pass write beats of accepted bursts
  assign beat_take = wr_beat_valid_i && w_ready && wlen_valid;
  assign beat_last = w_beat_q == wlen_head;
  assign wr_beat_ready_o = w_ready && wlen_valid;

  gfh_skid #(
      .WIDTH(WriteWidth)
  ) u_w (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (beat_take),
      .in_ready_o (w_ready),
      .in_data_i  ({beat_last, wr_beat_i.data}),
      .out_valid_o(dram_wvalid_o),
      .out_ready_i(dram_wready_i),
      .out_data_o (w_out)
  );

  assign dram_wdata_o = w_out[DRAM_DATA_WIDTH-1:0];
  assign dram_wlast_o = w_out[DRAM_DATA_WIDTH];
  assign dram_wstrb_o = '1;

  // Report each write response to the writer
  assign dram_bready_o = bready_q;
  assign b_take = dram_bvalid_i && bready_q;
  assign wr_done_valid_o = done_valid_q;
  assign wr_done_o = done_q;
  assign resp_error_o = {r_valid_q && (r_resp_q != RespOkay), done_valid_q && done_q.error};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_q     <= '0;
      w_beat_q     <= '0;
      bready_q     <= 1'b0;
      done_valid_q <= 1'b0;
      done_q       <= '0;
    end else begin
      bready_q     <= 1'b1;
      done_valid_q <= b_take;
      if (b_take) begin
        done_q <= '{client: axi_wr_client_e'(dram_bid_i[0]), error: dram_bresp_i != RespOkay};
      end
      if (cmd_take && !b_take) begin
        writes_q <= writes_q + 1'b1;
      end else if (!cmd_take && b_take) begin
        writes_q <= writes_q - 1'b1;
      end
      if (beat_take) begin
        w_beat_q <= beat_last ? '0 : w_beat_q + 1'b1;
      end
    end
  end

  // AXI handshakes
  `GFH_ASSERT_HANDSHAKE(aw_stable, dram_awvalid_o, dram_awready_i, {dram_awid_o, dram_awaddr_o,
                                                                    dram_awlen_o})
  `GFH_ASSERT_HANDSHAKE(w_stable, dram_wvalid_o, dram_wready_i, {dram_wdata_o, dram_wlast_o})
  `GFH_ASSERT_HANDSHAKE(ar_stable, dram_arvalid_o, dram_arready_i, {dram_arid_o, dram_araddr_o,
                                                                    dram_arlen_o})
  `GFH_ASSERT_HANDSHAKE(cmd_stable, wr_cmd_valid_i, wr_cmd_ready_o, wr_cmd_i)
  `GFH_ASSERT_HANDSHAKE(wbeat_stable, wr_beat_valid_i, wr_beat_ready_o, wr_beat_i)
  `GFH_ASSERT_KNOWN(valids_known, {dram_awvalid_o, dram_wvalid_o, dram_arvalid_o, dram_bready_o,
                                   dram_rready_o, wr_done_valid_o, rd_beat_valid_o})
  `GFH_ASSERT_KNOWN(dram_valids_known, {dram_bvalid_i, dram_rvalid_i})

  // Burst rules: at most 16 beats, beat aligned, inside one 4 KiB page
  `GFH_ASSERT(aw_len, dram_awvalid_o |-> dram_awlen_o < DRAM_LEN_WIDTH'(DRAM_BURST_BEATS))
  `GFH_ASSERT(aw_aligned, dram_awvalid_o |-> dram_awaddr_o[3:0] == '0)
  `GFH_ASSERT(aw_page, dram_awvalid_o |-> ({1'b0, dram_awaddr_o[11:4]} + 9'(dram_awlen_o)) < 9'd256)
  `GFH_ASSERT(ar_len, dram_arvalid_o |-> dram_arlen_o < DRAM_LEN_WIDTH'(DRAM_BURST_BEATS))
  `GFH_ASSERT(ar_aligned, dram_arvalid_o |-> dram_araddr_o[3:0] == '0)
  `GFH_ASSERT(ar_page, dram_arvalid_o |-> ({1'b0, dram_araddr_o[11:4]} + 9'(dram_arlen_o)) < 9'd256)
  `GFH_ASSERT(w_last_matches, beat_take |-> wr_beat_i.last == beat_last)

  // Outstanding limits and response matching
  `GFH_ASSERT(writes_bound, writes_q <= WriteCountWidth'(DRAM_WRITES))
  `GFH_ASSERT(b_expected, dram_bvalid_i |-> writes_q != '0)
  `GFH_ASSERT(b_id_known, dram_bvalid_i |-> dram_bid_i[DRAM_ID_WIDTH-1:1] == '0)
  `GFH_ASSERT(reads_bound, (32'(client_reads_q[0]) + 32'(client_reads_q[1])) == $countones
              (tag_busy_q))
  `GFH_ASSERT(index_quota, client_reads_q[AXI_RD_INDEX] <= IndexQuota)
  `GFH_ASSERT(data_quota, client_reads_q[AXI_RD_DATA] <= DataQuota)
  `GFH_ASSERT(
      r_tag_busy,
      dram_rvalid_i |-> tag_busy_q[dram_rid_i[DRAM_TAG_WIDTH-1:0]] && (dram_rid_i[DRAM_ID_WIDTH-1:DRAM_TAG_WIDTH] == '0))
  `GFH_ASSERT(r_in_burst, r_valid_q |-> r_beat <= {1'b0, tag_len_q[r_tag]})
  `GFH_ASSERT(r_last_matches, r_valid_q |-> r_last_q == (r_beat == {1'b0, tag_len_q[r_tag]}))
  `GFH_ASSERT(issue_free_tag, read_issue |-> !tag_busy_q[free_tag])
  `GFH_ASSERT(free_not_filled, drain && drain_last |-> !(r_valid_q && (r_tag == drain_tag)))
  `GFH_ASSERT(index_head_count, cur_valid_q[0] |-> cur_arrived_q[0] == tag_arrived_q[cur_tag_q[0]])
  `GFH_ASSERT(data_head_count, cur_valid_q[1] |-> cur_arrived_q[1] == tag_arrived_q[cur_tag_q[1]])
  `GFH_ASSERT(next_after_current, nxt_valid_q[0] |-> cur_valid_q[0] || promote[0])
  `GFH_ASSERT(rready_high, $past(rst_ni) && rst_ni |-> dram_rready_o)

  `GFH_COVER(reads_full, tag_busy_q == '1)
  `GFH_COVER(writes_full, writes_q == WriteCountWidth'(DRAM_WRITES))

endmodule
