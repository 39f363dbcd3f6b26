rtl/gfh_pkg.sv
rtl/common/gfh_rst_sync.sv
rtl/common/gfh_skid.sv
rtl/common/gfh_ram_1p.sv
rtl/common/gfh_ram_1r1w.sv
rtl/common/gfh_fifo.sv
rtl/common/gfh_lowest_index.sv
rtl/gfh_rx.sv
rtl/gfh_dgram_parse.sv
rtl/gfh_dgram_queue.sv
rtl/gfh_dgram_buffer.sv
rtl/gfh_dgram.sv
rtl/gfh_arb_slots.sv
rtl/gfh_arb_intake.sv
rtl/gfh_arb_buffer.sv
rtl/gfh_arb_claims.sv
rtl/gfh_arb_release.sv
rtl/gfh_arb_beats.sv
rtl/gfh_arb_skew.sv
rtl/gfh_arb_answer.sv
rtl/gfh_arb_line.sv
rtl/gfh_arb_replay.sv
rtl/gfh_arb.sv
rtl/gfh_seq_pkg.sv
rtl/gfh_seq_table_entries.sv
rtl/gfh_seq_table_compare.sv
rtl/gfh_seq_table_steps.sv
rtl/gfh_seq_table_query.sv
rtl/gfh_seq_table.sv
rtl/gfh_seq_offer.sv
rtl/gfh_seq_lost.sv
rtl/gfh_seq_compare.sv
rtl/gfh_seq_decide.sv
rtl/gfh_seq.sv
rtl/gfh_seq_relist.sv
rtl/gfh_arb_seq.sv
rtl/gfh_hold_banks.sv
rtl/gfh_hold_discard.sv
rtl/gfh_hold_drain.sv
rtl/gfh_hold_free.sv
rtl/gfh_hold_write.sv
rtl/gfh_hold.sv
rtl/gfh_merge_lane.sv
rtl/gfh_merge_record.sv
rtl/gfh_merge_steer.sv
rtl/gfh_merge_output.sv
rtl/gfh_merge_drain.sv
rtl/gfh_merge_next.sv
rtl/gfh_merge_store.sv
rtl/gfh_merge.sv
rtl/gfh_out.sv
rtl/gfh_axi.sv
rtl/gfh_spill_entry.sv
rtl/gfh_spill_front.sv
rtl/gfh_spill_pack.sv
rtl/gfh_spill_read.sv
rtl/gfh_spill_span.sv
rtl/gfh_spill_unpack.sv
rtl/gfh_spill_write.sv
rtl/gfh_spill.sv
rtl/gfh_rcv_tokens.sv
rtl/gfh_rcv_deadline.sv
rtl/gfh_rcv_timeout.sv
rtl/gfh_rcv_table.sv
rtl/gfh_rcv_reserve.sv
rtl/gfh_rcv_query.sv
rtl/gfh_rcv_issue.sv
rtl/gfh_rcv.sv
rtl/gfh_rply_release.sv
rtl/gfh_rply_u.sv
rtl/gfh_csr.sv
rtl/gfh_control.sv
rtl/gfh_core.sv
rtl/gfh_top_u.sv
