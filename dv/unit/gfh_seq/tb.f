rtl/gfh_pkg.sv
rtl/gfh_seq_table.sv
rtl/gfh_seq_offer.sv
rtl/gfh_seq_lost.sv
rtl/gfh_seq_pkg.sv
rtl/gfh_seq_compare.sv
rtl/gfh_seq_decide.sv
rtl/gfh_seq.sv
dv/unit/gfh_seq/tb_gfh_seq.sv
