// Hold cell reservation

module gfh_rcv_reserve
  import gfh_pkg::*;
#(
    parameter int unsigned ENTRIES = OUTSTANDING,
    parameter int unsigned SEEN = 3,
    parameter int unsigned CELL_WIDTH = $clog2(HOLD_CELLS + 1),
    parameter int unsigned RESERVE_WIDTH = COUNT_WIDTH + $clog2(ENTRIES) + 1,
    parameter int unsigned WINDOW_WIDTH = 15
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       cancel_i,
    input  logic   [   CELL_WIDTH-1:0] hold_free_cells_i,
    input  logic     [       SEEN-1:0] seen_valid_i,
    input  msg_len_t [       SEEN-1:0] seen_len_i,
    input  logic   [      ENTRIES-1:0] in_flight_i,
    input  logic   [      ENTRIES-1:0] fill_hit_i,
    input  logic   [      ENTRIES-1:0] req_end_i,
    input  count_t [      ENTRIES-1:0] pending_i,
    input  logic                       reserve_valid_i,
    input  count_t                     reserve_count_i,
    output logic   [RESERVE_WIDTH-1:0] admission_o,
    output logic   [   CELL_WIDTH-1:0] reach_o
);

  `include "gfh_assert.svh"

  localparam int unsigned StepWidth = $clog2(CELL_WIDTH + 1);

  typedef logic [MSG_CELLS_WIDTH-1:0] cells_t;

  // Cells of the largest message seen lately. The figure is the larger of the maximum of the
  // current window and that of the last window that saw a message, so it follows the feed down
  // within two windows and keeps its value while nothing arrives. Before the first message it
  // stands at one cell.
  logic   [        SEEN-1:0] seen_q;
  cells_t [        SEEN-1:0] seen_cells_q;
  cells_t                    largest_q;
  cells_t                    recent_q;
  cells_t                    figure_q;
  logic   [WINDOW_WIDTH-1:0] window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q       <= '0;
      seen_cells_q <= '0;
      largest_q    <= '0;
      recent_q     <= '0;
      figure_q     <= cells_t'(1);
      window_q     <= '0;
    end else begin
      cells_t largest;
      for (int source = 0; source < SEEN; source++) begin
        seen_q[source] <= seen_valid_i[source];
        seen_cells_q[source] <= msg_cells(seen_len_i[source]);
      end

      // Start a new window, keeping the last one that saw a message
      window_q <= window_q + WINDOW_WIDTH'(1);
      largest = largest_q;
      if (window_q == '1) begin
        if (largest_q != '0) recent_q <= largest_q;
        largest = '0;
      end
      for (int source = 0; source < SEEN; source++) begin
        if (seen_q[source] && seen_cells_q[source] > largest) largest = seen_cells_q[source];
      end
      largest_q <= largest;

      if (largest_q == '0 && recent_q == '0) figure_q <= cells_t'(1);
      else figure_q <= (largest_q > recent_q) ? largest_q : recent_q;
    end
  end

  // Messages of the figure that the whole of hold takes
  function automatic logic [CELL_WIDTH-1:0] hold_messages(cells_t cells);
    logic [CELL_WIDTH-1:0] messages;
    messages = CELL_WIDTH'(HOLD_CELLS);
    for (int size = 2; size < 2 ** MSG_CELLS_WIDTH; size++) begin
      if (cells == cells_t'(size)) messages = CELL_WIDTH'(HOLD_CELLS / size);
    end
    return messages;
  endfunction

  logic [CELL_WIDTH-1:0] reach_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reach_q <= CELL_WIDTH'(HOLD_CELLS);
    else reach_q <= hold_messages(figure_q);
  end

  assign reach_o = reach_q;

  // Messages of the figure that the free cells hold, one quotient bit a cycle. The free cells
  // are sampled every 12 cycles, so the room lags hold by up to 24 cycles. In that time hold
  // takes cells only for a message or two of the largest size.
  logic [     CELL_WIDTH-1:0] dividend_q;
  logic [     CELL_WIDTH-1:0] free_q;
  cells_t                     divisor_q;
  cells_t                     remainder_q;
  logic [     CELL_WIDTH-1:0] quotient_q;
  logic [      StepWidth-1:0] step_q;
  logic [     CELL_WIDTH-1:0] room_q;
  logic [  MSG_CELLS_WIDTH:0] partial;
  logic                       take;

  assign partial = {remainder_q, dividend_q[CELL_WIDTH-1]};
  assign take = partial >= (MSG_CELLS_WIDTH + 1)'(divisor_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dividend_q  <= '0;
      free_q      <= '0;
      divisor_q   <= cells_t'(1);
      remainder_q <= '0;
      quotient_q  <= '0;
      step_q      <= StepWidth'(CELL_WIDTH);
      room_q      <= '0;
    end else if (step_q == StepWidth'(CELL_WIDTH)) begin
      room_q      <= quotient_q;
      dividend_q  <= hold_free_cells_i;
      free_q      <= hold_free_cells_i;
      divisor_q   <= figure_q;
      remainder_q <= '0;
      quotient_q  <= '0;
      step_q      <= '0;
    end else begin
      remainder_q <= take ? cells_t'(partial - (MSG_CELLS_WIDTH + 1)'(divisor_q)) :
          cells_t'(partial);
      quotient_q <= {quotient_q[CELL_WIDTH-2:0], take};
      dividend_q <= dividend_q << 1;
      step_q <= step_q + StepWidth'(1);
    end
  end

  // Messages reserved by the requests in flight. Releases are summed over two stages, so the
  // reservation errs high for a few cycles.
  count_t                     entry_release_q[ENTRIES];
  logic   [RESERVE_WIDTH-1:0] release_q;
  count_t                     reserve_q;
  logic   [RESERVE_WIDTH-1:0] reserved_q;
  logic   [  RESERVE_WIDTH:0] reserved_sum;
  logic   [RESERVE_WIDTH-1:0] admission_q;

  assign reserved_sum = {1'b0, reserved_q} + (RESERVE_WIDTH + 1)'(reserve_q) - {1'b0, release_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q   <= '0;
      reserve_q   <= '0;
      reserved_q  <= '0;
      admission_q <= '0;
      for (int entry = 0; entry < ENTRIES; entry++) entry_release_q[entry] <= '0;
    end else begin
      logic [RESERVE_WIDTH-1:0] released;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        entry_release_q[entry] <= '0;
        if (req_end_i[entry]) begin
          entry_release_q[entry] <= pending_i[entry];
        end else if (in_flight_i[entry] && fill_hit_i[entry] && pending_i[entry] != '0) begin
          entry_release_q[entry] <= count_t'(1);
        end
      end

      // Sum the releases
      released = '0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        released += RESERVE_WIDTH'(entry_release_q[entry]);
      end
      release_q <= released;
      reserve_q <= reserve_valid_i ? reserve_count_i : '0;
      reserved_q <= reserved_sum[RESERVE_WIDTH] ? '0 : reserved_sum[RESERVE_WIDTH-1:0];
      admission_q <= (RESERVE_WIDTH'(room_q) > reserved_q) ? RESERVE_WIDTH'(room_q) - reserved_q :
          '0;

      if (cancel_i) begin
        release_q  <= '0;
        reserve_q  <= '0;
        reserved_q <= '0;
        for (int entry = 0; entry < ENTRIES; entry++) entry_release_q[entry] <= '0;
      end
    end
  end

  assign admission_o = admission_q;

  // Assertions
  `GFH_ASSERT(FigureKnown, figure_q != '0)
  `GFH_ASSERT(
      RoomExact,
      step_q == StepWidth'(CELL_WIDTH) |->
          32'(quotient_q) * 32'(divisor_q) <= 32'(free_q) &&
          32'(quotient_q + 1'b1) * 32'(divisor_q) > 32'(free_q))
  `GFH_ASSERT(AdmissionWithinRoom, admission_q <= RESERVE_WIDTH'($past(room_q)))

endmodule
