+incdir+rtl
rtl/funnel/gz_funnel_pkg.sv
rtl/funnel/gz_funnel_regs.sv
dv/funnel/unit/regs/tb_funnel_regs.sv
