// Spill record packer

module gfh_spill_pack
  import gfh_pkg::*;
#(
    parameter int unsigned BUFFER_WORDS = 256,
    parameter int unsigned TABLE_DEPTH  = 32
) (
    input logic       clk_i,
    input logic       rst_ni,
    input dram_word_t base_i,
    input dram_word_t last_i,
    input logic       restart_i,

    // Items from the block logic
    input  logic        item_valid_i,
    output logic        item_ready_o,
    input  spill_item_t item_i,

    // Buffer RAM write port
    output logic                                  buf_we_o,
    output logic       [$clog2(BUFFER_WORDS)-1:0] buf_waddr_o,
    output logic       [     DRAM_DATA_WIDTH-1:0] buf_wdata_o,
    input  dram_word_t                            read_total_i,

    // Block table write port
    output logic                                   tab_we_o,
    output logic         [$clog2(TABLE_DEPTH)-1:0] tab_waddr_o,
    output spill_entry_t                           tab_wdata_o,
    output spill_words_t                           tab_words_o,
    input  spill_check_t                           published_i,

    // Totals and state
    output dram_word_t                                      produced_total_o,
    output dram_word_t                                      committed_total_o,
    output spill_check_t                                    table_total_o,
    output spill_check_t                                    table_commit_o,
    output logic           [$clog2(BUFFER_WORDS + 1) - 1:0] buffer_words_o,
    output logic                                            buffer_committed_o,
    output logic                                            idle_o,
    output logic                                            done_valid_o,
    output spill_reserve_t                                  done_reserve_o
);

  `include "gfh_assert.svh"

  localparam int unsigned WordBytes = DRAM_BEAT_BYTES;
  // Three words, so that a first beat (prefix and 16 bytes) always fits behind a partial word
  localparam int unsigned StageBytes = 3 * WordBytes;
  localparam int unsigned StageWidth = 8 * StageBytes;
  localparam int unsigned InBytes = SPILL_PREFIX_BYTES + WordBytes;
  localparam int unsigned InWidth = 8 * InBytes;
  localparam int unsigned FillWidth = $clog2(StageBytes + 1);
  localparam int unsigned BufferAddrWidth = $clog2(BUFFER_WORDS);
  localparam int unsigned BufferCountWidth = $clog2(BUFFER_WORDS + 1);
  localparam int unsigned TableAddrWidth = $clog2(TABLE_DEPTH);
  localparam logic [FillWidth-1:0] WordFill = FillWidth'(WordBytes);

  typedef logic [FillWidth-1:0] fill_t;

  // Packing stage, bytes at and above fill are zero
  logic           [       StageWidth-1:0] stage_q;
  fill_t                                  fill_q;
  msg_len_t                               rem_q;
  logic                                   in_msg_q;
  logic                                   filler_q;
  spill_reserve_t                         msg_reserve_q;
  logic                                   resolved_q;
  logic                                   checked_q;
  dram_word_t                             produced_q;
  dram_word_t                             produced_addr_q;
  dram_word_t                             produced_plus_q;
  dram_word_t                             produced_addr_next_q;
  dram_word_t                             committed_q;
  logic                                   frame_open_q;
  spill_check_t                           table_total_q;
  spill_check_t                           table_commit_q;
  logic                                   done_valid_q;
  spill_reserve_t                         done_reserve_q;

  // Open block
  logic                                   blk_open_q;
  seq_t                                   blk_first_q;
  time_t                                  blk_base_q;
  epoch_t                                 blk_epoch_q;
  spill_total_t                           blk_total_q;
  logic           [SPILL_COUNT_WIDTH-1:0] blk_count_q;
  logic           [SPILL_BYTES_WIDTH-1:0] blk_bytes_q;
  dram_word_t                             blk_addr_q;

  // Checkpoint at the start of a speculative frame
  logic           [       StageWidth-1:0] cp_stage_q;
  fill_t                                  cp_fill_q;
  dram_word_t                             cp_produced_q;
  dram_word_t                             cp_produced_addr_q;
  dram_word_t                             cp_produced_plus_q;
  dram_word_t                             cp_produced_addr_next_q;
  spill_check_t                           cp_table_total_q;
  logic                                   cp_blk_open_q;
  seq_t                                   cp_blk_first_q;
  time_t                                  cp_blk_base_q;
  epoch_t                                 cp_blk_epoch_q;
  spill_total_t                           cp_blk_total_q;
  logic           [SPILL_COUNT_WIDTH-1:0] cp_blk_count_q;
  logic           [SPILL_BYTES_WIDTH-1:0] cp_blk_bytes_q;
  dram_word_t                             cp_blk_addr_q;

  // Step of the current item
  logic                                   present;
  logic                                   need_resolve;
  logic                                   need_close;
  logic                                   need_checkpoint;
  logic                                   do_resolve;
  logic                                   do_close;
  logic                                   do_checkpoint;
  logic                                   do_beat;
  logic                                   close_now;
  logic                                   rollback;
  logic                                   commit;
  logic                                   buffer_room;
  logic                                   table_room;
  logic           [ BufferCountWidth-1:0] buffer_words;
  logic                                   out_word;
  logic                                   pad_word;
  fill_t                                  pos;
  fill_t                                  in_count;
  logic           [          InWidth-1:0] in_data;
  logic           [          InWidth-1:0] in_mask;
  logic                                   fits;
  logic                                   append;
  logic           [       StageWidth-1:0] shifted;
  logic           [       StageWidth-1:0] stage_d;
  fill_t                                  fill_d;
  msg_len_t                               take;
  msg_len_t                               rem_after;
  logic                                   msg_done;
  dram_word_t                             produced_addr_next;
  logic           [SPILL_BYTES_WIDTH-1:0] record_bytes;
  logic           [SPILL_BYTES_WIDTH-1:0] words_rounded;

  // Decide this cycle's step: resolution, block close, checkpoint, then the beat
  assign present = item_valid_i && !filler_q;
  assign need_resolve = item_i.resolve && !resolved_q;
  assign need_close = (item_i.flush || (item_i.beat && item_i.open)) && blk_open_q;
  assign need_checkpoint = item_i.spec_start && !checked_q;
  assign do_resolve = present && need_resolve;
  assign do_close = present && !need_resolve && need_close;
  assign do_checkpoint = present && !need_resolve && !need_close && need_checkpoint;
  assign do_beat = present && !need_resolve && !need_close && !need_checkpoint && item_i.beat;
  assign rollback = do_resolve && !item_i.commit;
  assign commit = do_resolve && item_i.commit;

  // Room in the buffer and the block table
  assign buffer_words = BufferCountWidth'(produced_q - read_total_i);
  // Room is registered to keep the subtracts off the word path. The buffer keeps one word
  // spare for the word written while the flag is a cycle old; block closes are two cycles apart
  // at least, so the table needs no spare entry.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_room <= 1'b0;
      table_room  <= 1'b0;
    end else begin
      buffer_room <= 32'(buffer_words) < BUFFER_WORDS - 1;
      table_room  <= 32'(spill_check_t'(table_total_q - published_i)) < TABLE_DEPTH;
    end
  end

  // Pad the last word of a closing block once at most one word is left
  assign close_now = do_close && (fill_q <= WordFill) && table_room &&
      (buffer_room || (fill_q == '0));
  assign pad_word = close_now && (fill_q != '0);
  assign out_word = !do_resolve && !do_checkpoint && !close_now && (fill_q >= WordFill) &&
      buffer_room;

  // Bytes arriving this cycle
  always_comb begin
    take = '0;
    in_data = '0;
    in_count = '0;
    if (filler_q) begin
      take = (rem_q >= msg_len_t'(WordBytes)) ? msg_len_t'(WordBytes) : rem_q;
      in_count = fill_t'(take);
    end else if (item_i.first) begin
      take = (item_i.prefix.len >= msg_len_t'(WordBytes)) ? msg_len_t'(WordBytes) :
          item_i.prefix.len;
      in_count = fill_t'(take) + fill_t'(SPILL_PREFIX_BYTES);
      in_data = {item_i.data, item_i.prefix};
    end else begin
      take = (rem_q >= msg_len_t'(WordBytes)) ? msg_len_t'(WordBytes) : rem_q;
      in_count = fill_t'(take);
      in_data = InWidth'(item_i.data);
    end
  end

  assign rem_after = (item_i.first && !filler_q) ? item_i.prefix.len - take : rem_q - take;
  assign in_mask = {InWidth{1'b1}} >> (8 * (InBytes - 32'(in_count)));
  assign pos = fill_q - (out_word ? WordFill : '0);
  assign fits = (32'(pos) + 32'(in_count)) <= StageBytes;
  assign append = (do_beat || filler_q) && fits;
  assign msg_done = append && (filler_q ? (rem_after == '0) : (item_i.last && (rem_after == '0)));
  assign shifted = out_word ? (stage_q >> (8 * WordBytes)) : stage_q;

  always_comb begin
    stage_d = shifted;
    fill_d  = pos;
    if (close_now) begin
      stage_d = '0;
      fill_d  = '0;
    end else if (append) begin
      stage_d = shifted | (StageWidth'(in_data & in_mask) << (8 * 32'(pos)));
      fill_d  = pos + in_count;
    end
  end

  // Accept the item once its last step is done
  assign item_ready_o = item_valid_i && !filler_q && (
      (do_resolve && !item_i.flush && !item_i.spec_start && !item_i.beat) ||
      (close_now && !item_i.spec_start && !item_i.beat) ||
      (do_checkpoint && !item_i.beat) ||
      (do_beat && fits) ||
      (present && !need_resolve && !need_close && !need_checkpoint && !item_i.beat));

  // Step the word count and the write address around the ring. The next values are kept in
  // registers, so that the late word decision only picks between two registers.
  assign produced_addr_next = (produced_addr_next_q == last_i) ? base_i :
      produced_addr_next_q + 1'b1;
  assign record_bytes = SPILL_BYTES_WIDTH'(item_i.prefix.len) +
      SPILL_BYTES_WIDTH'(SPILL_PREFIX_BYTES);
  assign words_rounded = (blk_bytes_q + SPILL_BYTES_WIDTH'(WordBytes - 1)) >> 4;

  // Write words to the buffer
  assign buf_we_o = out_word || pad_word;
  assign buf_waddr_o = produced_q[BufferAddrWidth-1:0];
  assign buf_wdata_o = stage_q[DRAM_DATA_WIDTH-1:0];

  // Write the closed block to the table
  assign tab_we_o = close_now;
  assign tab_waddr_o = table_total_q[TableAddrWidth-1:0];
  assign tab_words_o = spill_words_t'(words_rounded);
  always_comb begin
    tab_wdata_o           = '0;
    tab_wdata_o.total     = blk_total_q;
    tab_wdata_o.check     = table_total_q;
    tab_wdata_o.epoch     = blk_epoch_q;
    tab_wdata_o.count     = 8'(blk_count_q);
    tab_wdata_o.bytes     = blk_bytes_q;
    tab_wdata_o.addr      = {blk_addr_q, 4'b0};
    tab_wdata_o.base_time = SPILL_FIELD_WIDTH'(blk_base_q);
    tab_wdata_o.first     = SPILL_FIELD_WIDTH'(blk_first_q);
  end

  // Advance the packer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q              <= '0;
      fill_q               <= '0;
      rem_q                <= '0;
      in_msg_q             <= 1'b0;
      filler_q             <= 1'b0;
      msg_reserve_q        <= '0;
      resolved_q           <= 1'b0;
      checked_q            <= 1'b0;
      produced_q           <= '0;
      produced_plus_q      <= dram_word_t'(1);
      produced_addr_q      <= '0;
      produced_addr_next_q <= '0;
      committed_q          <= '0;
      frame_open_q         <= 1'b0;
      table_total_q        <= '0;
      table_commit_q       <= '0;
      done_valid_q         <= 1'b0;
      done_reserve_q       <= '0;
      blk_open_q           <= 1'b0;
      blk_first_q          <= '0;
      blk_base_q           <= '0;
      blk_epoch_q          <= '0;
      blk_total_q          <= '0;
      blk_count_q          <= '0;
      blk_bytes_q          <= '0;
      blk_addr_q           <= '0;
    end else begin
      done_valid_q   <= msg_done;
      done_reserve_q <= (item_i.first && !filler_q) ? item_i.reserve : msg_reserve_q;
      if (item_ready_o) begin
        resolved_q <= 1'b0;
        checked_q  <= 1'b0;
      end else begin
        resolved_q <= resolved_q || do_resolve;
        checked_q  <= checked_q || do_checkpoint;
      end

      // Words and the stage
      stage_q <= stage_d;
      fill_q  <= fill_d;
      if (out_word || pad_word) begin
        produced_q           <= produced_plus_q;
        produced_plus_q      <= produced_plus_q + 1'b1;
        produced_addr_q      <= produced_addr_next_q;
        produced_addr_next_q <= produced_addr_next;
      end
      if (restart_i) begin
        produced_addr_q      <= base_i;
        produced_addr_next_q <= (base_i == last_i) ? base_i : base_i + 1'b1;
      end

      // Message progress
      if (append) begin
        if (item_i.first && !filler_q) begin
          msg_reserve_q <= item_i.reserve;
        end
        rem_q <= rem_after;
        if (filler_q) begin
          filler_q <= rem_after != '0;
        end else begin
          in_msg_q <= !item_i.last;
          filler_q <= item_i.last && (rem_after != '0);
        end
      end

      // Open a block and count its records
      if (do_beat && fits && item_i.first) begin
        if (item_i.open) begin
          blk_open_q  <= 1'b1;
          blk_first_q <= item_i.seq;
          blk_base_q  <= item_i.ingress_time;
          blk_epoch_q <= item_i.epoch;
          blk_total_q <= item_i.total;
          blk_count_q <= SPILL_COUNT_WIDTH'(1);
          blk_bytes_q <= record_bytes;
          blk_addr_q  <= produced_addr_q;
        end else begin
          blk_count_q <= blk_count_q + 1'b1;
          blk_bytes_q <= blk_bytes_q + record_bytes;
        end
      end

      // Close a block
      if (close_now) begin
        blk_open_q    <= 1'b0;
        table_total_q <= table_total_q + 1'b1;
      end

      // Take a checkpoint or resolve the frame
      if (do_checkpoint) begin
        frame_open_q   <= 1'b1;
        committed_q    <= produced_q;
        table_commit_q <= table_total_q;
      end
      if (commit) begin
        frame_open_q <= 1'b0;
      end
      if (rollback) begin
        frame_open_q         <= 1'b0;
        stage_q              <= cp_stage_q;
        fill_q               <= cp_fill_q;
        produced_q           <= cp_produced_q;
        produced_plus_q      <= cp_produced_plus_q;
        produced_addr_q      <= cp_produced_addr_q;
        produced_addr_next_q <= cp_produced_addr_next_q;
        table_total_q        <= cp_table_total_q;
        blk_open_q           <= cp_blk_open_q;
        blk_first_q          <= cp_blk_first_q;
        blk_base_q           <= cp_blk_base_q;
        blk_epoch_q          <= cp_blk_epoch_q;
        blk_total_q          <= cp_blk_total_q;
        blk_count_q          <= cp_blk_count_q;
        blk_bytes_q          <= cp_blk_bytes_q;
        blk_addr_q           <= cp_blk_addr_q;
      end
    end
  end

  // Save the checkpoint
  always_ff @(posedge clk_i) begin
    if (do_checkpoint) begin
      cp_stage_q              <= stage_q;
      cp_fill_q               <= fill_q;
      cp_produced_q           <= produced_q;
      cp_produced_plus_q      <= produced_plus_q;
      cp_produced_addr_q      <= produced_addr_q;
      cp_produced_addr_next_q <= produced_addr_next_q;
      cp_table_total_q        <= table_total_q;
      cp_blk_open_q           <= blk_open_q;
      cp_blk_first_q          <= blk_first_q;
      cp_blk_base_q           <= blk_base_q;
      cp_blk_epoch_q          <= blk_epoch_q;
      cp_blk_total_q          <= blk_total_q;
      cp_blk_count_q          <= blk_count_q;
      cp_blk_bytes_q          <= blk_bytes_q;
      cp_blk_addr_q           <= blk_addr_q;
    end
  end

  assign produced_total_o = produced_q;
  assign committed_total_o = frame_open_q ? committed_q : produced_q;
  assign table_total_o = table_total_q;
  assign table_commit_o = frame_open_q ? table_commit_q : table_total_q;
  assign buffer_words_o = buffer_words;
  assign buffer_committed_o = committed_total_o != read_total_i;
  assign idle_o = !item_valid_i && !in_msg_q && !filler_q && !blk_open_q && (fill_q == '0) &&
      !frame_open_q;
  assign done_valid_o = done_valid_q;
  assign done_reserve_o = done_reserve_q;

  // Stage and block invariants
  `GFH_ASSERT(plus_kept, produced_plus_q == produced_q + 1'b1)
  `GFH_ASSERT(fill_bound, fill_q <= fill_t'(StageBytes))
  `GFH_ASSERT(closed_block_empty, !blk_open_q |-> fill_q == '0)
  `GFH_ASSERT(open_at_word, do_beat && item_i.open |-> fill_q == '0)
  `GFH_ASSERT(first_between_messages, do_beat |-> item_i.first == !in_msg_q)
  `GFH_ASSERT(open_on_first, do_beat && item_i.open |-> item_i.first)
  `GFH_ASSERT(continue_open_block, do_beat && item_i.first && !item_i.open |-> blk_open_q)
  `GFH_ASSERT(resolve_between_messages, do_resolve |-> !in_msg_q)
  `GFH_ASSERT(checkpoint_between_messages, do_checkpoint |-> !in_msg_q && !frame_open_q)
  `GFH_ASSERT(buffer_bound, 32'(buffer_words) <= BUFFER_WORDS)
  `GFH_ASSERT(table_bound, 32'(spill_check_t'(table_total_q - published_i)) <= TABLE_DEPTH)
  `GFH_ASSERT(committed_bound,
              32'(BufferCountWidth'(committed_total_o - read_total_i)) <= 32'(buffer_words))
  `GFH_ASSERT(block_words_fit,
              close_now |-> words_rounded[SPILL_BYTES_WIDTH-1:SPILL_BLOCK_WORDS_WIDTH] == '0)
  `GFH_ASSERT(block_count_bound, blk_count_q <= SPILL_COUNT_WIDTH'(SPILL_BLOCK_MESSAGES))
  `GFH_ASSERT_HANDSHAKE(item_stable, item_valid_i, item_ready_o, item_i)
  `GFH_ASSERT_KNOWN(state_known, {fill_q, in_msg_q, filler_q, blk_open_q, frame_open_q})

  `GFH_COVER(rollback_seen, rollback)
  `GFH_COVER(filler_seen, filler_q)
  `GFH_COVER(close_waits, do_close && !close_now)

endmodule
