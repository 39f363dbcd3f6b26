rtl/gfh_pkg.sv
rtl/common/gfh_skid.sv
rtl/common/gfh_ram_1r1w.sv
rtl/common/gfh_fifo.sv
rtl/gfh_axi.sv
rtl/gfh_spill_span.sv
rtl/gfh_spill_front.sv
rtl/gfh_spill_pack.sv
rtl/gfh_spill_write.sv
rtl/gfh_spill_read.sv
rtl/gfh_spill_entry.sv
rtl/gfh_spill_unpack.sv
rtl/gfh_spill.sv
dv/models/gfh_dram_model.sv
dv/unit/gfh_spill/tb_gfh_spill.sv
