// Spill record unpacker

module gfh_spill_unpack
  import gfh_pkg::*;
#(
    parameter int unsigned DATA_DEPTH = 256,
    parameter int unsigned OUT_DEPTH  = 4,
    parameter int unsigned RUNS       = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Data words from the ring, in order
    input  logic                                    beat_valid_i,
    output logic                                    beat_ready_o,
    // Burst boundaries do not matter here, so the beat's last flag is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  axi_rd_beat_t                            beat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [$clog2(DATA_DEPTH+1)-1:0] data_buffered_o,

    // Blocks to unpack
    input  logic       job_valid_i,
    output logic       job_ready_o,
    input  spill_job_t job_i,

    // To gfh_merge
    output logic      spill_rd_valid_o,
    input  logic      spill_rd_ready_i,
    output msg_beat_t spill_rd_o,

    // Progress
    output spill_total_t delivered_total_o,
    output spill_total_t discarded_o,
    output dram_word_t   freed_words_o,
    output logic         idle_o,

    // Sequence range of a block whose read failed
    output logic         error_valid_o,
    input  logic         error_ready_i,
    output spill_error_t error_o
);

  `include "gfh_assert.svh"

  localparam int unsigned WordBytes = DRAM_BEAT_BYTES;
  localparam int unsigned WindowWords = 3;
  localparam int unsigned WindowBytes = WindowWords * WordBytes;
  localparam int unsigned WindowWidth = 8 * WindowBytes;
  localparam int unsigned ByteWidth = $clog2(WindowBytes + 1);
  localparam int unsigned IndexWidth = 16;
  localparam int unsigned DistWidth = 9;
  localparam int unsigned RunWidth = $clog2(RUNS);
  localparam int unsigned RunCountWidth = $clog2(RUNS + 1);
  localparam int unsigned OutCountWidth = $clog2(OUT_DEPTH + 1);
  localparam int unsigned SeqLow = SEQ_WIDTH / 2;
  localparam int unsigned TimeLow = TIME_WIDTH / 2;
  localparam int unsigned PendingWidth = 4;
  localparam logic [DistWidth-1:0] DistMax = '1;

  typedef logic [ByteWidth-1:0] bytes_t;
  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [DistWidth-1:0] dist_t;

  typedef enum logic [1:0] {
    UNPACK_IDLE = 2'd0,
    UNPACK_PRE  = 2'd1,
    UNPACK_MSGS = 2'd2,
    UNPACK_SKIP = 2'd3
  } unpack_state_e;

  // Beat headed for the output, before the ingress time is added up
  typedef struct packed {
    logic                 first;
    logic                 last;
    logic [MSG_WIDTH-1:0] data;
    seq_t                 seq;
    time_t                base_time;
    source_e              source;
    msg_len_t             len;
    epoch_t               epoch;
    logic                 aborted;
    logic                 replayed;
  } out_stage_t;

  // Data buffer and error runs in it
  logic                                     fifo_valid;
  logic                                     fifo_ready;
  logic          [     DRAM_DATA_WIDTH-1:0] fifo_word;
  logic                                     fifo_pop;
  logic          [$clog2(DATA_DEPTH+1)-1:0] fifo_count;
  logic                                     push;
  index_t                                   push_index_q;
  index_t                                   run_start_q   [RUNS];
  index_t                                   run_end_q     [RUNS];
  logic          [            RunWidth-1:0] run_head_q;
  logic          [            RunWidth-1:0] run_tail_q;
  logic          [       RunCountWidth-1:0] run_count_q;
  logic                                     run_open_q;
  logic          [            RunWidth-1:0] run_last;
  logic          [            RunWidth-1:0] run_next;
  logic                                     run_pop;
  logic                                     head_stale;
  logic                                     next_stale;
  index_t                                   head_rel;
  index_t                                   window_index;

  // Byte window, bytes at and above occ are zero
  logic          [         WindowWidth-1:0] win_q;
  bytes_t                                   occ_q;
  logic          [                     3:0] off_q;
  dram_word_t                               word_q;
  dram_word_t                               word_step     [   4];
  logic          [                     1:0] win_words;
  bytes_t                                   consume;
  logic          [                     1:0] crossed;
  logic          [                     3:0] reach_next;
  bytes_t                                   occ_after;
  logic                                     append;
  logic          [         WindowWidth-1:0] win_d;

  // Horizon: words known present and clean, measured a cycle ago
  dist_t                                    avail_q;
  dist_t                                    clean_q;
  logic                                     unsure_q;
  logic          [                     1:0] crossed_q;
  dist_t                                    avail_now;
  dist_t                                    clean_now;

  // Block being unpacked
  unpack_state_e                            state_q;
  dram_word_t                               skip_q;
  logic                                     discard_q;
  spill_words_t                             left_q;
  logic          [                     7:0] msgs_q;
  seq_t                                     seq_q;
  seq_t                                     seq_next_q;
  logic                                     emitted_q;
  logic          [                     7:0] dropped_q;
  seq_t                                     last_seq_q;
  time_t                                    base_q;
  epoch_t                                   epoch_q;
  spill_total_t                             total_end_q;
  msg_len_t                                 rem_q;
  spill_prefix_t                            cur_q;
  seq_t                                     cur_seq_q;
  spill_total_t                             consumed_q;
  logic          [        PendingWidth-1:0] pending_q;
  spill_total_t                             delivered_q;
  spill_total_t                             consumed_last_q;
  logic                                     emitted_last_q;
  spill_total_t                             discarded_q;

  // Message parse
  spill_prefix_t                            prefix;
  msg_len_t                                 head_len;
  msg_len_t                                 take;
  logic          [         WindowWidth-1:0] grown;
  dist_t                                    reach_words;
  logic                                     at_message;
  logic                                     credit;
  logic                                     msg_fail;
  logic                                     msg_ok;
  logic                                     emit_first;
  logic                                     emit_rest;
  logic                                     emit;
  logic                                     emit_last;
  logic                                     block_last;
  logic                                     skip_word;
  logic                                     load_job;
  logic                                     start_job;
  logic                                     report;

  // Output pipeline
  logic                                     t1_valid_q;
  out_stage_t                               t1_q;
  logic          [               TimeLow:0] t1_low_q;
  logic          [  SPILL_OFFSET_WIDTH-1:0] offset;
  logic                                     t2_valid_q;
  msg_beat_t                                t2_q;
  out_stage_t                               stage_in;
  logic          [       OutCountWidth-1:0] out_count;
  logic                                     out_ready;
  logic                                     error_valid_q;
  spill_error_t                             error_q;

  // Buffer words and remember where read errors sit
  assign push = beat_valid_i && beat_ready_o;
  assign beat_ready_o = fifo_ready && (run_open_q || (32'(run_count_q) < RUNS));
  assign run_last = run_tail_q - 1'b1;
  assign run_next = run_head_q + 1'b1;

  gfh_fifo #(
      .WIDTH(DRAM_DATA_WIDTH),
      .DEPTH(DATA_DEPTH)
  ) u_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push),
      .in_ready_o (fifo_ready),
      .in_data_i  (beat_i.data),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_word),
      .count_o    (fifo_count)
  );

  assign data_buffered_o = fifo_count;

  assign window_index = index_t'(word_q);

  // Distance from the window's first word to a word index, negative when behind it
  function automatic index_t behind(index_t index, index_t word);
    return index - word;
  endfunction

  // Clamp a distance to the horizon width, zero when the word is already behind the window
  function automatic dist_t clamp(index_t distance);
    if (distance[IndexWidth-1]) begin
      return '0;
    end
    return (distance > index_t'(DistMax)) ? DistMax : dist_t'(distance);
  endfunction

  // Drop runs the window has passed; an open run at the tail is kept, since it may grow
  assign head_rel = behind(run_end_q[run_head_q], window_index);
  assign head_stale = (run_count_q != '0) && head_rel[IndexWidth-1] &&
      !(run_open_q && (run_count_q == RunCountWidth'(1)));
  assign next_stale = behind(run_end_q[run_next], window_index) >> (IndexWidth - 1) != '0;
  assign run_pop = head_stale;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_index_q <= '0;
      run_head_q   <= '0;
      run_tail_q   <= '0;
      run_count_q  <= '0;
      run_open_q   <= 1'b0;
      for (int r = 0; r < RUNS; r++) begin
        run_start_q[r] <= '0;
        run_end_q[r]   <= '0;
      end
    end else begin
      if (push) begin
        push_index_q <= push_index_q + 1'b1;
        run_open_q   <= beat_i.error;
        if (beat_i.error && run_open_q) begin
          run_end_q[run_last] <= push_index_q;
        end else if (beat_i.error) begin
          run_start_q[run_tail_q] <= push_index_q;
          run_end_q[run_tail_q]   <= push_index_q;
          run_tail_q              <= run_tail_q + 1'b1;
        end
      end
      if (run_pop) begin
        run_head_q <= run_next;
      end
      run_count_q <= run_count_q + RunCountWidth'(push && beat_i.error && !run_open_q) -
          RunCountWidth'(run_pop);
    end
  end

  // Measure the horizon for the next cycle: words present, and words before the first error
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avail_q   <= '0;
      clean_q   <= '0;
      unsure_q  <= 1'b0;
      crossed_q <= '0;
    end else begin
      avail_q <= ((32'(fifo_count) + 32'(win_words)) > 32'(DistMax)) ? DistMax :
          dist_t'(fifo_count) + dist_t'(win_words);
      crossed_q <= crossed;
      unsure_q <= 1'b0;
      clean_q <= DistMax;
      if ((run_count_q != '0) && !head_rel[IndexWidth-1]) begin
        clean_q <= clamp(behind(run_start_q[run_head_q], window_index));
      end else if (head_stale && (run_count_q > RunCountWidth'(1))) begin
        if (next_stale) begin
          unsure_q <= 1'b1;
          clean_q  <= '0;
        end else begin
          clean_q <= clamp(behind(run_start_q[run_next], window_index));
        end
      end
    end
  end

  assign avail_now = (avail_q > dist_t'(crossed_q)) ? avail_q - dist_t'(crossed_q) : '0;
  assign clean_now = (clean_q == DistMax) ? DistMax :
      ((clean_q > dist_t'(crossed_q)) ? clean_q - dist_t'(crossed_q) : '0);

  // Parse the record at the window head
  assign win_words = 2'((32'(off_q) + 32'(occ_q)) >> 4);
  assign prefix = spill_prefix_t'(win_q[8*SPILL_PREFIX_BYTES-1:0]);
  assign at_message = (state_q == UNPACK_MSGS) && (rem_q == '0) && (msgs_q != '0);
  assign head_len = at_message ? prefix.len : rem_q;
  assign take = (head_len >= msg_len_t'(WordBytes)) ? msg_len_t'(WordBytes) : head_len;
  assign reach_words = dist_t'((12'(off_q) + 12'(SPILL_PREFIX_BYTES - 1) + 12'(prefix.len)) >> 4);
  assign credit = (32'(out_count) + 32'(t1_valid_q) + 32'(t2_valid_q)) < OUT_DEPTH;

  // A message starts only once every word of it is here and none came back with an error
  assign msg_fail = at_message && (occ_q >= bytes_t'(SPILL_PREFIX_BYTES)) && !unsure_q &&
      ((clean_now <= reach_words) || (32'(reach_words) >= 32'(left_q))) && !error_valid_q;
  assign msg_ok = at_message && (occ_q >= bytes_t'(SPILL_PREFIX_BYTES)) && !unsure_q &&
      (reach_words < avail_now) && (reach_words < clean_now) && (32'(reach_words) < 32'(left_q));
  assign emit_first = msg_ok && credit && (occ_q >= bytes_t'(32'(take) + SPILL_PREFIX_BYTES));
  assign emit_rest = (state_q == UNPACK_MSGS) && (rem_q != '0) && credit &&
      (occ_q >= bytes_t'(take));
  assign emit = emit_first || emit_rest;
  assign emit_last = emit && (emit_first ? (prefix.len <= msg_len_t'(WordBytes)) :
                                           (rem_q <= msg_len_t'(WordBytes)));
  assign block_last = emit_last && (emit_first ? (msgs_q == 8'd1) : (msgs_q == '0));

  // Bytes taken this cycle; padding after a block's last record goes in a skip step
  always_comb begin
    consume = '0;
    if (emit_first) begin
      consume = bytes_t'(take) + bytes_t'(SPILL_PREFIX_BYTES);
    end else if (emit_rest) begin
      consume = bytes_t'(take);
    end else if (skip_word) begin
      consume = bytes_t'(WordBytes) - bytes_t'(off_q);
    end
  end

  assign skip_word = (((state_q == UNPACK_PRE) && (skip_q != '0)) ||
                      ((state_q == UNPACK_SKIP) && (left_q != '0))) &&
      (occ_q >= (bytes_t'(WordBytes) - bytes_t'(off_q))) && (occ_q != '0);
  assign crossed = 2'((6'(off_q) + 6'(consume)) >> 4);
  assign reach_next = 4'(6'(off_q) + 6'(consume));
  assign occ_after = occ_q - consume;

  // Step the word count by the words crossed, with the sums made ahead of the late select
  for (genvar k = 0; k < 4; k++) begin : g_word_step
    assign word_step[k] = word_q + dram_word_t'(k);
  end

  // Refill the window a word at a time behind the bytes held now, then drop the bytes taken;
  // the refill does not wait for this cycle's parse, so only the final shift follows it
  assign append = fifo_valid && (win_words < 2'(WindowWords));
  assign fifo_pop = append;
  assign grown = win_q | (append ? (WindowWidth'(fifo_word) << (8 * 32'(occ_q))) : '0);
  assign win_d = grown >> (8 * 32'(consume));

  // Fill of each beat headed out
  always_comb begin
    stage_in           = '0;
    stage_in.first     = emit_first;
    stage_in.last      = emit_last;
    stage_in.data      = emit_first ? win_q[8*SPILL_PREFIX_BYTES+:MSG_WIDTH] : win_q[MSG_WIDTH-1:0];
    stage_in.seq       = emit_first ? seq_q : cur_seq_q;
    stage_in.base_time = base_q;
    stage_in.source    = emit_first ? prefix.source : cur_q.source;
    stage_in.len       = emit_first ? prefix.len : cur_q.len;
    stage_in.epoch     = epoch_q;
    stage_in.aborted   = emit_first ? prefix.flags[1] : cur_q.flags[1];
    stage_in.replayed  = emit_first ? prefix.flags[0] : cur_q.flags[0];
  end

  assign offset = emit_first ? prefix.offset : cur_q.offset;

  // Sequence after seq, the high half stepping on the carry out of the low half
  function automatic seq_t next_seq(seq_t seq);
    return {seq[SEQ_WIDTH-1:SeqLow] + (seq[SeqLow-1:0] == '1), seq[SeqLow-1:0] + 1'b1};
  endfunction

  // Take the next block once the current one is done
  assign load_job = job_valid_i && (state_q == UNPACK_IDLE);
  assign job_ready_o = load_job;
  assign start_job = load_job && (job_i.skip == '0) && !job_i.discard && (job_i.count != '0);
  assign report = msg_fail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= UNPACK_IDLE;
      win_q         <= '0;
      occ_q         <= '0;
      off_q         <= '0;
      word_q        <= '0;
      skip_q        <= '0;
      discard_q     <= 1'b0;
      left_q        <= '0;
      msgs_q        <= '0;
      seq_q         <= '0;
      seq_next_q    <= '0;
      emitted_q     <= 1'b0;
      dropped_q     <= '0;
      last_seq_q    <= '0;
      base_q        <= '0;
      epoch_q       <= '0;
      total_end_q   <= '0;
      rem_q         <= '0;
      cur_q         <= '0;
      cur_seq_q     <= '0;
      consumed_q    <= '0;
      error_valid_q <= 1'b0;
      error_q       <= '0;
    end else begin
      win_q  <= win_d;
      occ_q  <= occ_after + (append ? bytes_t'(WordBytes) : '0);
      off_q  <= reach_next;
      word_q <= word_step[crossed];

      // Words counted against the block and the skip ahead of it
      if ((state_q == UNPACK_PRE) && skip_word) begin
        skip_q <= skip_q - 1'b1;
      end
      if ((state_q == UNPACK_MSGS) || (state_q == UNPACK_SKIP)) begin
        left_q <= left_q - spill_words_t'(crossed);
      end
      if ((state_q == UNPACK_PRE) && (skip_q == '0)) begin
        state_q <= (discard_q || (msgs_q == '0)) ? UNPACK_SKIP : UNPACK_MSGS;
        if (discard_q) begin
          consumed_q <= total_end_q;
        end
      end
      if ((state_q == UNPACK_SKIP) && (left_q == '0)) begin
        state_q <= UNPACK_IDLE;
      end

      // Messages; the count of messages taken trails by a cycle, away from the late decisions
      emitted_q  <= emit_first;
      dropped_q  <= report ? msgs_q : '0;
      consumed_q <= consumed_q + spill_total_t'(emitted_q) + spill_total_t'(dropped_q);
      if (emit_first) begin
        cur_q      <= prefix;
        cur_seq_q  <= seq_q;
        seq_q      <= seq_next_q;
        seq_next_q <= next_seq(seq_next_q);
        msgs_q     <= msgs_q - 1'b1;
      end
      if (emit) begin
        rem_q <= emit_first ? prefix.len - take : rem_q - take;
      end
      if (block_last) begin
        state_q <= (32'(left_q) == 32'(crossed)) ? UNPACK_IDLE : UNPACK_SKIP;
      end

      // A read error ends the block: report what is left of it and skip its words
      if (report) begin
        error_valid_q <= 1'b1;
        error_q       <= '{first: seq_q, last: last_seq_q};
        msgs_q        <= '0;
        state_q       <= UNPACK_SKIP;
      end
      if (error_valid_q && error_ready_i) begin
        error_valid_q <= 1'b0;
      end

      // Load a block
      if (load_job) begin
        skip_q      <= job_i.skip;
        discard_q   <= job_i.discard;
        left_q      <= job_i.words;
        msgs_q      <= job_i.count;
        seq_q       <= job_i.first;
        seq_next_q  <= next_seq(job_i.first);
        last_seq_q  <= job_i.last;
        base_q      <= job_i.base_time;
        epoch_q     <= job_i.epoch;
        total_end_q <= job_i.total_end;
        consumed_q  <= job_i.total;
        rem_q       <= '0;
        if (start_job) begin
          state_q <= UNPACK_MSGS;
        end else if (job_i.skip != '0) begin
          state_q <= UNPACK_PRE;
        end else begin
          state_q    <= UNPACK_SKIP;
          consumed_q <= job_i.total_end;
        end
      end
    end
  end

  // Add the time offset to the block's base time, a half per stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_valid_q <= 1'b0;
      t2_valid_q <= 1'b0;
    end else begin
      t1_valid_q <= emit;
      t2_valid_q <= t1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      t1_q     <= stage_in;
      t1_low_q <= {1'b0, stage_in.base_time[TimeLow-1:0]} + (TimeLow + 1)'(offset);
    end
    if (t1_valid_q) begin
      t2_q.first <= t1_q.first;
      t2_q.last <= t1_q.last;
      t2_q.data <= t1_q.data;
      t2_q.desc <= '0;
      t2_q.desc.seq <= t1_q.seq;
      t2_q.desc.ingress_time <= {
        t1_q.base_time[TIME_WIDTH-1:TimeLow] + t1_low_q[TimeLow], t1_low_q[TimeLow-1:0]
      };
      t2_q.desc.source <= t1_q.source;
      t2_q.desc.len <= t1_q.len;
      t2_q.desc.epoch <= t1_q.epoch;
      t2_q.desc.cls <= CLS_NONE;
      t2_q.desc.flags.aborted <= t1_q.aborted;
      t2_q.desc.flags.replayed <= t1_q.replayed;
      t2_q.desc.flags.stored <= 1'b1;
    end
  end

  gfh_fifo #(
      .WIDTH($bits(msg_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (t2_valid_q),
      .in_ready_o (out_ready),
      .in_data_i  (t2_q),
      .out_valid_o(spill_rd_valid_o),
      .out_ready_i(spill_rd_ready_i),
      .out_data_o (spill_rd_o),
      .count_o    (out_count)
  );

  // Count messages out of the block; a message counts as stored until its last beat leaves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q   <= '0;
      delivered_q <= '0;
    end else begin
      pending_q <= pending_q + PendingWidth'(emit_first) -
          PendingWidth'(spill_rd_valid_o && spill_rd_ready_i && spill_rd_o.last);
      delivered_q <= consumed_q - spill_total_t'(pending_q);
    end
  end

  // Count the messages consumed without being sent, a cycle behind the consumed count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      consumed_last_q <= '0;
      emitted_last_q  <= 1'b0;
      discarded_q     <= '0;
    end else begin
      consumed_last_q <= consumed_q;
      emitted_last_q  <= emitted_q;
      discarded_q     <= consumed_q - consumed_last_q - spill_total_t'(emitted_last_q);
    end
  end

  assign delivered_total_o = delivered_q;
  assign discarded_o = discarded_q;
  assign freed_words_o = word_q;
  assign idle_o = (state_q == UNPACK_IDLE) && !t1_valid_q && !t2_valid_q && !spill_rd_valid_o;
  assign error_valid_o = error_valid_q;
  assign error_o = error_q;

  // Window, buffer and output invariants
  `GFH_ASSERT(window_bound, 32'(off_q) + 32'(occ_q) <= WindowBytes)
  `GFH_ASSERT(window_whole_words, 4'(32'(off_q) + 32'(occ_q)) == '0)
  `GFH_ASSERT(consume_present, 32'(consume) <= 32'(occ_q))
  `GFH_ASSERT(out_room, t2_valid_q |-> out_ready)
  `GFH_ASSERT(runs_bound, 32'(run_count_q) <= RUNS)
  `GFH_ASSERT(block_word_aligned, load_job |-> reach_next == '0)
  `GFH_ASSERT(block_words_kept, (state_q == UNPACK_MSGS) |-> 32'(crossed) <= 32'(left_q))
  `GFH_ASSERT(pending_bound, 32'(pending_q) <= OUT_DEPTH + 3)
  `GFH_ASSERT_HANDSHAKE(rd_stable, spill_rd_valid_o, spill_rd_ready_i, spill_rd_o)
  `GFH_ASSERT_HANDSHAKE(error_stable, error_valid_o, error_ready_i, error_o)
  `GFH_ASSERT_KNOWN(rd_valid_known, spill_rd_valid_o)

  `GFH_COVER(read_error_seen, report)
  `GFH_COVER(block_switch, load_job && start_job && (state_q == UNPACK_MSGS))
  `GFH_COVER(skip_ahead, state_q == UNPACK_PRE)

endmodule
