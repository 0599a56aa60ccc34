// top: tb_stamp
+define+STAMP_LOG2=14
-f dv/top/stamp/bench.f
