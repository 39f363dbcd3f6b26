// Sequencer compare stage

module gfh_seq_compare
  import gfh_pkg::*;
  import gfh_seq_pkg::*;
(
    input logic clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Messages arriving and the state they are compared with
    input seq_query_t [    SEQ_PORTS-1:0] query_i,
    input seq_t                           next_i,
    input seq_t                           head_i,
    input seq_t                           open_low_i,
    input seq_t                           open_head_i,
    input seq_t                           run_next_i,
    input logic       [              1:0] last_port_i,
    input gap_index_t                     last_index_i,
    input seq_gap_t   [  GAP_ENTRIES-1:0] gaps_i,
    input logic       [GAP_INDEX_WIDTH:0] count_i,

    // Messages deciding and their compares
    output seq_query_t   [  SEQ_PORTS-1:0] query_o,
    output seq_compare_t [  SEQ_PORTS-1:0] compare_o,
    output seq_t         [  SEQ_PORTS-1:0] plus_o,
    output seq_t         [  SEQ_PORTS-1:0] minus_o,
    output seq_order_t   [  SEQ_PORTS-1:0] older_last_o,
    output logic         [  SEQ_PORTS-1:0] older_plus_last_o,
    output logic         [  SEQ_PORTS-1:0] index_above_last_o,
    output logic         [  SEQ_PORTS-1:0] index_at_last_o,
    output gap_index_t   [  SEQ_PORTS-1:0] index_below_o,
    output logic                           top_listed_o,
    output logic                           next_stable_o,
    output logic                           next_step_o,
    output logic         [GAP_ENTRIES-1:0] near_o
);

  `include "gfh_assert.svh"

  localparam int unsigned Ports = SEQ_PORTS;
  localparam int unsigned Entries = GAP_ENTRIES;
  localparam int unsigned Half = SEQ_HALF;
  localparam int unsigned BlockBits = SEQ_BLOCK_BITS;
  localparam int unsigned BlockHalf = SEQ_BLOCK_WIDTH / 2;

  seq_query_t    [                    Ports-1:0]            query_q;
  seq_compare_t  [                    Ports-1:0]            compare_q;
  seq_order_t    [                    Ports-1:0][Ports-1:0] peer_order;
  seq_order_t    [                    Ports-1:0][Ports-1:0] older_order;
  logic          [                    Ports-1:0][Ports-1:0] older_plus;
  seq_order_t    [                    Ports-1:0]            older_last_q;
  logic          [                    Ports-1:0]            older_plus_last_q;
  logic          [                    Ports-1:0]            index_above_last_q;
  logic          [                    Ports-1:0]            index_at_last_q;
  gap_index_t    [                    Ports-1:0]            index_below_q;
  logic          [                  Entries-1:0]            listed_first_below;
  logic                                                     first_below;
  gap_index_t                                               top;
  logic                                                     top_listed_q;
  seq_compare_t  [                    Ports-1:0]            found;
  gap_index_t    [                    Ports-1:0]            found_below;
  window_place_t [                  Entries-1:0]            first_place;
  window_place_t [                  Entries-1:0]            last_place;
  window_place_t [                    Ports-1:0]            seq_place;
  window_place_t [                    Ports-1:0]            range_place;

  // Place every bound once in the window of two blocks from next of a cycle earlier, so the
  // ports compare offsets alone
  window_block_t                                            base_q;
  window_block_t                                            base_next;
  logic          [                BlockHalf-1:0]            base_low_plus_q;
  logic                                                     base_carry_q;
  logic          [SEQ_BLOCK_WIDTH-BlockHalf-1:0]            base_high_plus_q;

  assign base_next = {
    base_carry_q ? base_high_plus_q : base_q[SEQ_BLOCK_WIDTH-1:BlockHalf], base_low_plus_q
  };

  function automatic window_place_t place_of(seq_t value);
    window_place_t place;
    logic          lower;
    logic          equal;
    logic          next_equal;
    {lower, equal} =
        compare_bits(SEQ_COMPARE_WIDTH'(value[SEQ_WIDTH-1:BlockBits]), SEQ_COMPARE_WIDTH'(base_q));
    next_equal = value[SEQ_WIDTH-1:BlockBits] == base_next;
    place.below = lower;
    place.above = !lower && !equal && !next_equal;
    place.offset = {next_equal, value[BlockBits-1:0]};
    return place;
  endfunction

  for (genvar slot = 0; slot < Entries; slot++) begin : g_place
    assign first_place[slot] = place_of(gaps_i[slot].gap.first);
    assign last_place[slot] = place_of(gaps_i[slot].gap.last);
    assign listed_first_below[slot] = gaps_i[slot].valid && first_place[slot].below;
  end

  // Compare the ports once a pair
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

  // Compare each port with the messages deciding now, and keep apart the one whose change the
  // next decision follows, so the decision reads it without a select. The entry each port hits
  // is compared with the entry of that change for the same reason.
  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      for (int older = 0; older < Ports; older++) begin
        older_order[port][older] = order_of(query_i[port].seq, query_q[older].seq);
        older_plus[port][older]  = query_i[port].seq == plus_o[older];
      end
    end
  end

  // Step each seq up and down in halves
  seq_half_t [Ports-1:0] plus_low_q;
  logic      [Ports-1:0] plus_carry_q;
  seq_half_t [Ports-1:0] plus_high_q;
  seq_half_t [Ports-1:0] minus_low_q;
  logic      [Ports-1:0] minus_borrow_q;
  seq_half_t [Ports-1:0] minus_high_q;

  for (genvar port = 0; port < Ports; port++) begin : g_plus
    assign plus_o[port] = {
      plus_carry_q[port] ? plus_high_q[port] : query_q[port].seq[SEQ_WIDTH-1:Half], plus_low_q[port]
    };
    assign minus_o[port] = {
      minus_borrow_q[port] ? minus_high_q[port] : query_q[port].seq[SEQ_WIDTH-1:Half],
      minus_low_q[port]
    };
  end

  // Hold next and step it in halves
  seq_t      next_held_q;
  seq_half_t next_low_plus_q;
  logic      next_carry_q;
  seq_half_t next_high_plus_q;
  seq_t      next_plus;

  assign next_plus = {
    next_carry_q ? next_high_plus_q : next_held_q[SEQ_WIDTH-1:Half], next_low_plus_q
  };

  assign first_below = |(listed_first_below);
  assign top = count_i == '0 ? '0 : gap_index_t'(count_i - 1'b1);

  logic [  Ports-1:0][Entries-1:0] found_lowest;
  logic [Entries-1:0]              above_last;
  logic [Entries-1:0]              at_last;

  // Find the entry each port hits, over balanced trees of the entries
  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      logic [Entries-1:0] hits;
      logic [Entries-1:0] lowest;
      logic [Entries-1:0] first_same;
      logic [Entries-1:0] last_same;
      logic [Entries-1:0] last_within;
      logic [Entries-1:0] top_side;
      logic [Entries-1:0] crossed;
      logic               range_outside;
      found[port] = '0;
      for (int slot = 0; slot < Entries; slot++) begin
        seq_order_t first_order;
        seq_order_t last_order;
        seq_order_t range_order;
        first_order = order_in_window(seq_place[port], first_place[slot]);
        last_order = order_in_window(seq_place[port], last_place[slot]);
        range_order = order_in_window(range_place[port], first_place[slot]);
        first_same[slot] = same(first_order);
        last_same[slot] = same(last_order);
        last_within[slot] = less(last_order) || same(last_order);
        hits[slot] = gaps_i[slot].valid && !less(first_order) && last_within[slot];
        crossed[slot] = gaps_i[slot].valid && !less(range_order) && last_within[slot];
        top_side[slot] = slot == Entries - 1 || !gaps_i[(slot+1)%Entries].valid;
      end
      lowest = lowest_of(hits);
      range_outside = range_place[port].below || range_place[port].above;
      found[port].outside = seq_place[port].below || seq_place[port].above;
      found[port].below_window = seq_place[port].below;
      found[port].hit = hits != '0;
      found[port].index = index_of(lowest);
      found_lowest[port] = lowest;
      // Take the entry below from the hit turned down by one slot, beside the index
      found_below[port] = index_of({lowest[0], lowest[Entries-1:1]});
      found[port].at_first = hits == '0 ? first_same[0] : |(lowest & first_same);
      found[port].at_last = hits == '0 ? last_same[0] : |(lowest & last_same);
      found[port].at_top = hits == '0 ? top_side[0] : |(lowest & top_side);
      found[port].top_past = !last_within[top];
      // Outside the window, only a range below it with no entry reaching below it is clear
      found[port].intersects = (found[port].outside || range_outside) ?
          (!range_place[port].below || first_below) : crossed != '0;
    end
  end

  // Compare every port
  always_ff @(posedge clk_i) begin
    for (int port = 0; port < Ports; port++) begin
      query_q[port]                  <= query_i[port];
      compare_q[port].head           <= order_of(query_i[port].seq, head_i);
      compare_q[port].last_head      <= order_of(query_i[port].last, head_i);
      compare_q[port].next           <= order_of(query_i[port].seq, next_i);
      compare_q[port].low            <= order_of(query_i[port].seq, open_low_i);
      compare_q[port].last_low       <= order_of(query_i[port].last, open_low_i);
      compare_q[port].open_head      <= order_of(query_i[port].seq, open_head_i);
      compare_q[port].run_next_equal <= query_i[port].seq == run_next_i;
      compare_q[port].outside        <= found[port].outside;
      compare_q[port].below_window   <= found[port].below_window;
      compare_q[port].hit            <= found[port].hit;
      compare_q[port].index          <= found[port].index;
      compare_q[port].at_first       <= found[port].at_first;
      compare_q[port].at_last        <= found[port].at_last;
      compare_q[port].at_top         <= found[port].at_top;
      compare_q[port].top_past       <= found[port].top_past;
      compare_q[port].intersects     <= found[port].intersects;
      for (int older = 0; older < Ports; older++) begin
        compare_q[port].older[older]      <= older_order[port][older];
        compare_q[port].older_plus[older] <= older_plus[port][older];
        compare_q[port].peer[older]       <= peer_order[port][older];
      end
      {plus_carry_q[port], plus_low_q[port]} <= {1'b0, query_i[port].seq[Half-1:0]} + 1'b1;
      plus_high_q[port] <= query_i[port].seq[SEQ_WIDTH-1:Half] + 1'b1;
      {minus_borrow_q[port], minus_low_q[port]} <= {1'b0, query_i[port].seq[Half-1:0]} - 1'b1;
      minus_high_q[port] <= query_i[port].seq[SEQ_WIDTH-1:Half] - 1'b1;
    end
    top_listed_q <= gaps_i[top].valid;
    base_q <= next_i[SEQ_WIDTH-1:BlockBits];
    {base_carry_q, base_low_plus_q} <= {1'b0, next_i[BlockBits+:BlockHalf]} + 1'b1;
    base_high_plus_q <= next_i[SEQ_WIDTH-1:BlockBits+BlockHalf] + 1'b1;
    next_held_q <= next_i;
    {next_carry_q, next_low_plus_q} <= {1'b0, next_i[Half-1:0]} + 1'b1;
    next_high_plus_q <= next_i[SEQ_WIDTH-1:Half] + 1'b1;
  end

  // Decode the entry of the last change, so each port compares its hit as a single bit. The
  // query reaches these compares late through the search of the entries.
  always_comb begin
    for (int slot = 0; slot < Entries; slot++) begin
      above_last[slot] = gap_index_t'(slot) > last_index_i;
      at_last[slot]    = gap_index_t'(slot) == last_index_i;
    end
  end

  // Keep the compares with the change that the next decision follows
  always_ff @(posedge clk_i) begin
    for (int port = 0; port < Ports; port++) begin
      older_last_q[port]       <= older_order[port][last_port_i];
      older_plus_last_q[port]  <= older_plus[port][last_port_i];
      index_above_last_q[port] <= |(found_lowest[port] & above_last);
      index_at_last_q[port]    <= found[port].hit ? |(found_lowest[port] & at_last) : at_last[0];
      index_below_q[port]      <= found_below[port];
    end
  end

  assign next_stable_o = next_i == next_held_q;
  assign next_step_o   = next_i == next_plus;

  // Find entries that start within HOLD_WINDOW above next
  window_offset_t               window_end;
  logic           [Entries-1:0] near_q;

  assign window_end = {1'b0, next_held_q[BlockBits-1:0]} + window_offset_t'(HOLD_WINDOW);

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < Entries; slot++) begin
      near_q[slot] <= first_place[slot].below ||
          (!first_place[slot].above && first_place[slot].offset < window_end);
    end
  end

  assign query_o            = query_q;
  assign compare_o          = compare_q;
  assign top_listed_o       = top_listed_q;
  assign near_o             = near_q;

  // Compares with the last change
  assign older_last_o       = older_last_q;
  assign older_plus_last_o  = older_plus_last_q;
  assign index_above_last_o = index_above_last_q;
  assign index_at_last_o    = index_at_last_q;
  assign index_below_o      = index_below_q;

  // Checks
  if (HOLD_WINDOW > 2 ** BlockBits) begin : g_window_check
    $error("the hold window must fit in one block of the sequence window");
  end
  `GFH_ASSERT(base_next_above_base, base_next == base_q + 1'b1)
  `GFH_ASSERT(next_plus_above_next, next_plus == next_held_q + 1'b1)
  `GFH_ASSERT(top_listed, top_listed_q == $past(count_i != '0))
  for (genvar port = 0; port < Ports; port++) begin : g_check
    `GFH_ASSERT(hit_listed, found[port].hit |-> gaps_i[found[port].index].valid)
    `GFH_ASSERT(hit_inside, found[port].hit |-> !found[port].outside)
    `GFH_ASSERT(below_hit, found[port].hit |-> found_below[port] == found[port].index - 1'b1)
    `GFH_ASSERT(last_compares_exact, index_above_last_q[port] == $past(
                found[port].index > last_index_i) && index_at_last_q[port] == $past(
                found[port].index == last_index_i))
  end

endmodule
