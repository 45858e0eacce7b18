// Built with group 0
-f dv/top/tb_qae_top_group0.f
