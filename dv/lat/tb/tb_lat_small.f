// IdW 4 and 64 slots, so IDs collide and the scanner passes often.
+define+LAT_SMALL
-f dv/lat/tb/tb_lat.f
