// Hold free cell list

module gfh_hold_free
  import gfh_pkg::*;
(
    input  logic                                             clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // One offer per write port, 0 live and 1 replay
    output logic [                 1:0]                      offer_valid_o,
    output logic [                 1:0][HOLD_CELL_WIDTH-1:0] offer_cell_o,
    input  logic [                 1:0]                      take_i,
    // Cells given back
    input  logic [                 1:0]                      free_i,
    input  logic [                 1:0][HOLD_CELL_WIDTH-1:0] free_cell_i,
    output logic [HOLD_COUNT_WIDTH-1:0]                      free_count_o
);

  `include "gfh_assert.svh"

  typedef enum logic [1:0] {
    FROM_NONE  = 2'd0,
    FROM_FRESH = 2'd1,
    FROM_LOW   = 2'd2,
    FROM_HIGH  = 2'd3
  } offer_e;

  typedef logic [HOLD_COUNT_WIDTH-1:0] count_t;
  typedef logic [HOLD_CELL_WIDTH-1:0] cell_t;

  // Cells never used since reset, handed out from both ends of the range
  count_t       fresh_q;
  logic         fresh_many_q;
  logic         fresh_one_q;
  cell_t        fresh_low_q;
  cell_t        fresh_high_q;
  logic         turn_q;
  logic   [1:0] fifo_valid;
  logic   [1:0] fifo_push;
  logic   [1:0] fifo_pop;
  cell_t  [1:0] fifo_cell;
  cell_t  [1:0] push_cell;
  count_t [1:0] fifo_count;
  offer_e [1:0] from;

  for (genvar f = 0; f < 2; f++) begin : g_fifo
    gfh_fifo #(
        .WIDTH(HOLD_CELL_WIDTH),
        .DEPTH(HOLD_CELLS)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (fifo_push[f]),
        .in_ready_o (),
        .in_data_i  (push_cell[f]),
        .out_valid_o(fifo_valid[f]),
        .out_ready_i(fifo_pop[f]),
        .out_data_o (fifo_cell[f]),
        .count_o    (fifo_count[f])
    );
  end

  // Offer fresh cells first, then each port its own list, and a lone cell to each port in turn
  logic [2:0] have;
  logic [1:0] have_count;

  assign have = {fifo_valid[1], fifo_valid[0], fresh_many_q || fresh_one_q};
  assign have_count = 2'(have[0]) + 2'(have[1]) + 2'(have[2]);

  always_comb begin
    from = {FROM_NONE, FROM_NONE};
    if (fresh_many_q) begin
      from = {FROM_FRESH, FROM_FRESH};
    end else if (have_count == 2'd1) begin
      from[turn_q] = have[0] ? FROM_FRESH : (have[1] ? FROM_LOW : FROM_HIGH);
    end else if (have_count != 2'd0) begin
      from[0] = have[0] ? FROM_FRESH : FROM_LOW;
      from[1] = have[2] ? FROM_HIGH : FROM_LOW;
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_offer
    assign offer_valid_o[p] = from[p] != FROM_NONE;
    always_comb begin
      unique case (from[p])
        FROM_FRESH: offer_cell_o[p] = ((p == 0) || fresh_one_q) ? fresh_low_q : fresh_high_q;
        FROM_LOW: offer_cell_o[p] = fifo_cell[0];
        default: offer_cell_o[p] = fifo_cell[1];
      endcase
    end
  end

  assign fifo_pop[0] = (take_i[0] && (from[0] == FROM_LOW)) || (take_i[1] && (from[1] == FROM_LOW));
  assign fifo_pop[1] = (take_i[0] && (from[0] == FROM_HIGH)) ||
      (take_i[1] && (from[1] == FROM_HIGH));

  // Return a lone cell to the shorter list. The drain's free comes late, so it only selects
  // between pushes worked out from the list counts.
  logic lone_high;

  assign lone_high    = fifo_count[1] < fifo_count[0];
  assign fifo_push[0] = free_i[0] ? (free_i[1] || !lone_high) : (free_i[1] && !lone_high);
  assign fifo_push[1] = free_i[0] ? (free_i[1] || lone_high) : (free_i[1] && lone_high);
  assign push_cell[0] = free_i[0] ? free_cell_i[0] : free_cell_i[1];
  assign push_cell[1] = free_i[1] ? free_cell_i[1] : free_cell_i[0];

  // Fresh count flags for each number of fresh cells taken, so the takes only select
  logic [1:0] fresh_takes;
  logic [2:0] fresh_many_after;
  logic [2:0] fresh_one_after;

  assign fresh_takes = 2'(take_i[0] && (from[0] == FROM_FRESH)) +
      2'(take_i[1] && (from[1] == FROM_FRESH));
  for (genvar n = 0; n < 3; n++) begin : g_fresh_after
    assign fresh_many_after[n] = fresh_q >= count_t'(n + 2);
    assign fresh_one_after[n]  = fresh_q == count_t'(n + 1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q      <= count_t'(HOLD_CELLS);
      fresh_many_q <= HOLD_CELLS >= 2;
      fresh_one_q  <= HOLD_CELLS == 1;
      fresh_low_q  <= '0;
      fresh_high_q <= cell_t'(HOLD_CELLS - 1);
      turn_q       <= 1'b0;
    end else begin
      fresh_q      <= fresh_q - count_t'(fresh_takes);
      fresh_many_q <= fresh_many_after[fresh_takes];
      fresh_one_q  <= fresh_one_after[fresh_takes];
      if (take_i[0] && (from[0] == FROM_FRESH)) begin
        fresh_low_q <= fresh_low_q + 1'b1;
      end
      if (take_i[1] && (from[1] == FROM_FRESH)) begin
        if (fresh_one_q) begin
          fresh_low_q <= fresh_low_q + 1'b1;
        end else begin
          fresh_high_q <= fresh_high_q - 1'b1;
        end
      end
      turn_q <= !turn_q;
    end
  end

  assign free_count_o = fresh_q + fifo_count[0] + fifo_count[1];

  // Checks
  `GFH_ASSERT(take_offered, (take_i & ~offer_valid_o) == 2'b00)
  `GFH_ASSERT(never_over_full, 32'(free_count_o) <= HOLD_CELLS)
  `GFH_ASSERT(fresh_flags, {fresh_many_q, fresh_one_q} == {fresh_q >= count_t'(2), fresh_q == count_t'(1)})
  `GFH_ASSERT(two_offers_differ, offer_valid_o == 2'b11 |-> offer_cell_o[0] != offer_cell_o[1])

endmodule
