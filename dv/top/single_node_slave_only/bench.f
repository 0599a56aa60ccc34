// top: tb_single_node
+define+SN_SLAVE_ONLY
-f dv/top/single_node/bench.f
