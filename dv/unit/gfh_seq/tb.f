rtl/gfh_pkg.sv
rtl/common/gfh_lowest_index.sv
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
dv/unit/gfh_seq/tb_gfh_seq.sv
