+define+GFH_ASAP7
-f dv/unit/gfh_common/tb.f
