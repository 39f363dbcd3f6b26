// Hold free cell list

module gfh_hold_free
  import gfh_pkg::*;
(
    input  logic                                             clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // One offer per write port, 0 live and 1 replay, each from a register
    output logic [                 1:0]                      offer_valid_o,
    output logic [                 1:0][HOLD_CELL_WIDTH-1:0] offer_cell_o,
    input  logic [                 1:0]                      take_i,
    // Cells given back, 0 by the drain and 1 by the discard engine
    input  logic [                 1:0]                      free_i,
    input  logic [                 1:0][HOLD_CELL_WIDTH-1:0] free_cell_i,
    // Cell freed by the drain in the last cycle, still on its way to a list
    output logic                                             return_o,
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

  // Cells fetched ahead for each port: the offered cell and a spare behind it
  logic   [1:0] offer_q;
  cell_t  [1:0] offer_cell_q;
  logic   [1:0] spare_q;
  cell_t  [1:0] spare_cell_q;
  logic   [1:0] want;

  // Cell freed by the drain, pushed a cycle late
  logic         return_q;
  cell_t        return_cell_q;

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

  // Refill a port that has no spare: fresh cells first, then each port its own list, and a lone
  // cell to each port in turn. The takes of the cycle play no part, so the lists only see flops.
  logic [2:0] have;
  logic [1:0] have_count;

  assign want = ~spare_q;
  assign have = {fifo_valid[1], fifo_valid[0], fresh_many_q || fresh_one_q};
  assign have_count = 2'(have[0]) + 2'(have[1]) + 2'(have[2]);

  always_comb begin
    from = {FROM_NONE, FROM_NONE};
    if (fresh_many_q) begin
      from[0] = want[0] ? FROM_FRESH : FROM_NONE;
      from[1] = want[1] ? FROM_FRESH : FROM_NONE;
    end else if (want == 2'b11) begin
      if (have_count == 2'd1) begin
        from[turn_q] = have[0] ? FROM_FRESH : (have[1] ? FROM_LOW : FROM_HIGH);
      end else if (have_count != 2'd0) begin
        from[0] = have[0] ? FROM_FRESH : FROM_LOW;
        from[1] = have[2] ? FROM_HIGH : FROM_LOW;
      end
    end else if (want != 2'b00) begin
      from[want[1]] = have[0] ? FROM_FRESH :
          (have[1] ? FROM_LOW : (have[2] ? FROM_HIGH : FROM_NONE));
    end
  end

  logic  [1:0] fill;
  cell_t [1:0] fill_cell;

  for (genvar p = 0; p < 2; p++) begin : g_fill
    assign fill[p] = from[p] != FROM_NONE;
    always_comb begin
      unique case (from[p])
        FROM_FRESH: fill_cell[p] = ((p == 0) || fresh_one_q) ? fresh_low_q : fresh_high_q;
        FROM_LOW: fill_cell[p] = fifo_cell[0];
        default: fill_cell[p] = fifo_cell[1];
      endcase
    end
  end

  assign fifo_pop[0] = (from[0] == FROM_LOW) || (from[1] == FROM_LOW);
  assign fifo_pop[1] = (from[0] == FROM_HIGH) || (from[1] == FROM_HIGH);

  // Move cells between the ports once the lists are dry. A spare goes to a port left with
  // nothing, and a lone offered cell changes port every cycle it is not taken, so a port that
  // waits for a cell never waits on the other port's spare.
  logic  [1:0] give_spare;
  logic  [1:0] give_lone;
  logic  [1:0] receive;
  cell_t [1:0] receive_cell;

  for (genvar p = 0; p < 2; p++) begin : g_give
    assign give_spare[p] = spare_q[p] && !offer_q[1-p] && !fill[1-p];
    assign give_lone[p] = offer_q[p] && !spare_q[p] && !offer_q[1-p] && !fill[1-p] && !fill[p];
    assign receive[p] = give_spare[1-p] || (give_lone[1-p] && !take_i[1-p]);
    assign receive_cell[p] = give_spare[1-p] ? spare_cell_q[1-p] : offer_cell_q[1-p];
  end

  // Shift each port's cells, the late take only selecting
  for (genvar p = 0; p < 2; p++) begin : g_prefetch
    logic  keep_offer;
    logic  keep_spare;
    logic  incoming;
    cell_t incoming_cell;

    assign keep_offer = offer_q[p] && !take_i[p] && !give_lone[p];
    assign keep_spare = spare_q[p] && !give_spare[p];
    assign incoming = fill[p] || receive[p];
    assign incoming_cell = fill[p] ? fill_cell[p] : receive_cell[p];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        offer_q[p] <= 1'b0;
        spare_q[p] <= 1'b0;
      end else begin
        offer_q[p] <= keep_offer || keep_spare || incoming;
        spare_q[p] <= keep_offer && (keep_spare || incoming);
      end
    end

    always_ff @(posedge clk_i) begin
      if (!keep_offer) begin
        offer_cell_q[p] <= keep_spare ? spare_cell_q[p] : incoming_cell;
      end
      if (keep_offer && !keep_spare) begin
        spare_cell_q[p] <= incoming_cell;
      end
    end

    `GFH_ASSERT(spare_behind_offer, spare_q[p] |-> offer_q[p])
    `GFH_ASSERT(no_third_cell, !(keep_offer && keep_spare && incoming))
    `GFH_ASSERT(one_source, !(fill[p] && receive[p]))
  end

  assign offer_valid_o = offer_q;
  assign offer_cell_o  = offer_cell_q;
  assign return_o      = return_q;

  // Return a lone cell to the shorter list
  logic lone_high;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_q <= 1'b0;
    end else begin
      return_q <= free_i[0];
    end
  end

  always_ff @(posedge clk_i) begin
    return_cell_q <= free_cell_i[0];
  end

  assign lone_high    = fifo_count[1] < fifo_count[0];
  assign fifo_push[0] = return_q ? (free_i[1] || !lone_high) : (free_i[1] && !lone_high);
  assign fifo_push[1] = return_q ? (free_i[1] || lone_high) : (free_i[1] && lone_high);
  assign push_cell[0] = return_q ? return_cell_q : free_cell_i[1];
  assign push_cell[1] = free_i[1] ? free_cell_i[1] : return_cell_q;

  // Fresh count flags for each number of fresh cells taken, so the takes only select
  logic [1:0] fresh_takes;
  logic [2:0] fresh_many_after;
  logic [2:0] fresh_one_after;

  assign fresh_takes = 2'(from[0] == FROM_FRESH) + 2'(from[1] == FROM_FRESH);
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
      if (from[0] == FROM_FRESH) begin
        fresh_low_q <= fresh_low_q + 1'b1;
      end
      if (from[1] == FROM_FRESH) begin
        if (fresh_one_q) begin
          fresh_low_q <= fresh_low_q + 1'b1;
        end else begin
          fresh_high_q <= fresh_high_q - 1'b1;
        end
      end
      turn_q <= !turn_q;
    end
  end

  // Count every free cell, those fetched ahead and the one on its way back included
  assign free_count_o = fresh_q + fifo_count[0] + fifo_count[1] + count_t'(return_q) +
      count_t'(offer_q[0]) + count_t'(offer_q[1]) + count_t'(spare_q[0]) + count_t'(spare_q[1]);

  // Checks
  `GFH_ASSERT(take_offered, (take_i & ~offer_valid_o) == 2'b00)
  `GFH_ASSERT(never_over_full, 32'(free_count_o) <= HOLD_CELLS)
  `GFH_ASSERT(fresh_flags,
              {fresh_many_q, fresh_one_q} == {fresh_q >= count_t'(2), fresh_q == count_t'(1)})
  `GFH_ASSERT(two_offers_differ, offer_valid_o == 2'b11 |-> offer_cell_o[0] != offer_cell_o[1])
  `GFH_ASSERT(fill_wanted, (fill & ~want) == 2'b00)

endmodule
