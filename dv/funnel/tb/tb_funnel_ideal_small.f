// The model's stand-in at Inputs 3 and Entries 1024.
+define+FUNNEL_SMALL
-f dv/funnel/tb/tb_funnel_ideal.f
