+define+KLT_TB_FULL_FRAME
-f dv/top/klt_top_tb.f
