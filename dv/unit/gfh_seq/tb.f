rtl/gfh_pkg.sv
rtl/common/gfh_lowest_index.sv
rtl/gfh_seq_table.sv
rtl/gfh_seq_offer.sv
rtl/gfh_seq_lost.sv
rtl/gfh_seq.sv
dv/unit/gfh_seq/tb_gfh_seq.sv
