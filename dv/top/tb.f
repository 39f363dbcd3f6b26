-f rtl/gfh_u.f
-f dv/top/tb_dv.f
