// Spill index and data fetch

module gfh_spill_read
  import gfh_pkg::*;
#(
    parameter int unsigned ENTRY_DEPTH = 16,
    parameter int unsigned DATA_DEPTH  = 256
) (
    input logic        clk_i,
    input logic        rst_ni,
    input spill_ring_t data_ring_i,
    input spill_ring_t index_ring_i,
    input logic        restart_i,

    // Published part of the rings
    input dram_word_t published_words_i,
    input dram_word_t published_blocks_i,

    // gfh_axi index client
    output logic         idx_cmd_valid_o,
    input  logic         idx_cmd_ready_i,
    output axi_rd_cmd_t  idx_cmd_o,
    input  logic         idx_beat_valid_i,
    output logic         idx_beat_ready_o,
    input  axi_rd_beat_t idx_beat_i,

    // Entries for the unpacker, with the read error flag
    output logic         entry_valid_o,
    input  logic         entry_ready_i,
    output spill_entry_t entry_o,
    output logic         entry_error_o,

    // gfh_axi data client requests; beats go straight to the unpacker
    output logic                                   data_cmd_valid_o,
    input  logic                                   data_cmd_ready_i,
    output axi_rd_cmd_t                            data_cmd_o,
    input  logic                                   data_arrived_i,
    input  logic        [$clog2(DATA_DEPTH+1)-1:0] data_buffered_i,

    output logic idle_o
);

  `include "gfh_assert.svh"

  localparam int unsigned SpanWidth = DRAM_BURST_WIDTH + 1;
  localparam int unsigned EntryCountWidth = $clog2(ENTRY_DEPTH + 1);
  localparam int unsigned DataCountWidth = $clog2(DATA_DEPTH + 1);
  localparam int unsigned EntryWidth = $bits(spill_entry_t);
  localparam logic [SpanWidth-1:0] BurstBeats = SpanWidth'(DRAM_BURST_BEATS);

  typedef logic [SpanWidth-1:0] span_t;

  // Index fetch
  dram_word_t                        idx_fetched_q;
  dram_word_t                        idx_addr_q;
  dram_word_t                        idx_diff_q;
  span_t                             idx_avail_q;
  span_t                             idx_span;
  logic                              idx_end;
  logic        [                1:0] idx_cool_q;
  logic        [EntryCountWidth-1:0] idx_inflight_q;
  logic        [EntryCountWidth-1:0] entry_count;
  span_t                             idx_room;
  span_t                             idx_take;
  logic                              idx_issue;
  logic                              idx_cmd_valid_q;
  axi_rd_cmd_t                       idx_cmd_q;
  logic                              idx_apply_q;
  span_t                             idx_apply_q_n;
  logic                              half_q;
  logic        [DRAM_DATA_WIDTH-1:0] half_data_q;
  logic                              half_error_q;
  logic                              entry_push;
  logic                              entry_ready;
  logic        [       EntryWidth:0] entry_in;
  logic        [       EntryWidth:0] entry_out;

  // Data fetch
  dram_word_t                        data_fetched_q;
  dram_word_t                        data_addr_q;
  dram_word_t                        data_diff_q;
  span_t                             data_avail_q;
  span_t                             data_span;
  logic                              data_end;
  logic        [                1:0] data_cool_q;
  logic        [ DataCountWidth-1:0] data_inflight_q;
  span_t                             data_take;
  logic                              data_issue;
  logic                              data_cmd_valid_q;
  axi_rd_cmd_t                       data_cmd_q;
  logic                              data_apply_q;
  span_t                             data_apply_n_q;

  gfh_spill_span u_index_span (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .last_low_i(index_ring_i.last[DRAM_BURST_WIDTH-1:0]),
      .tail_i(index_ring_i.tail),
      .addr_i(idx_addr_q),
      .span_o(idx_span),
      .end_o(idx_end)
  );

  gfh_spill_span u_data_span (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .last_low_i(data_ring_i.last[DRAM_BURST_WIDTH-1:0]),
      .tail_i(data_ring_i.tail),
      .addr_i(data_addr_q),
      .span_o(data_span),
      .end_o(data_end)
  );

  // Index fetch: up to eight entries a burst, within the entry buffer's free space
  assign idx_room = span_t'(ENTRY_DEPTH - 32'(entry_count) - 32'(idx_inflight_q));
  always_comb begin
    idx_take = {1'b0, idx_span[SpanWidth-1:1]};
    if (idx_avail_q < idx_take) begin
      idx_take = idx_avail_q;
    end
    if (idx_room < idx_take) begin
      idx_take = idx_room;
    end
  end
  assign idx_issue = (idx_cool_q == '0) && !idx_apply_q && (idx_take != '0) &&
      (!idx_cmd_valid_q || idx_cmd_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idx_fetched_q   <= '0;
      idx_addr_q      <= '0;
      idx_diff_q      <= '0;
      idx_avail_q     <= '0;
      idx_cool_q      <= '0;
      idx_inflight_q  <= '0;
      idx_cmd_valid_q <= 1'b0;
      idx_cmd_q       <= '0;
      idx_apply_q     <= 1'b0;
      idx_apply_q_n   <= '0;
    end else begin
      idx_diff_q <= published_blocks_i - idx_fetched_q;
      idx_avail_q <= (idx_diff_q >= dram_word_t'(DRAM_BURST_BEATS)) ? BurstBeats :
          span_t'(idx_diff_q);
      if (idx_cool_q != '0) begin
        idx_cool_q <= idx_cool_q - 1'b1;
      end
      if (idx_issue) begin
        idx_cmd_valid_q <= 1'b1;
        idx_cmd_q <= '{
            addr: {idx_addr_q, 4'b0},
            len: burst_len_t'({idx_take[SpanWidth-2:0], 1'b0} - 1'b1)
        };
      end else if (idx_cmd_ready_i) begin
        idx_cmd_valid_q <= 1'b0;
      end
      idx_apply_q   <= idx_issue;
      idx_apply_q_n <= idx_take;
      if (idx_apply_q) begin
        idx_cool_q <= 2'd2;
        idx_fetched_q <= idx_fetched_q + dram_word_t'(idx_apply_q_n);
        idx_addr_q    <= (idx_end && ({idx_apply_q_n[SpanWidth-2:0], 1'b0} == idx_span)) ?
            index_ring_i.base : idx_addr_q + dram_word_t'({idx_apply_q_n, 1'b0});
      end
      if (idx_issue && !entry_push) begin
        idx_inflight_q <= idx_inflight_q + EntryCountWidth'(idx_take);
      end else if (idx_issue && entry_push) begin
        idx_inflight_q <= idx_inflight_q + EntryCountWidth'(idx_take) - 1'b1;
      end else if (entry_push) begin
        idx_inflight_q <= idx_inflight_q - 1'b1;
      end
      if (restart_i) begin
        idx_addr_q <= index_ring_i.base;
      end
    end
  end

  assign idx_cmd_valid_o = idx_cmd_valid_q;
  assign idx_cmd_o = idx_cmd_q;

  // Pair the two beats of each entry
  assign idx_beat_ready_o = entry_ready;
  assign entry_push = idx_beat_valid_i && entry_ready && half_q;
  assign entry_in = {half_error_q || idx_beat_i.error, idx_beat_i.data, half_data_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q       <= 1'b0;
      half_error_q <= 1'b0;
    end else if (idx_beat_valid_i && entry_ready) begin
      half_q       <= !half_q;
      half_error_q <= idx_beat_i.error;
    end
  end

  always_ff @(posedge clk_i) begin
    if (idx_beat_valid_i && entry_ready && !half_q) begin
      half_data_q <= idx_beat_i.data;
    end
  end

  gfh_fifo #(
      .WIDTH(EntryWidth + 1),
      .DEPTH(ENTRY_DEPTH)
  ) u_entry (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (entry_push),
      .in_ready_o (entry_ready),
      .in_data_i  (entry_in),
      .out_valid_o(entry_valid_o),
      .out_ready_i(entry_ready_i),
      .out_data_o (entry_out),
      .count_o    (entry_count)
  );

  assign entry_o = spill_entry_t'(entry_out[EntryWidth-1:0]);
  assign entry_error_o = entry_out[EntryWidth];

  // Data fetch: stream the published part of the ring, keeping the unpacker buffer covered
  always_comb begin
    data_take = data_span;
    if (data_avail_q < data_take) begin
      data_take = data_avail_q;
    end
  end
  assign data_issue = (data_cool_q == '0) && !data_apply_q && (data_take != '0) &&
      ((32'(data_buffered_i) + 32'(data_inflight_q) + 32'(data_take)) <= DATA_DEPTH) &&
      (!data_cmd_valid_q || data_cmd_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_fetched_q   <= '0;
      data_addr_q      <= '0;
      data_diff_q      <= '0;
      data_avail_q     <= '0;
      data_cool_q      <= '0;
      data_inflight_q  <= '0;
      data_cmd_valid_q <= 1'b0;
      data_cmd_q       <= '0;
      data_apply_q     <= 1'b0;
      data_apply_n_q   <= '0;
    end else begin
      data_diff_q <= published_words_i - data_fetched_q;
      data_avail_q <= (data_diff_q >= dram_word_t'(DRAM_BURST_BEATS)) ? BurstBeats :
          span_t'(data_diff_q);
      if (data_cool_q != '0) begin
        data_cool_q <= data_cool_q - 1'b1;
      end
      if (data_issue) begin
        data_cmd_valid_q <= 1'b1;
        data_cmd_q <= '{addr: {data_addr_q, 4'b0}, len: burst_len_t'(data_take - 1'b1)};
      end else if (data_cmd_ready_i) begin
        data_cmd_valid_q <= 1'b0;
      end
      data_apply_q   <= data_issue;
      data_apply_n_q <= data_take;
      if (data_apply_q) begin
        data_cool_q <= 2'd2;
        data_fetched_q <= data_fetched_q + dram_word_t'(data_apply_n_q);
        data_addr_q    <= (data_end && (data_apply_n_q == data_span)) ? data_ring_i.base :
            data_addr_q + dram_word_t'(data_apply_n_q);
      end
      data_inflight_q <= data_inflight_q + (data_issue ? DataCountWidth'(data_take) : '0) -
          (data_arrived_i ? DataCountWidth'(1) : '0);
      if (restart_i) begin
        data_addr_q <= data_ring_i.base;
      end
    end
  end

  assign data_cmd_valid_o = data_cmd_valid_q;
  assign data_cmd_o = data_cmd_q;
  assign idle_o = (idx_fetched_q == published_blocks_i) && (data_fetched_q == published_words_i) &&
      (idx_inflight_q == '0) && (data_inflight_q == '0) && !idx_cmd_valid_q &&
      !data_cmd_valid_q && !idx_apply_q && !data_apply_q && !half_q;

  `GFH_ASSERT_HANDSHAKE(idx_cmd_stable, idx_cmd_valid_o, idx_cmd_ready_i, idx_cmd_o)
  `GFH_ASSERT_HANDSHAKE(data_cmd_stable, data_cmd_valid_o, data_cmd_ready_i, data_cmd_o)
  `GFH_ASSERT(entries_bound, (32'(entry_count) + 32'(idx_inflight_q)) <= ENTRY_DEPTH)
  `GFH_ASSERT(data_bound, (32'(data_buffered_i) + 32'(data_inflight_q)) <= DATA_DEPTH)
  `GFH_ASSERT(entry_expected, entry_push |-> idx_inflight_q != '0)
  `GFH_ASSERT(data_expected, data_arrived_i |-> data_inflight_q != '0)
  `GFH_ASSERT(index_span_even, idx_issue |-> idx_span[0] == 1'b0)
  `GFH_ASSERT(index_pairs, idx_beat_valid_i && idx_beat_i.last |-> half_q)
  `GFH_ASSERT_KNOWN(state_known, {idx_cmd_valid_q, data_cmd_valid_q, half_q})

endmodule
