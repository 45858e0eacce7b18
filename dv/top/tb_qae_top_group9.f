// Built with group 3
-f dv/top/tb_qae_top_group3.f
