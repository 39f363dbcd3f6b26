+incdir+dv/models
+incdir+dv/refmodel
+incdir+dv/top
+incdir+dv/top_t
dv/models/gfh_tb_pkg.sv
dv/refmodel/gfh_ref_pkg.sv
dv/models/gfh_dram_model.sv
dv/models/gfh_stream_source.sv
dv/models/gfh_out_sink.sv
dv/models/gfh_csr_master.sv
dv/models/gfh_tcp_engine.sv
dv/top_t/tb_gfh_top_t.sv
dv/sva/gfh_sva.sv
