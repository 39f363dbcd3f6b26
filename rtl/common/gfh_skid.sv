// Skid buffer

module gfh_skid
  import gfh_pkg::*;
#(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [WIDTH-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_data_o
);

  `include "gfh_assert.svh"

  logic             out_valid_q;
  logic [WIDTH-1:0] out_data_q;
  logic             spare_valid_d;
  logic             spare_valid_q;
  logic [WIDTH-1:0] spare_data_q;
  logic             in_ready_q;
  logic             in_take;
  logic             out_take;
  logic             out_load;

  assign in_ready_o    = in_ready_q;
  assign in_take       = in_valid_i && in_ready_o;
  assign out_take      = out_valid_q && out_ready_i;
  assign out_load      = out_take || !out_valid_q;
  assign out_valid_o   = out_valid_q;
  assign out_data_o    = out_data_q;

  // Park a beat in the spare register when the output is blocked
  assign spare_valid_d = out_load ? 1'b0 : (spare_valid_q || in_take);

  // Register ready so that it stays low in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q   <= 1'b0;
      spare_valid_q <= 1'b0;
      in_ready_q    <= 1'b0;
    end else begin
      if (out_load) begin
        out_valid_q <= spare_valid_q || in_take;
      end
      spare_valid_q <= spare_valid_d;
      in_ready_q    <= !spare_valid_d;
    end
  end

  // Move payload
  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_data_q <= spare_valid_q ? spare_data_q : in_data_i;
    end
    if (in_take && out_valid_q && !out_ready_i) begin
      spare_data_q <= in_data_i;
    end
  end

  // Checks
  `GFH_ASSERT_HANDSHAKE(in_stable, in_valid_i, in_ready_o, in_data_i)
  `GFH_ASSERT_HANDSHAKE(out_stable, out_valid_o, out_ready_i, out_data_o)
  `GFH_ASSERT(spare_only_when_full, spare_valid_q |-> out_valid_q)
  `GFH_ASSERT(no_overflow, in_ready_o |-> !spare_valid_q)
  `GFH_ASSERT_KNOWN(out_valid_known, out_valid_o)

endmodule
