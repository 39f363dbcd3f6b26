// Recovery request table

module gfh_rcv_table
  import gfh_pkg::*;
#(
    parameter int unsigned ENTRIES = OUTSTANDING,
    parameter int unsigned ENTRY_WIDTH = $clog2(ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic cancel_i,
    input seq_t next_i,

    // Deadlines and timeouts
    input logic      [ENTRIES-1:0]       covers_next_i,
    input logic      [ENTRIES-1:0]       fill_hit_i,
    input logic      [ENTRIES-1:0]       due_i,
    input logic      [ENTRIES-1:0]       passed_i,
    input logic      [ENTRIES-1:0]       timeout_i,
    input logic      [ENTRIES-1:0]       timeout_lost_i,
    input rcv_meta_t [ENTRIES-1:0]       timeout_meta_i,
    input logic      [ENTRIES-1:0][31:0] timeout_backoff_i,

    // Queries
    input logic                   query_busy_i,
    input logic [ENTRY_WIDTH-1:0] query_slot_i,
    input logic                   query_tag_i,
    input logic                   query_clean_i,
    input logic                   lost_done_i,
    input logic                   dirty_take_i,
    input logic [ENTRY_WIDTH-1:0] dirty_slot_i,

    // Issue pipeline
    input logic       [    ENTRIES-1:0] issue_owns_i,
    input logic                         issue_bottom_i,
    input logic                         claim_valid_i,
    input logic       [ENTRY_WIDTH-1:0] claim_slot_i,
    input logic       [ENTRY_WIDTH-1:0] hold_slot_i,
    input logic                         write_i,
    input logic       [ENTRY_WIDTH-1:0] write_slot_i,
    input logic                         from_fresh_i,
    input logic                         from_bottom_i,
    input logic                         from_level_i,
    input logic                         borrow_i,
    input seq_t                         write_first_i,
    input count_t                       write_count_i,
    input rcv_meta_t                    write_meta_i,
    input logic                         finish_i,
    input seq_t                         finish_last_i,
    input logic                         finish_spent_i,
    input seq_t                         rest_first_i,
    input seq_t                         rest_last_i,
    input logic                         no_parts_i,
    input logic                         blocked_i,
    input logic                         park_i,
    input logic                         move_i,
    input logic       [ENTRY_WIDTH-1:0] move_slot_i,
    input seq_range_t                   park_range_i,
    input rcv_meta_t                    park_meta_i,
    output logic                        asks_again_o,

    // Entries
    output logic      [ENTRIES-1:0]       valid_o,
    output logic      [ENTRIES-1:0]       in_flight_o,
    output logic      [ENTRIES-1:0]       req_tag_o,
    output logic      [ENTRIES-1:0]       dirty_o,
    output seq_t      [ENTRIES-1:0]       req_first_o,
    output seq_t      [ENTRIES-1:0]       req_last_o,
    output count_t    [ENTRIES-1:0]       req_count_o,
    output rcv_meta_t [ENTRIES-1:0]       req_meta_o,
    output count_t    [ENTRIES-1:0]       pending_o,
    output logic      [ENTRIES-1:0]       req_end_o,
    output logic      [ENTRIES-1:0]       low_valid_o,
    output seq_t      [ENTRIES-1:0]       low_first_o,
    output seq_t      [ENTRIES-1:0]       low_last_o,
    output rcv_meta_t [ENTRIES-1:0]       meta_o,
    output logic      [ENTRIES-1:0]       high_valid_o,
    output seq_t      [ENTRIES-1:0]       high_first_o,
    output seq_t      [ENTRIES-1:0]       high_last_o,
    output rcv_meta_t [ENTRIES-1:0]       high_meta_o,
    output logic      [ENTRIES-1:0]       level_due_o,
    output logic      [ENTRIES-1:0]       level_o,
    output logic      [ENTRIES-1:0]       lost_pending_o,
    output logic      [ENTRIES-1:0]       merge_valid_o,
    output seq_t      [ENTRIES-1:0]       merge_last_o,
    output rcv_meta_t [ENTRIES-1:0]       merge_meta_o,
    output logic      [ENTRIES-1:0][15:0] age_o,
    output logic                          next_held_o,
    output logic                          next_due_o,
    output server_t                       next_server_o,
    output logic      [ENTRY_WIDTH-1:0]   next_owner_o,
    output logic                          own_valid_o,
    output seq_range_t                    own_range_o,
    output rcv_meta_t                     own_meta_o,
    output logic                          split_o,

    // Occupancy
    output logic [  ENTRY_WIDTH:0] in_flight_count_o,
    output logic [  ENTRY_WIDTH:0] free_count_o,
    output logic                   free_exists_o,
    output logic [ENTRY_WIDTH-1:0] free_index_o,
    output logic                   empty_o
);

  `include "gfh_assert.svh"

  // One request in flight per entry, a range whose parts wait for a retry at the entry's level
  // (low), and a range that timed out at that level and waits for the next (high)
  logic      [    ENTRIES-1:0]       valid_q;
  logic      [    ENTRIES-1:0]       req_valid_q;
  logic      [    ENTRIES-1:0]       req_tag_q;
  logic      [    ENTRIES-1:0]       dirty_q;
  seq_t      [    ENTRIES-1:0]       req_first_q;
  seq_t      [    ENTRIES-1:0]       req_last_q;
  count_t    [    ENTRIES-1:0]       req_count_q;
  rcv_meta_t [    ENTRIES-1:0]       meta_q;
  count_t    [    ENTRIES-1:0]       pending_q;
  logic      [    ENTRIES-1:0]       low_valid_q;
  logic      [    ENTRIES-1:0]       low_blocked_q;
  seq_t      [    ENTRIES-1:0]       low_first_q;
  seq_t      [    ENTRIES-1:0]       low_last_q;
  logic      [    ENTRIES-1:0]       high_valid_q;
  seq_t      [    ENTRIES-1:0]       high_first_q;
  seq_t      [    ENTRIES-1:0]       high_last_q;
  rcv_meta_t [    ENTRIES-1:0]       high_meta_q;
  rcv_meta_t [    ENTRIES-1:0]       req_meta_q;
  logic      [    ENTRIES-1:0]       merge_valid_q;
  seq_t      [    ENTRIES-1:0]       merge_last_q;
  rcv_meta_t [    ENTRIES-1:0]       merge_meta_q;
  logic      [    ENTRIES-1:0][31:0] backoff_q;
  logic      [    ENTRIES-1:0]       lost_pending_q;
  logic      [    ENTRIES-1:0]       borrowed_q;
  logic      [    ENTRIES-1:0]       level_start;
  logic      [    ENTRIES-1:0]       req_end;
  logic                              split;
  logic      [    ENTRIES-1:0]       in_flight;

  assign in_flight = valid_q & req_valid_q;

  // Occupancy and free entry
  always_comb begin
    in_flight_count_o = '0;
    free_count_o = '0;
    free_index_o = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      in_flight_count_o += (ENTRY_WIDTH + 1)'(in_flight[entry]);
      free_count_o += (ENTRY_WIDTH + 1)'(!valid_q[entry]);
    end
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      if (!valid_q[entry]) free_index_o = ENTRY_WIDTH'(entry);
    end
    free_exists_o = valid_q != '1;
  end

  assign empty_o = valid_q == '0;

  // Backoff spent, kept as a flag so the level start reads no 32-bit compare
  logic [ENTRIES-1:0] backoff_zero_q;

  // Next level waiting with its backoff spent. A timeout lands only on an entry in flight, which
  // starts no level, so the timeout is left out of the term.
  logic [ENTRIES-1:0] level_ready;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      level_ready[entry] = valid_q[entry] && !req_valid_q[entry] && !lost_pending_q[entry] &&
          high_valid_q[entry] && backoff_zero_q[entry] && !issue_owns_i[entry];
    end
  end

  // Next level that ends right below the retry work, or overlaps it. The flag is a cycle late,
  // which is safe, because a timeout only raises the level's end and the retry work's start
  // moves only while the entry has a request in flight.
  logic [ENTRIES-1:0] touches_q;

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      touches_q[entry] <= $signed(low_first_q[entry][31:0] - high_last_q[entry][31:0]) <= 1;
    end
  end

  // Start the next level once the current one has nothing in flight. In a full table, parts that
  // full hold holds back are joined by a next level that touches them. The joined range keeps
  // its own attempts, and the parts held back keep theirs. A level that does not touch its
  // retry work is never joined to it, since another entry may own the sequences between them.
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      level_start[entry] = level_ready[entry] && (!low_valid_q[entry] ||
          (low_blocked_q[entry] && touches_q[entry] && valid_q == '1));
    end
  end

  // Next levels with their backoff spent. One over next whose entry still holds retry work is
  // sent from the entry's own slot by the issue pipeline.
  assign level_due_o = valid_q & high_valid_q & backoff_zero_q & ~lost_pending_q;

  // Move the next level of an entry whose current level full hold holds back into a free entry,
  // so its lowest part, which may lie at next and need no cells, can go. Only a table with no
  // free entry lets such parts join the next level instead. The move waits for the issue pipeline
  // to hold an in-place part, so no free entry is claimed. The lowest such entry moves. The issue
  // stage also moves, while idle, a next level over next whose backoff is spent and whose entry
  // is busy with other work.
  logic [ENTRIES-1:0] split_ready;
  logic [ENTRIES-1:0] split_pick;
  logic [ENTRIES-1:0] move_ready;
  logic               split_open;

  always_comb begin
    split_ready = level_ready & low_valid_q & low_blocked_q;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      move_ready[entry] = move_i && move_slot_i == ENTRY_WIDTH'(entry) && valid_q[entry] &&
          high_valid_q[entry] && backoff_zero_q[entry] && !lost_pending_q[entry] &&
          !issue_owns_i[entry];
      split_pick[entry] = move_i ? move_ready[entry] : split_ready[entry];
      for (int lower = 0; lower < entry; lower++) begin
        if (split_ready[lower] && !move_i) split_pick[entry] = 1'b0;
      end
    end
    split_open = free_exists_o && (move_i ? move_ready != '0 : split_ready != '0 && issue_bottom_i);
    split = split_open && !cancel_i;
  end

  // Next level of the moving entry, selected by its one-hot pick
  seq_t      split_first;
  seq_t      split_last;
  rcv_meta_t split_meta;

  always_comb begin
    split_first = '0;
    split_last  = '0;
    split_meta  = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (split_pick[entry]) begin
        split_first = split_first | high_first_q[entry];
        split_last  = split_last | high_last_q[entry];
        split_meta  = split_meta | high_meta_q[entry];
      end
    end
  end

  // Request end
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      req_end[entry] = in_flight[entry] && (timeout_i[entry] ||
          (passed_i[entry] && !fill_hit_i[entry]) ||
          (query_clean_i && query_slot_i == ENTRY_WIDTH'(entry) &&
           query_tag_i == req_tag_q[entry]));
    end
  end

  // Part that times out beside a next level of another count. It keeps its own count as the next
  // level of a free entry. Its timeout is due a cycle before it is taken, and the issue pipeline
  // claims no free entry in the cycle after a due one, so only a split of this cycle and the entry
  // that the pipeline holds for its request are left out.
  logic      [    ENTRIES-1:0] level_timeout;
  logic      [    ENTRIES-1:0] apart_need;
  logic      [    ENTRIES-1:0] apart_free;
  logic      [ENTRY_WIDTH-1:0] apart_index;
  logic                        apart_exists;
  logic                        apart;
  logic      [    ENTRIES-1:0] join_level;
  seq_t                        apart_first;
  seq_t                        apart_last;
  rcv_meta_t                   apart_meta;
  logic      [           31:0] apart_backoff;
  logic      [            1:0] apart_age;
  logic      [            1:0] due_age_q     [ENTRIES];

  always_comb begin
    apart_free = ~valid_q;
    if (split_open) apart_free[free_index_o] = 1'b0;
    if (claim_valid_i) apart_free[claim_slot_i] = 1'b0;
    apart_index = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (apart_free[entry]) apart_index = ENTRY_WIDTH'(entry);
    end
    apart_exists = apart_free != '0;

    level_timeout = timeout_i & ~timeout_lost_i & ~borrowed_q;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      apart_need[entry] = level_timeout[entry] && high_valid_q[entry] &&
          timeout_meta_i[entry] != high_meta_q[entry];
    end
    apart = apart_need != '0 && apart_exists && !cancel_i;
    join_level = level_timeout & ~(apart_need & {ENTRIES{apart_exists}});

    apart_first   = '0;
    apart_last    = '0;
    apart_meta    = '0;
    apart_backoff = '0;
    apart_age     = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (apart_need[entry]) begin
        apart_first   = apart_first | req_first_q[entry];
        apart_last    = apart_last | req_last_q[entry];
        apart_meta    = apart_meta | timeout_meta_i[entry];
        apart_backoff = apart_backoff | timeout_backoff_i[entry];
        apart_age     = apart_age | due_age_q[entry];
      end
    end
  end

  // Count of a level that a part joins when no entry is free. The level keeps the lower count,
  // the one with fewer servers used up and then fewer attempts, so a part can be asked more often
  // than its own timeouts give but never less often.
  localparam int unsigned UsedWidth = $clog2(SERVERS + 1);

  function automatic logic lower_count(logic [SERVERS-1:0] candidate_tried,
                                       logic [3:0] candidate_attempts,
                                       logic [SERVERS-1:0] current_tried,
                                       logic [3:0] current_attempts);
    logic [UsedWidth-1:0] candidate_used;
    logic [UsedWidth-1:0] current_used;
    candidate_used = '0;
    current_used   = '0;
    for (int server = 0; server < SERVERS; server++) begin
      candidate_used += UsedWidth'(candidate_tried[server]);
      current_used   += UsedWidth'(current_tried[server]);
    end
    if (candidate_used != current_used) return candidate_used < current_used;
    return candidate_attempts < current_attempts;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q        <= '0;
      req_valid_q    <= '0;
      req_tag_q      <= '0;
      dirty_q        <= '0;
      low_valid_q    <= '0;
      low_blocked_q  <= '0;
      high_valid_q   <= '0;
      lost_pending_q <= '0;
      merge_valid_q  <= '0;
      borrowed_q     <= '0;
      pending_q      <= '0;
      backoff_q      <= '0;
      backoff_zero_q <= '1;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        // Count fills
        if (in_flight[entry] && fill_hit_i[entry]) begin
          dirty_q[entry] <= 1'b1;
          if (pending_q[entry] != '0) pending_q[entry] <= pending_q[entry] - 1'b1;
        end

        if (req_end[entry]) begin
          req_valid_q[entry] <= 1'b0;
          dirty_q[entry]     <= 1'b0;
        end

        // Next level or loss. A request at next from a borrowed slot only ends, and a part that
        // keeps its own count leaves this entry's level as it is.
        if (timeout_i[entry] && !borrowed_q[entry] && timeout_lost_i[entry]) begin
          lost_pending_q[entry] <= 1'b1;
        end else if (join_level[entry]) begin
          high_valid_q[entry]   <= 1'b1;
          backoff_q[entry]      <= timeout_backoff_i[entry];
          backoff_zero_q[entry] <= timeout_backoff_i[entry] == '0;
        end else if (high_valid_q[entry] && !backoff_zero_q[entry]) begin
          backoff_q[entry]      <= backoff_q[entry] - 32'd1;
          backoff_zero_q[entry] <= backoff_q[entry] == 32'd1;
        end

        if (lost_done_i && query_slot_i == ENTRY_WIDTH'(entry)) lost_pending_q[entry] <= 1'b0;

        if (level_start[entry]) begin
          low_valid_q[entry]   <= 1'b1;
          low_blocked_q[entry] <= 1'b0;
          high_valid_q[entry]  <= 1'b0;
          merge_valid_q[entry] <= low_valid_q[entry];
        end

        // Retire an idle entry
        if (valid_q[entry] && !req_valid_q[entry] && !low_valid_q[entry] &&
            !high_valid_q[entry] && !lost_pending_q[entry] && !issue_owns_i[entry] &&
            !(query_busy_i && query_slot_i == ENTRY_WIDTH'(entry))) begin
          valid_q[entry] <= 1'b0;
        end
      end

      if (dirty_take_i) dirty_q[dirty_slot_i] <= 1'b0;

      // Open an entry for a part that keeps its own count
      if (apart) begin
        valid_q[apart_index]        <= 1'b1;
        req_valid_q[apart_index]    <= 1'b0;
        dirty_q[apart_index]        <= 1'b0;
        low_valid_q[apart_index]    <= 1'b0;
        low_blocked_q[apart_index]  <= 1'b0;
        high_valid_q[apart_index]   <= 1'b1;
        lost_pending_q[apart_index] <= 1'b0;
        merge_valid_q[apart_index]  <= 1'b0;
        borrowed_q[apart_index]     <= 1'b0;
        backoff_q[apart_index]      <= apart_backoff;
        backoff_zero_q[apart_index] <= apart_backoff == '0;
      end

      // Open a split or parked entry. The cancel carries late inputs, so the opening leaves it
      // out and the cancel below clears the entry again.
      if (split_open || park_i) begin
        valid_q[free_index_o]        <= 1'b1;
        req_valid_q[free_index_o]    <= 1'b0;
        dirty_q[free_index_o]        <= 1'b0;
        low_valid_q[free_index_o]    <= 1'b1;
        low_blocked_q[free_index_o]  <= 1'b0;
        high_valid_q[free_index_o]   <= 1'b0;
        lost_pending_q[free_index_o] <= 1'b0;
      end
      if (split || (park_i && !cancel_i)) merge_valid_q[free_index_o] <= 1'b0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (split_open && split_pick[entry]) high_valid_q[entry] <= 1'b0;
      end

      // Drop empty retry work, or an empty next level
      if (no_parts_i && !from_level_i) low_valid_q[hold_slot_i] <= 1'b0;
      if (no_parts_i && from_level_i) high_valid_q[hold_slot_i] <= 1'b0;

      // Mark a held-back part
      if (blocked_i) low_blocked_q[hold_slot_i] <= 1'b1;

      // Write the request
      if (write_i) begin
        valid_q[write_slot_i]     <= 1'b1;
        req_valid_q[write_slot_i] <= 1'b1;
        req_tag_q[write_slot_i]   <= !req_tag_q[write_slot_i];
        dirty_q[write_slot_i]     <= 1'b0;
        pending_q[write_slot_i]   <= write_count_i;
        borrowed_q[write_slot_i]  <= borrow_i;
        if (!from_bottom_i && !borrow_i) begin
          merge_valid_q[write_slot_i]  <= 1'b0;
          low_valid_q[write_slot_i]    <= 1'b0;
          high_valid_q[write_slot_i]   <= 1'b0;
          lost_pending_q[write_slot_i] <= 1'b0;
        end
        if (from_bottom_i && !from_level_i) low_blocked_q[write_slot_i] <= 1'b0;
      end
      if (finish_i && !from_fresh_i && finish_spent_i) begin
        if (from_level_i) high_valid_q[hold_slot_i] <= 1'b0;
        else low_valid_q[hold_slot_i] <= 1'b0;
      end

      if (cancel_i) begin
        valid_q        <= '0;
        req_valid_q    <= '0;
        dirty_q        <= '0;
        low_valid_q    <= '0;
        low_blocked_q  <= '0;
        high_valid_q   <= '0;
        lost_pending_q <= '0;
      end
    end
  end

  // Ranges of each level
  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      // A range that times out joins the next level, above it or, for a part sent from that
      // level, below its rest
      if (join_level[entry]) begin
        if (!high_valid_q[entry] ||
            $signed(req_first_q[entry][31:0] - high_first_q[entry][31:0]) < 0) begin
          high_first_q[entry] <= req_first_q[entry];
        end
        if (!high_valid_q[entry] ||
            $signed(req_last_q[entry][31:0] - high_last_q[entry][31:0]) > 0) begin
          high_last_q[entry] <= req_last_q[entry];
        end
        if (!high_valid_q[entry] ||
            lower_count(timeout_meta_i[entry].tried, timeout_meta_i[entry].attempts,
                        high_meta_q[entry].tried, high_meta_q[entry].attempts)) begin
          high_meta_q[entry] <= timeout_meta_i[entry];
        end
      end
      if (level_start[entry]) begin
        low_first_q[entry]  <= high_first_q[entry];
        merge_last_q[entry] <= high_last_q[entry];
        merge_meta_q[entry] <= high_meta_q[entry];
        if (!low_valid_q[entry]) begin
          low_last_q[entry] <= high_last_q[entry];
          meta_q[entry]     <= high_meta_q[entry];
        end
      end
    end
    if (apart) begin
      high_first_q[apart_index] <= apart_first;
      high_last_q[apart_index]  <= apart_last;
      high_meta_q[apart_index]  <= apart_meta;
    end
    if (split_open) begin
      low_first_q[free_index_o] <= split_first;
      low_last_q[free_index_o]  <= split_last;
      meta_q[free_index_o]      <= split_meta;
    end
    if (park_i) begin
      low_first_q[free_index_o] <= park_range_i.first;
      low_last_q[free_index_o]  <= park_range_i.last;
      meta_q[free_index_o]      <= park_meta_i;
    end
    if (write_i) begin
      req_first_q[write_slot_i] <= write_first_i;
      req_count_q[write_slot_i] <= write_count_i;
      req_meta_q[write_slot_i]  <= write_meta_i;
      if (!from_bottom_i && !borrow_i) meta_q[write_slot_i] <= write_meta_i;
    end
    if (finish_i) begin
      req_last_q[write_slot_i] <= finish_last_i;
      if (from_bottom_i && !from_level_i && !finish_spent_i) begin
        low_first_q[hold_slot_i] <= rest_first_i;
      end
      if (from_level_i && !finish_spent_i) high_first_q[hold_slot_i] <= rest_first_i;
      if (!from_bottom_i && !from_fresh_i && !finish_spent_i) begin
        low_last_q[hold_slot_i] <= rest_last_i;
      end
    end
  end

  // Lowest sequence of parked retry work that no request has asked for yet. A parked range
  // holds a fresh part, so a request sent from it counts as a retry only when it starts below
  // this sequence. Every other range of retry work has timed out, so all of it was asked for.
  logic [ENTRIES-1:0]       unasked_valid_q;
  logic [ENTRIES-1:0][31:0] unasked_first_q;
  logic [         31:0]     asked_after;
  logic                     asked_from_start;

  assign asked_after = finish_last_i[31:0] + 32'd1;
  assign asked_from_start =
      $signed(write_first_i[31:0] - unasked_first_q[hold_slot_i]) <= 0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unasked_valid_q <= '0;
    end else begin
      // Forget the mark once the work is replaced by ranges that were asked for
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (level_start[entry] && !low_valid_q[entry]) unasked_valid_q[entry] <= 1'b0;
      end
      if (apart) unasked_valid_q[apart_index] <= 1'b0;
      if (split_open) unasked_valid_q[free_index_o] <= 1'b0;
      if (write_i && !from_bottom_i && !borrow_i) unasked_valid_q[write_slot_i] <= 1'b0;

      // Mark a parked fresh part
      if (park_i) unasked_valid_q[free_index_o] <= 1'b1;

      if (cancel_i) unasked_valid_q <= '0;
    end
  end

  // Move the mark past a part that asks from at or below it. A lowest part may start above the
  // mark, since what lies below it is filled, so it moves the mark whatever its start.
  always_ff @(posedge clk_i) begin
    if (park_i) unasked_first_q[free_index_o] <= park_range_i.first[31:0];
    if (finish_i && !from_fresh_i && (from_bottom_i || asked_from_start) &&
        $signed(asked_after - unasked_first_q[hold_slot_i]) > 0) begin
      unasked_first_q[hold_slot_i] <= asked_after;
    end
  end

  // Whether the request being written asks again for a sequence that was asked for before
  assign asks_again_o = from_level_i || !unasked_valid_q[hold_slot_i] ||
      $signed(write_first_i[31:0] - unasked_first_q[hold_slot_i]) < 0;

  // Age of retry work, in 16-cycle units and saturating. Work ages from the cycle its deadline
  // passed or its connection failed, so the requests of one failed connection keep one age
  // although they time out one a cycle and start their levels one a cycle.
  logic [        3:0]       age_divider_q;
  logic                     age_tick;
  logic [       15:0]       high_age_q    [ENTRIES];
  logic [ENTRIES-1:0][15:0] low_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) age_divider_q <= '0;
    else age_divider_q <= age_divider_q + 4'd1;
  end

  assign age_tick = age_divider_q == '1;

  function automatic logic [15:0] aged(logic [15:0] age, logic tick);
    return (tick && age != '1) ? age + 16'd1 : age;
  endfunction

  // Age each next level before the pick of a moving entry, so no increment follows the pick
  logic [ENTRIES-1:0][15:0] high_aged;
  logic [        15:0]       split_age;

  always_comb begin
    split_age = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      high_aged[entry] = aged(high_age_q[entry], age_tick);
      if (split_pick[entry]) split_age = split_age | high_aged[entry];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (!due_i[entry]) due_age_q[entry] <= '0;
      else if (age_tick && due_age_q[entry] != '1) due_age_q[entry] <= due_age_q[entry] + 2'd1;
      if (join_level[entry] && !high_valid_q[entry]) begin
        high_age_q[entry] <= aged(16'(due_age_q[entry]), age_tick);
      end else begin
        high_age_q[entry] <= high_aged[entry];
      end
      if (level_start[entry]) low_age_q[entry] <= high_aged[entry];
      else low_age_q[entry] <= aged(low_age_q[entry], age_tick);
    end
    if (apart) high_age_q[apart_index] <= aged(16'(apart_age), age_tick);
    if (split_open) low_age_q[free_index_o] <= split_age;
    if (park_i) low_age_q[free_index_o] <= '0;
  end

  assign age_o          = low_age_q;

  assign valid_o        = valid_q;
  assign in_flight_o    = in_flight;
  assign req_tag_o      = req_tag_q;
  assign dirty_o        = dirty_q;
  assign req_first_o    = req_first_q;
  assign req_last_o     = req_last_q;
  assign req_count_o    = req_count_q;
  assign req_meta_o     = req_meta_q;
  assign pending_o      = pending_q;
  assign req_end_o      = req_end;
  assign low_valid_o    = low_valid_q;
  assign low_first_o    = low_first_q;
  assign low_last_o     = low_last_q;
  assign meta_o         = meta_q;
  assign high_valid_o   = high_valid_q;
  assign high_first_o   = high_first_q;
  assign high_last_o    = high_last_q;
  assign high_meta_o    = high_meta_q;
  assign level_o        = valid_q & high_valid_q & ~borrowed_q;
  assign lost_pending_o = lost_pending_q;
  assign merge_valid_o  = merge_valid_q;
  assign merge_last_o   = merge_last_q;
  assign merge_meta_o   = merge_meta_q;
  assign split_o        = split || apart || (due_i & level_o) != '0;

  // Owner of next, one entry a cycle. Next is held while a retry range or a next level in its
  // backoff holds it, or while a range that holds it is declared lost. A next level with its
  // backoff spent that holds it gives its server to the request at next.
  logic      [ENTRY_WIDTH-1:0] owner_entry_q;
  logic      [ENTRY_WIDTH-1:0] owner_index_q;
  logic      [ENTRY_WIDTH-1:0] found_index_q;
  logic      [ENTRY_WIDTH-1:0] seen_owner_q;
  logic      [ENTRY_WIDTH-1:0] next_owner_q;
  logic                        owner_last_q;
  logic                        owner_low_q;
  logic                        owner_high_q;
  logic                        owner_spent_q;
  logic                        owner_lost_q;
  seq_t                        owner_next_q;
  seq_range_t                  owner_low_range_q;
  seq_range_t                  owner_high_range_q;
  seq_range_t                  owner_lost_range_q;
  server_t                     owner_server_q;
  logic                        found_last_q;
  logic                        found_low_q;
  logic                        found_wait_q;
  logic                        found_due_q;
  logic                        found_lost_q;
  server_t                     found_server_q;
  logic                        seen_held_q;
  logic                        seen_due_q;
  server_t                     seen_server_q;
  logic                        next_held_q;
  logic                        next_due_q;
  server_t                     next_server_q;
  logic                        found_held;

  assign found_held = found_low_q || found_wait_q || found_lost_q;

  function automatic logic range_holds(seq_t value, seq_range_t range);
    return value >= range.first && value <= range.last;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_entry_q <= '0;
      owner_last_q  <= 1'b0;
      owner_low_q   <= 1'b0;
      owner_high_q  <= 1'b0;
      owner_spent_q <= 1'b0;
      owner_lost_q  <= 1'b0;
      found_last_q  <= 1'b0;
      found_low_q   <= 1'b0;
      found_wait_q  <= 1'b0;
      found_due_q   <= 1'b0;
      found_lost_q  <= 1'b0;
      seen_held_q   <= 1'b0;
      seen_due_q    <= 1'b0;
      next_held_q   <= 1'b1;
      next_due_q    <= 1'b0;
      next_server_q <= '0;
      next_owner_q  <= '0;
    end else begin
      // Read one entry
      owner_entry_q <= (owner_entry_q == ENTRY_WIDTH'(ENTRIES - 1)) ? '0 :
          owner_entry_q + 1'b1;
      owner_last_q  <= owner_entry_q == ENTRY_WIDTH'(ENTRIES - 1);
      owner_low_q   <= valid_q[owner_entry_q] && low_valid_q[owner_entry_q];
      owner_high_q  <= valid_q[owner_entry_q] && high_valid_q[owner_entry_q];
      owner_spent_q <= backoff_zero_q[owner_entry_q];
      owner_lost_q  <= valid_q[owner_entry_q] && lost_pending_q[owner_entry_q];

      // Compare with next
      found_last_q  <= owner_last_q;
      found_low_q   <= owner_low_q && range_holds(owner_next_q, owner_low_range_q);
      found_wait_q  <= owner_high_q && !owner_spent_q && range_holds(owner_next_q, owner_high_range_q);
      found_due_q   <= owner_high_q && owner_spent_q && range_holds(owner_next_q, owner_high_range_q);
      found_lost_q  <= owner_lost_q && range_holds(owner_next_q, owner_lost_range_q);

      // Gather a sweep of every entry
      seen_held_q <= !found_last_q && (seen_held_q || found_held);
      seen_due_q  <= !found_last_q && (seen_due_q || found_due_q);
      if (found_last_q) begin
        next_held_q   <= seen_held_q || found_held;
        next_due_q    <= seen_due_q || found_due_q;
        next_server_q <= found_due_q ? found_server_q : seen_server_q;
        next_owner_q  <= found_due_q ? found_index_q : seen_owner_q;
      end

      if (cancel_i) begin
        seen_held_q <= 1'b1;
        next_held_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    owner_next_q       <= next_i;
    owner_low_range_q  <= '{low_first_q[owner_entry_q], low_last_q[owner_entry_q]};
    owner_high_range_q <= '{high_first_q[owner_entry_q], high_last_q[owner_entry_q]};
    owner_lost_range_q <= '{req_first_q[owner_entry_q], req_last_q[owner_entry_q]};
    owner_server_q     <= high_meta_q[owner_entry_q].server;
    owner_index_q      <= owner_entry_q;
    found_server_q     <= owner_server_q;
    found_index_q      <= owner_index_q;
    if (found_due_q) begin
      seen_server_q <= found_server_q;
      seen_owner_q  <= found_index_q;
    end
  end

  assign next_held_o   = next_held_q;
  assign next_due_o    = next_due_q;
  assign next_server_o = next_server_q;
  assign next_owner_o  = next_owner_q;

  // Own count of the part at next. A part at next that times out beside a next level of another
  // count joins that level when no entry is free, and the level keeps the lower count. Sent again
  // with it, the part would never reach its own failover, so a silent server would hold next for
  // good. Its range and count are kept here until a later request at next times out, and the
  // issue pipeline sends a part from next with that count.
  logic       [ENTRIES-1:0] own_take;
  logic                     own_valid_q;
  seq_range_t               own_range_q;
  rcv_meta_t                own_meta_q;

  assign own_take = timeout_i & covers_next_i & ~borrowed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) own_valid_q <= 1'b0;
    else if (cancel_i) own_valid_q <= 1'b0;
    else if (own_take != '0) own_valid_q <= (own_take & ~timeout_lost_i) != '0;
  end

  always_ff @(posedge clk_i) begin
    if (own_take != '0) begin
      seq_range_t range;
      rcv_meta_t  meta;
      range = '0;
      meta  = '0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (own_take[entry]) begin
          range.first = range.first | req_first_q[entry];
          range.last  = range.last | req_last_q[entry];
          meta        = meta | timeout_meta_i[entry];
        end
      end
      own_range_q <= range;
      own_meta_q  <= meta;
    end
  end

  assign own_valid_o = own_valid_q;
  assign own_range_o = own_range_q;
  assign own_meta_o  = own_meta_q;

  // Assertions
  `GFH_ASSERT(InFlightHasEntry, (req_valid_q & ~valid_q) == '0)
  `GFH_ASSERT(OwnTakeOneEntry, $onehot0(own_take))
  `GFH_ASSERT(WriteFreeSlot, write_i && !from_bottom_i && !borrow_i |-> !valid_q[write_slot_i])
  `GFH_ASSERT(WriteBorrowed, write_i && borrow_i |-> !req_valid_q[write_slot_i])
  `GFH_ASSERT(WriteInPlace,
              write_i && from_bottom_i |-> valid_q[write_slot_i] && !req_valid_q[write_slot_i])
  `GFH_ASSERT(OneOpening, !(split_open && park_i))
  `GFH_ASSERT(MoveWhileIdle, !(move_i && issue_bottom_i))
  `GFH_ASSERT(TimeoutInFlight, (timeout_i & ~in_flight) == '0)
  `GFH_ASSERT_ONEHOT0(OneSplitPick, split_pick)
  `GFH_ASSERT(ApartFree,
              apart |-> !valid_q[apart_index] && !(split_open && apart_index == free_index_o))
  `GFH_ASSERT(ApartAlone, apart |-> !park_i && (!write_i || write_slot_i != apart_index))

`ifndef SYNTHESIS
  logic [ENTRIES-1:0] backoff_spent;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) backoff_spent[entry] = backoff_q[entry] == '0;
  end

  `GFH_ASSERT(BackoffZeroFlag, backoff_zero_q == backoff_spent)
`endif

endmodule
