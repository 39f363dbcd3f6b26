// Request token bucket

module gfh_rcv_tokens
  import gfh_pkg::*;
#(
    parameter int unsigned TOKEN_WIDTH = COUNT_WIDTH + 1
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic   [           15:0] tick_cycles_i,
    input  logic   [           15:0] pace_rate_i,
    input  logic   [           15:0] pace_burst_i,
    input  logic                     debit_valid_i,
    input  count_t                   debit_count_i,
    output logic                     tick_o,
    output logic   [TOKEN_WIDTH-1:0] tokens_o
);

  `include "gfh_assert.svh"

  logic   [           15:0] tick_count_q;
  logic   [           15:0] tick_count_d;
  logic                     tick_q;
  logic   [TOKEN_WIDTH-1:0] tokens_q;
  logic   [TOKEN_WIDTH-1:0] tokens_d;
  count_t                   debit_q;

  // The debit lands a cycle after the request is taken, before the next count is decided
  always_comb begin
    tokens_d = tokens_q - TOKEN_WIDTH'(debit_q) + (tick_q ? TOKEN_WIDTH'(pace_rate_i) : '0);
    if (tokens_d > TOKEN_WIDTH'(pace_burst_i)) tokens_d = TOKEN_WIDTH'(pace_burst_i);
  end

  // Register the tick, so it is high in the last cycle of each period. A length of zero stops it.
  assign tick_count_d = (tick_cycles_i == '0 || tick_q) ? '0 : tick_count_q + 16'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_count_q <= '0;
      tick_q       <= 1'b0;
      tokens_q     <= '0;
      debit_q      <= '0;
    end else begin
      tick_count_q <= tick_count_d;
      tick_q <= tick_cycles_i != '0 && tick_count_d >= tick_cycles_i - 16'd1;
      debit_q <= debit_valid_i ? debit_count_i : '0;
      tokens_q <= tokens_d;
    end
  end

  assign tick_o   = tick_q;
  assign tokens_o = tokens_q;

  // Assertions
  `GFH_ASSERT(TokensWithinBurst, tokens_q <= TOKEN_WIDTH'(pace_burst_i) || $changed(pace_burst_i))
  `GFH_ASSERT(DebitCovered, debit_valid_i |-> TOKEN_WIDTH'(debit_count_i) <= tokens_q)
  `GFH_ASSERT(TickZeroStops, $past(tick_cycles_i) == '0 |-> !tick_q)

endmodule
