// IdW 7 and 64 slots: enough IDs to fill the table and keep an untracked set.
+define+LAT_NARROW
-f dv/lat/tb/tb_lat.f
