rtl/gfh_pkg.sv
rtl/common/gfh_ram_1r1w.sv
rtl/gfh_rx.sv
rtl/gfh_dgram_parse.sv
rtl/gfh_dgram_queue.sv
rtl/gfh_dgram_buffer.sv
rtl/gfh_dgram.sv
dv/unit/gfh_frontend/tb_gfh_frontend.sv
