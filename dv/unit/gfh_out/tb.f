rtl/gfh_pkg.sv
rtl/common/gfh_ram_1r1w.sv
rtl/common/gfh_fifo.sv
rtl/gfh_out.sv
dv/unit/gfh_out/tb_gfh_out.sv
