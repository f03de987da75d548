-f rtl/chw_min.f
-f dv/tb/tb_sources.f
