// Every group is compiled into the one build of tb_qae_top
-f dv/top/tb_qae_top.f
