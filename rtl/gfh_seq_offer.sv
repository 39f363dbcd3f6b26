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
    input logic                       init_i,

    // Gap age
    input stamp_t stamp_i,
    input stamp_t gap_wait_i,
    input logic   hurry_i,

    // Entry to mark requested
    output logic       mark_valid_o,
    output gap_index_t mark_index_o,
    input  logic       mark_taken_i,

    // Offer to the recovery engine
    output logic       offer_valid_o,
    input  logic       offer_ready_i,
    output seq_range_t offer_o
);

  `include "gfh_assert.svh"

  localparam int unsigned Entries = GAP_ENTRIES;

  // Age and state of every entry
  stamp_t [Entries-1:0] elapsed_q;
  logic   [Entries-1:0] eligible_q;
  logic   [Entries-1:0] early_q;
  logic   [Entries-1:0] ready_q;
  stamp_t               wait_q;
  logic                 edit_q;
  logic                 edit_qq;
  logic                 edit_qqq;

  always_ff @(posedge clk_i) begin
    wait_q <= gap_wait_i;
    for (int slot = 0; slot < Entries; slot++) begin
      elapsed_q[slot] <= stamp_i - gaps_i[slot].gap.detected;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eligible_q <= '0;
      early_q    <= '0;
      ready_q    <= '0;
      edit_q     <= 1'b1;
      edit_qq    <= 1'b1;
      edit_qqq   <= 1'b1;
    end else begin
      for (int slot = 0; slot < Entries; slot++) begin
        eligible_q[slot] <= gaps_i[slot].valid && !gaps_i[slot].speculative &&
            !gaps_i[slot].gap.requested;
        early_q[slot] <= gaps_i[slot].immediate || past_i[slot] || hurry_i;
        ready_q[slot] <= eligible_q[slot] && (early_q[slot] || elapsed_q[slot] >= wait_q) &&
            near_i[slot];
      end
      edit_q   <= edit_i || init_i;
      edit_qq  <= edit_q;
      edit_qqq <= edit_qq;
    end
  end

  // Pick the lowest ready entry, if the table has not moved since it was read
  gap_index_t pick;
  logic       stale;

  gfh_lowest_index #(
      .WIDTH(Entries)
  ) u_pick (
      .bits_i (ready_q),
      .index_o(pick)
  );

  // The past bits come a cycle later than the entries, so three quiet cycles are needed
  assign stale = edit_q || edit_qq || edit_qqq || init_i;
  assign mark_valid_o = !offer_valid_o && ready_q != '0 && !stale;
  assign mark_index_o = pick;

  // Hold the offer
  logic       offer_valid_q;
  seq_range_t offer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q <= 1'b0;
    end else begin
      if (mark_taken_i) begin
        offer_valid_q <= 1'b1;
      end else if (offer_ready_i || init_i) begin
        offer_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (mark_taken_i) begin
      offer_q.first <= gaps_i[pick].gap.first;
      offer_q.last  <= gaps_i[pick].gap.last;
    end
  end

  assign offer_valid_o = offer_valid_q;
  assign offer_o = offer_q;

  // Checks
  `GFH_ASSERT(mark_only_asked, mark_taken_i |-> mark_valid_o)
  `GFH_ASSERT(offer_ordered, offer_valid_o |-> offer_o.first <= offer_o.last)
  `GFH_ASSERT(offer_handshake,
              offer_valid_o && !offer_ready_i && !init_i |=> offer_valid_o && $stable(offer_o))
  `GFH_ASSERT(offer_not_speculative, mark_taken_i |-> !gaps_i[pick].speculative)

endmodule
