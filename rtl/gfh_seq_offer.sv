// Gap offers

module gfh_seq_offer
  import gfh_pkg::*;
(
    input logic clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Entries and table edits
    input seq_gap_t [GAP_ENTRIES-1:0] gaps_i,
    input logic     [GAP_ENTRIES-1:0] past_i,
    input logic     [GAP_ENTRIES-1:0] near_i,
    input logic                       edit_i,
    input logic     [GAP_ENTRIES-1:0] moved_down_i,
    input logic     [GAP_ENTRIES-1:0] moved_up_i,
    input logic     [GAP_ENTRIES-1:0] renewed_i,
    input logic     [GAP_ENTRIES-1:0] joined_i,
    input logic                       init_i,

    // Gap age
    input stamp_t stamp_i,
    input stamp_t gap_wait_i,
    input logic   hurry_i,

    // Entry to mark requested
    output logic       mark_valid_o,
    output gap_index_t mark_index_o,
    input  logic       mark_taken_i,
    input  seq_range_t mark_range_i,

    // Offer to the recovery engine
    output logic       offer_valid_o,
    input  logic       offer_ready_i,
    output seq_range_t offer_o
);

  `include "gfh_assert.svh"

  localparam int unsigned Entries = GAP_ENTRIES;

  typedef logic [Entries-1:0] slots_t;

  // Follow the entries through one table edit, dropping those it adds or rewrites
  function automatic slots_t follow(slots_t bits, slots_t down, slots_t up, slots_t joined,
                                    slots_t renewed);
    slots_t moved;
    for (int slot = 0; slot < Entries; slot++) begin
      if (down[slot]) moved[slot] = slot + 1 < Entries ? bits[(slot+1)%Entries] : 1'b0;
      else if (up[slot]) moved[slot] = slot > 0 ? bits[(slot+Entries-1)%Entries] : 1'b0;
      else moved[slot] = bits[slot];
      if (joined[slot] && slot + 1 < Entries) moved[slot] |= bits[(slot+1)%Entries];
    end
    return moved & ~renewed;
  endfunction

  // Age and state of every entry
  stamp_t [Entries-1:0] elapsed_q;
  slots_t               eligible_q;
  slots_t               early_q;
  slots_t               followed_q;
  slots_t               hastened_q;
  slots_t               ready;
  stamp_t               wait_q;
  slots_t               down_q;
  slots_t               up_q;
  slots_t               renewed_q;
  slots_t               joined_q;
  logic                 edit_q;
  logic                 edit_qq;
  logic                 init_q;
  logic                 init_qq;
  logic                 init_qqq;
  slots_t               aged;
  slots_t               hastened;
  logic                 calm;

  always_ff @(posedge clk_i) begin
    wait_q <= gap_wait_i;
    for (int slot = 0; slot < Entries; slot++) begin
      elapsed_q[slot] <= stamp_i - gaps_i[slot].gap.detected;
    end
  end

  // Judge the entries as the table held them a cycle ago
  always_comb begin
    for (int slot = 0; slot < Entries; slot++) begin
      aged[slot] = eligible_q[slot] && elapsed_q[slot] >= wait_q && near_i[slot];
      hastened[slot] = eligible_q[slot] && early_q[slot] && near_i[slot];
    end
  end

  // The past bits come a cycle later than the entries, so an entry due only for them waits for
  // three cycles without an edit. An entry due by its age is followed through the edits of the
  // last cycle and of this one, so that it keeps its place whatever else the table does.
  // The edits of this cycle leave gfh_seq late, so they are registered as they come and applied
  // in the next cycle ahead of the pick, which gives the same ready entries a cycle later.
  assign calm = !edit_q && !edit_qq && !init_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eligible_q <= '0;
      early_q    <= '0;
      followed_q <= '0;
      hastened_q <= '0;
      down_q     <= '0;
      up_q       <= '0;
      renewed_q  <= '1;
      joined_q   <= '0;
      edit_q     <= 1'b1;
      edit_qq    <= 1'b1;
      init_q     <= 1'b1;
      init_qq    <= 1'b1;
      init_qqq   <= 1'b1;
    end else begin
      for (int slot = 0; slot < Entries; slot++) begin
        eligible_q[slot] <= gaps_i[slot].valid && !gaps_i[slot].speculative &&
            !gaps_i[slot].gap.requested;
        early_q[slot] <= gaps_i[slot].immediate || past_i[slot] || hurry_i;
      end
      followed_q <= follow(aged, down_q, up_q, joined_q, renewed_q);
      hastened_q <= calm ? hastened : '0;
      down_q <= moved_down_i;
      up_q <= moved_up_i;
      joined_q <= joined_i;
      renewed_q <= renewed_i;
      edit_q <= edit_i || mark_taken_i || init_i;
      edit_qq <= edit_q;
      init_q <= init_i;
      init_qq <= init_q;
      init_qqq <= init_qq;
    end
  end

  // Follow the entries through the edit of the last cycle
  assign ready = follow(followed_q, down_q, up_q, joined_q, renewed_q) | (edit_q ? '0 : hastened_q);

  // Pick the lowest ready entry, but none in the cycles after a join, which the table clears a
  // few cycles late
  gap_index_t pick;

  gfh_lowest_index #(
      .WIDTH(Entries)
  ) u_pick (
      .bits_i (ready),
      .index_o(pick)
  );

  // Gate the mark with the join input last
  // The join input has only the 150 ps between the port budgets of the mark, so the
  // rest of the mark is kept apart and meets it in a single gate.
  (* keep *) logic mark_ready;
  assign mark_ready = !offer_valid_o && ready != '0 && !init_q && !init_qq && !init_qqq;
  assign mark_valid_o = mark_ready && !init_i;
  assign mark_index_o = pick;

  // Hold the offer
  logic       offer_valid_q;
  logic       taken_q;
  seq_range_t taken_range_q;
  seq_range_t offer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q <= 1'b0;
      taken_q       <= 1'b0;
    end else begin
      taken_q <= mark_taken_i;
      if (mark_taken_i) begin
        offer_valid_q <= 1'b1;
      end else if (offer_ready_i || init_i) begin
        offer_valid_q <= 1'b0;
      end
    end
  end

  // Take the bounds the marked entry has after the edit of its cycle. They are registered every
  // cycle and kept by the registered mark, to avoid a late enable on every bit of the offer.
  always_ff @(posedge clk_i) begin
    taken_range_q <= mark_range_i;
    offer_q       <= offer_o;
  end

  assign offer_valid_o = offer_valid_q;
  assign offer_o = taken_q ? taken_range_q : offer_q;

  // Checks
  `GFH_ASSERT(mark_only_asked, mark_taken_i |-> mark_valid_o)
  `GFH_ASSERT(offer_ordered, offer_valid_o |-> offer_o.first <= offer_o.last)
  `GFH_ASSERT(offer_handshake,
              offer_valid_o && !offer_ready_i && !init_i |=> offer_valid_o && $stable(offer_o))
  `GFH_ASSERT(no_move_both_ways, (moved_down_i & moved_up_i) == '0)
  `GFH_ASSERT(joins_removed_above,
              (moved_down_i & (joined_i << 1)) == (joined_i << 1) && (moved_down_i & joined_i) == '0)

endmodule
