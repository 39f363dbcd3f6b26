// Gap table entries

module gfh_seq_table_entries
  import gfh_pkg::*;
(
    input logic clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input table_edit_t edit_i,
    input logic        cancel_i,
    input logic        mark_i,
    input gap_index_t  mark_index_i,

    output gap_t [  GAP_ENTRIES-1:0] entry_o,
    output logic [  GAP_ENTRIES-1:0] speculative_o,
    output logic [  GAP_ENTRIES-1:0] immediate_o,
    output logic [GAP_INDEX_WIDTH:0] count_o,
    output logic                     full_o
);

  `include "gfh_assert.svh"

  localparam int unsigned Entries = GAP_ENTRIES;

  typedef logic [GAP_INDEX_WIDTH:0] count_t;

  gap_t   [Entries-1:0] entry_q;
  logic   [Entries-1:0] speculative_q;
  logic   [Entries-1:0] immediate_q;
  count_t               count_q;
  logic                 full_q;
  gap_t   [Entries-1:0] entry_d;
  logic   [Entries-1:0] speculative_d;
  logic   [Entries-1:0] immediate_d;
  count_t               count_d;

  // Move, then write
  always_comb begin
    entry_d       = entry_q;
    speculative_d = speculative_q;
    immediate_d   = immediate_q;
    for (int slot = 0; slot < Entries; slot++) begin
      int below;
      below = slot == 0 ? Entries - 1 : slot - 1;
      if (edit_i.remove && slot >= int'(edit_i.remove_index)) begin
        if (slot + 1 < Entries) begin
          entry_d[slot]       = entry_q[slot+1];
          speculative_d[slot] = speculative_q[slot+1];
          immediate_d[slot]   = immediate_q[slot+1];
        end
      end else if (edit_i.insert && slot > int'(edit_i.insert_index)) begin
        entry_d[slot]       = entry_q[slot-1];
        speculative_d[slot] = speculative_q[slot-1];
        immediate_d[slot]   = immediate_q[slot-1];
      end else if (edit_i.insert && slot == int'(edit_i.insert_index)) begin
        if (edit_i.insert_local) begin
          entry_d[slot]       = entry_q[below];
          entry_d[slot].first = edit_i.insert_entry.first;
          speculative_d[slot] = speculative_q[below];
          immediate_d[slot]   = immediate_q[below];
        end else begin
          entry_d[slot]       = edit_i.insert_entry;
          speculative_d[slot] = edit_i.insert_speculative;
          immediate_d[slot]   = edit_i.insert_immediate;
        end
      end
      if (edit_i.modify && slot == int'(edit_i.modify_index)) begin
        if (edit_i.modify_local) begin
          entry_d[slot] = entry_q[slot];
          if (edit_i.modify_first) entry_d[slot].first = edit_i.modify_entry.first;
          if (edit_i.modify_last) entry_d[slot].last = edit_i.modify_entry.last;
          if (edit_i.modify_detected) entry_d[slot].detected = edit_i.modify_entry.detected;
          if (edit_i.modify_unrequest) entry_d[slot].requested = 1'b0;
          speculative_d[slot] = speculative_q[slot] || edit_i.modify_speculative;
          immediate_d[slot]   = immediate_q[slot] || edit_i.modify_immediate;
        end else begin
          entry_d[slot]       = edit_i.modify_entry;
          speculative_d[slot] = edit_i.modify_speculative;
          immediate_d[slot]   = edit_i.modify_immediate;
        end
      end
      if (edit_i.clear_tags) begin
        speculative_d[slot] = 1'b0;
      end
      // Drop a cancelled edit last, so the cancel can arrive late
      if (cancel_i) begin
        entry_d[slot]       = entry_q[slot];
        speculative_d[slot] = speculative_q[slot];
        immediate_d[slot]   = immediate_q[slot];
      end
      if (mark_i && slot == int'(mark_index_i)) begin
        entry_d[slot].requested = 1'b1;
      end
    end
  end

  // Count
  always_comb begin
    if (edit_i.set_count || edit_i.clear_all) begin
      count_d = edit_i.new_count;
    end else begin
      count_d = count_q + count_t'(edit_i.insert) - count_t'(edit_i.remove);
    end
    if (cancel_i) count_d = count_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q       <= '0;
      full_q        <= 1'b0;
      speculative_q <= '0;
      immediate_q   <= '0;
    end else begin
      count_q       <= count_d;
      full_q        <= count_d == count_t'(Entries);
      speculative_q <= speculative_d;
      immediate_q   <= immediate_d;
    end
  end

  always_ff @(posedge clk_i) begin
    entry_q <= entry_d;
  end

  assign entry_o       = entry_q;
  assign speculative_o = speculative_q;
  assign immediate_o   = immediate_q;
  assign count_o       = count_q;
  assign full_o        = full_q;

  // Checks
  `GFH_ASSERT(count_in_range, count_q <= count_t'(Entries))
  `GFH_ASSERT(full_matches_count, full_q == (count_q == count_t'(Entries)))
  `GFH_ASSERT(no_insert_and_remove, !(edit_i.insert && edit_i.remove))
  `GFH_ASSERT(insert_not_full, edit_i.insert && !edit_i.remove |-> count_q != count_t'(Entries))
  `GFH_ASSERT(remove_listed, edit_i.remove |-> count_t'(edit_i.remove_index) < count_q)
  `GFH_ASSERT(mark_listed, mark_i |-> count_t'(mark_index_i) < count_d)

endmodule
