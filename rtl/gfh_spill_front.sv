// Spill writer input and block logic

module gfh_spill_front
  import gfh_pkg::*;
#(
    parameter int unsigned BUFFER_WORDS = 256,
    parameter int unsigned TABLE_DEPTH  = 32,
    parameter int unsigned IDLE_FLUSH   = 64
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // From gfh_merge
    input  logic         spill_wr_valid_i,
    output logic         spill_wr_ready_o,
    input  msg_beat_t    spill_wr_i,
    input  logic         spill_frame_valid_i,
    input  frame_event_t spill_frame_i,
    input  logic         spill_publish_i,

    // Loss on a full ring, and messages taken so far
    output logic         spill_loss_valid_o,
    output seq_t         spill_loss_seq_o,
    output epoch_t       spill_loss_epoch_o,
    output logic         spill_drop_o,
    output spill_total_t stored_total_o,
    output logic         idle_o,

    // Store state
    input logic                                            reader_idle_i,
    input logic           [$clog2(BUFFER_WORDS + 1) - 1:0] buffer_words_i,
    input logic                                            buffer_committed_i,
    input logic           [ $clog2(TABLE_DEPTH + 1) - 1:0] table_used_i,
    input logic                                            table_committed_i,
    input logic           [$clog2(BUFFER_WORDS + 1) + 2:0] ring_free_i,
    input logic                                            index_room_i,
    input logic                                            done_valid_i,
    input spill_reserve_t                                  done_reserve_i,

    // To the packer
    output logic        item_valid_o,
    input  logic        item_ready_i,
    output spill_item_t item_o
);

  `include "gfh_assert.svh"

  localparam int unsigned SeqLow = SEQ_WIDTH / 2;
  localparam int unsigned TimeLow = TIME_WIDTH / 2;
  localparam int unsigned IdleWidth = $clog2(IDLE_FLUSH);
  localparam int unsigned ReserveWidth = $clog2(BUFFER_WORDS + 1) + 2;
  localparam logic [IdleWidth-1:0] IdleLimit = IdleWidth'(IDLE_FLUSH - 1);
  localparam logic [SPILL_COUNT_WIDTH-1:0] BlockFull = SPILL_COUNT_WIDTH'(SPILL_BLOCK_MESSAGES);
  localparam int unsigned TableLimit = TABLE_DEPTH - 4;
  localparam int unsigned BufferCountWidth = $clog2(BUFFER_WORDS + 1);
  localparam int unsigned RecordRound = SPILL_PREFIX_BYTES + DRAM_BEAT_BYTES - 1;
  localparam int unsigned WordShift = $clog2(DRAM_BEAT_BYTES);

  // Time of a message against a block base, split so that no carry runs past half the width
  typedef struct packed {
    logic [TimeLow:0] low;
    logic             high_same;
    logic             high_next;
  } time_diff_t;

  // Input and frame tracking
  logic                                   in_frame_q;
  source_e                                in_source_q;
  frame_id_t                              in_frame_id_q;
  logic                                   in_msg_q;
  logic                                   event_match;
  logic                                   event_pending_q;
  logic                                   event_commit_q;
  logic                                   same_frame;
  logic                                   beat_held;
  logic                                   beat_take;
  logic                                   resolve_now;
  logic                                   flush_wanted;
  logic                                   flush_push;
  logic                                   dirty_q;
  logic           [        IdleWidth-1:0] idle_q;
  logic                                   skid_ready;
  logic                                   skid_push;
  spill_input_t                           skid_in;
  logic                                   skid_valid;
  spill_input_t                           skid_out;

  // Stage 1
  logic                                   s1_valid_q;
  spill_input_t                           s1_q;
  logic                                   s1_move;
  logic                                   s1_first;
  seq_t                                   prev_seq_q;
  time_t                                  prev_time_q;
  epoch_t                                 prev_epoch_q;
  logic                                   behind;

  // Stage 2
  logic                                   s2_valid_q;
  spill_input_t                           s2_q;
  logic                                   s2_low_next_q;
  logic                                   s2_high_same_q;
  logic                                   s2_high_next_q;
  logic                                   s2_low_max_q;
  logic                                   s2_epoch_same_q;
  time_diff_t                             s2_base_q;
  time_diff_t                             s2_prev_q;
  logic                                   s2_behind_q;
  spill_reserve_t                         s2_reserve_q;
  logic                                   s2_consume;
  logic                                   s2_pass;
  logic                                   s2_stall;
  logic                                   s2_split;
  time_diff_t                             s1_base_diff;
  time_diff_t                             s1_prev_diff;
  spill_reserve_t                         s1_reserve;

  // Block state, as of the items consumed at stage 2. The message total keeps its successor in a
  // register, so that the late store decision only selects between registers.
  logic                                   frame_open_q;
  logic                                   block_open_q;
  logic           [SPILL_COUNT_WIDTH-1:0] count_q;
  time_t                                  base_q;
  spill_total_t                           total_q;
  spill_total_t                           total_plus_q;
  logic                                   force_break_q;
  logic                                   drop_msg_q;
  logic                                   losing_q;
  logic                                   loss_held_q;
  seq_t                                   loss_seq_q;
  epoch_t                                 loss_epoch_q;
  logic                                   last_opened_q;
  logic           [     ReserveWidth-1:0] reserve_q;

  // Checkpoint at the start of a speculative frame
  logic                                   cp_block_open_q;
  logic           [SPILL_COUNT_WIDTH-1:0] cp_count_q;
  time_t                                  cp_base_q;
  spill_total_t                           cp_total_q;
  spill_total_t                           cp_total_plus_q;
  logic                                   cp_losing_q;
  epoch_t                                 cp_loss_epoch_q;

  // Stage 2 decision
  logic                                   st_frame_open;
  logic                                   st_block_open;
  logic           [SPILL_COUNT_WIDTH-1:0] st_count;
  time_t                                  st_base;
  spill_total_t                           st_total;
  spill_total_t                           st_total_plus;
  logic                                   st_force;
  logic                                   st_losing;
  logic                                   st_loss_held;
  epoch_t                                 st_loss_epoch;
  logic                                   flush_close;
  logic                                   consecutive;
  time_diff_t                             diff;
  logic                                   fits;
  logic                                   need_open;
  logic                                   spec;
  logic                                   start_frame;
  logic                                   ring_fits;
  logic                                   table_room_q;
  logic           [ BufferCountWidth-1:0] buffer_words_q;
  logic                                   ring_full;
  logic                                   room;
  logic                                   stuck;
  logic                                   is_first;
  logic                                   is_rest;
  logic                                   store;
  logic                                   refuse;
  logic                                   loss_start;
  logic                                   report_wait;
  logic                                   run_start;
  logic                                   drop;
  logic                                   drop_close;
  logic                                   report_now;
  seq_t                                   report_seq;
  epoch_t                                 report_epoch;
  spill_item_t                            item_d;

  // Stage 3, the item register
  logic                                   s3_valid_q;
  spill_item_t                            s3_q;

  logic                                   loss_valid_q;
  seq_t                                   loss_out_q;
  epoch_t                                 loss_epoch_out_q;
  logic                                   drop_q;

  // Match a resolution to the frame open at the input
  assign event_match = spill_frame_valid_i && in_frame_q && (spill_frame_i.source == in_source_q) &&
      (spill_frame_i.frame == in_frame_id_q);
  assign same_frame = spill_wr_i.desc.flags.speculative &&
      (spill_wr_i.desc.source == in_source_q) && (spill_wr_i.desc.frame == in_frame_id_q);

  // Hold a message from outside the open frame until the frame resolves
  assign beat_held = spill_wr_i.first && in_frame_q && !event_match && !same_frame;
  assign spill_wr_ready_o = skid_ready && enable_i && !beat_held;
  assign beat_take = spill_wr_valid_i && spill_wr_ready_o;
  assign resolve_now = event_pending_q || event_match;

  // Flush the open block when the merge publishes or the reader waits on a quiet input
  assign flush_wanted = dirty_q && !in_frame_q && !in_msg_q && !event_pending_q &&
      (spill_publish_i || (reader_idle_i && (idle_q == IdleLimit)));
  assign flush_push = skid_ready && enable_i && !beat_take && !resolve_now && flush_wanted;
  assign skid_push = skid_ready && (beat_take || resolve_now || flush_push);

  always_comb begin
    skid_in         = '0;
    skid_in.resolve = resolve_now;
    skid_in.commit  = event_pending_q ? event_commit_q : spill_frame_i.commit;
    skid_in.flush   = flush_push;
    skid_in.beat    = beat_take;
    skid_in.msg     = spill_wr_i;
  end

  gfh_skid #(
      .WIDTH($bits(spill_input_t))
  ) u_input (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (skid_push),
      .in_ready_o (skid_ready),
      .in_data_i  (skid_in),
      .out_valid_o(skid_valid),
      .out_ready_i(!s1_valid_q || s1_move),
      .out_data_o (skid_out)
  );

  // Track the input frame, the message in progress and idleness
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q      <= 1'b0;
      in_source_q     <= SRC_LINE_A;
      in_frame_id_q   <= '0;
      in_msg_q        <= 1'b0;
      event_pending_q <= 1'b0;
      event_commit_q  <= 1'b0;
      dirty_q         <= 1'b0;
      idle_q          <= '0;
    end else begin
      if (event_match) begin
        in_frame_q <= 1'b0;
      end
      if (beat_take && spill_wr_i.first && spill_wr_i.desc.flags.speculative) begin
        in_frame_q    <= 1'b1;
        in_source_q   <= spill_wr_i.desc.source;
        in_frame_id_q <= spill_wr_i.desc.frame;
      end
      if (beat_take) begin
        in_msg_q <= !spill_wr_i.last;
      end
      if (skid_push) begin
        event_pending_q <= 1'b0;
      end else if (event_match) begin
        event_pending_q <= 1'b1;
        event_commit_q  <= spill_frame_i.commit;
      end
      if (beat_take) begin
        dirty_q <= 1'b1;
      end else if (flush_push) begin
        dirty_q <= 1'b0;
      end
      if (beat_take) begin
        idle_q <= '0;
      end else if (idle_q != IdleLimit) begin
        idle_q <= idle_q + 1'b1;
      end
    end
  end

  // Compare a time with a base: low halves subtracted, high halves only tested for equality
  function automatic time_diff_t time_diff(time_t value, time_t base);
    time_diff_t result;
    result.low = {1'b0, value[TimeLow-1:0]} - {1'b0, base[TimeLow-1:0]};
    result.high_same = value[TIME_WIDTH-1:TimeLow] == base[TIME_WIDTH-1:TimeLow];
    result.high_next = value[TIME_WIDTH-1:TimeLow] == (base[TIME_WIDTH-1:TimeLow] + 1'b1);
    return result;
  endfunction

  // Stage 1: first halves of the sequence and time compares
  assign s1_move = s1_valid_q && (!s2_valid_q || s2_consume);
  assign s1_first = s1_q.beat && s1_q.msg.first;
  assign s1_base_diff = time_diff(s1_q.msg.desc.ingress_time, base_q);
  assign s1_prev_diff = time_diff(s1_q.msg.desc.ingress_time, prev_time_q);

  // Reserve the record's words and one more, since a record may start inside a word
  assign s1_reserve = spill_reserve_t'((32'(s1_q.msg.desc.len) + RecordRound) >> WordShift) + 1'b1;
  assign behind = s2_valid_q && s2_q.beat && s2_q.msg.first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q   <= 1'b0;
      s2_valid_q   <= 1'b0;
      prev_seq_q   <= '0;
      prev_time_q  <= '0;
      prev_epoch_q <= '0;
    end else begin
      if (!s1_valid_q || s1_move) begin
        s1_valid_q <= skid_valid;
      end
      if (s1_move) begin
        s2_valid_q <= 1'b1;
      end else if (s2_consume) begin
        s2_valid_q <= 1'b0;
      end
      if (s1_move && s1_first) begin
        prev_seq_q   <= s1_q.msg.desc.seq;
        prev_time_q  <= s1_q.msg.desc.ingress_time;
        prev_epoch_q <= s1_q.msg.desc.epoch;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!s1_valid_q || s1_move) begin
      s1_q <= skid_out;
    end
    if (s2_split) begin
      s2_q.resolve <= 1'b0;
      s2_q.flush   <= 1'b0;
    end
    if (s1_move) begin
      s2_q <= s1_q;
      s2_low_next_q <= s1_q.msg.desc.seq[SeqLow-1:0] == (prev_seq_q[SeqLow-1:0] + 1'b1);
      s2_high_same_q <= s1_q.msg.desc.seq[SEQ_WIDTH-1:SeqLow] == prev_seq_q[SEQ_WIDTH-1:SeqLow];
      s2_high_next_q  <= s1_q.msg.desc.seq[SEQ_WIDTH-1:SeqLow] ==
          (prev_seq_q[SEQ_WIDTH-1:SeqLow] + 1'b1);
      s2_low_max_q <= prev_seq_q[SeqLow-1:0] == '1;
      s2_epoch_same_q <= s1_q.msg.desc.epoch == prev_epoch_q;
      s2_base_q <= s1_base_diff;
      s2_prev_q <= s1_prev_diff;
      s2_behind_q <= behind && s2_consume;
      s2_reserve_q <= s1_reserve;
    end
  end

  // Stage 2: apply a resolution, then a flush, then decide the beat
  always_comb begin
    st_frame_open = frame_open_q;
    st_block_open = block_open_q;
    st_count      = count_q;
    st_base       = base_q;
    st_total      = total_q;
    st_total_plus = total_plus_q;
    st_force      = force_break_q;
    st_losing     = losing_q;
    st_loss_held  = loss_held_q;
    st_loss_epoch = loss_epoch_q;
    report_now    = 1'b0;
    report_seq    = loss_seq_q;
    report_epoch  = loss_epoch_q;
    if (s2_q.resolve) begin
      st_frame_open = 1'b0;
      st_loss_held  = 1'b0;
      if (s2_q.commit) begin
        report_now = loss_held_q;
      end else begin
        st_block_open = cp_block_open_q;
        st_count      = cp_count_q;
        st_base       = cp_base_q;
        st_total      = cp_total_q;
        st_total_plus = cp_total_plus_q;
        st_losing     = cp_losing_q;
        st_loss_epoch = cp_loss_epoch_q;
        st_force      = 1'b1;
      end
    end
    flush_close = s2_q.flush && st_block_open;
    if (s2_q.flush) begin
      st_block_open = 1'b0;
    end

    // Block breaks: sequence, epoch, count and time
    consecutive = s2_low_next_q && (s2_low_max_q ? s2_high_next_q : s2_high_same_q);
    // The message just ahead may have opened a block as this one left stage 1, after this one
    // was compared with the old base, so the compare with that message's time is taken instead
    diff = (s2_behind_q && last_opened_q) ? s2_prev_q : s2_base_q;
    fits = (diff.low[TimeLow] ? diff.high_next : diff.high_same) &&
        (diff.low[TimeLow-1:SPILL_OFFSET_WIDTH] == '0);
    need_open = !st_block_open || st_force || !consecutive || !s2_epoch_same_q ||
        (st_count == BlockFull) || !fits;
    is_first = s2_q.beat && s2_q.msg.first;
    is_rest = s2_q.beat && !s2_q.msg.first;
    spec = s2_q.msg.desc.flags.speculative;
    start_frame = is_first && spec && !st_frame_open;

    // Drop when the ring cannot take the record besides those reserved ahead of it; stall for
    // on-chip room unless only the open frame holds it. A loss that began inside the open frame
    // lasts to its end, so that the frame holds one report.
    ring_fits = (32'(reserve_q) + 32'(s2_reserve_q)) <= 32'(ring_free_i);
    ring_full = !ring_fits || (st_loss_held && st_frame_open) || (need_open && !index_room_i);
    room = ((32'(buffer_words_q) + 32'(reserve_q) + 32'(s2_reserve_q)) < BUFFER_WORDS) &&
        (!need_open || table_room_q);
    stuck = st_frame_open && !buffer_committed_i && !table_committed_i && (reserve_q == '0);
    store = is_first && !ring_full && room;
    refuse = is_first && (ring_full || (!room && stuck));

    // Start a run at the first drop after a store and at the first drop of another epoch, since
    // the merge keeps the runs of each session apart. A commit that reports its frame's held run
    // takes the one report of the cycle, so a run that would start beside it waits a cycle.
    loss_start = refuse && (!st_losing || (s2_q.msg.desc.epoch != st_loss_epoch));
    report_wait = s2_q.resolve && s2_q.commit && loss_held_q && loss_start;
    run_start = loss_start && !report_wait;
    drop = (refuse && !report_wait) || (is_rest && drop_msg_q);
    s2_stall = s2_valid_q && is_first && !store && !drop;

    // Close the open block when a loss starts, so that the reader can free the ring
    drop_close = run_start && st_block_open;

    if (run_start) begin
      report_now   = !(st_frame_open || start_frame);
      report_seq   = s2_q.msg.desc.seq;
      report_epoch = s2_q.msg.desc.epoch;
    end

    // Item for the packer
    item_d = '0;
    item_d.resolve = s2_q.resolve;
    item_d.commit = s2_q.commit;
    item_d.flush = flush_close || drop_close;
    item_d.spec_start = start_frame;
    item_d.beat = store || (is_rest && !drop_msg_q);
    item_d.open = store && need_open;
    item_d.first = s2_q.msg.first;
    item_d.last = s2_q.msg.last;
    item_d.data = s2_q.msg.data;
    item_d.prefix = '{
        offset: need_open ? '0 : diff.low[SPILL_OFFSET_WIDTH-1:0],
        flags: {spec, s2_q.msg.desc.flags.aborted, s2_q.msg.desc.flags.replayed},
        source: s2_q.msg.desc.source,
        len: s2_q.msg.desc.len
    };
    item_d.reserve = s2_reserve_q;
    item_d.seq = s2_q.msg.desc.seq;
    item_d.ingress_time = s2_q.msg.desc.ingress_time;
    item_d.epoch = s2_q.msg.desc.epoch;
    item_d.total = st_total;

    // A waiting beat lets its resolution or flush go ahead, since the room it waits for may
    // only come once the packer has seen them
    if (s2_stall) begin
      item_d.flush      = flush_close;
      item_d.spec_start = 1'b0;
      item_d.beat       = 1'b0;
      item_d.open       = 1'b0;
    end
  end

  assign s2_pass = item_d.resolve || item_d.flush || item_d.spec_start || item_d.beat;
  assign s2_consume = s2_valid_q && !s2_stall && (!s2_pass || !s3_valid_q || item_ready_i);
  assign s2_split = s2_stall && (s2_q.resolve || s2_q.flush) && (!s3_valid_q || item_ready_i);

  // Update the block state as each item leaves stage 2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_open_q     <= 1'b0;
      block_open_q     <= 1'b0;
      count_q          <= '0;
      base_q           <= '0;
      total_q          <= '0;
      total_plus_q     <= spill_total_t'(1);
      force_break_q    <= 1'b0;
      drop_msg_q       <= 1'b0;
      losing_q         <= 1'b0;
      loss_held_q      <= 1'b0;
      loss_seq_q       <= '0;
      loss_epoch_q     <= '0;
      last_opened_q    <= 1'b0;
      cp_block_open_q  <= 1'b0;
      cp_count_q       <= '0;
      cp_base_q        <= '0;
      cp_total_q       <= '0;
      cp_total_plus_q  <= spill_total_t'(1);
      cp_losing_q      <= 1'b0;
      cp_loss_epoch_q  <= '0;
      loss_valid_q     <= 1'b0;
      loss_out_q       <= '0;
      loss_epoch_out_q <= '0;
      drop_q           <= 1'b0;
    end else begin
      loss_valid_q <= 1'b0;
      drop_q       <= s2_consume && is_first && drop;
      if (s2_consume || s2_split) begin
        frame_open_q  <= st_frame_open || (s2_consume && start_frame);
        block_open_q  <= st_block_open;
        count_q       <= st_count;
        base_q        <= st_base;
        total_q       <= st_total;
        total_plus_q  <= st_total_plus;
        force_break_q <= st_force;
        losing_q      <= st_losing;
        loss_held_q   <= st_loss_held;
        loss_epoch_q  <= st_loss_epoch;
        if (is_first && s2_consume) begin
          last_opened_q <= store && need_open;
        end
        if (start_frame && s2_consume) begin
          cp_block_open_q <= st_block_open && !(store && need_open) && !drop_close;
          cp_count_q      <= st_count;
          cp_base_q       <= st_base;
          cp_total_q      <= st_total;
          cp_total_plus_q <= st_total_plus;
          cp_losing_q     <= st_losing;
          cp_loss_epoch_q <= st_loss_epoch;
        end
        if (store) begin
          block_open_q  <= 1'b1;
          count_q       <= need_open ? SPILL_COUNT_WIDTH'(1) : st_count + 1'b1;
          base_q        <= need_open ? s2_q.msg.desc.ingress_time : st_base;
          total_q       <= st_total_plus;
          total_plus_q  <= st_total_plus + 1'b1;
          force_break_q <= 1'b0;
          losing_q      <= 1'b0;
          drop_msg_q    <= 1'b0;
        end
        if (is_first && drop) begin
          force_break_q <= 1'b1;
          drop_msg_q    <= !s2_q.msg.last;
          if (drop_close) begin
            block_open_q <= 1'b0;
          end
          if (run_start) begin
            losing_q    <= 1'b1;
            loss_seq_q  <= s2_q.msg.desc.seq;
            loss_epoch_q <= s2_q.msg.desc.epoch;
            loss_held_q <= st_frame_open || start_frame;
          end
        end
        if (is_rest && s2_q.msg.last) begin
          drop_msg_q <= 1'b0;
        end
        if (report_now) begin
          loss_valid_q <= 1'b1;
          loss_out_q <= report_seq;
          loss_epoch_out_q <= report_epoch;
        end
      end
    end
  end

  // Register the buffer and block table counts, which come through the writer's wide read and
  // publish logic. Each limit is one lower, since the buffer gains at most one word a cycle and
  // the table at most one block.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_room_q   <= 1'b0;
      buffer_words_q <= '0;
    end else begin
      table_room_q   <= 32'(table_used_i) < TableLimit;
      buffer_words_q <= buffer_words_i;
    end
  end

  // Reserve buffer words for each admitted message until the packer has placed it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_q <= '0;
    end else begin
      reserve_q <= reserve_q + ((s2_consume && store) ? ReserveWidth'(s2_reserve_q) : '0) -
          (done_valid_i ? ReserveWidth'(done_reserve_i) : '0);
    end
  end

  // Stage 3: hold the item until the packer takes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else if ((s2_consume || s2_split) && s2_pass) begin
      s3_valid_q <= 1'b1;
    end else if (item_ready_i) begin
      s3_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if ((s2_consume || s2_split) && s2_pass) begin
      s3_q <= item_d;
    end
  end

  assign item_valid_o = s3_valid_q;
  assign item_o = s3_q;
  assign spill_loss_valid_o = loss_valid_q;
  assign spill_loss_seq_o = loss_out_q;
  assign spill_loss_epoch_o = loss_epoch_out_q;
  assign spill_drop_o = drop_q;
  assign stored_total_o = total_q;
  assign idle_o = !skid_valid && !s1_valid_q && !s2_valid_q && !s3_valid_q && !frame_open_q &&
      !block_open_q && !in_frame_q && !in_msg_q && !event_pending_q && (reserve_q == '0);

  // Input protocol
  `GFH_ASSERT_HANDSHAKE(wr_stable, spill_wr_valid_i, spill_wr_ready_o, spill_wr_i)
  `GFH_ASSERT(first_between_messages, beat_take |-> spill_wr_i.first == !in_msg_q)
  `GFH_ASSERT(resolve_between_messages, event_match |-> !in_msg_q)
  `GFH_ASSERT(resolve_after_frame,
              event_match && spill_wr_valid_i && spill_wr_i.first |-> !same_frame)
  `GFH_ASSERT(one_pending_resolve, event_match |-> !event_pending_q)
  `GFH_ASSERT(ready_low_in_reset, !enable_i |-> !spill_wr_ready_o)
  `GFH_ASSERT_KNOWN(input_known, {spill_wr_valid_i, spill_frame_valid_i, spill_publish_i})

  // Pipeline and block invariants
  `GFH_ASSERT_HANDSHAKE(item_stable, item_valid_o, item_ready_i, item_o)
  `GFH_ASSERT(count_bound, count_q <= BlockFull)
  `GFH_ASSERT(total_plus_kept, total_plus_q == total_q + 1'b1)
  `GFH_ASSERT(open_has_count, block_open_q |-> count_q != '0)
  `GFH_ASSERT(reserve_bound, 32'(reserve_q) <= 2 * BUFFER_WORDS)
  `GFH_ASSERT(reserve_returned, done_valid_i |-> 32'(reserve_q) >= 32'(done_reserve_i))
  `GFH_ASSERT(loss_reported_once, loss_valid_q |-> !loss_held_q)
  `GFH_ASSERT(one_held_loss, s2_consume && run_start |-> !st_loss_held)
  `GFH_ASSERT_KNOWN(state_known, {s1_valid_q, s2_valid_q, s3_valid_q, frame_open_q, block_open_q,
                                  losing_q, loss_valid_q})

  `GFH_COVER(message_held, spill_wr_valid_i && beat_held)
  `GFH_COVER(resolve_with_beat, skid_push && skid_in.resolve && skid_in.beat)
  `GFH_COVER(stall_for_room, s2_stall)
  `GFH_COVER(resolve_ahead_of_beat, s2_split)
  `GFH_ASSERT(split_not_moving, s2_split |-> !s1_move)
  `GFH_COVER(drop_stuck, s2_valid_q && is_first && !ring_full && !room && stuck)
  `GFH_COVER(run_waits_for_report, s2_valid_q && report_wait)
  `GFH_COVER(run_of_new_epoch, s2_consume && run_start && st_losing)

endmodule
