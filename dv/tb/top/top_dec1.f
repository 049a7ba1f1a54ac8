+define+LGZ_DEC_NUM=1
+define+LGZ_DEC_ONE
-f dv/tb/top/top.f
