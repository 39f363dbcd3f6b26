// Gap table sequencer

module gfh_seq_table_steps
  import gfh_pkg::*;
(
    input logic clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Failed frame or relisted range
    input logic                                undo_i,
    input fill_run_t [          FILL_RUNS-1:0] undo_runs_i,
    input logic      [$clog2(FILL_RUNS+1)-1:0] undo_run_count_i,
    input logic                                undo_cut_i,
    input logic                                undo_immediate_i,
    input seq_t                                undo_bound_i,
    input stamp_t                              undo_stamp_i,

    // Join
    input logic init_i,
    input logic leave_i,
    input seq_t init_next_i,
    input seq_t init_head_i,

    input seq_t next_i,
    input seq_t head_i,
    input logic core_change_i,
    input logic touch_i,

    // Entries
    input gap_t [  GAP_ENTRIES-1:0] entry_i,
    input logic [  GAP_ENTRIES-1:0] speculative_i,
    input logic [  GAP_ENTRIES-1:0] immediate_i,
    input logic [GAP_INDEX_WIDTH:0] count_i,

    // Query under way
    input logic       ask_search_i,
    input seq_range_t ask_range_i,
    input seq_t       cursor_i,
    input logic       edit_prev_i,

    // Compares
    output seq_t                   operand_a_o,
    output seq_t                   operand_b_o,
    output seq_t                   operand_c_o,
    output seq_t                   operand_d_o,
    output seq_t                   pair_value_o,
    output seq_t                   pair_bound_o,
    input  logic [GAP_ENTRIES-1:0] first_a_less_i,
    input  logic [GAP_ENTRIES-1:0] first_b_at_most_i,
    input  logic [GAP_ENTRIES-1:0] last_c_less_i,
    input  logic [GAP_ENTRIES-1:0] last_c_same_i,
    input  logic [GAP_ENTRIES-1:0] last_d_more_i,
    input  logic                   pair_less_i,
    input  logic                   pair_same_i,

    // Edits, and for the offer marks the edit less a cut, whose kept entries are given by slot
    output table_edit_t                   edit_o,
    output table_edit_t                   offer_edit_o,
    output logic                          cut_o,
    output logic        [GAP_ENTRIES-1:0] cut_keep_o,
    output logic        [GAP_ENTRIES-1:0] cut_take_o,
    output seq_t                          cut_last_o,
    output logic        edits_o,
    output logic        change_o,
    output logic        touch_valid_o,
    output logic        touch_o,
    output logic        opened_o,
    output logic        merged_o,
    output logic        joins_o,
    output logic        busy_o,
    output logic        query_apply_o
);

  `include "gfh_assert.svh"

  localparam int unsigned Entries = GAP_ENTRIES;
  localparam int unsigned Half = SEQ_WIDTH / 2;
  localparam int unsigned RunCountWidth = $clog2(FILL_RUNS + 1);

  typedef logic [GAP_INDEX_WIDTH:0] count_t;
  typedef logic [RunCountWidth-1:0] run_count_t;
  typedef logic [Half-1:0] half_t;

  // Whether a stamp is older than another, for ages below half the stamp range
  function automatic logic stamp_older(stamp_t value, stamp_t bound);
    stamp_t difference;
    difference = bound - value;
    return difference != '0 && !difference[STAMP_WIDTH-1];
  endfunction

  // Add or take one in one half, written as bit logic so that synthesis can balance the chain.
  // The top bit returned is the carry or borrow out.
  function automatic logic [Half:0] plus_one(half_t value);
    half_t result;
    logic  ones_below;
    ones_below = 1'b1;
    for (int position = 0; position < Half; position++) begin
      result[position] = value[position] ^ ones_below;
      ones_below = ones_below && value[position];
    end
    return {ones_below, result};
  endfunction

  function automatic logic [Half:0] minus_one(half_t value);
    half_t result;
    logic  zeros_below;
    zeros_below = 1'b1;
    for (int position = 0; position < Half; position++) begin
      result[position] = value[position] ^ zeros_below;
      zeros_below = zeros_below && !value[position];
    end
    return {zeros_below, result};
  endfunction

  typedef enum logic [4:0] {
    STEP_IDLE          = 5'd0,
    STEP_TRIM_COMPARE  = 5'd1,
    STEP_TRIM_APPLY    = 5'd2,
    STEP_INIT_PREPARE  = 5'd3,
    STEP_INIT_APPLY    = 5'd4,
    STEP_RUN_PREPARE   = 5'd5,
    STEP_RUN_COMPARE   = 5'd6,
    STEP_RUN_SELECT    = 5'd7,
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

  step_e                      step_q;
  fill_run_t  [FILL_RUNS-1:0] runs_q;
  run_count_t                 runs_left_q;
  run_count_t                 run_at_q;
  logic                       cut_q;
  logic                       run_immediate_q;
  seq_t                       bound_q;
  stamp_t                     stamp_q;
  seq_t                       range_first_q;
  seq_t                       range_last_q;
  stamp_t                     range_stamp_q;
  logic       [     Half-1:0] minus_low_q;
  logic                       minus_borrow_q;
  seq_t                       operand_a_q;
  seq_t                       operand_b_q;
  seq_t                       operand_c_q;
  seq_t                       operand_d_q;
  logic                       dirty_q;
  seq_t                       init_next_q;
  seq_t                       near_below_q;
  seq_t                       near_below_last_q;
  seq_t                       near_above_first_q;
  seq_t                       near_above_q;
  logic       [     Half-1:0] near_below_low_q;
  logic       [     Half-1:0] near_above_low_q;
  logic                       near_below_borrow_q;
  logic                       near_above_borrow_q;
  gap_index_t                 near_index_q;
  gap_index_t                 near_below_index_q;
  logic                       near_has_below_q;
  logic                       near_has_above_q;
  logic       [  Entries-1:0] valid;
  logic       [  Entries-1:0] touching;
  logic       [  Entries-1:0] below;
  logic       [  Entries-1:0] keep;
  gap_index_t                 lowest_touch;
  logic                       second_touch;
  logic                       more_touch;
  count_t                     below_count;
  count_t                     keep_count;
  logic       [  Entries+1:0] keep_bounds;
  logic                       near_take_below;
  gap_t                       merged_entry;
  logic       [  Entries-1:0] kept_top;
  gap_index_t                 kept_index;
  logic                       kept_straddles;
  logic                       touch_any_q;
  logic                       second_q;
  logic                       more_q;
  gap_index_t                 lowest_q;
  count_t                     below_count_q;
  gap_t                       merged_q;
  stamp_t                     upper_detected_q;
  logic                       upper_older;
  half_t                      last_plus_low;
  logic                       last_plus_carry;
  half_t                      first_minus_low;
  logic                       first_minus_borrow;
  half_t                      last_plus_high;
  half_t                      first_minus_high;
  seq_t                       range_last_plus;
  seq_t                       range_first_minus;
  seq_t                       cut_last_q;
  half_t                      head_high_minus;
  half_t                      operand_high_minus;
  logic       [       Half:0] head_low_minus;
  logic       [       Half:0] init_head_low_minus;
  logic                       busy;
  logic                       busy_d;
  logic                       busy_q;

  // Decode busy a step ahead, since it stalls the decision at the start of its path
  assign busy = step_q != STEP_IDLE && step_q != STEP_TRIM_COMPARE &&
      step_q != STEP_TRIM_APPLY && step_q != STEP_QUERY_PREPARE &&
      step_q != STEP_QUERY_COMPARE && step_q != STEP_QUERY_APPLY;
  assign busy_d = init_i || undo_i ||
      (busy && step_q < STEP_TOUCH_APPLY && step_q != STEP_INIT_APPLY);
  assign busy_o = busy_q;
  assign query_apply_o = step_q == STEP_QUERY_APPLY;

  // A merge of two entries, from flops so that the offer marks stay off the compare paths
  assign joins_o = step_q == STEP_RUN_APPLY && touch_any_q && second_q;

  // Place the range
  always_comb begin
    below_count = '0;
    for (int slot = 0; slot < Entries; slot++) begin
      valid[slot] = count_t'(slot) < count_i;
      touching[slot] = valid[slot] && first_b_at_most_i[slot] && !last_c_less_i[slot];
      below[slot] = valid[slot] && last_c_less_i[slot];
      keep[slot] = valid[slot] && first_a_less_i[slot];
      below_count += count_t'(below[slot]);
    end
  end

  // Count the kept entries from where they end rather than by an adder tree, since the cut
  // reads the count in the cycle's edit and the kept entries are always the lowest ones
  assign keep_bounds = {1'b0, keep, 1'b1};

  always_comb begin
    keep_count = '0;
    for (int kept = 0; kept <= Entries; kept++) begin
      if (keep_bounds[kept] && !keep_bounds[kept+1]) keep_count |= count_t'(kept);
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

  // Merge with touching entries. The merged entry keeps the age of the entries it joins, which
  // are older than the range, so a merge never makes a due gap wait again.
  always_comb begin
    merged_entry       = entry_i[lowest_touch];
    merged_entry.first = range_first_q;
    if (first_a_less_i[lowest_touch]) merged_entry.first = entry_i[lowest_touch].first;
    merged_entry.last = range_last_q;
    if (second_touch) begin
      if (last_d_more_i[lowest_touch+1]) merged_entry.last = entry_i[lowest_touch+1].last;
    end else if (last_d_more_i[lowest_touch]) begin
      merged_entry.last = entry_i[lowest_touch].last;
    end
    merged_entry.requested = 1'b0;
  end

  // Keep the union for the next step, so the edit starts at a flop
  always_ff @(posedge clk_i) begin
    touch_any_q   <= touching != '0;
    second_q      <= second_touch;
    more_q        <= more_touch;
    lowest_q      <= lowest_touch;
    below_count_q <= below_count;
    merged_q      <= merged_entry;
    upper_detected_q <= entry_i[lowest_touch+1].detected;
  end

  // Take the older age of two merged entries
  assign upper_older = second_q && stamp_older(upper_detected_q, merged_q.detected);

  // Widen the range by one
  assign {last_plus_carry, last_plus_low} = plus_one(range_last_q[Half-1:0]);
  assign {first_minus_borrow, first_minus_low} = minus_one(range_first_q[Half-1:0]);
  assign last_plus_high = Half'(plus_one(range_last_q[SEQ_WIDTH-1:Half]));
  assign first_minus_high = Half'(minus_one(range_first_q[SEQ_WIDTH-1:Half]));
  assign range_last_plus = {
    last_plus_carry ? last_plus_high : range_last_q[SEQ_WIDTH-1:Half], last_plus_low
  };
  assign range_first_minus = {
    first_minus_borrow ? first_minus_high : range_first_q[SEQ_WIDTH-1:Half], first_minus_low
  };

  // Find the top kept entry. The kept entries are always the lowest ones.
  always_comb begin
    kept_top   = keep & ~(keep >> 1);
    kept_index = '0;
    for (int slot = 0; slot < Entries; slot++) begin
      if (kept_top[slot]) kept_index |= gap_index_t'(slot);
    end
    kept_straddles = |(kept_top & ~last_c_less_i);
  end

  // Work out the new last of a cut or a join a step ahead, off the edit path
  assign operand_high_minus = Half'(minus_one(operand_a_q[SEQ_WIDTH-1:Half]));

  always_ff @(posedge clk_i) begin
    cut_last_q <= {
      minus_borrow_q ? operand_high_minus : operand_a_q[SEQ_WIDTH-1:Half], minus_low_q
    };
  end

  // Edit of each step
  always_comb begin
    edit_o          = '0;
    change_o        = 1'b0;
    touch_valid_o   = 1'b0;
    touch_o         = 1'b0;
    opened_o        = 1'b0;
    merged_o        = 1'b0;
    near_take_below = 1'b0;

    unique case (step_q)
      STEP_TRIM_APPLY: begin
        if (!dirty_q && count_i != '0) begin
          if (last_c_less_i[0]) begin
            edit_o.remove = 1'b1;
            change_o      = 1'b1;
            touch_valid_o = 1'b1;
            touch_o       = touch_i && count_i != count_t'(1);
          end else if (first_a_less_i[0]) begin
            edit_o.modify             = 1'b1;
            edit_o.modify_local       = 1'b1;
            edit_o.modify_first       = 1'b1;
            edit_o.modify_entry.first = operand_a_q;
            change_o                  = 1'b1;
          end
        end
      end
      STEP_INIT_APPLY: begin
        edit_o.clear_all  = 1'b1;
        edit_o.clear_tags = 1'b1;
        edit_o.new_count  = pair_less_i ? count_t'(1) : '0;
        change_o          = 1'b1;
        touch_valid_o     = 1'b1;
        touch_o           = pair_less_i;
        if (pair_less_i) begin
          opened_o                  = 1'b1;
          edit_o.modify             = 1'b1;
          edit_o.modify_entry.first = init_next_q;
          edit_o.modify_entry.last  = cut_last_q;
          edit_o.modify_immediate   = 1'b1;
        end
      end
      STEP_RUN_APPLY: begin
        change_o = 1'b1;
        if (touch_any_q) begin
          edit_o.modify = 1'b1;
          edit_o.modify_index = lowest_q;
          edit_o.modify_entry = merged_q;
          if (upper_older) edit_o.modify_entry.detected = upper_detected_q;
          edit_o.modify_speculative = speculative_i[lowest_q] ||
              (second_q && speculative_i[lowest_q+1]);
          edit_o.modify_immediate = immediate_i[lowest_q] || run_immediate_q ||
              (second_q && immediate_i[lowest_q+1]);
          if (second_q) begin
            edit_o.remove       = 1'b1;
            edit_o.remove_index = lowest_q + 1'b1;
          end
        end else if (count_i != count_t'(Entries)) begin
          opened_o                     = 1'b1;
          edit_o.insert                = 1'b1;
          edit_o.insert_index          = gap_index_t'(below_count_q);
          edit_o.insert_entry.first    = range_first_q;
          edit_o.insert_entry.last     = range_last_q;
          edit_o.insert_entry.detected = range_stamp_q;
          edit_o.insert_immediate      = run_immediate_q;
        end else begin
          change_o = 1'b0;
        end
      end
      STEP_NEAR_APPLY: begin
        merged_o = 1'b1;
        change_o = 1'b1;
        near_take_below = near_has_below_q && (!near_has_above_q || pair_less_i || pair_same_i);
        edit_o.modify = 1'b1;
        edit_o.modify_index = near_take_below ? near_below_index_q : near_index_q;
        edit_o.modify_local = 1'b1;
        edit_o.modify_immediate = run_immediate_q;
        // Offer the whole entry again, because its new part was never requested
        edit_o.modify_unrequest = 1'b1;
        edit_o.modify_entry.first = range_first_q;
        edit_o.modify_entry.last = range_last_q;
        edit_o.modify_last = near_take_below;
        edit_o.modify_first = !near_take_below;
      end
      STEP_CUT_APPLY: begin
        change_o = 1'b1;
      end
      STEP_TOUCH_APPLY: begin
        touch_valid_o = 1'b1;
        touch_o       = count_i != '0 && last_c_same_i[gap_index_t'(count_i-1'b1)];
      end
      default: begin
      end
    endcase

    // A classified change takes the cycle. The table picks its edit over this one, so the
    // edit itself stays off the late change and only the flags of a trim yield here. No
    // classified change comes while the table is busy, which covers every other step.
    if (core_change_i) begin
      change_o      = 1'b0;
      touch_valid_o = 1'b0;
      touch_o       = 1'b0;
    end

    // Keep the cut out of the edit the offer marks read. They take it by slot, since the kept
    // count and the index of the top kept entry settle late.
    offer_edit_o = edit_o;

    // Cut the entries at or above the bound, where the last kept may straddle it
    if (cut_o) begin
      edit_o.set_count = 1'b1;
      edit_o.new_count = keep_count;
      if (kept_straddles) begin
        edit_o.modify            = 1'b1;
        edit_o.modify_index      = kept_index;
        edit_o.modify_local      = 1'b1;
        edit_o.modify_last       = 1'b1;
        edit_o.modify_entry.last = cut_last_q;
      end
    end
  end

  assign cut_o      = step_q == STEP_CUT_APPLY;
  assign cut_keep_o = keep;
  assign cut_take_o = kept_top & ~last_c_less_i;
  assign cut_last_o = cut_last_q;

  // Step through the work
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q             <= STEP_IDLE;
      busy_q             <= 1'b0;
      runs_left_q        <= '0;
      near_index_q       <= '0;
      near_below_index_q <= '0;
      run_at_q           <= '0;
      cut_q              <= 1'b0;
      run_immediate_q    <= 1'b0;
      dirty_q            <= 1'b0;
      near_has_below_q   <= 1'b0;
      near_has_above_q   <= 1'b0;
    end else begin
      busy_q  <= busy_d;
      dirty_q <= dirty_q || core_change_i;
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
            if (ask_search_i) begin
              step_q <= STEP_QUERY_PREPARE;
            end else if (count_i != '0) begin
              step_q  <= STEP_TRIM_COMPARE;
              dirty_q <= 1'b0;
            end
          end
          STEP_QUERY_PREPARE: step_q <= STEP_QUERY_COMPARE;
          STEP_QUERY_COMPARE: step_q <= STEP_QUERY_APPLY;
          STEP_QUERY_APPLY: begin
            if (!edit_prev_i) step_q <= STEP_IDLE;
          end
          STEP_TRIM_COMPARE:  step_q <= STEP_TRIM_APPLY;
          STEP_TRIM_APPLY: begin
            if (!core_change_i) step_q <= STEP_IDLE;
          end
          STEP_INIT_PREPARE:  step_q <= STEP_INIT_APPLY;
          STEP_INIT_APPLY:    step_q <= STEP_IDLE;
          STEP_RUN_PREPARE:   step_q <= STEP_RUN_COMPARE;
          STEP_RUN_COMPARE:   step_q <= STEP_RUN_SELECT;
          STEP_RUN_SELECT:    step_q <= STEP_RUN_APPLY;
          STEP_RUN_APPLY: begin
            if (touch_any_q && more_q) begin
              // Merge again with the grown range
              step_q <= STEP_RUN_PREPARE;
            end else if (!touch_any_q && count_i == count_t'(Entries)) begin
              near_has_below_q   <= below_count_q != '0;
              near_has_above_q   <= below_count_q != count_t'(Entries);
              near_index_q       <= gap_index_t'(below_count_q);
              near_below_index_q <= gap_index_t'(below_count_q - 1'b1);
              step_q             <= STEP_NEAR_LOW;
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

  // Operands and partial results
  always_ff @(posedge clk_i) begin
    unique case (step_q)
      STEP_IDLE: begin
        operand_a_q <= next_i;
        operand_c_q <= next_i;
      end
      STEP_QUERY_PREPARE: begin
        operand_a_q <= ask_range_i.first;
        operand_b_q <= ask_range_i.last;
        operand_c_q <= cursor_i;
        operand_d_q <= ask_range_i.last;
      end
      STEP_RUN_PREPARE: begin
        operand_a_q <= range_first_q;
        operand_b_q <= range_last_plus;
        operand_c_q <= range_first_minus;
        operand_d_q <= range_last_q;
      end
      STEP_RUN_APPLY: begin
        if (touch_any_q) begin
          range_first_q <= merged_q.first;
          range_last_q  <= merged_q.last;
          range_stamp_q <= merged_q.detected;
        end
        // Take the bounds beside the range, which stay until the nearest entry is chosen, so
        // the near indices drive the edit alone and no wide select
        near_below_last_q  <= entry_i[gap_index_t'(below_count_q-1'b1)].last;
        near_above_first_q <= entry_i[gap_index_t'(below_count_q)].first;
      end
      STEP_NEAR_LOW: begin
        {near_below_borrow_q, near_below_low_q} <= {1'b0, range_first_q[Half-1:0]} -
            {1'b0, near_below_last_q[Half-1:0]};
        {near_above_borrow_q, near_above_low_q} <= {1'b0, near_above_first_q[Half-1:0]} -
            {1'b0, range_last_q[Half-1:0]};
      end
      STEP_NEAR_HIGH: begin
        near_below_q <= {
          range_first_q[SEQ_WIDTH-1:Half] - near_below_last_q[SEQ_WIDTH-1:Half] -
              Half'(near_below_borrow_q),
          near_below_low_q
        };
        near_above_q <= {
          near_above_first_q[SEQ_WIDTH-1:Half] - range_last_q[SEQ_WIDTH-1:Half] -
              Half'(near_above_borrow_q),
          near_above_low_q
        };
      end
      STEP_CUT_PREPARE: begin
        operand_a_q <= bound_q;
        operand_c_q <= bound_q;
        {minus_borrow_q, minus_low_q} <= minus_one(bound_q[Half-1:0]);
      end
      STEP_TOUCH_PREPARE: begin
        {minus_borrow_q, minus_low_q} <= minus_one(head_i[Half-1:0]);
      end
      STEP_TOUCH_WIDEN: begin
        operand_c_q <= {minus_borrow_q ? head_high_minus : head_i[SEQ_WIDTH-1:Half], minus_low_q};
      end
      default: begin
      end
    endcase

    // Start a join or an undo afresh, whatever step was under way. A leave starts from the
    // head, and both decrements are taken ahead of the select to keep the late leave short.
    if (init_i) begin
      operand_a_q <= leave_i ? head_i : init_head_i;
      init_next_q <= init_next_i;
      {minus_borrow_q, minus_low_q} <= leave_i ? head_low_minus : init_head_low_minus;
    end else if (undo_i) begin
      runs_q  <= undo_runs_i;
      bound_q <= undo_bound_i;
      stamp_q <= undo_stamp_i;
    end

    // Load the next run
    if (undo_i) begin
      range_first_q <= undo_runs_i[0].first;
      range_last_q  <= undo_runs_i[0].last;
      range_stamp_q <= undo_stamp_i;
    end else if ((step_q == STEP_RUN_APPLY && !(touch_any_q && more_q) &&
                  !(!touch_any_q && count_i == count_t'(Entries))) ||
                 step_q == STEP_NEAR_APPLY) begin
      range_first_q <= runs_q[run_at_q+1'b1].first;
      range_last_q  <= runs_q[run_at_q+1'b1].last;
      range_stamp_q <= stamp_q;
    end
  end

  // One pair compare serves the join and the nearest-entry choice, each read a step later
  assign pair_value_o = step_q == STEP_INIT_PREPARE ? init_next_q : near_below_q;
  assign pair_bound_o = step_q == STEP_INIT_PREPARE ? operand_a_q : near_above_q;

  assign operand_a_o = operand_a_q;
  assign operand_b_o = operand_b_q;
  assign operand_c_o = operand_c_q;
  assign operand_d_o = operand_d_q;

  assign edits_o = edit_o.modify || edit_o.insert || edit_o.remove || edit_o.set_count ||
      edit_o.clear_all;

  assign head_high_minus = Half'(minus_one(head_i[SEQ_WIDTH-1:Half]));
  assign head_low_minus = minus_one(head_i[Half-1:0]);
  assign init_head_low_minus = minus_one(init_head_i[Half-1:0]);

  // Checks
  `GFH_ASSERT(widen_exact,
              range_last_plus == range_last_q + 1'b1 && range_first_minus == range_first_q - 1'b1)
  `GFH_ASSERT(cut_last_exact, $past(step_q == STEP_CUT_COMPARE || step_q == STEP_INIT_PREPARE)
                              |-> cut_last_q == $past(operand_a_q) - 1'b1)
  `GFH_ASSERT(runs_within_limit, runs_left_q <= run_count_t'(FILL_RUNS))
  `GFH_ASSERT(busy_ahead, busy_q == busy)
  `GFH_ASSERT(touching_packed,
              step_q == STEP_RUN_SELECT && touching != '0 |-> count_t'(lowest_touch) == below_count)
  `GFH_ASSERT(kept_top_found,
              step_q == STEP_CUT_APPLY && keep != '0 |-> count_t'(kept_index) == keep_count - 1'b1)
  `GFH_ASSERT(cut_keeps_prefix,
              step_q == STEP_CUT_APPLY |-> keep == ~({Entries{1'b1}} << keep_count))

endmodule
