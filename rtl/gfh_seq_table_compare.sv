// Gap table compares

module gfh_seq_table_compare
  import gfh_pkg::*;
(
    input logic clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input gap_t [GAP_ENTRIES-1:0] entry_i,
    input seq_t                   operand_a_i,
    input seq_t                   operand_b_i,
    input seq_t                   operand_c_i,
    input seq_t                   operand_d_i,
    input seq_t                   pair_value_i,
    input seq_t                   pair_bound_i,

    output logic [GAP_ENTRIES-1:0] first_a_less_o,
    output logic [GAP_ENTRIES-1:0] first_b_at_most_o,
    output logic [GAP_ENTRIES-1:0] last_c_less_o,
    output logic [GAP_ENTRIES-1:0] last_c_same_o,
    output logic [GAP_ENTRIES-1:0] last_d_more_o,
    output logic                   pair_less_o,
    output logic                   pair_same_o
);

  `include "gfh_assert.svh"

  localparam int unsigned Entries = GAP_ENTRIES;
  localparam int unsigned Half = SEQ_WIDTH / 2;

  // Less and equal of one half from one tree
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

  seq_order_t [Entries-1:0] first_a_q;
  seq_order_t [Entries-1:0] first_b_q;
  seq_order_t [Entries-1:0] last_c_q;
  seq_order_t [Entries-1:0] last_d_q;
  seq_order_t               pair_q;

  // Compare halves
  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < Entries; slot++) begin
      first_a_q[slot] <= order_of(entry_i[slot].first, operand_a_i);
      first_b_q[slot] <= order_of(entry_i[slot].first, operand_b_i);
      last_c_q[slot]  <= order_of(entry_i[slot].last, operand_c_i);
      last_d_q[slot]  <= order_of(entry_i[slot].last, operand_d_i);
    end
    pair_q <= order_of(pair_value_i, pair_bound_i);
  end

  // Combine halves
  always_comb begin
    for (int slot = 0; slot < Entries; slot++) begin
      first_a_less_o[slot]    = less(first_a_q[slot]);
      first_b_at_most_o[slot] = less(first_b_q[slot]) || same(first_b_q[slot]);
      last_c_less_o[slot]     = less(last_c_q[slot]);
      last_c_same_o[slot]     = same(last_c_q[slot]);
      last_d_more_o[slot]     = !less(last_d_q[slot]) && !same(last_d_q[slot]);
    end
  end

  assign pair_less_o = less(pair_q);
  assign pair_same_o = same(pair_q);

  // Checks
  for (genvar slot = 0; slot < Entries; slot++) begin : g_check
    `GFH_ASSERT(first_a_exact, first_a_less_o[slot] == ($past(entry_i[slot].first) < $past(
                operand_a_i)))
    `GFH_ASSERT(first_b_exact, first_b_at_most_o[slot] == ($past(entry_i[slot].first) <= $past(
                operand_b_i)))
    `GFH_ASSERT(last_c_exact, last_c_less_o[slot] == ($past(entry_i[slot].last) < $past(operand_c_i
                )) && last_c_same_o[slot] == ($past(entry_i[slot].last) == $past(operand_c_i)))
    `GFH_ASSERT(last_d_exact, last_d_more_o[slot] == ($past(entry_i[slot].last) > $past(operand_d_i
                )))
  end
  `GFH_ASSERT(pair_exact, pair_less_o == ($past(pair_value_i) < $past(pair_bound_i)
              ) && pair_same_o == ($past(pair_value_i) == $past(pair_bound_i)))

endmodule
