rtl/gfh_pkg.sv
rtl/common/gfh_rst_sync.sv
rtl/common/gfh_skid.sv
rtl/common/gfh_ram_1p.sv
rtl/common/gfh_ram_1r1w.sv
rtl/common/gfh_fifo.sv
dv/macros/fakeram7_256x256.v
dv/macros/fakeram7_64x256.v
dv/macros/fakeregfile_128x64.v
dv/unit/gfh_common/tb_gfh_common.sv
