// Relist of refused sequences and DRAM error ranges

module gfh_seq_relist
  import gfh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // What the stores could not keep
    input logic refuse_valid_i,
    input seq_t refuse_seq_i,
    input logic dram_error_valid_i,
    input seq_t dram_error_first_i,
    input seq_t dram_error_last_i,

    // Ranges to list again in the gap table
    output logic       relist_valid_o,
    input  logic       relist_ready_i,
    output seq_range_t relist_o,
    output logic       relist_immediate_o,

    // Restart and hurry of the offer and loss units
    input  logic       init_valid_i,
    input  logic       leave_i,
    input  logic [1:0] line_up_i,
    output logic       restart_o,
    output logic       hurry_o
);

  `include "gfh_assert.svh"

  // Restart on an adoption or a leave, and hurry while a line is down
  assign restart_o = init_valid_i || leave_i;
  assign hurry_o   = line_up_i != 2'b11;

  // Ranges to list again. Refusals come as single sequences at message rate, so a run of
  // consecutive ones is gathered into one range before it queues for the sequencer.
  localparam int unsigned Half = SEQ_WIDTH / 2;
  localparam int unsigned RelistDepth = 8;

  logic                  refuse_q;
  seq_t                  refuse_seq_q;
  logic                  refuse_carry_q;
  logic       [Half-1:0] refuse_plus_low_q;
  logic       [Half-1:0] refuse_plus_high_q;
  logic                  run_q;
  seq_range_t            run_range_q;
  seq_t                  run_after_q;
  logic       [     2:0] run_idle_q;
  logic                  run_extend;
  logic                  run_flush;
  logic                  push_valid;
  logic                  push_ready;
  seq_range_t            push_range;
  logic                  dram_pending_q;
  seq_range_t            dram_range_q;

  // Work out seq + 1 in halves while the refusal waits a cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refuse_q <= 1'b0;
    end else begin
      refuse_q <= refuse_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    refuse_seq_q <= refuse_seq_i;
    {refuse_carry_q, refuse_plus_low_q} <= {1'b0, refuse_seq_i[Half-1:0]} + 1'b1;
    refuse_plus_high_q <= refuse_seq_i[SEQ_WIDTH-1:Half] + 1'b1;
  end

  // Grow the run, or flush it when the next refusal does not follow on or the run goes quiet
  assign run_extend = refuse_q && run_q && refuse_seq_q == run_after_q;
  assign run_flush  = run_q && ((refuse_q && !run_extend) || run_idle_q == '1);
  assign push_valid = run_flush || dram_pending_q;
  assign push_range = run_flush ? run_range_q : dram_range_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q          <= 1'b0;
      run_idle_q     <= '0;
      dram_pending_q <= 1'b0;
    end else begin
      if (dram_error_valid_i) begin
        dram_pending_q <= 1'b1;
      end else if (dram_pending_q && !run_flush && push_ready) begin
        dram_pending_q <= 1'b0;
      end
      if (refuse_q && (!run_q || run_extend || (run_flush && push_ready))) begin
        run_q      <= 1'b1;
        run_idle_q <= '0;
      end else if (run_flush && push_ready) begin
        run_q <= 1'b0;
      end else if (run_q && run_idle_q != '1) begin
        run_idle_q <= run_idle_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dram_error_valid_i) begin
      dram_range_q.first <= dram_error_first_i;
      dram_range_q.last  <= dram_error_last_i;
    end
    if (refuse_q && (!run_q || run_extend || (run_flush && push_ready))) begin
      if (!run_extend) run_range_q.first <= refuse_seq_q;
      run_range_q.last <= refuse_seq_q;
      run_after_q <= {
        refuse_carry_q ? refuse_plus_high_q : refuse_seq_q[SEQ_WIDTH-1:Half], refuse_plus_low_q
      };
    end
  end

  // A DRAM error range may be requested at once, a refused one waits like any gap
  gfh_fifo #(
      .WIDTH($bits(seq_range_t) + 1),
      .DEPTH(RelistDepth)
  ) u_relist (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push_valid),
      .in_ready_o (push_ready),
      .in_data_i  ({!run_flush, push_range}),
      .out_valid_o(relist_valid_o),
      .out_ready_i(relist_ready_i),
      .out_data_o ({relist_immediate_o, relist_o}),
      .count_o    ()
  );

  // Checks
  `GFH_ASSERT(refusal_kept, refuse_q && run_q && !run_extend |-> run_flush && push_ready)
  `GFH_ASSERT(dram_error_kept, dram_error_valid_i |-> !dram_pending_q)

endmodule
