// Top-level testbench around a netlist of gz_ela, which the runner adds
+define+GZ_NETLIST
-f rtl/gz_macros_sim.f
-f dv/tb/tb_env.f
