rtl/gfh_pkg.sv
rtl/common/gfh_fifo.sv
rtl/common/gfh_skid.sv
rtl/gfh_merge_lane.sv
rtl/gfh_merge_record.sv
rtl/gfh_merge_steer.sv
rtl/gfh_merge_output.sv
rtl/gfh_merge_drain.sv
rtl/gfh_merge_next.sv
rtl/gfh_merge.sv
