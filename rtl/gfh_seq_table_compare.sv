// Gap table compares

module gfh_seq_table_compare
  import gfh_pkg::*;
  import gfh_seq_pkg::*;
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
