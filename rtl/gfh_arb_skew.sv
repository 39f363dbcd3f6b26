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

    // Messages of both lines as they leave their decoders, with their arrival stamps
    input logic   [1:0] arrival_i,
    input seq_t   [1:0] arrival_seq_i,
    input stamp_t [1:0] arrival_stamp_i,

    output logic    skew_valid_o,
    output source_e skew_line_o,
    output stamp_t  skew_o
);

  `include "gfh_assert.svh"

  function automatic logic seq_after(seq_half_t own, seq_half_t other);
    seq_half_t distance;
    distance = own - other;
    return distance != '0 && !distance[SEQ_HALF-1];
  endfunction

  logic      [1:0] arrived_q;
  seq_t      [1:0] arrived_seq_q;
  stamp_t    [1:0] arrived_stamp_q;
  logic      [1:0] last_valid_q;
  seq_half_t [1:0] last_seq_q;
  logic            probe_valid_q;
  logic            probe_line_q;
  seq_t            probe_seq_q;
  stamp_t          probe_stamp_q;
  logic            hit_q;
  stamp_t          hit_stamp_a_q;
  stamp_t          hit_stamp_b_q;
  logic            skew_valid_q;
  logic            skew_late_b_q;
  stamp_t          skew_q;

  // Take the arrivals into registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q <= '0;
    end else begin
      arrived_q <= arrival_i;
    end
  end

  always_ff @(posedge clk_i) begin
    arrived_seq_q   <= arrival_seq_i;
    arrived_stamp_q <= arrival_stamp_i;
  end

  // Weigh each arrival against the probe and against the other line's last arrival
  // A message is sampled only while the other line has not passed its sequence, so the probe
  // never waits for a copy that has already gone by.
  logic [1:0] ahead;
  logic       pair;
  logic       match;
  logic       expired;

  for (genvar line = 0; line < 2; line++) begin : g_ahead
    assign ahead[line] = arrived_q[line] && (!last_valid_q[1-line] ||
        seq_after(arrived_seq_q[line][SEQ_HALF-1:0], last_seq_q[1-line]));
  end

  assign pair = arrived_q == 2'b11 && arrived_seq_q[0] == arrived_seq_q[1];
  assign match = arrived_q[!probe_line_q] && arrived_seq_q[!probe_line_q] == probe_seq_q;
  assign expired = (stamp_i - probe_stamp_q) > stamp_t'(ProbeTimeout);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q  <= '0;
      last_seq_q    <= '0;
      probe_valid_q <= 1'b0;
      probe_line_q  <= 1'b0;
      probe_seq_q   <= '0;
      probe_stamp_q <= '0;
      hit_q         <= 1'b0;
      hit_stamp_a_q <= '0;
      hit_stamp_b_q <= '0;
    end else begin
      // Follow the last arrival of each line
      for (int line = 0; line < 2; line++) begin
        if (arrived_q[line]) begin
          last_valid_q[line] <= 1'b1;
          last_seq_q[line]   <= arrived_seq_q[line][SEQ_HALF-1:0];
        end
      end

      // End the probe on the other line's copy, or open one on a message ahead of the other line
      hit_q <= 1'b0;
      if (probe_valid_q) begin
        if (match) begin
          probe_valid_q <= 1'b0;
          hit_q         <= 1'b1;
          hit_stamp_a_q <= probe_line_q ? arrived_stamp_q[0] : probe_stamp_q;
          hit_stamp_b_q <= probe_line_q ? probe_stamp_q : arrived_stamp_q[1];
        end else if (expired) begin
          probe_valid_q <= 1'b0;
        end
      end else if (pair) begin
        hit_q         <= 1'b1;
        hit_stamp_a_q <= arrived_stamp_q[0];
        hit_stamp_b_q <= arrived_stamp_q[1];
      end else if (|ahead) begin
        probe_valid_q <= 1'b1;
        probe_line_q  <= !ahead[0];
        probe_seq_q   <= ahead[0] ? arrived_seq_q[0] : arrived_seq_q[1];
        probe_stamp_q <= ahead[0] ? arrived_stamp_q[0] : arrived_stamp_q[1];
      end
    end
  end

  // Subtract the earlier stamp from the later, line B counting as later on equal stamps
  stamp_t b_less_a;
  stamp_t a_less_b;

  assign b_less_a = hit_stamp_b_q - hit_stamp_a_q;
  assign a_less_b = hit_stamp_a_q - hit_stamp_b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skew_valid_q  <= 1'b0;
      skew_late_b_q <= 1'b0;
      skew_q        <= '0;
    end else begin
      skew_valid_q <= hit_q;
      if (hit_q) begin
        skew_late_b_q <= !b_less_a[STAMP_WIDTH-1];
        skew_q        <= b_less_a[STAMP_WIDTH-1] ? a_less_b : b_less_a;
      end
    end
  end

  assign skew_valid_o = skew_valid_q;
  assign skew_line_o  = skew_late_b_q ? SRC_LINE_B : SRC_LINE_A;
  assign skew_o       = skew_q;

  // Checks
  `GFH_ASSERT(skew_not_negative, skew_valid_q |-> !skew_q[STAMP_WIDTH-1])
  `GFH_ASSERT(hit_closes_probe, hit_q |-> !probe_valid_q)

endmodule
