// Built with group 7
-f dv/top/tb_qae_top_group7.f
