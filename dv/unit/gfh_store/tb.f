rtl/gfh_pkg.sv
rtl/common/gfh_skid.sv
rtl/common/gfh_ram_1p.sv
rtl/common/gfh_ram_1r1w.sv
rtl/common/gfh_fifo.sv
rtl/gfh_merge_lane.sv
rtl/gfh_merge_record.sv
rtl/gfh_merge_steer.sv
rtl/gfh_merge_output.sv
rtl/gfh_merge_drain.sv
rtl/gfh_merge_next.sv
rtl/gfh_merge.sv
rtl/gfh_hold_write.sv
rtl/gfh_hold_banks.sv
rtl/gfh_hold_free.sv
rtl/gfh_hold_drain.sv
rtl/gfh_hold_discard.sv
rtl/gfh_hold.sv
rtl/gfh_out.sv
rtl/gfh_merge_store.sv
dv/macros/fakeram7_256x256.v
dv/macros/fakeram7_64x256.v
dv/macros/fakeregfile_128x64.v
dv/unit/gfh_store/tb_gfh_store.sv
