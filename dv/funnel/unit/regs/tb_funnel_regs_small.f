+define+SMALL
-f dv/funnel/unit/regs/tb_funnel_regs.f
