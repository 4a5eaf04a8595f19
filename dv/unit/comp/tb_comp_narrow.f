+define+TB_COMP_SIG_BITS=8
-f dv/unit/comp/tb_comp.f
