// top: tb_two_node
+define+TB_SLAVE_ONLY
-f dv/top/two_node/bench.f
