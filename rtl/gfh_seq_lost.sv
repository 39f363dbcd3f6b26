// Lost ranges waiting for the output

module gfh_seq_lost
  import gfh_pkg::*;
#(
    parameter int unsigned RANGES = 8
) (
    input logic clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic init_i,
    input seq_t next_i,

    // Ranges declared lost by the recovery engine
    input  logic       lost_valid_i,
    output logic       lost_ready_o,
    input  seq_range_t lost_i,

    // Ranges handed to the merge
    output logic        loss_valid_o,
    input  logic        loss_ready_i,
    output loss_range_t loss_o
);

  `include "gfh_assert.svh"

  localparam int unsigned Half = SEQ_WIDTH / 2;
  localparam int unsigned IndexWidth = RANGES > 1 ? $clog2(RANGES) : 1;

  typedef logic [IndexWidth-1:0] index_t;

  seq_range_t [RANGES-1:0] range_q;
  logic       [RANGES-1:0] valid_q;
  logic       [RANGES-1:0] settled_q;
  logic       [RANGES-1:0] high_less_q;
  logic       [RANGES-1:0] high_equal_q;
  logic       [RANGES-1:0] low_reached_q;
  logic       [RANGES-1:0] reached;
  index_t                  free;
  index_t                  pick;
  logic                    take;
  logic                    hand;

  // Compare first sequences with next
  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < RANGES; slot++) begin
      high_less_q[slot]   <= range_q[slot].first[SEQ_WIDTH-1:Half] < next_i[SEQ_WIDTH-1:Half];
      high_equal_q[slot]  <= range_q[slot].first[SEQ_WIDTH-1:Half] == next_i[SEQ_WIDTH-1:Half];
      low_reached_q[slot] <= range_q[slot].first[Half-1:0] <= next_i[Half-1:0];
    end
  end

  // A range goes to the merge once next has reached its first sequence, so a range above
  // next never keeps a lower one waiting
  always_comb begin
    for (int slot = 0; slot < RANGES; slot++) begin
      reached[slot] = valid_q[slot] && settled_q[slot] &&
          (high_less_q[slot] || (high_equal_q[slot] && low_reached_q[slot]));
    end
  end

  gfh_lowest_index #(
      .WIDTH(RANGES)
  ) u_free (
      .bits_i (~valid_q),
      .index_o(free)
  );

  gfh_lowest_index #(
      .WIDTH(RANGES)
  ) u_pick (
      .bits_i (reached),
      .index_o(pick)
  );

  assign lost_ready_o = !(&valid_q) && !init_i;
  assign take = lost_valid_i && lost_ready_o;
  assign hand = (!loss_valid_o || loss_ready_i) && reached != '0 && !init_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      settled_q <= '0;
    end else begin
      settled_q <= valid_q;
      if (hand) begin
        valid_q[pick]   <= 1'b0;
        settled_q[pick] <= 1'b0;
      end
      if (take) begin
        valid_q[free]   <= 1'b1;
        settled_q[free] <= 1'b0;
      end
      if (init_i) begin
        valid_q   <= '0;
        settled_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) range_q[free] <= lost_i;
  end

  // Output register
  logic        loss_valid_q;
  loss_range_t loss_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loss_valid_q <= 1'b0;
    end else if (init_i) begin
      loss_valid_q <= 1'b0;
    end else if (hand) begin
      loss_valid_q <= 1'b1;
    end else if (loss_ready_i) begin
      loss_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hand) begin
      loss_q.first <= range_q[pick].first;
      loss_q.last  <= range_q[pick].last;
    end
  end

  assign loss_valid_o = loss_valid_q;
  assign loss_o = loss_q;

  // Checks
  `GFH_ASSERT(lost_ordered, lost_valid_i && lost_ready_o |-> lost_i.first <= lost_i.last)
  `GFH_ASSERT(loss_handshake, loss_valid_o && !loss_ready_i && !init_i |=> loss_valid_o && $stable
                              (loss_o))

endmodule
