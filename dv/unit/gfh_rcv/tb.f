+incdir+rtl
rtl/gfh_pkg.sv
rtl/common/gfh_ram_1r1w.sv
rtl/common/gfh_fifo.sv
rtl/common/gfh_skid.sv
rtl/gfh_rcv_tokens.sv
rtl/gfh_rcv_deadline.sv
rtl/gfh_rcv_timeout.sv
rtl/gfh_rcv_table.sv
rtl/gfh_rcv_reserve.sv
rtl/gfh_rcv_query.sv
rtl/gfh_rcv_issue.sv
rtl/gfh_rcv.sv
rtl/gfh_rply_release.sv
rtl/gfh_rply_u.sv
dv/unit/gfh_rcv/tb_gfh_rcv.sv
