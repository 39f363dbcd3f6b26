// Hold cell reservation

module gfh_rcv_reserve
  import gfh_pkg::*;
#(
    parameter int unsigned ENTRIES = OUTSTANDING,
    parameter int unsigned CELL_WIDTH = $clog2(HOLD_CELLS + 1),
    parameter int unsigned RESERVE_WIDTH = COUNT_WIDTH + $clog2(ENTRIES) + 1
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       cancel_i,
    input  logic   [   CELL_WIDTH-1:0] hold_free_cells_i,
    input  logic   [      ENTRIES-1:0] in_flight_i,
    input  logic   [      ENTRIES-1:0] fill_hit_i,
    input  logic   [      ENTRIES-1:0] req_end_i,
    input  count_t [      ENTRIES-1:0] pending_i,
    input  logic                       reserve_valid_i,
    input  count_t                     reserve_count_i,
    output logic   [RESERVE_WIDTH-1:0] admission_o
);

  `include "gfh_assert.svh"

  // Hold cells reserved for the messages still owed by requests in flight. Releases are summed
  // over two stages, so the reservation errs high for a few cycles.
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
      admission_q <= (RESERVE_WIDTH'(hold_free_cells_i) > reserved_q) ?
          RESERVE_WIDTH'(hold_free_cells_i) - reserved_q : '0;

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
  `GFH_ASSERT(AdmissionWithinFree, admission_q <= RESERVE_WIDTH'($past(hold_free_cells_i)))

endmodule
