-f rtl/chw_min.f
+define+CHW_TB_OVERLAP
-f dv/tb/tb_sources.f
