// Release of a message beyond a gap

module gfh_arb_release
  import gfh_pkg::*;
(
    input logic clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic   [15:0] skew_window_i,
    input stamp_t        stamp_i,
    input logic          high_water_i,
    input logic          other_up_i,
    input seq_t          other_progress_i,

    // Head claim
    input logic      head_valid_i,
    input entry_id_t head_id_i,
    input seq_t      head_seq_i,
    input stamp_t    head_stamp_i,

    output logic released_o
);

  `include "gfh_assert.svh"

  localparam int unsigned Half = SEQ_WIDTH / 2;
  localparam logic [2:0] StageDone = 3'd4;

  entry_id_t            release_id_q;
  logic                 window_over_q;
  logic      [Half-1:0] minus_low_q;
  logic                 minus_borrow_q;
  seq_t                 minus_q;
  logic      [     2:0] minus_stage_q;
  logic                 passed_high_greater_q;
  logic                 passed_high_equal_q;
  logic                 passed_low_q;
  stamp_t               elapsed;
  logic                 same_head;

  assign elapsed   = stamp_i - head_stamp_i;
  assign same_head = head_id_i == release_id_q;

  // Follow the head claim
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_id_q  <= '0;
      window_over_q <= 1'b0;
      minus_stage_q <= '0;
    end else begin
      release_id_q  <= head_id_i;
      window_over_q <= head_valid_i && elapsed >= stamp_t'(skew_window_i);
      if (!head_valid_i || !same_head) begin
        minus_stage_q <= '0;
      end else if (minus_stage_q != StageDone) begin
        minus_stage_q <= minus_stage_q + 1'b1;
      end
    end
  end

  // Compare the sequence below the head with the other line, two stages each
  always_ff @(posedge clk_i) begin
    {minus_borrow_q, minus_low_q} <= {1'b0, head_seq_i[Half-1:0]} - 1'b1;
    minus_q <= {head_seq_i[SEQ_WIDTH-1:Half] - Half'(minus_borrow_q), minus_low_q};
    passed_high_greater_q <= other_progress_i[SEQ_WIDTH-1:Half] > minus_q[SEQ_WIDTH-1:Half];
    passed_high_equal_q <= other_progress_i[SEQ_WIDTH-1:Half] == minus_q[SEQ_WIDTH-1:Half];
    passed_low_q <= other_progress_i[Half-1:0] >= minus_q[Half-1:0];
  end

  // Release on the window, the high-water mark, the other line or a line that is down
  assign released_o = (same_head && (window_over_q || high_water_i)) || !other_up_i ||
      (same_head && minus_stage_q == StageDone &&
      (passed_high_greater_q || (passed_high_equal_q && passed_low_q)));

  // Checks
  `GFH_ASSERT(stage_bounded, minus_stage_q <= StageDone)
  `GFH_ASSERT(compare_after_stages, minus_stage_q != '0 |-> $past(head_valid_i) && $past(same_head))

endmodule
