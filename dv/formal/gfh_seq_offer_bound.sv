// Gap offer bound proof

module gfh_seq_offer_bound
  import gfh_pkg::*;
#(
    parameter int unsigned BOUND = 4
) (
    input logic                       clk_i,
    input seq_gap_t [GAP_ENTRIES-1:0] gaps_i,
    input logic     [GAP_ENTRIES-1:0] past_i,
    input logic     [GAP_ENTRIES-1:0] near_i,
    input logic                       other_edit_i,
    input logic     [GAP_ENTRIES-1:0] moved_down_i,
    input logic     [GAP_ENTRIES-1:0] moved_up_i,
    input logic     [GAP_ENTRIES-1:0] renewed_i,
    input logic     [GAP_ENTRIES-1:0] joined_i,
    input logic                       init_i,
    input logic                       back_i,
    input stamp_t                     stamp_i,
    input stamp_t                     gap_wait_i,
    input logic                       hurry_i,
    input logic                       offer_ready_i
);

  localparam int unsigned Entries = GAP_ENTRIES;

  // Unit under proof, which starts in its reset state
  logic       mark_valid;
  gap_index_t mark_index;
  logic       mark_taken;
  seq_range_t mark_range;
  logic       offer_valid;
  seq_range_t offer;

  assign mark_taken = mark_valid && !other_edit_i;
  assign mark_range = '{first: gaps_i[mark_index].gap.first, last: gaps_i[mark_index].gap.last};

  gfh_seq_offer u_offer (
      .clk_i        (clk_i),
      .rst_ni       (1'b1),
      .gaps_i       (gaps_i),
      .past_i       (past_i),
      .near_i       (near_i),
      .edit_i       (other_edit_i),
      .moved_down_i (moved_down_i),
      .moved_up_i   (moved_up_i),
      .renewed_i    (renewed_i),
      .joined_i     (joined_i),
      .init_i       (init_i),
      .stamp_i      (stamp_i),
      .gap_wait_i   (gap_wait_i),
      .hurry_i      (hurry_i),
      .mark_valid_o (mark_valid),
      .mark_index_o (mark_index),
      .mark_taken_i (mark_taken),
      .mark_range_i (mark_range),
      .offer_valid_o(offer_valid),
      .offer_ready_i(offer_ready_i),
      .offer_o      (offer)
  );

  // Gap table as gfh_seq gives it: a free-running stamp, entries that change only after an edit
  // or a join (a commit clears speculative marks without one), a marked entry that reads
  // requested from the next cycle and is the only one renewed, and window bits that fall only
  // after an edit, a join or a step back of next
  logic                     first_q = 1'b1;
  seq_gap_t   [Entries-1:0] gaps_q;
  stamp_t                   stamp_q;
  stamp_t                   gap_wait_q;
  logic                     other_edit_q;
  logic                     init_q;
  logic                     mark_taken_q;
  gap_index_t               mark_index_q;
  logic       [Entries-1:0] near_q;
  logic       [        1:0] moved_q = '1;

  always_ff @(posedge clk_i) begin
    first_q      <= 1'b0;
    gaps_q       <= gaps_i;
    stamp_q      <= stamp_i;
    gap_wait_q   <= gap_wait_i;
    other_edit_q <= other_edit_i;
    init_q       <= init_i;
    mark_taken_q <= mark_taken;
    mark_index_q <= mark_index;
    near_q       <= near_i;
    moved_q      <= {moved_q[0], other_edit_i || init_i || back_i};
  end

  always_comb begin
    if (!first_q) begin
      assume (stamp_i == stamp_q + 1'b1);
      assume (gap_wait_i == gap_wait_q);
      if (moved_q == '0) assume ((near_i & near_q) == near_q);
      if (!other_edit_q && !init_q) begin
        for (int slot = 0; slot < Entries; slot++) begin
          if (mark_taken_q && gap_index_t'(slot) == mark_index_q) begin
            assume (gaps_i[slot].gap.requested);
          end else begin
            assume (gaps_i[slot].gap.requested == gaps_q[slot].gap.requested);
          end
          assume (gaps_i[slot].valid == gaps_q[slot].valid);
          assume (gaps_i[slot].immediate == gaps_q[slot].immediate);
          assume (gaps_i[slot].gap.first == gaps_q[slot].gap.first);
          assume (gaps_i[slot].gap.last == gaps_q[slot].gap.last);
          assume (gaps_i[slot].gap.detected == gaps_q[slot].gap.detected);
        end
      end
    end
  end

  always_comb begin
    if (!other_edit_i && !init_i) begin
      assume (moved_down_i == '0 && moved_up_i == '0 && joined_i == '0);
      assume (renewed_i == (mark_taken ? Entries'(1) << mark_index : '0));
    end
  end

  // Entries due by the specification: listed by a committed frame, not yet requested, inside
  // the request window and at least GAP_WAIT old
  logic [Entries-1:0] due;

  always_comb begin
    for (int slot = 0; slot < Entries; slot++) begin
      due[slot] = gaps_i[slot].valid && !gaps_i[slot].speculative && !gaps_i[slot].gap.requested &&
          near_i[slot] && stamp_i - gaps_i[slot].gap.detected >= gap_wait_i;
    end
  end

  // The table stays quiet, and next does not move back, while an entry is due
  always_comb begin
    if (due != '0) assume (!other_edit_i && !init_i && !back_i);
  end

  // Count the cycles in which an entry is due, no offer waits for the recovery engine and none
  // is made
  logic [7:0] waiting_q = '0;

  always_ff @(posedge clk_i) begin
    if (due != '0 && !offer_valid && !mark_taken) begin
      if (waiting_q != '1) waiting_q <= waiting_q + 8'd1;
    end else begin
      waiting_q <= '0;
    end
  end

  always_comb begin
    if (!first_q) assert (waiting_q < 8'(BOUND));
  end

endmodule
