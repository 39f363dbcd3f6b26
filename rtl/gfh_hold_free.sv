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

  assign have = {fifo_valid[1], fifo_valid[0], fresh_q != '0};
  assign have_count = 2'(have[0]) + 2'(have[1]) + 2'(have[2]);

  always_comb begin
    from = {FROM_NONE, FROM_NONE};
    if (fresh_q >= count_t'(2)) begin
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
        FROM_FRESH:
        offer_cell_o[p] = ((p == 0) || (fresh_q == count_t'(1))) ? fresh_low_q : fresh_high_q;
        FROM_LOW: offer_cell_o[p] = fifo_cell[0];
        default: offer_cell_o[p] = fifo_cell[1];
      endcase
    end
  end

  assign fifo_pop[0] = (take_i[0] && (from[0] == FROM_LOW)) || (take_i[1] && (from[1] == FROM_LOW));
  assign fifo_pop[1] = (take_i[0] && (from[0] == FROM_HIGH)) ||
      (take_i[1] && (from[1] == FROM_HIGH));

  // Return cells to the shorter list
  always_comb begin
    fifo_push = free_i;
    push_cell = free_cell_i;
    if (free_i == 2'b01 && (fifo_count[1] < fifo_count[0])) begin
      fifo_push = 2'b10;
      push_cell[1] = free_cell_i[0];
    end else if (free_i == 2'b10 && (fifo_count[0] <= fifo_count[1])) begin
      fifo_push = 2'b01;
      push_cell[0] = free_cell_i[1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q      <= count_t'(HOLD_CELLS);
      fresh_low_q  <= '0;
      fresh_high_q <= cell_t'(HOLD_CELLS - 1);
      turn_q       <= 1'b0;
    end else begin
      fresh_q <= fresh_q - count_t'(take_i[0] && (from[0] == FROM_FRESH)) -
          count_t'(take_i[1] && (from[1] == FROM_FRESH));
      if (take_i[0] && (from[0] == FROM_FRESH)) begin
        fresh_low_q <= fresh_low_q + 1'b1;
      end
      if (take_i[1] && (from[1] == FROM_FRESH)) begin
        if (fresh_q == count_t'(1)) begin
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
  `GFH_ASSERT(two_offers_differ, offer_valid_o == 2'b11 |-> offer_cell_o[0] != offer_cell_o[1])

endmodule
