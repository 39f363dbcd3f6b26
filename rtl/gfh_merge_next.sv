// Merge next sequence

module gfh_merge_next
  import gfh_pkg::*;
#(
    // Values next can take: join, rejoin, jump, retract, step and stay
    localparam int unsigned NextValues = 6
) (
    input  logic                       clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                       step_i,
    // Loads, highest priority first
    input  logic                       join_i,
    input  seq_t                       join_first_i,
    input  logic                       rejoin_i,
    input  seq_t                       new_first_i,
    input  seq_half_t                  new_plus_i,
    input  seq_half_t                  new_minus_i,
    input  logic                       jump_i,
    input  seq_t                       jump_value_i,
    input  seq_half_t                  jump_plus_i,
    input  seq_half_t                  jump_minus_i,
    input  logic                       retract_i,
    // Show the retract's first sequence on out_o ahead of its load
    input  logic                       back_i,
    input  seq_t                       retract_first_i,
    input  seq_half_t                  retract_plus_i,
    input  seq_half_t                  retract_minus_i,
    // Registered next_o, the new session's first sequence while the old one drains
    input  logic                       draining_d_i,
    input  seq_t                       new_first_d_i,
    // Compares of a sequence against every value next can take, and the value it takes. The
    // taker picks the compare, so synthesis cannot move the late step into the compare.
    input  seq_t                       match_seq_d_i,
    output logic      [NextValues-1:0] match_each_o,
    output logic      [NextValues-1:0] match_pick_o,
    output seq_t                       out_o,
    output seq_t                       next_o,
    output seq_half_t                  next_hi_plus_o,
    output seq_half_t                  next_hi_minus_o
);

  `include "gfh_assert.svh"

  seq_t      next_q;
  seq_half_t next_hi_plus_q;
  seq_half_t next_hi_minus_q;
  logic      load;
  seq_t      load_value;
  seq_half_t load_hi_plus;
  seq_half_t load_hi_minus;
  seq_half_t join_hi;
  seq_t      next_d;
  (* keep *) seq_t next_up;
  (* keep *) seq_half_t next_hi_up;
  seq_t      out_q;

  assign join_hi = join_first_i[SEQ_WIDTH-1:SEQ_HALF];
  assign load = join_i || rejoin_i || retract_i || jump_i;

  // Pick the load value
  always_comb begin
    if (join_i) begin
      load_value    = join_first_i;
      load_hi_plus  = join_hi + 1'b1;
      load_hi_minus = join_hi - 1'b1;
    end else if (rejoin_i) begin
      load_value    = new_first_i;
      load_hi_plus  = new_plus_i;
      load_hi_minus = new_minus_i;
    end else if (jump_i) begin
      load_value    = jump_value_i;
      load_hi_plus  = jump_plus_i;
      load_hi_minus = jump_minus_i;
    end else begin
      load_value    = retract_first_i;
      load_hi_plus  = retract_plus_i;
      load_hi_minus = retract_minus_i;
    end
  end

  // Step in halves, with the high half's neighbours kept ready. The sums are kept as nets, so
  // that synthesis cannot fold the late step into their carry chains.
  always_comb begin
    next_up = next_q;
    if (&next_q[SEQ_HALF-1:0]) begin
      next_up = {next_hi_plus_q, {SEQ_HALF{1'b0}}};
    end else begin
      next_up[SEQ_HALF-1:0] = next_q[SEQ_HALF-1:0] + 1'b1;
    end
  end

  assign next_hi_up = next_hi_plus_q + 1'b1;

  always_comb begin
    next_d = next_q;
    if (load) begin
      next_d = load_value;
    end else if (step_i) begin
      next_d = next_up;
    end
  end

  // Compare against every value next can take
  assign match_each_o = {
    match_seq_d_i == join_first_i,
    match_seq_d_i == new_first_i,
    match_seq_d_i == jump_value_i,
    match_seq_d_i == retract_first_i,
    match_seq_d_i == next_up,
    match_seq_d_i == next_q
  };

  // Name the value next takes
  assign match_pick_o = {
    join_i,
    !join_i && rejoin_i,
    !join_i && !rejoin_i && jump_i,
    !join_i && !rejoin_i && !jump_i && retract_i,
    !load && step_i,
    !load && !step_i
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q          <= '0;
      next_hi_plus_q  <= seq_half_t'(1);
      next_hi_minus_q <= '1;
      out_q           <= '0;
    end else begin
      next_q <= next_d;
      out_q  <= draining_d_i ? new_first_d_i : (back_i && !join_i) ? retract_first_i : next_d;
      if (load) begin
        next_hi_plus_q  <= load_hi_plus;
        next_hi_minus_q <= load_hi_minus;
      end else if (step_i && (&next_q[SEQ_HALF-1:0])) begin
        next_hi_plus_q  <= next_hi_up;
        next_hi_minus_q <= next_q[SEQ_WIDTH-1:SEQ_HALF];
      end
    end
  end

  assign out_o = out_q;
  assign next_o = next_q;
  assign next_hi_plus_o = next_hi_plus_q;
  assign next_hi_minus_o = next_hi_minus_q;

  // Checks
  `GFH_ASSERT(
      halves_follow,
      (next_hi_plus_q == next_q[SEQ_WIDTH-1:SEQ_HALF] + 1'b1) && (next_hi_minus_q == next_q[SEQ_WIDTH-1:SEQ_HALF] - 1'b1))
  `GFH_ASSERT_KNOWN(next_known, next_q)

endmodule
