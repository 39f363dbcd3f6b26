// Gap offer checks

module gfh_sva_offer
  import gfh_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input gfh_cfg_t                     cfg_i,
    input logic                         init_valid_i,
    input seq_t                         next_i,
    input seq_gap_t   [GAP_ENTRIES-1:0] gaps_i,
    input logic       [GAP_ENTRIES-1:0] near_i,
    input logic                         edit_i,
    input logic       [GAP_ENTRIES-1:0] moved_down_i,
    input logic       [GAP_ENTRIES-1:0] moved_up_i,
    input logic       [GAP_ENTRIES-1:0] renewed_i,
    input stamp_t                       stamp_i,
    input logic                         mark_valid_i,
    input gap_index_t                   mark_index_i,
    input logic                         mark_taken_i,
    input logic                         offer_valid_i
);

  localparam int unsigned Entries = GAP_ENTRIES;

  // Bound of the offer proof, in cycles from the first cycle an entry is due
  localparam int unsigned Bound = 4;

  // Whole budget of the specification past GAP_WAIT, which the offer alone must not spend
  localparam int unsigned Budget = 16;

  seq_gap_t   [Entries-1:0] gaps_q;
  logic       [Entries-1:0] near_q;
  stamp_t                   stamp_q;
  seq_t                     next_q;
  seq_t                     next_qq;
  logic                     other_edit;
  logic                     other_edit_q;
  logic                     init_q;
  logic                     mark_taken_q;
  gap_index_t               mark_index_q;
  logic       [        1:0] moved_q;
  logic                     back;
  logic                     started_q;

  assign other_edit = edit_i;
  assign back = next_i < next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      other_edit_q <= 1'b0;
      init_q       <= 1'b0;
      mark_taken_q <= 1'b0;
      moved_q      <= '1;
      started_q    <= 1'b0;
    end else begin
      other_edit_q <= other_edit;
      init_q       <= init_valid_i;
      mark_taken_q <= mark_taken_i;
      moved_q      <= {moved_q[0], other_edit || init_valid_i || back};
      started_q    <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    gaps_q       <= gaps_i;
    near_q       <= near_i;
    stamp_q      <= stamp_i;
    next_q       <= next_i;
    next_qq      <= next_q;
    mark_index_q <= mark_index_i;
  end

  // The gap table as the offer proof assumes it
  StampCounts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) started_q |-> stamp_i == stamp_q + 1'b1);
  MarkWhenAsked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mark_taken_i |-> mark_valid_i);
  MarkUnlessEdited :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mark_valid_i && !mark_taken_i |-> edit_i);
  QuietMoves :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !edit_i && !init_valid_i |-> moved_down_i == '0 && moved_up_i == '0 &&
      renewed_i == (mark_taken_i ? GAP_ENTRIES'(1) << mark_index_i : '0));

  for (genvar slot = 0; slot < Entries; slot++) begin : g_slot
    EntryHeld :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        started_q && !other_edit_q && !init_q |->
        gaps_i[slot].valid == gaps_q[slot].valid &&
        gaps_i[slot].immediate == gaps_q[slot].immediate &&
        gaps_i[slot].gap.first == gaps_q[slot].gap.first &&
        gaps_i[slot].gap.last == gaps_q[slot].gap.last &&
        gaps_i[slot].gap.detected == gaps_q[slot].gap.detected);
    RequestedByMark :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        started_q && !other_edit_q && !init_q |->
        gaps_i[slot].gap.requested == (gaps_q[slot].gap.requested ||
                                       (mark_taken_q && mark_index_q == gap_index_t'(slot))));
    NearHeld :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        started_q && moved_q == '0 && near_q[slot] |-> near_i[slot]);

    // Inside the request window: the entry starts below next + HOLD_WINDOW, as next stood two
    // cycles earlier
    NearInWindow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        started_q && gaps_q[slot].valid |->
        near_i[slot] == (gaps_q[slot].gap.first < next_qq + seq_t'(HOLD_WINDOW)));
  end

  // Entries due by the specification
  logic [Entries-1:0] due;
  logic [        7:0] quiet_wait_q;
  logic [       31:0] wait_q;
  logic [       31:0] longest_q;

  always_comb begin
    for (int slot = 0; slot < Entries; slot++) begin
      due[slot] = gaps_i[slot].valid && !gaps_i[slot].speculative && !gaps_i[slot].gap.requested &&
          near_i[slot] && stamp_t'(stamp_i - gaps_i[slot].gap.detected) >= stamp_t'(cfg_i.gap_wait);
    end
  end

  // Count the cycles in which an entry is due, no offer waits and none is made, once without an
  // edit, join or step back of next and once regardless
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_wait_q <= '0;
      wait_q       <= '0;
      longest_q    <= '0;
    end else begin
      if (due != '0 && !offer_valid_i && !mark_taken_i && !other_edit && !init_valid_i && !back) begin
        if (quiet_wait_q != '1) quiet_wait_q <= quiet_wait_q + 8'd1;
      end else begin
        quiet_wait_q <= '0;
      end
      if (due != '0 && !offer_valid_i && !mark_taken_i && !init_valid_i) begin
        wait_q <= wait_q + 32'd1;
        if (wait_q + 32'd1 > longest_q) longest_q <= wait_q + 32'd1;
      end else begin
        wait_q <= '0;
      end
    end
  end

  // A due entry is offered within the bound while the table is quiet
  OfferedInTime :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiet_wait_q < 8'(Bound));

  // Report a wait past the budget whatever the table does, including the joins and failed
  // frames that the table proof leaves out
  final begin
    if (longest_q > 32'(Budget)) begin
      $display("%m: a due gap waited %0d cycles for its offer while the table was edited",
               longest_q);
    end
  end

endmodule
