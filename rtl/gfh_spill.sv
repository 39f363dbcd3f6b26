// DRAM spill store

module gfh_spill
  import gfh_pkg::*;
#(
    parameter int unsigned BUFFER_WORDS = 256,
    parameter int unsigned TABLE_DEPTH  = 32,
    parameter int unsigned ENTRY_DEPTH  = 16,
    parameter int unsigned DATA_DEPTH   = 256,
    parameter int unsigned INDEX_READS  = 4
) (
    input logic     clk_i,
    input logic     rst_ni,
    input gfh_cfg_t cfg_i,

    // From gfh_merge
    input  logic         spill_wr_valid_i,
    output logic         spill_wr_ready_o,
    input  msg_beat_t    spill_wr_i,
    input  logic         spill_frame_valid_i,
    input  frame_event_t spill_frame_i,
    input  logic         spill_publish_i,

    // Leave: drop everything stored, then report empty
    input  logic spill_discard_i,
    output logic spill_discarding_o,

    // To gfh_merge
    output logic             spill_rd_valid_o,
    input  logic             spill_rd_ready_i,
    output msg_beat_t        spill_rd_o,
    output logic      [31:0] spill_count_o,
    output logic             spill_loss_valid_o,
    output seq_t             spill_loss_seq_o,
    output epoch_t           spill_loss_epoch_o,
    output logic             spill_drop_o,
    output spill_total_t     spill_discarded_o,

    // Sequence range of a block hit by a DRAM error response, and each response other than OKAY
    output logic dram_error_valid_o,
    output seq_t dram_error_first_o,
    output seq_t dram_error_last_o,
    output logic [1:0] dram_resp_error_o,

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

  localparam int unsigned BufferAddrWidth = $clog2(BUFFER_WORDS);
  localparam int unsigned BufferCountWidth = $clog2(BUFFER_WORDS + 1);
  localparam int unsigned TableAddrWidth = $clog2(TABLE_DEPTH);
  localparam int unsigned TableCountWidth = $clog2(TABLE_DEPTH + 1);
  localparam int unsigned DataCountWidth = $clog2(DATA_DEPTH + 1);
  localparam int unsigned WordShift = $clog2(DRAM_BEAT_BYTES);
  localparam int unsigned SettleCycles = 4;
  localparam int unsigned ErrorSources = 3;

  // Words of the data ring that neither the produced count nor the front's reservations show:
  // up to three staged words, the pad of a closing block, and three cycles of produced count lag
  localparam int unsigned RingSlack = 8;
  localparam int unsigned FreeWidth = $clog2(BUFFER_WORDS + 1) + 3;
  localparam int unsigned IndexMargin = 4;
  localparam int unsigned HalfWidth = DRAM_WORD_WIDTH / 2;
  localparam int unsigned BurstLastWords = DRAM_BURST_BEATS - 1;
  localparam dram_word_t BurstLast = dram_word_t'(BurstLastWords);

  // Ring bounds, worked out from the registers over three stages
  spill_ring_t                                    data_ring_q;
  spill_ring_t                                    index_ring_q;
  dram_word_t                                     data_end_q;
  dram_word_t                                     index_end_q;
  dram_word_t                                     data_size_q;
  dram_word_t                                     index_size_q;
  dram_word_t                                     data_size_anchor_q;
  dram_word_t                                     index_size_anchor_q;
  spill_ring_t                                    data_anchor_q;
  spill_ring_t                                    index_anchor_q;
  logic                                           anchored_q;
  logic           [                          2:0] settle_q;
  dram_addr_t     [                          3:0] cfg_seen_q;
  logic                                           restart;
  logic                                           restart_q;
  logic                                           enable;
  logic                                           idle;

  // Front to packer
  logic                                           item_valid;
  logic                                           item_ready;
  spill_item_t                                    item;
  spill_total_t                                   stored_total;
  logic                                           front_idle;
  logic                                           done_valid;
  spill_reserve_t                                 done_reserve;

  // Packer state and RAM ports
  logic                                           buf_we;
  logic           [          BufferAddrWidth-1:0] buf_waddr;
  logic           [          DRAM_DATA_WIDTH-1:0] buf_wdata;
  logic                                           buf_re;
  logic           [          BufferAddrWidth-1:0] buf_raddr;
  logic           [          DRAM_DATA_WIDTH-1:0] buf_rdata;
  logic                                           tab_we;
  logic           [           TableAddrWidth-1:0] tab_waddr;
  spill_entry_t                                   tab_wdata;
  spill_words_t                                   tab_words;
  logic                                           tab_re;
  logic           [           TableAddrWidth-1:0] tab_raddr;
  spill_entry_t                                   tab_rdata;
  dram_word_t                                     produced_total;
  dram_word_t                                     committed_total;
  spill_check_t                                   table_total;
  spill_check_t                                   table_commit;
  logic           [         BufferCountWidth-1:0] buffer_words;
  logic                                           buffer_committed;
  logic                                           pack_idle;

  // Writer
  dram_word_t                                     read_total;
  dram_word_t                                     published_words;
  dram_word_t                                     published_blocks;
  spill_check_t                                   published;
  logic           [          TableCountWidth-1:0] table_used;
  logic                                           table_committed;
  logic                                           write_idle;
  logic                                           wr_cmd_valid;
  logic                                           wr_cmd_ready;
  axi_wr_cmd_t                                    wr_cmd;
  logic                                           wr_beat_valid;
  logic                                           wr_beat_ready;
  axi_wr_beat_t                                   wr_beat;
  logic                                           wr_done_valid;
  axi_wr_done_t                                   wr_done;

  // Reader
  logic           [         AXI_READ_CLIENTS-1:0] rd_cmd_valid;
  logic           [         AXI_READ_CLIENTS-1:0] rd_cmd_ready;
  axi_rd_cmd_t    [         AXI_READ_CLIENTS-1:0] rd_cmd;
  logic           [         AXI_READ_CLIENTS-1:0] rd_beat_valid;
  logic           [         AXI_READ_CLIENTS-1:0] rd_beat_ready;
  axi_rd_beat_t   [         AXI_READ_CLIENTS-1:0] rd_beat;
  logic                                           entry_valid;
  logic                                           entry_ready;
  spill_entry_t                                   entry;
  logic                                           entry_error;
  logic           [           DataCountWidth-1:0] data_buffered;
  logic                                           read_idle;
  logic                                           job_valid;
  logic                                           job_ready;
  spill_job_t                                     job;
  dram_word_t                                     freed_blocks;
  logic                                           entry_idle;
  spill_total_t                                   delivered_total;
  dram_word_t                                     freed_words;
  logic                                           unpack_idle;
  spill_total_t                                   discarded;
  logic           [                          1:0] resp_error;
  logic                                           reader_idle;

  // Ring space
  dram_word_t                                     data_used_q;
  dram_word_t                                     usable_q;
  logic           [            DRAM_WORD_WIDTH:0] free_diff_q;
  logic           [                FreeWidth-1:0] ring_free_q;
  dram_word_t                                     index_published_q;
  dram_word_t                                     index_used_q;
  logic           [                  HalfWidth:0] index_low_q;
  logic           [DRAM_WORD_WIDTH-HalfWidth-1:0] index_high_q;
  dram_word_t                                     index_limit_q;
  logic                                           index_room_q;
  logic           [                         31:0] count_q;

  // Errors from the writer, the index reader and the unpacker
  logic           [             ErrorSources-1:0] error_valid;
  logic           [             ErrorSources-1:0] error_ready;
  spill_error_t                                   error_in            [ErrorSources];
  logic           [             ErrorSources-1:0] error_grant;
  logic                                           error_out_q;
  spill_error_t                                   error_out_range_q;

  // Discard at a leave
  logic                                           discarding_q;
  logic                                           wr_waiting_q;
  logic                                           hold_first;
  logic                                           front_wr_valid;
  logic                                           front_wr_ready;
  logic                                           front_loss_valid;
  logic                                           out_valid;
  logic                                           out_ready;
  logic                                           out_open_q;
  logic                                           offered_q;
  logic                                           muted;

  // Work out ring bounds in words
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_ring_q  <= '0;
      index_ring_q <= '0;
      data_end_q   <= '0;
      index_end_q  <= '0;
      data_size_q  <= '0;
      index_size_q <= '0;
      cfg_seen_q   <= '0;
      settle_q     <= 3'(SettleCycles);
    end else begin
      data_ring_q.base <= cfg_i.data_ring_base[DRAM_ADDR_WIDTH-1:WordShift];
      data_size_q <= cfg_i.data_ring_size[DRAM_ADDR_WIDTH-1:WordShift];
      data_end_q <= data_ring_q.base + data_size_q;
      data_ring_q.last <= data_end_q - 1'b1;
      data_ring_q.tail <= data_ring_q.last - BurstLast;
      index_ring_q.base <= cfg_i.index_ring_base[DRAM_ADDR_WIDTH-1:WordShift];
      index_size_q <= cfg_i.index_ring_size[DRAM_ADDR_WIDTH-1:WordShift];
      index_end_q <= index_ring_q.base + index_size_q;
      index_ring_q.last <= index_end_q - 1'b1;
      index_ring_q.tail <= index_ring_q.last - BurstLast;
      cfg_seen_q <= {
        cfg_i.index_ring_size, cfg_i.index_ring_base, cfg_i.data_ring_size, cfg_i.data_ring_base
      };
      if (cfg_seen_q != {cfg_i.index_ring_size, cfg_i.index_ring_base, cfg_i.data_ring_size,
                         cfg_i.data_ring_base}) begin
        settle_q <= 3'(SettleCycles);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
    end
  end

  // Take new ring bounds while the spill is empty; a cycle later every pointer restarts there
  assign idle = front_idle && pack_idle && write_idle && read_idle && entry_idle && unpack_idle &&
      (produced_total == freed_words) && (published_blocks == freed_blocks);
  assign restart = idle && (settle_q == '0) &&
      (!anchored_q || (data_anchor_q != data_ring_q) || (index_anchor_q != index_ring_q));
  assign enable = anchored_q && !restart_q && (settle_q == '0) && (data_anchor_q == data_ring_q) &&
      (index_anchor_q == index_ring_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      anchored_q          <= 1'b0;
      restart_q           <= 1'b0;
      data_anchor_q       <= '0;
      index_anchor_q      <= '0;
      data_size_anchor_q  <= '0;
      index_size_anchor_q <= '0;
    end else begin
      restart_q <= restart;
      if (restart) begin
        anchored_q          <= 1'b1;
        data_anchor_q       <= data_ring_q;
        index_anchor_q      <= index_ring_q;
        data_size_anchor_q  <= data_size_q;
        index_size_anchor_q <= index_size_q;
      end
    end
  end

  // Ring space left for the writer, saturated to the reach of the front's reservations. The index
  // count is added in halves over two stages.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_used_q       <= '0;
      usable_q          <= '0;
      free_diff_q       <= '0;
      ring_free_q       <= '0;
      index_published_q <= '0;
      index_used_q      <= '0;
      index_low_q       <= '0;
      index_high_q      <= '0;
      index_limit_q     <= '0;
      index_room_q      <= 1'b0;
      count_q           <= '0;
    end else begin
      data_used_q <= produced_total - freed_words;
      usable_q    <= data_size_anchor_q - dram_word_t'(RingSlack);
      free_diff_q <= {1'b0, usable_q} - {1'b0, data_used_q};
      if (free_diff_q[DRAM_WORD_WIDTH]) ring_free_q <= '0;
      else if (free_diff_q[DRAM_WORD_WIDTH-1:FreeWidth] != '0) ring_free_q <= '1;
      else ring_free_q <= free_diff_q[FreeWidth-1:0];
      index_published_q <= published_blocks - freed_blocks;
      index_low_q       <= {1'b0, index_published_q[HalfWidth-1:0]} + (HalfWidth + 1)'(table_used);
      index_high_q      <= index_published_q[DRAM_WORD_WIDTH-1:HalfWidth];
      index_used_q      <= {index_high_q + index_low_q[HalfWidth], index_low_q[HalfWidth-1:0]};
      index_limit_q     <= (index_size_anchor_q >> 1) - dram_word_t'(IndexMargin);
      index_room_q      <= index_used_q <= index_limit_q;
      count_q           <= stored_total - delivered_total;
    end
  end

  assign spill_count_o = count_q;
  assign reader_idle   = read_idle && entry_idle && unpack_idle;

  gfh_spill_front #(
      .BUFFER_WORDS(BUFFER_WORDS),
      .TABLE_DEPTH (TABLE_DEPTH)
  ) u_front (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .enable_i           (enable),
      .spill_wr_valid_i   (front_wr_valid),
      .spill_wr_ready_o   (front_wr_ready),
      .spill_wr_i         (spill_wr_i),
      .spill_frame_valid_i(spill_frame_valid_i),
      .spill_frame_i      (spill_frame_i),
      .spill_publish_i    (spill_publish_i || discarding_q),
      .spill_loss_valid_o (front_loss_valid),
      .spill_loss_seq_o   (spill_loss_seq_o),
      .spill_loss_epoch_o (spill_loss_epoch_o),
      .spill_drop_o       (spill_drop_o),
      .stored_total_o     (stored_total),
      .idle_o             (front_idle),
      .reader_idle_i      (reader_idle),
      .buffer_words_i     (buffer_words),
      .buffer_committed_i (buffer_committed),
      .table_used_i       (table_used),
      .table_committed_i  (table_committed),
      .ring_free_i        (ring_free_q),
      .index_room_i       (index_room_q),
      .done_valid_i       (done_valid),
      .done_reserve_i     (done_reserve),
      .item_valid_o       (item_valid),
      .item_ready_i       (item_ready),
      .item_o             (item)
  );

  gfh_spill_pack #(
      .BUFFER_WORDS(BUFFER_WORDS),
      .TABLE_DEPTH (TABLE_DEPTH)
  ) u_pack (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .base_i            (data_anchor_q.base),
      .last_i            (data_anchor_q.last),
      .restart_i         (restart_q),
      .item_valid_i      (item_valid),
      .item_ready_o      (item_ready),
      .item_i            (item),
      .buf_we_o          (buf_we),
      .buf_waddr_o       (buf_waddr),
      .buf_wdata_o       (buf_wdata),
      .read_total_i      (read_total),
      .tab_we_o          (tab_we),
      .tab_waddr_o       (tab_waddr),
      .tab_wdata_o       (tab_wdata),
      .tab_words_o       (tab_words),
      .published_i       (published),
      .produced_total_o  (produced_total),
      .committed_total_o (committed_total),
      .table_total_o     (table_total),
      .table_commit_o    (table_commit),
      .buffer_words_o    (buffer_words),
      .buffer_committed_o(buffer_committed),
      .idle_o            (pack_idle),
      .done_valid_o      (done_valid),
      .done_reserve_o    (done_reserve)
  );

  // Frame and burst buffer, and the table of blocks not yet published
  gfh_ram_1r1w #(
      .WIDTH(DRAM_DATA_WIDTH),
      .DEPTH(BUFFER_WORDS)
  ) u_buffer (
      .clk_i  (clk_i),
      .we_i   (buf_we),
      .waddr_i(buf_waddr),
      .wdata_i(buf_wdata),
      .re_i   (buf_re),
      .raddr_i(buf_raddr),
      .rdata_o(buf_rdata)
  );

  gfh_ram_1r1w #(
      .WIDTH($bits(spill_entry_t)),
      .DEPTH(TABLE_DEPTH)
  ) u_table (
      .clk_i  (clk_i),
      .we_i   (tab_we),
      .waddr_i(tab_waddr),
      .wdata_i(tab_wdata),
      .re_i   (tab_re),
      .raddr_i(tab_raddr),
      .rdata_o(tab_rdata)
  );

  gfh_spill_write #(
      .BUFFER_WORDS(BUFFER_WORDS),
      .TABLE_DEPTH (TABLE_DEPTH)
  ) u_write (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .data_ring_i       (data_anchor_q),
      .index_base_i      (index_anchor_q.base),
      .index_last_i      (index_anchor_q.last),
      .restart_i         (restart_q),
      .committed_total_i (committed_total),
      .table_total_i     (table_total),
      .table_commit_i    (table_commit),
      .close_valid_i     (tab_we),
      .close_tag_i       (tab_waddr),
      .close_words_i     (tab_words),
      .buf_re_o          (buf_re),
      .buf_raddr_o       (buf_raddr),
      .buf_rdata_i       (buf_rdata),
      .read_total_o      (read_total),
      .tab_re_o          (tab_re),
      .tab_raddr_o       (tab_raddr),
      .tab_rdata_i       (tab_rdata),
      .wr_cmd_valid_o    (wr_cmd_valid),
      .wr_cmd_ready_i    (wr_cmd_ready),
      .wr_cmd_o          (wr_cmd),
      .wr_beat_valid_o   (wr_beat_valid),
      .wr_beat_ready_i   (wr_beat_ready),
      .wr_beat_o         (wr_beat),
      .wr_done_valid_i   (wr_done_valid),
      .wr_done_i         (wr_done),
      .published_words_o (published_words),
      .published_blocks_o(published_blocks),
      .published_o       (published),
      .table_used_o      (table_used),
      .table_committed_o (table_committed),
      .idle_o            (write_idle),
      .error_valid_o     (error_valid[0]),
      .error_ready_i     (error_ready[0]),
      .error_o           (error_in[0])
  );

  gfh_spill_read #(
      .ENTRY_DEPTH(ENTRY_DEPTH),
      .DATA_DEPTH (DATA_DEPTH)
  ) u_read (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .data_ring_i       (data_anchor_q),
      .index_ring_i      (index_anchor_q),
      .restart_i         (restart_q),
      .published_words_i (published_words),
      .published_blocks_i(published_blocks),
      .idx_cmd_valid_o   (rd_cmd_valid[AXI_RD_INDEX]),
      .idx_cmd_ready_i   (rd_cmd_ready[AXI_RD_INDEX]),
      .idx_cmd_o         (rd_cmd[AXI_RD_INDEX]),
      .idx_beat_valid_i  (rd_beat_valid[AXI_RD_INDEX]),
      .idx_beat_ready_o  (rd_beat_ready[AXI_RD_INDEX]),
      .idx_beat_i        (rd_beat[AXI_RD_INDEX]),
      .entry_valid_o     (entry_valid),
      .entry_ready_i     (entry_ready),
      .entry_o           (entry),
      .entry_error_o     (entry_error),
      .data_cmd_valid_o  (rd_cmd_valid[AXI_RD_DATA]),
      .data_cmd_ready_i  (rd_cmd_ready[AXI_RD_DATA]),
      .data_cmd_o        (rd_cmd[AXI_RD_DATA]),
      .data_arrived_i    (rd_beat_valid[AXI_RD_DATA] && rd_beat_ready[AXI_RD_DATA]),
      .data_buffered_i   (data_buffered),
      .idle_o            (read_idle)
  );

  gfh_spill_entry u_entry (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .base_i        (data_anchor_q.base),
      .last_i        (data_anchor_q.last),
      .size_i        (data_size_anchor_q),
      .restart_i     (restart_q),
      .entry_valid_i (entry_valid),
      .entry_ready_o (entry_ready),
      .entry_i       (entry),
      .entry_error_i (entry_error),
      .job_valid_o   (job_valid),
      .job_ready_i   (job_ready),
      .job_o         (job),
      .freed_blocks_o(freed_blocks),
      .error_valid_o (error_valid[1]),
      .error_ready_i (error_ready[1]),
      .error_o       (error_in[1]),
      .idle_o        (entry_idle)
  );

  gfh_spill_unpack #(
      .DATA_DEPTH(DATA_DEPTH)
  ) u_unpack (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .beat_valid_i     (rd_beat_valid[AXI_RD_DATA]),
      .beat_ready_o     (rd_beat_ready[AXI_RD_DATA]),
      .beat_i           (rd_beat[AXI_RD_DATA]),
      .data_buffered_o  (data_buffered),
      .job_valid_i      (job_valid),
      .job_ready_o      (job_ready),
      .job_i            (job),
      .spill_rd_valid_o (out_valid),
      .spill_rd_ready_i (out_ready),
      .spill_rd_o       (spill_rd_o),
      .delivered_total_o(delivered_total),
      .discarded_o      (discarded),
      .freed_words_o    (freed_words),
      .idle_o           (unpack_idle),
      .error_valid_o    (error_valid[2]),
      .error_ready_i    (error_ready[2]),
      .error_o          (error_in[2])
  );

  gfh_axi #(
      .INDEX_READS(INDEX_READS)
  ) u_axi (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rd_cmd_valid_i (rd_cmd_valid),
      .rd_cmd_ready_o (rd_cmd_ready),
      .rd_cmd_i       (rd_cmd),
      .rd_beat_valid_o(rd_beat_valid),
      .rd_beat_ready_i(rd_beat_ready),
      .rd_beat_o      (rd_beat),
      .wr_cmd_valid_i (wr_cmd_valid),
      .wr_cmd_ready_o (wr_cmd_ready),
      .wr_cmd_i       (wr_cmd),
      .wr_beat_valid_i(wr_beat_valid),
      .wr_beat_ready_o(wr_beat_ready),
      .wr_beat_i      (wr_beat),
      .wr_done_valid_o(wr_done_valid),
      .wr_done_o      (wr_done),
      .resp_error_o   (resp_error),
      .dram_awid_o    (dram_awid_o),
      .dram_awaddr_o  (dram_awaddr_o),
      .dram_awlen_o   (dram_awlen_o),
      .dram_awsize_o  (dram_awsize_o),
      .dram_awburst_o (dram_awburst_o),
      .dram_awvalid_o (dram_awvalid_o),
      .dram_awready_i (dram_awready_i),
      .dram_wdata_o   (dram_wdata_o),
      .dram_wstrb_o   (dram_wstrb_o),
      .dram_wlast_o   (dram_wlast_o),
      .dram_wvalid_o  (dram_wvalid_o),
      .dram_wready_i  (dram_wready_i),
      .dram_bid_i     (dram_bid_i),
      .dram_bresp_i   (dram_bresp_i),
      .dram_bvalid_i  (dram_bvalid_i),
      .dram_bready_o  (dram_bready_o),
      .dram_arid_o    (dram_arid_o),
      .dram_araddr_o  (dram_araddr_o),
      .dram_arlen_o   (dram_arlen_o),
      .dram_arsize_o  (dram_arsize_o),
      .dram_arburst_o (dram_arburst_o),
      .dram_arvalid_o (dram_arvalid_o),
      .dram_arready_i (dram_arready_i),
      .dram_rid_i     (dram_rid_i),
      .dram_rdata_i   (dram_rdata_i),
      .dram_rresp_i   (dram_rresp_i),
      .dram_rlast_i   (dram_rlast_i),
      .dram_rvalid_i  (dram_rvalid_i),
      .dram_rready_o  (dram_rready_o)
  );

  // Pass one error range a cycle, lowest source first
  always_comb begin
    error_grant = '0;
    for (int s = ErrorSources - 1; s >= 0; s--) begin
      if (error_valid[s]) begin
        error_grant = '0;
        error_grant[s] = 1'b1;
      end
    end
  end

  assign error_ready = error_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_out_q       <= 1'b0;
      error_out_range_q <= '0;
    end else begin
      error_out_q <= error_grant != '0;
      for (int s = 0; s < ErrorSources; s++) begin
        if (error_grant[s]) begin
          error_out_range_q <= error_in[s];
        end
      end
    end
  end

  assign dram_error_valid_o = error_out_q && !discarding_q;
  assign dram_resp_error_o = discarding_q ? '0 : resp_error;
  assign spill_discarded_o = discarded;

  // A leave drops the rings by reading them out at full speed with the output muted, since only
  // the reader frees ring space. The message the merge is taking is completed first. New first
  // beats wait until the rings are empty, unless one was already offered, and no loss or DRAM
  // error is reported for what is dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discarding_q <= 1'b0;
      wr_waiting_q <= 1'b0;
      out_open_q   <= 1'b0;
      offered_q    <= 1'b0;
    end else begin
      if (spill_discard_i) discarding_q <= 1'b1;
      else if (idle) discarding_q <= 1'b0;
      wr_waiting_q <= spill_wr_valid_i && !spill_wr_ready_o;
      offered_q    <= spill_rd_valid_o && !spill_rd_ready_i;
      if (spill_rd_valid_o && spill_rd_ready_i) out_open_q <= !spill_rd_o.last;
    end
  end

  assign hold_first = discarding_q && spill_wr_valid_i && spill_wr_i.first && !wr_waiting_q;
  assign front_wr_valid = spill_wr_valid_i && !hold_first;
  assign spill_wr_ready_o = front_wr_ready && !hold_first;
  assign spill_loss_valid_o = front_loss_valid && !discarding_q;
  assign muted = discarding_q && !out_open_q && !offered_q;
  assign spill_rd_valid_o = out_valid && !muted;
  assign out_ready = spill_rd_ready_i || muted;
  assign spill_discarding_o = discarding_q;
  assign dram_error_first_o = error_out_range_q.first;
  assign dram_error_last_o = error_out_range_q.last;

  `GFH_ASSERT(
      ring_fixed_in_use,
      !idle && anchored_q |-> (data_anchor_q == data_ring_q) && (index_anchor_q == index_ring_q))
  `GFH_ASSERT(data_ring_bound, anchored_q |-> data_used_q <= data_size_anchor_q)
  `GFH_ASSERT_ONEHOT0(error_one_source, error_grant)
  `GFH_ASSERT_KNOWN(outputs_known, {spill_wr_ready_o, spill_rd_valid_o, spill_loss_valid_o,
                                    spill_drop_o, dram_error_valid_o})

endmodule
