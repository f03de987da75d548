-f rtl/chw.f
-GENABLE_DEPTHWISE=0
-GN=4
+define+CHW_TB_OVERLAP
-f dv/tb/tb_sources.f
