-f rtl/chw.f
-GENABLE_TRIPLE=0
-GENABLE_INT4=0
-GENABLE_DEPTHWISE=0
