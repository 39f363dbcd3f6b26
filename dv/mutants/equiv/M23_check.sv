// Nearest-entry choice of the gap table

module m23_check
  import gfh_pkg::*;
(
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input table_change_t                           change_i,
    input logic                                    undo_i,
    input logic                                    undo_clear_i,
    input fill_run_t     [          FILL_RUNS-1:0] undo_runs_i,
    input logic          [$clog2(FILL_RUNS+1)-1:0] undo_run_count_i,
    input logic                                    undo_cut_i,
    input logic                                    undo_immediate_i,
    input seq_t                                    undo_bound_i,
    input stamp_t                                  undo_stamp_i,
    input logic                                    init_i,
    input seq_t                                    init_next_i,
    input seq_t                                    init_head_i,
    input seq_t                                    next_i,
    input seq_t                                    head_i,
    input logic                                    head_moved_i,
    input logic                                    mark_valid_i,
    input gap_index_t                              mark_index_i,
    input logic                                    query_valid_i,
    input seq_range_t                              query_i,
    input logic                                    answer_ready_i
);

  gfh_seq_table u_table (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .change_i        (change_i),
      .undo_i          (undo_i),
      .undo_clear_i    (undo_clear_i),
      .undo_runs_i     (undo_runs_i),
      .undo_run_count_i(undo_run_count_i),
      .undo_cut_i      (undo_cut_i),
      .undo_immediate_i(undo_immediate_i),
      .undo_bound_i    (undo_bound_i),
      .undo_stamp_i    (undo_stamp_i),
      .init_i          (init_i),
      .init_next_i     (init_next_i),
      .init_head_i     (init_head_i),
      .next_i          (next_i),
      .head_i          (head_i),
      .head_moved_i    (head_moved_i),
      .mark_valid_i    (mark_valid_i),
      .mark_index_i    (mark_index_i),
      .mark_taken_o    (),
      .query_valid_i   (query_valid_i),
      .query_ready_o   (),
      .query_i         (query_i),
      .answer_valid_o  (),
      .answer_ready_i  (answer_ready_i),
      .answer_part_o   (),
      .answer_o        (),
      .answer_end_o    (),
      .gaps_o          (),
      .count_o         (),
      .edit_o          (),
      .grows_o         (),
      .busy_o          (),
      .changed_o       (),
      .events_o        ()
  );

  // Step codes of gfh_seq_table_steps
  localparam logic [4:0] StepRunApply = 5'd8;
  localparam logic [4:0] StepNearLow = 5'd9;
  localparam logic [4:0] StepNearApply = 5'd12;

  // Follow the writes of near_has_below_q since reset, on the same terms as gfh_seq_table_steps
  logic near_write;
  logic near_written_q;
  logic near_step;

  assign near_write = !init_i && !undo_i && (u_table.u_steps.step_q == StepRunApply) &&
      !(u_table.u_steps.touch_any_q && u_table.u_steps.more_q) && !u_table.u_steps.touch_any_q &&
      (u_table.u_steps.count_i == (GAP_INDEX_WIDTH + 1)'(GAP_ENTRIES));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      near_written_q <= 1'b0;
    end else if (near_write) begin
      near_written_q <= 1'b1;
    end
  end

  assign near_step = (u_table.u_steps.step_q >= StepNearLow) &&
      (u_table.u_steps.step_q <= StepNearApply);

  // Check that the nearest-entry steps, where near_has_below_q is read, follow a write of it
  always_comb begin
    if (rst_ni) begin
      if (near_step) begin
        assert (near_written_q);
      end
    end
  end

endmodule
