+define+TB_TABLE_IDW=4
+define+TB_TABLE_SLOTS=64
-f dv/lat/unit/table/tb_table.f
