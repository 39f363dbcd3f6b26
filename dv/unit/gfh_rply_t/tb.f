+incdir+rtl
rtl/gfh_pkg.sv
rtl/common/gfh_ram_1r1w.sv
rtl/common/gfh_fifo.sv
rtl/common/gfh_skid.sv
rtl/gfh_dgram_parse.sv
rtl/gfh_dgram_queue.sv
rtl/gfh_dgram_buffer.sv
rtl/gfh_dgram.sv
rtl/gfh_rply_t_rx.sv
rtl/gfh_rply_release.sv
rtl/gfh_rply_t.sv
dv/unit/gfh_rply_t/tb_gfh_rply_t.sv
