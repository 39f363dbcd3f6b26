// Skew between the lines

module gfh_arb_skew
  import gfh_pkg::*;
#(
    parameter int unsigned ProbeTimeout = 65535
) (
    input logic clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input stamp_t stamp_i,

    // Classification answers of both lines
    input logic   [1:0] claim_i,
    input logic   [1:0] copy_i,
    input seq_t   [1:0] seq_i,
    input stamp_t [1:0] stamp_sample_i,

    output logic    skew_valid_o,
    output source_e skew_line_o,
    output stamp_t  skew_o
);

  `include "gfh_assert.svh"

  logic         probe_valid_q;
  logic         probe_line_q;
  seq_t         probe_seq_q;
  stamp_t       probe_stamp_q;
  logic         probe_hit_q;
  stamp_t       skew_q;
  logic         probe_late_line_q;
  logic         copy_valid_q;
  logic   [1:0] copy_half_equal_q;
  stamp_t       copy_stamp_q;
  logic         copy_match;

  // Compare a copy with the probe in halves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_valid_q <= 1'b0;
    end else begin
      copy_valid_q <= probe_valid_q && copy_i[!probe_line_q];
    end
  end

  always_ff @(posedge clk_i) begin
    copy_half_equal_q[0] <= seq_i[!probe_line_q][SEQ_HALF-1:0] == probe_seq_q[SEQ_HALF-1:0];
    copy_half_equal_q[1] <= seq_i[!probe_line_q][SEQ_WIDTH-1:SEQ_HALF] ==
        probe_seq_q[SEQ_WIDTH-1:SEQ_HALF];
    copy_stamp_q <= stamp_sample_i[!probe_line_q];
  end

  assign copy_match = copy_valid_q && copy_half_equal_q == 2'b11;

  // Probe a first copy, then wait for its copy on the other line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_valid_q     <= 1'b0;
      probe_line_q      <= 1'b0;
      probe_seq_q       <= '0;
      probe_stamp_q     <= '0;
      probe_hit_q       <= 1'b0;
      skew_q            <= '0;
      probe_late_line_q <= 1'b0;
    end else begin
      probe_hit_q <= 1'b0;
      if (!probe_valid_q) begin
        if (|claim_i) begin
          probe_valid_q <= 1'b1;
          probe_line_q  <= !claim_i[0];
          probe_seq_q   <= claim_i[0] ? seq_i[0] : seq_i[1];
          probe_stamp_q <= claim_i[0] ? stamp_sample_i[0] : stamp_sample_i[1];
        end
      end else if (copy_match) begin
        probe_valid_q     <= 1'b0;
        probe_hit_q       <= 1'b1;
        skew_q            <= copy_stamp_q - probe_stamp_q;
        probe_late_line_q <= !probe_line_q;
      end else if ((stamp_i - probe_stamp_q) > stamp_t'(ProbeTimeout)) begin
        probe_valid_q <= 1'b0;
      end
    end
  end

  assign skew_valid_o = probe_hit_q;
  assign skew_line_o  = probe_late_line_q ? SRC_LINE_B : SRC_LINE_A;
  assign skew_o       = skew_q;

  // Checks
  `GFH_ASSERT(late_line_is_other, probe_hit_q |-> probe_late_line_q != probe_line_q)
  `GFH_ASSERT(hit_once, probe_hit_q |-> !$past(probe_hit_q))

endmodule
