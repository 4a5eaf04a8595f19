// Top-level testbench around a netlist of the trace funnel, which the runner adds
+define+GZ_NETLIST
-f rtl/gz_macros_sim.f
-f dv/funnel/tb/tb_funnel_env.f
