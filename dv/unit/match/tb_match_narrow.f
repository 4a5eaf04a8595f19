// Four-bit signatures, so that different contents collide.
+define+GZ_TB_SIGBITS=4
-f dv/unit/match/tb_match.f
