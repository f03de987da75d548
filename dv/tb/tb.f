-f rtl/chw.f
+define+CHW_TB_DW
+define+CHW_TB_OVERLAP
-f dv/tb/tb_sources.f
