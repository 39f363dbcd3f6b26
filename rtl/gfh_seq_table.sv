// Gap table

module gfh_seq_table
  import gfh_pkg::*;
(
    input logic clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Change made by a classified message, applied at the end of the cycle
    input table_change_t change_i,

    // A failed frame: list its fill runs again, then cut everything at or above its restored head
    input logic                                undo_i,
    input logic                                undo_clear_i,
    input fill_run_t [          FILL_RUNS-1:0] undo_runs_i,
    input logic      [$clog2(FILL_RUNS+1)-1:0] undo_run_count_i,
    input logic                                undo_cut_i,
    input logic                                undo_immediate_i,
    input seq_t                                undo_bound_i,
    input stamp_t                              undo_stamp_i,

    // Join: one gap from the first sequence wanted up to the live head
    input logic init_i,
    input seq_t init_next_i,
    input seq_t init_head_i,

    // Output position and live head
    input seq_t next_i,
    input seq_t head_i,
    input logic head_moved_i,

    // Offer taken: mark the entry requested, in a cycle with no other edit
    input  logic       mark_valid_i,
    input  gap_index_t mark_index_i,
    output logic       mark_taken_o,

    // Listed parts of a range, lowest first, one answer beat per part
    input  logic       query_valid_i,
    output logic       query_ready_o,
    input  seq_range_t query_i,
    output logic       answer_valid_o,
    input  logic       answer_ready_i,
    output logic       answer_part_o,
    output seq_range_t answer_o,
    output logic       answer_end_o,

    output seq_gap_t    [  GAP_ENTRIES-1:0] gaps_o,
    output logic        [GAP_INDEX_WIDTH:0] count_o,
    output logic                            edit_o,
    output logic                            grows_o,
    output logic                            busy_o,
    output logic                            changed_o,
    output seq_events_t                     events_o
);

  `include "gfh_assert.svh"

  localparam int unsigned Entries = GAP_ENTRIES;
  localparam int unsigned Half = SEQ_WIDTH / 2;
  localparam int unsigned CountWidth = GAP_INDEX_WIDTH + 1;
  localparam int unsigned RunCountWidth = $clog2(FILL_RUNS + 1);

  typedef logic [CountWidth-1:0] count_t;

  typedef enum logic [4:0] {
    STEP_IDLE          = 5'd0,
    STEP_TRIM_COMPARE  = 5'd1,
    STEP_TRIM_APPLY    = 5'd2,
    STEP_INIT_PREPARE  = 5'd3,
    STEP_INIT_APPLY    = 5'd4,
    STEP_RUN_PREPARE   = 5'd5,
    STEP_RUN_WIDEN     = 5'd6,
    STEP_RUN_COMPARE   = 5'd7,
    STEP_RUN_APPLY     = 5'd8,
    STEP_NEAR_LOW      = 5'd9,
    STEP_NEAR_HIGH     = 5'd10,
    STEP_NEAR_COMPARE  = 5'd11,
    STEP_NEAR_APPLY    = 5'd12,
    STEP_CUT_PREPARE   = 5'd13,
    STEP_CUT_COMPARE   = 5'd14,
    STEP_CUT_APPLY     = 5'd15,
    STEP_TOUCH_PREPARE = 5'd16,
    STEP_TOUCH_WIDEN   = 5'd17,
    STEP_TOUCH_COMPARE = 5'd18,
    STEP_TOUCH_APPLY   = 5'd19,
    STEP_QUERY_PREPARE = 5'd20,
    STEP_QUERY_COMPARE = 5'd21,
    STEP_QUERY_APPLY   = 5'd22
  } step_e;

  typedef enum logic [1:0] {
    ASK_IDLE   = 2'd0,
    ASK_SEARCH = 2'd1,
    ASK_ANSWER = 2'd2
  } ask_e;

  // Less and equal of one half come from a single tree over the bits, in place of a subtractor and
  // a separate equality. Each step joins every window with the one above it.
  function automatic logic [1:0] compare_half(logic [Half-1:0] value, logic [Half-1:0] bound);
    logic [Half-1:0] less_bits;
    logic [Half-1:0] equal_bits;
    logic [Half-1:0] upper_less;
    logic [Half-1:0] upper_equal;
    less_bits  = ~value & bound;
    equal_bits = ~(value ^ bound);
    for (int width = 1; width < Half; width *= 2) begin
      upper_less  = less_bits >> width;
      upper_equal = ~(~equal_bits >> width);
      less_bits   = upper_less | (upper_equal & less_bits);
      equal_bits  = upper_equal & equal_bits;
    end
    return {less_bits[0], equal_bits[0]};
  endfunction

  function automatic seq_order_t order_of(seq_t value, seq_t bound);
    seq_order_t order;
    {order.high_less, order.high_equal} =
        compare_half(value[SEQ_WIDTH-1:Half], bound[SEQ_WIDTH-1:Half]);
    {order.low_less, order.low_equal} = compare_half(value[Half-1:0], bound[Half-1:0]);
    return order;
  endfunction

  // Each of the two readings uses only some of the four bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic less(seq_order_t order);
    return order.high_less || (order.high_equal && order.low_less);
  endfunction

  function automatic logic same(seq_order_t order);
    return order.high_equal && order.low_equal;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------------
  // Entries, sorted and packed from index 0

  gap_t       [Entries-1:0] entry_q;
  logic       [Entries-1:0] speculative_q;
  logic       [Entries-1:0] immediate_q;
  count_t                   count_q;
  logic                     touch_q;

  // One edit a cycle: modify an entry, and either insert one (moving the rest up) or delete one
  // (moving the rest down); modify_index counts after the move
  logic                     modify;
  gap_index_t               modify_index;
  gap_t                     modify_entry;
  logic                     modify_speculative;
  logic                     modify_immediate;
  logic                     modify_local;
  logic                     modify_first;
  logic                     modify_last;
  logic                     modify_detected;
  logic                     modify_unrequest;
  logic                     insert;
  gap_index_t               insert_index;
  gap_t                     insert_entry;
  logic                     insert_speculative;
  logic                     insert_immediate;
  logic                     insert_local;
  logic                     delete;
  gap_index_t               delete_index;
  logic                     set_count;
  count_t                   new_count;
  logic                     clear_tags;
  logic                     clear_all;
  logic                     mark;
  logic                     touch_d;

  gap_t       [Entries-1:0] entry_d;
  logic       [Entries-1:0] speculative_d;
  logic       [Entries-1:0] immediate_d;
  count_t                   count_d;

  always_comb begin
    entry_d       = entry_q;
    speculative_d = speculative_q;
    immediate_d   = immediate_q;
    count_d       = count_q;
    for (int slot = 0; slot < Entries; slot++) begin
      int below;
      below = slot == 0 ? Entries - 1 : slot - 1;
      if (delete && slot >= int'(delete_index)) begin
        if (slot + 1 < Entries) begin
          entry_d[slot]       = entry_q[slot+1];
          speculative_d[slot] = speculative_q[slot+1];
          immediate_d[slot]   = immediate_q[slot+1];
        end
      end else if (insert && slot > int'(insert_index)) begin
        entry_d[slot]       = entry_q[slot-1];
        speculative_d[slot] = speculative_q[slot-1];
        immediate_d[slot]   = immediate_q[slot-1];
      end else if (insert && slot == int'(insert_index)) begin
        if (insert_local) begin
          entry_d[slot]       = entry_q[below];
          entry_d[slot].first = insert_entry.first;
          speculative_d[slot] = speculative_q[below];
          immediate_d[slot]   = immediate_q[below];
        end else begin
          entry_d[slot]       = insert_entry;
          speculative_d[slot] = insert_speculative;
          immediate_d[slot]   = insert_immediate;
        end
      end
      if (modify && slot == int'(modify_index)) begin
        if (modify_local) begin
          entry_d[slot] = entry_q[slot];
          if (modify_first) entry_d[slot].first = modify_entry.first;
          if (modify_last) entry_d[slot].last = modify_entry.last;
          if (modify_detected) entry_d[slot].detected = modify_entry.detected;
          if (modify_unrequest) entry_d[slot].requested = 1'b0;
          speculative_d[slot] = speculative_q[slot] || modify_speculative;
          immediate_d[slot]   = immediate_q[slot] || modify_immediate;
        end else begin
          entry_d[slot]       = modify_entry;
          speculative_d[slot] = modify_speculative;
          immediate_d[slot]   = modify_immediate;
        end
      end
      if (clear_tags) begin
        speculative_d[slot] = 1'b0;
      end
      if (mark && slot == int'(mark_index_i)) begin
        entry_d[slot].requested = 1'b1;
      end
    end
    if (set_count) begin
      count_d = new_count;
    end else begin
      count_d = count_q + count_t'(insert) - count_t'(delete);
    end
    if (clear_all) begin
      count_d = new_count;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q       <= '0;
      speculative_q <= '0;
      immediate_q   <= '0;
      touch_q       <= 1'b0;
    end else begin
      count_q       <= count_d;
      speculative_q <= speculative_d;
      immediate_q   <= immediate_d;
      touch_q       <= touch_d;
    end
  end

  always_ff @(posedge clk_i) begin
    entry_q <= entry_d;
  end

  for (genvar slot = 0; slot < Entries; slot++) begin : g_out
    assign gaps_o[slot].valid       = count_t'(slot) < count_q;
    assign gaps_o[slot].speculative = speculative_q[slot];
    assign gaps_o[slot].immediate   = immediate_q[slot];
    assign gaps_o[slot].source      = SRC_LINE_A;
    assign gaps_o[slot].frame       = '0;
    assign gaps_o[slot].gap         = entry_q[slot];
  end

  assign count_o = count_q;
  assign edit_o = modify || insert || delete || set_count || clear_all || mark;
  assign mark_taken_o = mark;
  assign grows_o = (touch_q && count_q != '0) || count_q == count_t'(Entries);

  // ---------------------------------------------------------------------------------------------
  // Sequencer for joins, failed frames and entries below next

  step_e                          step_q;
  fill_run_t  [    FILL_RUNS-1:0] runs_q;
  logic       [RunCountWidth-1:0] runs_left_q;
  logic       [RunCountWidth-1:0] run_at_q;
  logic                           cut_q;
  logic                           run_immediate_q;
  seq_t                           bound_q;
  stamp_t                         stamp_q;
  seq_t                           range_first_q;
  seq_t                           range_last_q;
  stamp_t                         range_stamp_q;
  logic       [         Half-1:0] minus_low_q;
  logic                           minus_borrow_q;
  logic       [         Half-1:0] plus_low_q;
  logic                           plus_carry_q;
  seq_t                           operand_a_q;
  seq_t                           operand_b_q;
  seq_t                           operand_c_q;
  seq_t                           operand_d_q;
  seq_order_t [      Entries-1:0] first_a_q;
  seq_order_t [      Entries-1:0] first_b_q;
  seq_order_t [      Entries-1:0] last_c_q;
  seq_order_t [      Entries-1:0] last_d_q;
  logic                           dirty_q;
  seq_order_t                     init_order_q;
  seq_order_t                     near_order_q;
  seq_t                           init_next_q;
  seq_t                           near_below_q;
  seq_t                           near_above_q;
  logic       [         Half-1:0] near_below_low_q;
  logic       [         Half-1:0] near_above_low_q;
  logic                           near_below_borrow_q;
  logic                           near_above_borrow_q;
  gap_index_t                     near_index_q;
  logic                           near_has_below_q;
  logic                           near_has_above_q;
  logic       [      Entries-1:0] valid;
  logic       [      Entries-1:0] touching;
  logic       [      Entries-1:0] below;
  logic       [      Entries-1:0] keep;
  gap_index_t                     lowest_touch;
  logic                           second_touch;
  logic                           more_touch;
  count_t                         below_count;
  count_t                         keep_count;
  logic                           core_change;
  logic                           step_change;
  logic                           near_take_below;
  gap_t                           merged_entry;

  // Query in progress
  ask_e                           ask_q;
  seq_range_t                     ask_range_q;
  seq_t                           cursor_q;
  logic                           ask_first_q;
  logic                           edit_prev_q;

  assign core_change = change_i.op != TABLE_NONE;
  assign busy_o = step_q != STEP_IDLE && step_q != STEP_TRIM_COMPARE && step_q != STEP_TRIM_APPLY &&
      step_q != STEP_QUERY_PREPARE && step_q != STEP_QUERY_COMPARE && step_q != STEP_QUERY_APPLY;

  // Compare every entry with four operands in halves
  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < Entries; slot++) begin
      first_a_q[slot] <= order_of(entry_q[slot].first, operand_a_q);
      first_b_q[slot] <= order_of(entry_q[slot].first, operand_b_q);
      last_c_q[slot]  <= order_of(entry_q[slot].last, operand_c_q);
      last_d_q[slot]  <= order_of(entry_q[slot].last, operand_d_q);
    end
  end

  // Combine the halves
  always_comb begin
    below_count = '0;
    keep_count  = '0;
    for (int slot = 0; slot < Entries; slot++) begin
      valid[slot] = count_t'(slot) < count_q;
      // Entry touches the range: first <= last + 1 and last >= first - 1
      touching[slot] = valid[slot] && (less(first_b_q[slot]) || same(first_b_q[slot])) &&
          !less(last_c_q[slot]);
      below[slot] = valid[slot] && less(last_c_q[slot]);
      keep[slot] = valid[slot] && less(first_a_q[slot]);
      below_count += count_t'(below[slot]);
      keep_count += count_t'(keep[slot]);
    end
  end

  gfh_lowest_index #(
      .WIDTH(Entries)
  ) u_lowest_touch (
      .bits_i (touching),
      .index_o(lowest_touch)
  );

  always_comb begin
    second_touch = 1'b0;
    more_touch   = 1'b0;
    for (int slot = 0; slot < Entries; slot++) begin
      if (touching[slot] && slot == int'(lowest_touch) + 1) second_touch = 1'b1;
      if (touching[slot] && slot > int'(lowest_touch) + 1) more_touch = 1'b1;
    end
  end

  // Union of the range with the lowest touching entry and the one after it
  always_comb begin
    merged_entry          = entry_q[lowest_touch];
    merged_entry.first    = range_first_q;
    merged_entry.detected = range_stamp_q;
    if (less(first_a_q[lowest_touch])) begin
      merged_entry.first    = entry_q[lowest_touch].first;
      merged_entry.detected = entry_q[lowest_touch].detected;
    end
    merged_entry.last = range_last_q;
    if (second_touch) begin
      if (!less(last_d_q[lowest_touch+1]) && !same(last_d_q[lowest_touch+1])) begin
        merged_entry.last = entry_q[lowest_touch+1].last;
      end
    end else if (!less(last_d_q[lowest_touch]) && !same(last_d_q[lowest_touch])) begin
      merged_entry.last = entry_q[lowest_touch].last;
    end
    merged_entry.requested = 1'b0;
  end

  // Edits: a classified message has priority, the sequencer edits only in a quiet cycle
  always_comb begin
    modify             = 1'b0;
    modify_index       = '0;
    modify_entry       = '0;
    modify_speculative = 1'b0;
    modify_immediate   = 1'b0;
    modify_local       = 1'b0;
    modify_first       = 1'b0;
    modify_last        = 1'b0;
    modify_detected    = 1'b0;
    modify_unrequest   = 1'b0;
    insert             = 1'b0;
    insert_index       = '0;
    insert_entry       = '0;
    insert_speculative = 1'b0;
    insert_immediate   = 1'b0;
    insert_local       = 1'b0;
    delete             = 1'b0;
    delete_index       = '0;
    set_count          = 1'b0;
    new_count          = count_q;
    clear_tags         = 1'b0;
    clear_all          = 1'b0;
    touch_d            = touch_q;
    mark               = 1'b0;
    step_change        = 1'b0;
    events_o           = '0;
    near_take_below    = 1'b0;

    unique case (change_i.op)
      TABLE_APPEND: begin
        events_o.opened = 1'b1;
        touch_d = change_i.touch;
        if (touch_q && count_q != '0 && !entry_q[gap_index_t'(count_q-1'b1)].requested) begin
          // The range starts right above the top entry
          modify             = 1'b1;
          modify_index       = gap_index_t'(count_q - 1'b1);
          modify_local       = 1'b1;
          modify_last        = 1'b1;
          modify_entry.last  = change_i.last;
          modify_speculative = change_i.speculative;
        end else if (count_q == count_t'(Entries)) begin
          // A full table joins the range to its nearest entry, the top one
          events_o.merged    = 1'b1;
          modify             = 1'b1;
          modify_index       = gap_index_t'(Entries - 1);
          modify_local       = 1'b1;
          modify_last        = 1'b1;
          modify_unrequest   = 1'b1;
          modify_entry.last  = change_i.last;
          modify_speculative = change_i.speculative;
        end else begin
          insert                = 1'b1;
          insert_index          = gap_index_t'(count_q);
          insert_entry.first    = change_i.first;
          insert_entry.last     = change_i.last;
          insert_entry.detected = change_i.stamp;
          insert_speculative    = change_i.speculative;
        end
      end
      TABLE_FILL_REMOVE: begin
        delete       = 1'b1;
        delete_index = change_i.index;
        touch_d      = touch_q && count_t'(change_i.index) != count_q - 1'b1;
      end
      TABLE_FILL_FIRST: begin
        modify             = 1'b1;
        modify_index       = change_i.index;
        modify_local       = 1'b1;
        modify_first       = 1'b1;
        modify_entry.first = change_i.first;
      end
      TABLE_FILL_LAST: begin
        modify            = 1'b1;
        modify_index      = change_i.index;
        modify_local      = 1'b1;
        modify_last       = 1'b1;
        modify_entry.last = change_i.last;
        touch_d           = touch_q && count_t'(change_i.index) != count_q - 1'b1;
      end
      TABLE_FILL_SPLIT: begin
        if (count_q == count_t'(Entries)) begin
          events_o.split_refused = 1'b1;
        end else begin
          modify             = 1'b1;
          modify_index       = change_i.index;
          modify_local       = 1'b1;
          modify_last        = 1'b1;
          modify_entry.last  = change_i.last;
          insert             = 1'b1;
          insert_index       = change_i.index + 1'b1;
          insert_local       = 1'b1;
          insert_entry.first = change_i.first;
        end
      end
      TABLE_FILL_REFUSED: begin
        events_o.split_refused = 1'b1;
      end
      TABLE_CLEAR_TAGS: begin
        clear_tags = 1'b1;
      end
      default: begin
        if (head_moved_i) touch_d = 1'b0;
      end
    endcase

    // A resolved frame leaves no entry marked as its own
    if (undo_i && undo_clear_i) begin
      clear_tags = 1'b1;
    end

    if (!core_change) begin
      unique case (step_q)
        STEP_TRIM_APPLY: begin
          if (!dirty_q && count_q != '0) begin
            if (less(last_c_q[0])) begin
              delete      = 1'b1;
              step_change = 1'b1;
              touch_d     = touch_q && count_q != count_t'(1);
            end else if (less(first_a_q[0])) begin
              modify             = 1'b1;
              modify_index       = '0;
              modify_local       = 1'b1;
              modify_first       = 1'b1;
              modify_entry.first = operand_a_q;
              step_change        = 1'b1;
            end
          end
        end
        STEP_INIT_APPLY: begin
          clear_all   = 1'b1;
          clear_tags  = 1'b1;
          new_count   = less(init_order_q) ? count_t'(1) : '0;
          step_change = 1'b1;
          touch_d     = less(init_order_q);
          if (less(init_order_q)) begin
            events_o.opened = 1'b1;
            modify = 1'b1;
            modify_index = '0;
            modify_entry.first = init_next_q;
            modify_entry.last = {
              operand_a_q[SEQ_WIDTH-1:Half] - Half'(minus_borrow_q), minus_low_q
            };
            modify_immediate = 1'b1;
          end
        end
        STEP_RUN_APPLY: begin
          step_change = 1'b1;
          if (touching != '0) begin
            modify = 1'b1;
            modify_index = lowest_touch;
            modify_entry = merged_entry;
            modify_speculative = speculative_q[lowest_touch] ||
                (second_touch && speculative_q[lowest_touch+1]);
            modify_immediate   = immediate_q[lowest_touch] || run_immediate_q ||
                (second_touch && immediate_q[lowest_touch+1]);
            if (second_touch) begin
              delete       = 1'b1;
              delete_index = lowest_touch + 1'b1;
            end
          end else if (count_q != count_t'(Entries)) begin
            events_o.opened       = 1'b1;
            insert                = 1'b1;
            insert_index          = gap_index_t'(below_count);
            insert_entry.first    = range_first_q;
            insert_entry.last     = range_last_q;
            insert_entry.detected = range_stamp_q;
            insert_immediate      = run_immediate_q;
          end else begin
            step_change = 1'b0;
          end
        end
        STEP_NEAR_APPLY: begin
          events_o.merged = 1'b1;
          step_change = 1'b1;
          near_take_below = near_has_below_q &&
              (!near_has_above_q || less(near_order_q) || same(near_order_q));
          modify = 1'b1;
          modify_index = near_take_below ? near_index_q - 1'b1 : near_index_q;
          modify_local = 1'b1;
          modify_immediate = run_immediate_q;
          // The whole entry is offered again, because its new part was never requested
          modify_unrequest = 1'b1;
          modify_entry.first = range_first_q;
          modify_entry.last = range_last_q;
          modify_entry.detected = range_stamp_q;
          modify_last = near_take_below;
          modify_first = !near_take_below;
          modify_detected = !near_take_below;
        end
        STEP_CUT_APPLY: begin
          // Entries at or above the bound are the top ones; the last kept may straddle it
          set_count   = 1'b1;
          new_count   = keep_count;
          step_change = 1'b1;
          if (keep_count != '0 && !less(last_c_q[gap_index_t'(keep_count-1'b1)])) begin
            modify = 1'b1;
            modify_index = gap_index_t'(keep_count - 1'b1);
            modify_local = 1'b1;
            modify_last = 1'b1;
            modify_entry.last = {
              operand_a_q[SEQ_WIDTH-1:Half] - Half'(minus_borrow_q), minus_low_q
            };
          end
        end
        STEP_TOUCH_APPLY: begin
          touch_d = count_q != '0 && same(last_c_q[gap_index_t'(count_q-1'b1)]);
        end
        default: begin
        end
      endcase
    end

    // Mark an offered entry only in a cycle that edits nothing else, so its index still holds
    mark = mark_valid_i && !(modify || insert || delete || set_count || clear_all);
  end

  assign changed_o = step_change;

  // Step through the work
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q           <= STEP_IDLE;
      runs_left_q      <= '0;
      run_at_q         <= '0;
      cut_q            <= 1'b0;
      run_immediate_q  <= 1'b0;
      dirty_q          <= 1'b0;
      near_has_below_q <= 1'b0;
      near_has_above_q <= 1'b0;
    end else begin
      dirty_q <= dirty_q || core_change;
      if (init_i) begin
        step_q <= STEP_INIT_PREPARE;
      end else if (undo_i) begin
        runs_left_q <= undo_run_count_i;
        run_at_q <= '0;
        cut_q <= undo_cut_i;
        run_immediate_q <= undo_immediate_i;
        step_q      <= undo_run_count_i != '0 ? STEP_RUN_PREPARE :
            (undo_cut_i ? STEP_CUT_PREPARE : STEP_TOUCH_PREPARE);
      end else begin
        unique case (step_q)
          STEP_IDLE: begin
            if (ask_q == ASK_SEARCH) begin
              step_q <= STEP_QUERY_PREPARE;
            end else if (count_q != '0) begin
              step_q  <= STEP_TRIM_COMPARE;
              dirty_q <= 1'b0;
            end
          end
          STEP_QUERY_PREPARE: step_q <= STEP_QUERY_COMPARE;
          STEP_QUERY_COMPARE: step_q <= STEP_QUERY_APPLY;
          STEP_QUERY_APPLY: begin
            if (!edit_prev_q) step_q <= STEP_IDLE;
          end
          STEP_TRIM_COMPARE:  step_q <= STEP_TRIM_APPLY;
          STEP_TRIM_APPLY: begin
            if (!core_change) step_q <= STEP_IDLE;
          end
          STEP_INIT_PREPARE:  step_q <= STEP_INIT_APPLY;
          STEP_INIT_APPLY:    step_q <= STEP_IDLE;
          STEP_RUN_PREPARE:   step_q <= STEP_RUN_WIDEN;
          STEP_RUN_WIDEN:     step_q <= STEP_RUN_COMPARE;
          STEP_RUN_COMPARE:   step_q <= STEP_RUN_APPLY;
          STEP_RUN_APPLY: begin
            if (touching != '0 && more_touch) begin
              // Merge once more with the range grown by this merge
              step_q <= STEP_RUN_PREPARE;
            end else if (touching == '0 && count_q == count_t'(Entries)) begin
              near_has_below_q <= below_count != '0;
              near_has_above_q <= below_count != count_t'(Entries);
              near_index_q     <= gap_index_t'(below_count);
              step_q           <= STEP_NEAR_LOW;
            end else if (runs_left_q > 1) begin
              runs_left_q <= runs_left_q - 1'b1;
              run_at_q    <= run_at_q + 1'b1;
              step_q      <= STEP_RUN_PREPARE;
            end else begin
              step_q <= cut_q ? STEP_CUT_PREPARE : STEP_TOUCH_PREPARE;
            end
          end
          STEP_NEAR_LOW:      step_q <= STEP_NEAR_HIGH;
          STEP_NEAR_HIGH:     step_q <= STEP_NEAR_COMPARE;
          STEP_NEAR_COMPARE:  step_q <= STEP_NEAR_APPLY;
          STEP_NEAR_APPLY: begin
            if (runs_left_q > 1) begin
              runs_left_q <= runs_left_q - 1'b1;
              run_at_q    <= run_at_q + 1'b1;
              step_q      <= STEP_RUN_PREPARE;
            end else begin
              step_q <= cut_q ? STEP_CUT_PREPARE : STEP_TOUCH_PREPARE;
            end
          end
          STEP_CUT_PREPARE:   step_q <= STEP_CUT_COMPARE;
          STEP_CUT_COMPARE:   step_q <= STEP_CUT_APPLY;
          STEP_CUT_APPLY:     step_q <= STEP_TOUCH_PREPARE;
          STEP_TOUCH_PREPARE: step_q <= STEP_TOUCH_WIDEN;
          STEP_TOUCH_WIDEN:   step_q <= STEP_TOUCH_COMPARE;
          STEP_TOUCH_COMPARE: step_q <= STEP_TOUCH_APPLY;
          STEP_TOUCH_APPLY:   step_q <= STEP_IDLE;
          default:            step_q <= STEP_IDLE;
        endcase
      end
    end
  end

  // Operands and the values worked out on the way
  always_ff @(posedge clk_i) begin
    unique case (step_q)
      STEP_IDLE: begin
        // Entry 0 against next
        operand_a_q <= next_i;
        operand_c_q <= next_i;
      end
      STEP_INIT_PREPARE: begin
        init_order_q <= order_of(init_next_q, operand_a_q);
      end
      STEP_QUERY_PREPARE: begin
        operand_a_q <= ask_range_q.first;
        operand_b_q <= ask_range_q.last;
        operand_c_q <= cursor_q;
        operand_d_q <= ask_range_q.last;
      end
      STEP_RUN_PREPARE: begin
        {minus_borrow_q, minus_low_q} <= {1'b0, range_first_q[Half-1:0]} - 1'b1;
        {plus_carry_q, plus_low_q}    <= {1'b0, range_last_q[Half-1:0]} + 1'b1;
      end
      STEP_RUN_WIDEN: begin
        operand_a_q <= range_first_q;
        operand_d_q <= range_last_q;
        operand_b_q <= {range_last_q[SEQ_WIDTH-1:Half] + Half'(plus_carry_q), plus_low_q};
        operand_c_q <= {range_first_q[SEQ_WIDTH-1:Half] - Half'(minus_borrow_q), minus_low_q};
      end
      STEP_RUN_APPLY: begin
        if (touching != '0) begin
          range_first_q <= merged_entry.first;
          range_last_q  <= merged_entry.last;
          range_stamp_q <= merged_entry.detected;
        end
      end
      STEP_NEAR_LOW: begin
        // Distances to the neighbours in halves
        {near_below_borrow_q, near_below_low_q} <= {1'b0, range_first_q[Half-1:0]} -
            {1'b0, entry_q[near_index_q-1'b1].last[Half-1:0]};
        {near_above_borrow_q, near_above_low_q} <= {1'b0,
            entry_q[near_index_q].first[Half-1:0]} - {1'b0, range_last_q[Half-1:0]};
      end
      STEP_NEAR_HIGH: begin
        near_below_q <= {
          range_first_q[SEQ_WIDTH-1:Half] -
                         entry_q[near_index_q-1'b1].last[SEQ_WIDTH-1:Half] -
                         Half'(near_below_borrow_q),
          near_below_low_q
        };
        near_above_q <= {
          entry_q[near_index_q].first[SEQ_WIDTH-1:Half] -
                         range_last_q[SEQ_WIDTH-1:Half] - Half'(near_above_borrow_q),
          near_above_low_q
        };
      end
      STEP_CUT_PREPARE: begin
        operand_a_q <= bound_q;
        operand_c_q <= bound_q;
        {minus_borrow_q, minus_low_q} <= {1'b0, bound_q[Half-1:0]} - 1'b1;
      end
      STEP_NEAR_COMPARE: begin
        near_order_q <= order_of(near_below_q, near_above_q);
      end
      STEP_TOUCH_PREPARE: begin
        {minus_borrow_q, minus_low_q} <= {1'b0, head_i[Half-1:0]} - 1'b1;
      end
      STEP_TOUCH_WIDEN: begin
        operand_c_q <= {head_i[SEQ_WIDTH-1:Half] - Half'(minus_borrow_q), minus_low_q};
      end
      default: begin
      end
    endcase
    // A join or an undo starts afresh, whatever step was under way
    if (init_i) begin
      operand_a_q <= init_head_i;
      init_next_q <= init_next_i;
      {minus_borrow_q, minus_low_q} <= {1'b0, init_head_i[Half-1:0]} - 1'b1;
    end else if (undo_i) begin
      runs_q  <= undo_runs_i;
      bound_q <= undo_bound_i;
      stamp_q <= undo_stamp_i;
    end

    // Load the next run to list again
    if (undo_i) begin
      range_first_q <= undo_runs_i[0].first;
      range_last_q  <= undo_runs_i[0].last;
      range_stamp_q <= undo_stamp_i;
    end else if ((step_q == STEP_RUN_APPLY && !(touching != '0 && more_touch) &&
                  !(touching == '0 && count_q == count_t'(Entries))) ||
                 step_q == STEP_NEAR_APPLY) begin
      range_first_q <= runs_q[run_at_q+1'b1].first;
      range_last_q  <= runs_q[run_at_q+1'b1].last;
      range_stamp_q <= stamp_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Queries: each step finds the lowest entry past the cursor and answers its part of the range

  logic                     answer_valid_q;
  logic                     answer_part_q;
  seq_range_t               answer_q;
  logic                     answer_end_q;
  logic       [Entries-1:0] ask_hits;
  gap_index_t               ask_index;
  logic                     ask_more;
  seq_range_t               ask_part;
  logic                     ask_found;

  always_comb begin
    for (int slot = 0; slot < Entries; slot++) begin
      ask_hits[slot] = valid[slot] && !less(last_c_q[slot]) && (
          ask_first_q || !same(last_c_q[slot])) && (less(first_b_q[slot]) || same(first_b_q[slot]));
    end
  end

  gfh_lowest_index #(
      .WIDTH(Entries)
  ) u_ask_index (
      .bits_i (ask_hits),
      .index_o(ask_index)
  );

  always_comb begin
    ask_more = 1'b0;
    for (int slot = 0; slot < Entries; slot++) begin
      if (ask_hits[slot] && slot > int'(ask_index)) ask_more = 1'b1;
    end
    ask_part.first = less(first_a_q[ask_index]) ? ask_range_q.first : entry_q[ask_index].first;
    ask_part.last = (!less(last_d_q[ask_index]) && !same(last_d_q[ask_index])) ? ask_range_q.last :
        entry_q[ask_index].last;
  end

  // The compares are a cycle old, so they hold only after a cycle without an edit
  assign ask_found = step_q == STEP_QUERY_APPLY && !edit_prev_q && !init_i && !undo_i;
  assign query_ready_o = ask_q == ASK_IDLE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ask_q          <= ASK_IDLE;
      ask_first_q    <= 1'b0;
      edit_prev_q    <= 1'b0;
      answer_valid_q <= 1'b0;
      answer_part_q  <= 1'b0;
      answer_end_q   <= 1'b0;
    end else begin
      edit_prev_q <= edit_o;
      unique case (ask_q)
        ASK_IDLE: begin
          if (query_valid_i) begin
            ask_q       <= ASK_SEARCH;
            ask_first_q <= 1'b1;
          end
        end
        ASK_SEARCH: begin
          if (ask_found) begin
            ask_q          <= ASK_ANSWER;
            answer_valid_q <= 1'b1;
            answer_part_q  <= ask_hits != '0;
            answer_end_q   <= ask_hits == '0 || !ask_more;
          end
        end
        ASK_ANSWER: begin
          if (answer_ready_i) begin
            answer_valid_q <= 1'b0;
            ask_q          <= answer_end_q ? ASK_IDLE : ASK_SEARCH;
            ask_first_q    <= 1'b0;
          end
        end
        default: ask_q <= ASK_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (ask_q == ASK_IDLE && query_valid_i) begin
      ask_range_q <= query_i;
      cursor_q    <= query_i.first;
    end
    if (ask_q == ASK_SEARCH && ask_found) begin
      answer_q <= ask_hits != '0 ? ask_part : ask_range_q;
      cursor_q <= ask_part.last;
    end
  end

  assign answer_valid_o = answer_valid_q;
  assign answer_part_o  = answer_part_q;
  assign answer_o       = answer_q;
  assign answer_end_o   = answer_end_q;

  // Checks
  `GFH_ASSERT(count_in_range, count_q <= count_t'(Entries))
  `GFH_ASSERT(one_edit_source, !(core_change && step_change))
  `GFH_ASSERT(no_insert_and_delete, !(insert && delete))
  `GFH_ASSERT(no_core_change_while_busy, busy_o |-> !core_change)
  `GFH_ASSERT(query_ordered, query_valid_i && query_ready_o |-> query_i.first <= query_i.last)
  `GFH_ASSERT(
      answer_within_query,
      answer_valid_o && answer_part_o |-> answer_o.first <= answer_o.last && answer_o.first >= ask_range_q.first && answer_o.last <= ask_range_q.last)
  `GFH_ASSERT_HANDSHAKE(answer_handshake, answer_valid_o, answer_ready_i, {answer_part_o, answer_o,
                                                                           answer_end_o})
  `GFH_ASSERT(mark_only_listed, mark_taken_o |-> count_t'(mark_index_i) < count_q)

endmodule
