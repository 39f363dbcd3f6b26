// Sequence tracker

module gfh_seq
  import gfh_pkg::*;
(
    input logic clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Classification ports: line A, line B, replay
    input  logic        [2:0] query_valid_i,
    input  seq_query_t  [2:0] query_i,
    output seq_result_t [2:0] result_o,

    // Join or session change
    input logic init_valid_i,
    input seq_t init_next_i,
    input seq_t init_head_i,

    // Output position and live head. The merge raises next_skip_i in the cycle before it steps
    // next over a sequence that nothing claims, and a copy of it is then taken as below next.
    input  seq_t next_i,
    input  logic next_skip_i = 1'b0,
    output seq_t head_o,
    output logic gaps_empty_o,

    // Ranges to list again: refused by the stores, or lost to a DRAM error
    input  logic       relist_valid_i,
    output logic       relist_ready_o,
    input  seq_range_t relist_i,
    input  logic       relist_immediate_i,

    // Offers: the entry to mark requested, and what the offer logic reads besides the entries
    input  logic                         mark_valid_i,
    input  gap_index_t                   mark_index_i,
    output logic                         mark_taken_o,
    output logic                         edit_o,
    output logic       [GAP_ENTRIES-1:0] past_o,
    output logic       [GAP_ENTRIES-1:0] near_o,
    output stamp_t                       stamp_o,

    // Listed parts of a range, for the recovery engine
    input  logic       ask_valid_i,
    output logic       ask_ready_o,
    input  seq_range_t ask_i,
    output logic       answer_valid_o,
    input  logic       answer_ready_i,
    output logic       answer_part_o,
    output seq_range_t answer_o,
    output logic       answer_end_o,

    // Gap table, read by the recovery engine
    output seq_gap_t    [GAP_ENTRIES-1:0] gaps_o,
    output seq_events_t                   events_o
);

  `include "gfh_assert.svh"

  localparam int unsigned Ports = 3;
  localparam int unsigned Replay = 2;
  localparam int unsigned Entries = GAP_ENTRIES;
  localparam int unsigned Half = SEQ_WIDTH / 2;
  localparam int unsigned RunCountWidth = $clog2(FILL_RUNS + 1);
  localparam int unsigned BlockBits = SEQ_WIDTH >= 32 ? 12 : 3;
  localparam int unsigned BlockWidth = SEQ_WIDTH - BlockBits;

  typedef logic [RunCountWidth-1:0] run_count_t;
  typedef logic [BlockWidth-1:0] block_t;
  typedef logic [BlockBits:0] offset_t;

  // Where a sequence lies against the window, and its offset from the window start
  typedef struct packed {
    logic    below;
    logic    above;
    offset_t offset;
  } place_t;

  // What the single change of a cycle did, as later messages see it
  typedef enum logic [2:0] {
    CHANGE_NONE   = 3'd0,
    CHANGE_NEW    = 3'd1,
    CHANGE_AHEAD  = 3'd2,
    CHANGE_BEAT   = 3'd3,
    CHANGE_FILL   = 3'd4,
    CHANGE_RESIZE = 3'd5
  } change_e;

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

  function automatic logic [1:0] compare_block(block_t value, block_t bound);
    block_t less_bits;
    block_t equal_bits;
    block_t upper_less;
    block_t upper_equal;
    less_bits  = ~value & bound;
    equal_bits = ~(value ^ bound);
    for (int width = 1; width < BlockWidth; width *= 2) begin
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

  // Order of a value against a bound, from their places. A value outside the window reads as
  // below every bound, so it hits no entry.
  function automatic seq_order_t order_in_window(place_t value, place_t bound);
    seq_order_t order;
    logic       outside;
    outside          = value.below || value.above;
    order.high_less  = outside || bound.above;
    order.high_equal = !outside && !bound.above && !bound.below;
    order.low_less   = value.offset < bound.offset;
    order.low_equal  = value.offset == bound.offset;
    return order;
  endfunction

  function automatic seq_order_t mirror(seq_order_t order);
    seq_order_t mirrored;
    mirrored.high_less  = !order.high_less && !order.high_equal;
    mirrored.high_equal = order.high_equal;
    mirrored.low_less   = !order.low_less && !order.low_equal;
    mirrored.low_equal  = order.low_equal;
    return mirrored;
  endfunction

  // Lowest set bit, from a prefix OR of every slot rather than a priority chain
  function automatic logic [Entries-1:0] lowest_of(logic [Entries-1:0] bits);
    logic [Entries-1:0] lowest;
    for (int slot = 0; slot < Entries; slot++) begin
      lowest[slot] = bits[slot] && !(|(bits & ~({Entries{1'b1}} << slot)));
    end
    return lowest;
  endfunction

  function automatic gap_index_t index_of(logic [Entries-1:0] one_hot);
    gap_index_t index;
    index = '0;
    for (int slot = 0; slot < Entries; slot++) begin
      index |= {GAP_INDEX_WIDTH{one_hot[slot]}} & gap_index_t'(slot);
    end
    return index;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // State

  seq_t                                           head_q;
  logic                                           open_valid_q;
  logic                                           open_line_q;
  frame_id_t                                      open_frame_q;
  seq_t                                           open_low_q;
  seq_t                                           open_head_q;
  logic                                           open_top_q;
  fill_run_t     [    FILL_RUNS-1:0]              runs_q;
  run_count_t                                     run_count_q;
  seq_t                                           run_next_q;

  seq_gap_t      [      Entries-1:0]              table_gaps;
  logic          [GAP_INDEX_WIDTH:0]              table_count;
  logic                                           table_busy;
  logic                                           table_grows;
  logic                                           table_changed;
  logic                                           table_edit;
  table_change_t                                  change;
  logic                                           undo;
  logic                                           head_moved;

  // ---------------------------------------------------------------------------------------------
  // Stage 1: halves of every compare, against the state and against the messages deciding now

  logic          [        Ports-1:0]              held_q;
  seq_query_t    [        Ports-1:0]              query_q;
  seq_order_t    [        Ports-1:0]              head_order_q;
  seq_order_t    [        Ports-1:0]              last_head_order_q;
  seq_order_t    [        Ports-1:0]              next_order_q;
  seq_order_t    [        Ports-1:0]              low_order_q;
  seq_order_t    [        Ports-1:0]              last_low_order_q;
  seq_order_t    [        Ports-1:0]              open_head_order_q;
  logic          [        Ports-1:0]              run_next_equal_q;
  seq_order_t    [        Ports-1:0][Entries-1:0] first_order_q;
  seq_order_t    [        Ports-1:0][Entries-1:0] last_order_q;
  seq_order_t    [        Ports-1:0][Entries-1:0] range_order_q;
  logic          [      Entries-1:0]              listed_q;
  seq_order_t    [        Ports-1:0][  Ports-1:0] older_order_q;
  logic          [        Ports-1:0][  Ports-1:0] older_plus_q;
  seq_order_t    [        Ports-1:0][  Ports-1:0] peer_order_q;
  seq_order_t    [        Ports-1:0][  Ports-1:0] peer_order;
  logic          [        Ports-1:0]              outside_q;
  logic          [        Ports-1:0]              below_window_q;
  logic          [        Ports-1:0]              range_outside_q;
  logic          [        Ports-1:0]              range_below_q;
  logic                                           first_below_q;
  block_t                                         base_q;
  block_t                                         base_next_q;
  place_t        [      Entries-1:0]              first_place;
  place_t        [      Entries-1:0]              last_place;
  place_t        [        Ports-1:0]              seq_place;
  place_t        [        Ports-1:0]              range_place;
  logic          [        Ports-1:0][   Half-1:0] plus_low_q;
  logic          [        Ports-1:0]              plus_carry_q;
  logic          [        Ports-1:0][   Half-1:0] plus_high_q;
  logic          [        Ports-1:0][   Half-1:0] minus_low_q;
  logic          [        Ports-1:0]              minus_borrow_q;
  logic          [        Ports-1:0][   Half-1:0] minus_high_q;
  gap_index_t                                     top_q;
  gap_index_t                                     top_d;
  seq_t                                           next_held_q;
  seq_t                                           next_plus_q;
  seq_t          [        Ports-1:0]              plus;
  seq_t          [        Ports-1:0]              minus;

  // Window of two aligned blocks from the block of next, as it stood a cycle earlier. Every
  // bound is placed once and shared by the ports, which then compare offsets alone.
  function automatic place_t place_of(seq_t value);
    place_t place;
    logic   lower;
    logic   equal;
    logic   next_equal;
    {lower, equal} = compare_block(value[SEQ_WIDTH-1:BlockBits], base_q);
    next_equal = value[SEQ_WIDTH-1:BlockBits] == base_next_q;
    place.below = lower;
    place.above = !lower && !equal && !next_equal;
    place.offset = {next_equal, value[BlockBits-1:0]};
    return place;
  endfunction

  logic [Entries-1:0] listed_first_below;

  for (genvar slot = 0; slot < Entries; slot++) begin : g_place
    assign first_place[slot] = place_of(table_gaps[slot].gap.first);
    assign last_place[slot] = place_of(table_gaps[slot].gap.last);
    assign listed_first_below[slot] = table_gaps[slot].valid && first_place[slot].below;
  end

  // Ports compared with each other once a pair
  for (genvar port = 0; port < Ports; port++) begin : g_port_place
    assign seq_place[port]   = place_of(query_i[port].seq);
    assign range_place[port] = place_of(query_i[port].last);
    for (genvar other = 0; other < Ports; other++) begin : g_peer
      if (other < port) begin : g_order
        assign peer_order[port][other] = order_of(query_i[port].seq, query_i[other].seq);
      end else if (other > port) begin : g_mirror
        assign peer_order[port][other] = mirror(peer_order[other][port]);
      end else begin : g_self
        assign peer_order[port][other] = '0;
      end
    end
  end

  // Full values of seq + 1 and seq - 1 of the messages deciding now
  for (genvar port = 0; port < Ports; port++) begin : g_plus
    assign plus[port] = {
      plus_carry_q[port] ? plus_high_q[port] : query_q[port].seq[SEQ_WIDTH-1:Half], plus_low_q[port]
    };
    assign minus[port] = {
      minus_borrow_q[port] ? minus_high_q[port] : query_q[port].seq[SEQ_WIDTH-1:Half],
      minus_low_q[port]
    };
  end

  always_ff @(posedge clk_i) begin
    for (int port = 0; port < Ports; port++) begin
      query_q[port]           <= query_i[port];
      head_order_q[port]      <= order_of(query_i[port].seq, head_q);
      last_head_order_q[port] <= order_of(query_i[port].last, head_q);
      next_order_q[port]      <= order_of(query_i[port].seq, next_i);
      low_order_q[port]       <= order_of(query_i[port].seq, open_low_q);
      last_low_order_q[port]  <= order_of(query_i[port].last, open_low_q);
      open_head_order_q[port] <= order_of(query_i[port].seq, open_head_q);
      run_next_equal_q[port]  <= query_i[port].seq == run_next_q;
      for (int slot = 0; slot < Entries; slot++) begin
        first_order_q[port][slot] <= order_in_window(seq_place[port], first_place[slot]);
        last_order_q[port][slot]  <= order_in_window(seq_place[port], last_place[slot]);
        range_order_q[port][slot] <= order_in_window(range_place[port], first_place[slot]);
      end
      outside_q[port] <= seq_place[port].below || seq_place[port].above;
      below_window_q[port] <= seq_place[port].below;
      range_outside_q[port] <= range_place[port].below || range_place[port].above;
      range_below_q[port] <= range_place[port].below;
      for (int older = 0; older < Ports; older++) begin
        older_order_q[port][older] <= order_of(query_i[port].seq, query_q[older].seq);
        older_plus_q[port][older]  <= query_i[port].seq == plus[older];
        peer_order_q[port][older]  <= peer_order[port][older];
      end
      {plus_carry_q[port], plus_low_q[port]} <= {1'b0, query_i[port].seq[Half-1:0]} + 1'b1;
      plus_high_q[port] <= query_i[port].seq[SEQ_WIDTH-1:Half] + 1'b1;
      {minus_borrow_q[port], minus_low_q[port]} <= {1'b0, query_i[port].seq[Half-1:0]} - 1'b1;
      minus_high_q[port] <= query_i[port].seq[SEQ_WIDTH-1:Half] - 1'b1;
    end
    for (int slot = 0; slot < Entries; slot++) begin
      listed_q[slot] <= table_gaps[slot].valid;
    end
    first_below_q <= |(listed_first_below);
    top_q         <= top_d;
    base_q        <= next_i[SEQ_WIDTH-1:BlockBits];
    base_next_q   <= next_i[SEQ_WIDTH-1:BlockBits] + 1'b1;
    next_held_q   <= next_i;
    next_plus_q   <= next_i + 1'b1;
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 2: decide in port order; one change to the state a cycle, later ports that would change
  // it too are told to try again

  change_e                           last_kind_q;
  logic        [GAP_INDEX_WIDTH-1:0] last_index_q;
  logic                              last_port_valid_q;
  logic        [                1:0] last_port_q;
  logic                              last_opened_q;
  logic                              last_raised_q;
  logic                              last_run_q;
  table_op_e                         last_table_q;
  logic                              barrier_q;
  logic        [          Ports-1:0] kill_q;
  logic                              last_grew_q;

  seq_result_t [          Ports-1:0] result;
  logic        [          Ports-1:0] stops;
  change_e                           kind;
  logic                              changed;
  logic        [                1:0] change_port;
  logic                              opened;
  logic                              raised;
  logic                              run_extend;
  logic                              run_start;
  logic                              commit;
  logic                              fail;
  seq_t                              head_d;
  gap_index_t                        change_index;
  logic                              next_stable;
  logic                              next_step;

  assign next_stable = next_i == next_held_q;

  // Highest entry, found a cycle ahead as the table stands
  assign top_d = table_count == '0 ? '0 : gap_index_t'(table_count - 1'b1);
  assign next_step = next_i == next_plus_q;

  // What a port needs to know of the change made by an earlier port in the same cycle
  typedef struct packed {
    logic       changed;
    logic [1:0] port;
    change_e    kind;
    logic       opened;
    logic       commit;
    logic       fail;
    logic       refused;
  } earlier_t;

  // A port's view of the state, the same whatever the earlier ports decide
  typedef struct packed {
    logic       active;
    logic       older_more;
    logic       head_less;
    logic       head_same;
    logic       head_more;
    logic       copy;
    logic       pending;
    logic       below_next;
    logic       at_next;
    logic       hit;
    logic       in_new;
    logic       unsure;
    gap_index_t moved_index;
    logic       at_first;
    logic       at_last;
    logic       top_past;
    logic       committed;
    logic       early;
  } view_t;

  typedef struct packed {
    seq_result_t   result;
    logic          stop;
    logic          accepted;
    change_e       kind;
    logic          opened;
    logic          raised;
    logic          run_extend;
    logic          run_start;
    logic          commit;
    logic          fail;
    seq_t          head;
    table_change_t change;
    gap_index_t    index;
    logic          head_moved;
  } decision_t;

  view_t [Ports-1:0] views;

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      logic                     after_older;
      logic                     older_less;
      logic                     older_same;
      logic                     older_more;
      logic                     head_less;
      logic                     head_same;
      logic                     head_more;
      logic                     copy;
      logic                     pending;
      logic                     low_reached;
      logic                     below_next;
      logic       [Entries-1:0] hits;
      logic       [Entries-1:0] lowest;
      logic       [Entries-1:0] first_same;
      logic       [Entries-1:0] last_same;
      logic       [Entries-1:0] top_side;
      logic                     hit;
      logic                     in_new;
      logic                     unsure;
      gap_index_t               index;
      gap_index_t               moved_index;
      logic                     at_first;
      logic                     at_last;
      logic                     top_past;
      logic                     intersects;

      // Every local starts afresh for each port
      after_older = 1'b0;
      older_less  = 1'b0;
      older_same  = 1'b0;
      older_more  = 1'b0;
      head_less   = 1'b0;
      head_same   = 1'b0;
      head_more   = 1'b0;
      copy        = 1'b0;
      pending     = 1'b0;
      low_reached = 1'b0;
      below_next  = 1'b0;
      hits        = '0;
      lowest      = '0;
      first_same  = '0;
      last_same   = '0;
      top_side    = '0;
      hit         = 1'b0;
      in_new      = 1'b0;
      unsure      = 1'b0;
      index       = '0;
      moved_index = '0;
      at_first    = 1'b0;
      at_last     = 1'b0;
      top_past    = 1'b0;
      intersects  = 1'b0;
      views[port] = '0;

      if (held_q[port] && !kill_q[port]) begin
        // The change of the previous cycle, seen from this message
        after_older = last_port_valid_q;
        older_less  = less(older_order_q[port][last_port_q]);
        older_same  = same(older_order_q[port][last_port_q]);
        older_more  = !older_less && !older_same;
        head_less   = less(head_order_q[port]);
        head_same   = same(head_order_q[port]);
        head_more   = !head_less && !head_same;
        if (after_older && (last_kind_q == CHANGE_NEW || last_kind_q == CHANGE_AHEAD)) begin
          head_same = older_plus_q[port][last_port_q];
          head_less = !older_more;
          head_more = older_more && !older_plus_q[port][last_port_q];
        end else if (after_older && last_kind_q == CHANGE_BEAT) begin
          head_same = older_same;
          head_less = older_less;
          head_more = older_more;
        end
        // A fill that a full table refused leaves its sequence listed, so a copy fills again
        copy = after_older && older_same && last_kind_q != CHANGE_BEAT &&
            last_table_q != TABLE_FILL_REFUSED;

        low_reached = last_opened_q ? !older_less : !less(low_order_q[port]);
        pending = open_valid_q && (port == Replay || open_line_q != port[0]) &&
            (low_reached || query_q[port].speculative);

        below_next = less(next_order_q[port]);

        // Listed entries, moved by the change of the previous cycle. A sequence outside the
        // window hits none of them.
        for (int slot = 0; slot < Entries; slot++) begin
          hits[slot] = listed_q[slot] && !less(first_order_q[port][slot]) &&
              (less(last_order_q[port][slot]) || same(last_order_q[port][slot]));
          first_same[slot] = same(first_order_q[port][slot]);
          last_same[slot] = same(last_order_q[port][slot]);
          top_side[slot] = slot == Entries - 1 || !listed_q[(slot+1)%Entries];
        end

        // Read the hit entry through its one-hot select, or entry 0 when nothing hits
        lowest = lowest_of(hits);
        index = index_of(lowest);
        hit = hits != '0 && !copy;
        at_first = hits == '0 ? first_same[0] : |(lowest & first_same);
        at_last = hits == '0 ? last_same[0] : |(lowest & last_same);
        in_new = after_older && (last_kind_q == CHANGE_AHEAD || last_kind_q == CHANGE_BEAT) &&
            !less(head_order_q[port]) && older_less && !outside_q[port];
        unsure = in_new;
        moved_index = index;
        if (after_older && last_kind_q == CHANGE_FILL) begin
          unique case (last_table_q)
            TABLE_FILL_REMOVE: begin
              if (index > last_index_q) moved_index = index - 1'b1;
            end
            TABLE_FILL_FIRST: begin
              if (index == last_index_q) at_first = older_plus_q[port][last_port_q];
            end
            TABLE_FILL_LAST: begin
              if (index == last_index_q) unsure = hit;
            end
            TABLE_FILL_SPLIT: begin
              if (index >= last_index_q) unsure = hit;
            end
            default: begin
            end
          endcase
        end
        if (after_older && (last_kind_q == CHANGE_AHEAD || last_kind_q == CHANGE_BEAT) &&
            (hits == '0 ? top_side[0] : |(lowest & top_side))) begin
          // The top entry may have grown
          unsure = unsure || hit;
        end
        // A full table grew its top entry over everything up to the new range
        top_past = !(less(last_order_q[port][top_q]) || same(last_order_q[port][top_q]));
        if (after_older && last_grew_q && listed_q[top_q] && older_less && top_past) begin
          unsure = 1'b1;
          hit = 1'b1;
        end


        // Range check for a frame whose rest may be skipped. Outside the window only a range
        // below it with no entry reaching below it is known to be clear.
        for (int slot = 0; slot < Entries; slot++) begin
          intersects |= listed_q[slot] && !less(range_order_q[port][slot]) &&
              (less(last_order_q[port][slot]) || same(last_order_q[port][slot]));
        end
        if (outside_q[port] || range_outside_q[port]) begin
          intersects = !range_below_q[port] || first_below_q;
        end

        views[port].active = 1'b1;
        views[port].older_more = older_more;
        views[port].head_less = head_less;
        views[port].head_same = head_same;
        views[port].head_more = head_more;
        views[port].copy = copy;
        views[port].pending = pending;
        views[port].below_next = below_next;
        views[port].at_next = same(next_order_q[port]);
        views[port].hit = hit;
        views[port].in_new = in_new;
        views[port].unsure = unsure;
        views[port].moved_index = moved_index;
        views[port].at_first = at_first;
        views[port].at_last = at_last;
        views[port].top_past = top_past;
        views[port].committed = less(last_head_order_q[port]) && !intersects &&
            !(open_valid_q && !less(last_low_order_q[port])) && !after_older;
        views[port].early = below_window_q[port] && !below_next;
      end
    end
  end

  // Decide one port, given the change an earlier port made in this cycle
  function automatic decision_t decide(int port, view_t view, earlier_t earlier, logic stepped);
    decision_t decision;
    logic      line;
    logic      pending;
    logic      copy;
    logic      unsure;
    logic      peer_less;
    logic      peer_same;
    logic      peer_listed;
    logic      wants_change;
    logic      extend_here;
    logic      start_here;
    class_e    cls;

    decision              = '0;
    decision.result.first = port == 0;
    decision.result.retry = 1'b1;
    decision.result.cls   = CLS_NONE;
    decision.kind         = CHANGE_NONE;
    decision.head         = head_q;
    line                  = port != Replay;
    pending               = view.pending;
    copy                  = view.copy;
    unsure                = view.unsure;
    peer_less             = 1'b0;
    peer_same             = 1'b0;
    peer_listed           = 1'b0;
    wants_change          = 1'b0;
    extend_here           = 1'b0;
    start_here            = 1'b0;
    cls                   = CLS_NONE;

    if (view.active) begin
      // Messages decided earlier in this cycle; a commit closed the open frame
      if (earlier.commit) begin
        pending = 1'b0;
      end
      if (earlier.changed && earlier.port != port[1:0]) begin
        peer_less = less(peer_order_q[port][earlier.port]);
        peer_same = same(peer_order_q[port][earlier.port]);
        if (earlier.opened && (port == Replay || earlier.port[0] != port[0]) &&
            (!peer_less || query_q[port].speculative)) begin
          pending = 1'b1;
        end
        if (peer_same && earlier.kind != CHANGE_BEAT && earlier.kind != CHANGE_RESIZE) begin
          copy = !earlier.refused;
          peer_listed = earlier.refused;
        end
        // Inside the range listed earlier in this cycle, or the top entry it grew
        if ((earlier.kind == CHANGE_AHEAD || earlier.kind == CHANGE_BEAT) && peer_less &&
            (!view.head_less || (table_grows && listed_q[top_q] && view.top_past))) begin
          unsure = 1'b1;
          peer_listed = 1'b1;
        end
      end

      // Classify
      cls = CLS_DUPLICATE;
      if (query_q[port].op == SEQ_OP_MESSAGE || query_q[port].op == SEQ_OP_HEARTBEAT) begin
        if (pending) begin
          cls = CLS_PENDING;
        end else if (query_q[port].op == SEQ_OP_HEARTBEAT) begin
          cls = view.head_more ? CLS_AHEAD : CLS_DUPLICATE;
        end else if (view.below_next || (stepped && view.at_next) || copy) begin
          cls = CLS_DUPLICATE;
        end else if (line && view.head_same) begin
          cls = CLS_NEW;
        end else if (line && view.head_more) begin
          cls = CLS_AHEAD;
        end else if (view.head_less && (view.hit || view.in_new)) begin
          cls = CLS_FILL;
        end
      end

      wants_change = cls == CLS_NEW || cls == CLS_AHEAD || cls == CLS_FILL ||
          ((query_q[port].op == SEQ_OP_COMMIT || query_q[port].op == SEQ_OP_FAIL) && open_valid_q &&
           open_line_q == port[0] && line);

      // Fills of an open frame are kept as a few runs; one more waits for the frame
      extend_here = 1'b0;
      start_here = 1'b0;
      if (cls == CLS_FILL && query_q[port].speculative && line) begin
        if (run_count_q != '0 && (last_run_q ? older_plus_q[port][last_port_q] :
                                 run_next_equal_q[port])) begin
          extend_here = 1'b1;
        end else begin
          start_here = 1'b1;
        end
      end

      if (barrier_q || table_busy || earlier.fail || view.early ||
          (wants_change && earlier.changed) || (cls == CLS_FILL && unsure) || peer_listed ||
          (start_here && run_count_q == run_count_t'(FILL_RUNS))) begin
        decision.result.retry = 1'b1;
        decision.stop = 1'b1;
      end else begin
        decision.result.retry = 1'b0;
        decision.result.cls =
            (query_q[port].op == SEQ_OP_MESSAGE || query_q[port].op == SEQ_OP_HEARTBEAT) ?
            cls : CLS_NONE;
        decision.result.committed = cls == CLS_DUPLICATE && view.committed && !earlier.changed;
        decision.stop = cls == CLS_PENDING;
        if (wants_change) begin
          decision.accepted   = 1'b1;
          decision.index      = view.moved_index;
          decision.run_extend = extend_here;
          decision.run_start  = start_here;
          unique case (query_q[port].op)
            SEQ_OP_COMMIT: begin
              decision.commit    = 1'b1;
              decision.kind      = CHANGE_RESIZE;
              decision.change.op = TABLE_CLEAR_TAGS;
            end
            SEQ_OP_FAIL: begin
              decision.fail = 1'b1;
              decision.kind = CHANGE_RESIZE;
              if (open_top_q) begin
                decision.head = open_head_q;
              end
            end
            default: begin
              if (query_q[port].speculative && line && !open_valid_q) decision.opened = 1'b1;
              if (!(query_q[port].speculative && line) && open_valid_q) begin
                decision.raised = last_opened_q ? !less(head_order_q[port]) :
                    (last_raised_q ? view.older_more : !less(open_head_order_q[port]));
              end
              decision.change.first = head_q;
              decision.change.last = minus[port];
              decision.change.stamp = query_q[port].stamp;
              decision.change.speculative = query_q[port].speculative && line;
              decision.change.index = view.moved_index;
              if (query_q[port].op == SEQ_OP_HEARTBEAT) begin
                decision.kind = CHANGE_BEAT;
                decision.change.op = TABLE_APPEND;
                decision.change.touch = 1'b1;
                decision.head = query_q[port].seq;
                decision.head_moved = 1'b1;
              end else if (cls == CLS_NEW) begin
                decision.kind = CHANGE_NEW;
                decision.head = plus[port];
                decision.head_moved = 1'b1;
              end else if (cls == CLS_AHEAD) begin
                decision.kind = CHANGE_AHEAD;
                decision.change.op = TABLE_APPEND;
                decision.head = plus[port];
                decision.head_moved = 1'b1;
              end else begin
                decision.kind = CHANGE_FILL;
                decision.change.first = plus[port];
                decision.change.last = minus[port];
                if (view.at_first && view.at_last) begin
                  decision.change.op = TABLE_FILL_REMOVE;
                end else if (view.at_first) begin
                  decision.change.op = TABLE_FILL_FIRST;
                end else if (view.at_last) begin
                  decision.change.op = TABLE_FILL_LAST;
                end else if (table_count == (GAP_INDEX_WIDTH + 1)'(Entries)) begin
                  decision.change.op = TABLE_FILL_REFUSED;
                end else begin
                  decision.change.op = TABLE_FILL_SPLIT;
                end
              end
            end
          endcase
        end
      end
    end
    return decision;
  endfunction

  // Only the fields a later port reads are passed on
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic earlier_t earlier_of(logic [1:0] port, decision_t decision);
    earlier_t earlier;
    earlier.changed = decision.accepted;
    earlier.port    = port;
    earlier.kind    = decision.kind;
    earlier.opened  = decision.opened;
    earlier.commit  = decision.commit;
    earlier.fail    = decision.fail;
    earlier.refused = decision.change.op == TABLE_FILL_REFUSED;
    return earlier;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Every port is decided at once for each change an earlier port may make, then picked by the
  // ports before it. Only one port changes the state in a cycle.
  typedef struct packed {
    seq_result_t [Ports-1:0] results;
    logic [Ports-1:0]        stops;
    logic [1:0]              port;
    decision_t               chosen;
  } outcome_t;

  function automatic outcome_t decide_all(logic stepped);
    outcome_t  outcome;
    decision_t first_port;
    decision_t second_alone;
    decision_t second_port;
    decision_t third_port;
    first_port = decide(0, views[0], '0, stepped);
    second_alone = decide(1, views[1], '0, stepped);
    second_port = first_port.accepted ? decide(1, views[1], earlier_of(2'd0, first_port), stepped) :
        second_alone;
    if (first_port.accepted) begin
      third_port = decide(2, views[2], earlier_of(2'd0, first_port), stepped);
    end else if (second_alone.accepted) begin
      third_port = decide(2, views[2], earlier_of(2'd1, second_alone), stepped);
    end else begin
      third_port = decide(2, views[2], '0, stepped);
    end
    outcome.chosen = first_port.accepted ? first_port :
        (second_port.accepted ? second_port : third_port);
    outcome.results = {third_port.result, second_port.result, first_port.result};
    outcome.stops = {third_port.stop, second_port.stop, first_port.stop};
    outcome.port = second_port.accepted ? 2'd1 : (third_port.accepted ? 2'd2 : 2'd0);
    return outcome;
  endfunction

  // Both readings of next are worked out, as held and as stepped by one, so next_i, which arrives
  // late, only picks one. A next that moved further holds every port.
  outcome_t  still;
  outcome_t  stepped;
  outcome_t  outcome;
  // The results come from each port, the rest from the port that changed the state
  /* verilator lint_off UNUSEDSIGNAL */
  decision_t chosen;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    still   = decide_all(1'b0);
    stepped = decide_all(1'b1);
    outcome = (next_step || (next_skip_i && next_stable)) ? stepped : still;
    if (!(next_stable || next_step)) begin
      for (int port = 0; port < Ports; port++) begin
        outcome.results[port]       = '0;
        outcome.results[port].first = port == 0;
        outcome.results[port].retry = 1'b1;
        outcome.results[port].cls   = CLS_NONE;
        outcome.stops[port]         = views[port].active;
      end
      outcome.port        = '0;
      outcome.chosen      = '0;
      outcome.chosen.head = head_q;
    end
    chosen = outcome.chosen;

    result = outcome.results;
    stops = outcome.stops;
    changed = chosen.accepted;
    change_port = outcome.port;
    kind = chosen.kind;
    opened = chosen.opened;
    raised = chosen.raised;
    run_extend = chosen.run_extend;
    run_start = chosen.run_start;
    commit = chosen.commit;
    fail = chosen.fail;
    head_d = chosen.head;
    change = chosen.change;
    change_index = chosen.index;
    head_moved = chosen.head_moved;
  end

  assign result_o = result;

  // ---------------------------------------------------------------------------------------------
  // State updates

  logic [1:0] decide_port;
  logic relist;
  fill_run_t relist_run;
  stamp_t stamp_q;
  logic [$clog2(FILL_RUNS)-1:0] run_slot;

  assign run_slot = opened ? '0 : run_count_q[$clog2(FILL_RUNS)-1:0];

  assign decide_port = change_port;
  // A relist runs on the sequencer like a failed frame with one run and no cut
  assign relist_ready_o = !table_busy && !fail && !init_valid_i;
  assign relist = relist_valid_i && relist_ready_o;
  assign undo = fail || relist;
  assign relist_run.first = relist_i.first;
  assign relist_run.last = relist_i.last;

  // Free-running cycle count, in step with the arbiter's arrival stamps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_q <= '0;
    end else begin
      stamp_q <= stamp_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q            <= '0;
      kill_q            <= '0;
      head_q            <= '0;
      open_valid_q      <= 1'b0;
      open_line_q       <= 1'b0;
      open_frame_q      <= '0;
      open_low_q        <= '0;
      open_head_q       <= '0;
      open_top_q        <= 1'b0;
      run_count_q       <= '0;
      run_next_q        <= '0;
      last_kind_q       <= CHANGE_NONE;
      last_index_q      <= '0;
      last_port_valid_q <= 1'b0;
      last_port_q       <= '0;
      last_opened_q     <= 1'b0;
      last_raised_q     <= 1'b0;
      last_run_q        <= 1'b0;
      last_table_q      <= TABLE_NONE;
      last_grew_q       <= 1'b0;
      barrier_q         <= 1'b0;
    end else begin
      held_q <= query_valid_i;
      for (int port = 0; port < Ports; port++) begin
        kill_q[port] <= held_q[port] && !kill_q[port] && stops[port];
      end
      head_q <= head_d;

      // Remember the change for the messages deciding next cycle
      last_port_valid_q <= changed && (kind == CHANGE_NEW || kind == CHANGE_AHEAD ||
                                       kind == CHANGE_BEAT || kind == CHANGE_FILL);
      last_kind_q <= changed ? kind : CHANGE_NONE;
      last_port_q <= decide_port;
      last_index_q <= change_index;
      last_opened_q <= changed && opened;
      last_raised_q <= changed && raised;
      last_run_q <= changed && (run_extend || run_start);
      last_table_q <= change.op;
      last_grew_q <= changed && change.op == TABLE_APPEND && table_grows;
      barrier_q <= table_changed || init_valid_i || fail;

      // Open frame
      if (changed && opened) begin
        open_valid_q <= 1'b1;
        open_line_q  <= decide_port[0];
        open_frame_q <= query_q[decide_port].frame;
        open_low_q   <= query_q[decide_port].seq;
        open_head_q  <= head_q;
        open_top_q   <= kind != CHANGE_FILL;
        run_count_q  <= '0;
      end else if (changed && open_valid_q && query_q[decide_port].speculative &&
                   kind != CHANGE_FILL && kind != CHANGE_RESIZE) begin
        open_top_q <= 1'b1;
      end
      if (changed && raised) begin
        open_head_q <= plus[decide_port];
      end
      if (changed && (run_extend || run_start)) begin
        run_next_q <= plus[decide_port];
        if (run_start) begin
          runs_q[run_slot].first <= query_q[decide_port].seq;
          runs_q[run_slot].last  <= query_q[decide_port].seq;
          run_count_q            <= run_count_t'(run_slot) + 1'b1;
        end else begin
          runs_q[run_count_q-1'b1].last <= query_q[decide_port].seq;
        end
      end
      if (commit || fail) begin
        open_valid_q <= 1'b0;
        open_top_q   <= 1'b0;
        run_count_q  <= '0;
      end
      if (init_valid_i) begin
        head_q       <= init_head_i;
        open_valid_q <= 1'b0;
        open_top_q   <= 1'b0;
        run_count_q  <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Gap table

  gfh_seq_table u_table (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .change_i        (changed ? change : '0),
      .undo_i          (undo),
      .undo_clear_i    (fail),
      .undo_runs_i     (fail ? runs_q : {FILL_RUNS{relist_run}}),
      .undo_run_count_i(fail ? run_count_q : run_count_t'(1)),
      .undo_cut_i      (fail && open_top_q),
      .undo_immediate_i(!fail && relist_immediate_i),
      .undo_bound_i    (open_head_q),
      .undo_stamp_i    (fail ? query_q[decide_port].stamp : stamp_q),
      .init_i          (init_valid_i),
      .init_next_i     (init_next_i),
      .init_head_i     (init_head_i),
      .next_i          (next_i),
      .head_i          (head_q),
      .head_moved_i    (head_moved && changed),
      .mark_valid_i    (mark_valid_i),
      .mark_index_i    (mark_index_i),
      .mark_taken_o    (mark_taken_o),
      .query_valid_i   (ask_valid_i),
      .query_ready_o   (ask_ready_o),
      .query_i         (ask_i),
      .answer_valid_o  (answer_valid_o),
      .answer_ready_i  (answer_ready_i),
      .answer_part_o   (answer_part_o),
      .answer_o        (answer_o),
      .answer_end_o    (answer_end_o),
      .gaps_o          (table_gaps),
      .count_o         (table_count),
      .edit_o          (table_edit),
      .grows_o         (table_grows),
      .busy_o          (table_busy),
      .changed_o       (table_changed),
      .events_o        (events_o)
  );

  // The frame that listed an entry is the open frame
  for (genvar slot = 0; slot < Entries; slot++) begin : g_gaps
    always_comb begin
      gaps_o[slot] = table_gaps[slot];
      if (table_gaps[slot].speculative) begin
        gaps_o[slot].source = open_line_q ? SRC_LINE_B : SRC_LINE_A;
        gaps_o[slot].frame  = open_frame_q;
      end
    end
  end

  assign head_o = head_q;
  assign gaps_empty_o = table_count == '0;

  // ---------------------------------------------------------------------------------------------
  // Offers

  // Last sequence each line has shown, committed or not
  seq_t       [        1:0]              seen_q;
  seq_order_t [        1:0][Entries-1:0] seen_order_q;
  logic       [Entries-1:0]              past;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
    end else begin
      for (int line = 0; line < 2; line++) begin
        if (held_q[line] && !kill_q[line] && !result[line].retry &&
            result[line].cls != CLS_PENDING && (query_q[line].op == SEQ_OP_MESSAGE ||
                                                query_q[line].op == SEQ_OP_HEARTBEAT)) begin
          seen_q[line] <= query_q[line].seq;
        end
      end
      if (init_valid_i) seen_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int line = 0; line < 2; line++) begin
      for (int slot = 0; slot < Entries; slot++) begin
        seen_order_q[line][slot] <= order_of(table_gaps[slot].gap.last, seen_q[line]);
      end
    end
  end

  // Both lines are past an entry, so waiting for either of them cannot fill it
  for (genvar slot = 0; slot < Entries; slot++) begin : g_past
    assign past[slot] = less(seen_order_q[0][slot]) && less(seen_order_q[1][slot]);
  end

  // Entries that start inside the request window, from next + HOLD_WINDOW as an offset in the
  // window. The window holds next and the HOLD_WINDOW sequences above it.
  offset_t               window_end;
  logic    [Entries-1:0] near_q;

  assign window_end = {1'b0, next_held_q[BlockBits-1:0]} + offset_t'(HOLD_WINDOW);

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < Entries; slot++) begin
      near_q[slot] <= first_place[slot].below ||
          (!first_place[slot].above && first_place[slot].offset < window_end);
    end
  end

  assign near_o  = near_q;
  assign past_o  = past;
  assign edit_o  = table_edit;
  assign stamp_o = stamp_q;

  // ---------------------------------------------------------------------------------------------
  // Checks

  // Head never below next once joined, but for the cycles a retract takes to bring next back
  logic [7:0] since_fail_q;
  logic       joined_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_fail_q <= '0;
      joined_q     <= 1'b0;
    end else begin
      joined_q <= joined_q || init_valid_i;
      if (fail || init_valid_i) begin
        since_fail_q <= '0;
      end else if (since_fail_q != '1) begin
        since_fail_q <= since_fail_q + 1'b1;
      end
    end
  end
  `GFH_ASSERT(head_not_below_next, joined_q && since_fail_q == '1 |-> head_q >= next_i)
  // Entries ordered, apart and below head
  for (genvar slot = 0; slot + 1 < Entries; slot++) begin : g_order
    `GFH_ASSERT(gaps_ordered,
                table_gaps[slot+1].valid |-> table_gaps[slot].valid &&
                              table_gaps[slot].gap.last < table_gaps[slot+1].gap.first)
  end
  for (genvar slot = 0; slot < Entries; slot++) begin : g_within
    `GFH_ASSERT(gap_well_formed,
                table_gaps[slot].valid |-> table_gaps[slot].gap.first <= table_gaps[slot].gap.last)
    `GFH_ASSERT(gap_below_head,
                table_gaps[slot].valid && !table_busy |-> table_gaps[slot].gap.last < head_q)
  end
  if (HOLD_WINDOW > 2 ** BlockBits) begin : g_window_check
    $error("the hold window must fit in one block of the sequence window");
  end
  `GFH_ASSERT(one_change, $onehot0({commit, fail, changed && !commit && !fail}))
  `GFH_ASSERT(
      claims_above_low,
      changed && open_valid_q && query_q[decide_port].speculative && kind != CHANGE_RESIZE |-> query_q[decide_port].seq >= open_low_q)
  `GFH_ASSERT(runs_within_limit, run_count_q <= run_count_t'(FILL_RUNS))
  `GFH_ASSERT(relist_ordered, relist_valid_i |-> relist_i.first <= relist_i.last)
  `GFH_ASSERT_HANDSHAKE(relist_handshake, relist_valid_i, relist_ready_o, relist_i)
  `GFH_ASSERT_KNOWN(results_known, {held_q, kill_q})

endmodule
