+incdir+dv/models
+incdir+dv/refmodel
+incdir+dv/top
dv/models/gfh_tb_pkg.sv
dv/refmodel/gfh_ref_pkg.sv
dv/models/gfh_dram_model.sv
dv/models/gfh_stream_source.sv
dv/models/gfh_stream_sink.sv
dv/models/gfh_out_sink.sv
dv/models/gfh_csr_master.sv
dv/top/tb_gfh_top_u.sv
dv/sva/gfh_sva.sv
