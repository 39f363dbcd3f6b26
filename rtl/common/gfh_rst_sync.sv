// Reset synchronizer

module gfh_rst_sync
  import gfh_pkg::*;
(
    input  logic clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic rst_no
);

  `include "gfh_assert.svh"

  logic [1:0] sync_q;

  // Assert at once, release after two edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

  // Checks
  `GFH_ASSERT(release_in_order, $rose(rst_no) |-> $past(sync_q[0]))
  `GFH_ASSERT(no_early_release, $rose(rst_no) |-> $past(rst_ni, 2))

endmodule
