-f dv/top/bench.f
+define+JV_TB_SYSTEM
