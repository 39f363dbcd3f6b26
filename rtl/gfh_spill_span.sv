// Burst span at a ring address

module gfh_spill_span
  import gfh_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic       [DRAM_BURST_WIDTH-1:0] last_low_i,
    input  dram_word_t                        tail_i,
    input  dram_word_t                        addr_i,
    output logic       [  DRAM_BURST_WIDTH:0] span_o,
    output logic                              end_o
);

  `include "gfh_assert.svh"

  typedef logic [DRAM_BURST_WIDTH:0] span_t;

  span_t to_boundary;
  span_t to_end;
  logic [DRAM_BURST_WIDTH-1:0] end_low;
  logic near;
  span_t span_q;
  logic end_q;

  // Words to the next 256-byte boundary, which also keeps a burst inside 4 KiB
  assign to_boundary = span_t'(DRAM_BURST_BEATS) - span_t'(addr_i[DRAM_BURST_WIDTH-1:0]);

  // Words to the ring end, exact once the end is less than a burst away
  assign near = addr_i >= tail_i;
  assign end_low = last_low_i - addr_i[DRAM_BURST_WIDTH-1:0];
  assign to_end = {1'b0, end_low} + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_q <= '0;
      end_q  <= 1'b0;
    end else begin
      span_q <= (near && (to_end < to_boundary)) ? to_end : to_boundary;
      end_q  <= near && (to_end <= to_boundary);
    end
  end

  // A burst of the whole span ends at the ring's last word when end_o is set
  assign span_o = span_q;
  assign end_o  = end_q;

  `GFH_ASSERT(span_in_burst, span_q <= span_t'(DRAM_BURST_BEATS))

endmodule
