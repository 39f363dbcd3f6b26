rtl/gfh_pkg.sv
rtl/common/gfh_ram_1r1w.sv
rtl/common/gfh_ram_1p.sv
rtl/common/gfh_fifo.sv
rtl/common/gfh_skid.sv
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
rtl/common/gfh_lowest_index.sv
rtl/gfh_seq_pkg.sv
rtl/gfh_seq_table_entries.sv
rtl/gfh_seq_table_compare.sv
rtl/gfh_seq_table_steps.sv
rtl/gfh_seq_table_query.sv
rtl/gfh_seq_table.sv
rtl/gfh_seq_compare.sv
rtl/gfh_seq_decide.sv
rtl/gfh_seq.sv
dv/unit/gfh_arb/tb_gfh_seq_stub.sv
dv/unit/gfh_arb/tb_gfh_arb.sv
