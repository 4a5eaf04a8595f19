-f dv/funnel/unit/tb_funnel_unit.f
rtl/common/gz_ram_1p.sv
rtl/macros/fakeram7_2048x39.sv
rtl/funnel/gz_funnel_buf.sv
dv/funnel/unit/buf/tb_funnel_buf.sv
dv/funnel/unit/buf/tb_funnel_buf_small.sv
dv/funnel/unit/buf/tb_funnel_buf_large.sv
