// Four-bit signatures, so that different transaction contents collide.
+define+GZ_SIG_BITS=4
-f dv/tb/tb.f
