// Property checks bound into the units

`include "sva/gfh_sva_pacing.svh"
`include "sva/gfh_sva_switch.svh"
`include "sva/gfh_sva_order.svh"
`include "sva/gfh_sva_merge_env.svh"
`include "sva/gfh_sva_once.svh"
`include "sva/gfh_sva_offer.svh"
`include "sva/gfh_sva_owner.svh"

bind gfh_rcv gfh_sva_pacing #(
    .ENTRIES(ENTRIES)
) u_sva_pacing (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .cfg_i      (cfg_i),
    .req_valid_i(req_valid_o),
    .req_ready_i(req_ready_i),
    .req_i      (req_o),
    .tick_i     (tick_q),
    .in_flight_i(in_flight_o)
);

bind gfh_rcv gfh_sva_owner #(
    .ENTRIES(ENTRIES)
) u_sva_owner (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .valid_i       (valid),
    .in_flight_i   (in_flight),
    .req_first_i   (req_first),
    .req_last_i    (req_last),
    .req_count_i   (req_count),
    .low_valid_i   (low_valid),
    .low_first_i   (low_first),
    .low_last_i    (low_last),
    .high_valid_i  (u_table.high_valid_q),
    .high_first_i  (u_table.high_first_q),
    .high_last_i   (u_table.high_last_q),
    .lost_pending_i(lost_pending),
    .issue_owns_i  (issue_owns)
);

bind gfh_merge gfh_sva_switch u_sva_switch (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .mode_i      (mode_o),
    .next_i      (next_o),
    .live_valid_i(live_valid_i),
    .live_ready_i(live_ready_o),
    .live_i      (live_i),
    .gaps_empty_i(gaps_empty_i),
    .hold_empty_i(hold_empty_i),
    .spill_held_i(spill_held_q != '0),
    .out_valid_i (out_valid_o),
    .out_i       (out_o)
);

bind gfh_core gfh_sva_order u_sva_order (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .out_tdata_i (out_tdata_o),
    .out_tvalid_i(out_tvalid_o),
    .out_tlast_i (out_tlast_o),
    .out_tuser_i (out_tuser_o),
    .out_tready_i(out_tready_i)
);

bind gfh_merge gfh_sva_merge_env u_sva_merge_env (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .join_i            (join_i),
    .change_i          (change_i),
    .leave_i           (leave_i),
    .join_first_i      (join_first_i),
    .idle_i            (idle_o),
    .draining_i        (draining_o),
    .head_i            (head_i),
    .session_valid_i   (session_valid_i),
    .session_ready_i   (session_ready_o),
    .session_i         (session_i),
    .loss_valid_i      (loss_valid_i),
    .loss_ready_i      (loss_ready_o),
    .loss_i            (loss_i),
    .spill_loss_valid_i(spill_loss_valid_i),
    .live_valid_i      (live_valid_i),
    .frame_valid_i     (frame_valid_i),
    .hold_drain_valid_i(hold_drain_valid_i),
    .spill_rd_valid_i  (spill_rd_valid_i),
    .replay_valid_i    (replay_valid_i),
    .out_valid_i       (out_valid_o),
    .out_i             (out_o)
);

bind gfh_seq gfh_sva_once u_sva_once (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .query_valid_i (query_valid_i),
    .query_in_i    (query_i),
    .held_i        (held_q),
    .kill_i        (kill_q),
    .query_i       (query_q),
    .result_i      (result),
    .init_valid_i  (init_valid_i),
    .init_next_i   (init_next_i),
    .leave_i       (leave_i),
    .next_i        (next_i),
    .next_skip_i   (next_skip_i),
    .head_i        (head_q),
    .gaps_i        (table_gaps),
    .relist_i      (relist),
    .relist_range_i(relist_i),
    .fail_i        (fail),
    .commit_i      (commit),
    .open_valid_i  (open_valid_q),
    .open_line_i   (open_line_q)
);

bind gfh_arb_seq gfh_sva_offer u_sva_offer (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cfg_i        (cfg_i),
    .init_valid_i (init_valid_i || leave_i),
    .next_i       (next_i),
    .gaps_i       (gaps),
    .near_i       (near),
    .edit_i       (table_edit),
    .moved_down_i (moved_down),
    .moved_up_i   (moved_up),
    .renewed_i    (renewed),
    .stamp_i      (stamp),
    .mark_valid_i (mark_valid),
    .mark_index_i (mark_index),
    .mark_taken_i (mark_taken),
    .offer_valid_i(offer_valid_o)
);
