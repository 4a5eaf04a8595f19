-f dv/funnel/unit/tb_funnel_unit.f
rtl/funnel/gz_funnel_trq.sv
rtl/funnel/gz_funnel_cti.sv
dv/funnel/unit/cti/tb_funnel_cti.sv
dv/funnel/unit/cti/tb_funnel_cti_sizes.sv
