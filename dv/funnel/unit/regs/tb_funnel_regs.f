-f dv/funnel/unit/tb_funnel_unit.f
rtl/funnel/gz_funnel_regs.sv
dv/funnel/unit/regs/tb_funnel_regs.sv
