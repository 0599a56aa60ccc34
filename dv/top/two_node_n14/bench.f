// top: tb_two_node
+define+TB_LOG2=14
+define+TB_DEFAULT_GAINS
-f dv/top/two_node/bench.f
