-f dv/unit/safety/tb.f
dv/stuck/chw_st_capture.sv
