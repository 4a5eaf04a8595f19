-f rtl/funnel/gz_funnel_sim.f
dv/funnel/sys/fun_port_if.sv
dv/funnel/sys/fun_trig_if.sv
dv/funnel/sys/fun_sys_pkg.sv
dv/funnel/sys/tb_fun_tree.sv
